"""Smoke tests of the SOVA engine harness: it builds, runs a stimulus file and logs outputs."""

import random

import pytest

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_sova_engine.f", "dv/units/sova/sbr_sova_engine_tb.sv"]
TOP = "sbr_sova_engine_tb"

# SBR_SMALL sizes and output latency, as given in doc/sova.rst
PATH_DEPTH = 16
LATENCY = 5
REL_MAX = 127
BM_MAX = {0: 200, 1: 336}


@pytest.fixture(scope="module")
def harness():
    return verilator_build("sova_harness", SOURCES, TOP, defines=("SBR_SMALL",))


def make_window(rng, ctx, pair, warm, core):
    """Steps of one window: warm-up, core, then PATH_DEPTH trailing steps."""
    total = warm + core + max(warm, PATH_DEPTH)
    steps = []
    for index in range(total):
        bm = [rng.randint(0, BM_MAX[pair]) for _ in range(64)]
        steps.append(dict(ctx=ctx, pair=pair, start=int(index == 0),
                          core=int(warm <= index < warm + core),
                          last=int(index == total - 1), bm=bm))
    return steps


def write_stimulus(path, rng, windows_per_ctx=3):
    queues = {ctx: [] for ctx in (0, 1)}
    for ctx in (0, 1):
        for _ in range(windows_per_ctx):
            queues[ctx] += make_window(rng, ctx, rng.randint(0, 1),
                                       rng.choice([PATH_DEPTH, 32]), rng.randint(1, 24))
    lines = ["# two contexts, both modes, stalls, windows back to back"]
    issued = []
    cycle = 0
    previous = None
    while queues[0] or queues[1]:
        if rng.random() < 0.1:
            gap = rng.randint(1, 3)
            lines.append(f"idle {gap}")
            cycle += gap
            previous = None
            continue
        ready = [ctx for ctx in (0, 1) if queues[ctx] and ctx != previous]
        if not ready:
            lines.append("idle 1")
            cycle += 1
            previous = None
            continue
        ctx = rng.choice(ready)
        step = queues[ctx].pop(0)
        fields = [step[k] for k in ("ctx", "pair", "start", "core", "last")] + step["bm"]
        lines.append("step " + " ".join(str(f) for f in fields))
        issued.append((cycle, step))
        cycle += 1
        previous = ctx
    path.write_text("\n".join(lines) + "\n")
    return issued


def expected_emitters(issued):
    """Cycle, context, pair and run end of every step that must emit, by the protocol rules."""
    per_ctx = {0: [], 1: []}
    for cycle, step in issued:
        per_ctx[step["ctx"]].append((cycle, step))
    emitters = []
    for ctx, steps in per_ctx.items():
        window_index = 0
        for position, (cycle, step) in enumerate(steps):
            window_index = 0 if step["start"] else window_index + 1
            if window_index >= PATH_DEPTH and steps[position - PATH_DEPTH][1]["core"]:
                run_end = not steps[position - PATH_DEPTH + 1][1]["core"]
                emitters.append((cycle + LATENCY, ctx, step["pair"], int(run_end)))
    return sorted(emitters)


def read_outputs(path):
    rows = []
    for line in path.read_text().split("\n"):
        if line.strip():
            rows.append([int(word) for word in line.split()])
    return rows


def test_sova_harness_runs(harness, tmp_path):
    rng = random.Random(20260)
    stimulus = tmp_path / "stim.txt"
    output = tmp_path / "out.txt"
    issued = write_stimulus(stimulus, rng)
    run_sim(harness, [f"stim={stimulus}", f"out={output}"], timeout=60)

    rows = read_outputs(output)
    expected = expected_emitters(issued)
    assert len(expected) == sum(step["core"] for _, step in issued), "every core step emits once"
    assert len(rows) == len(expected)
    for row, (cycle, ctx, pair, run_end) in zip(rows, expected):
        out_cycle, out_ctx, last, symbol, *rel = row
        assert (out_cycle, out_ctx, last) == (cycle, ctx, run_end)
        assert rel[symbol] == 0
        assert all(0 <= value <= REL_MAX for value in rel)
        if not pair:
            assert symbol < 2
            assert rel[2:] == [REL_MAX, REL_MAX]


def test_sova_harness_stops_on_interleave_violation(harness, tmp_path):
    rng = random.Random(7)
    steps = make_window(rng, 0, 1, PATH_DEPTH, 4)[:2]
    lines = []
    for step in steps:
        fields = [step[k] for k in ("ctx", "pair", "start", "core", "last")] + step["bm"]
        lines.append("step " + " ".join(str(f) for f in fields))
    stimulus = tmp_path / "stim.txt"
    stimulus.write_text("\n".join(lines) + "\n")
    with pytest.raises(RuntimeError):
        run_sim(harness, [f"stim={stimulus}", f"out={tmp_path / 'out.txt'}"], timeout=60)
