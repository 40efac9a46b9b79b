"""SOVA engine against the reference model, through the stimulus-file harness."""

import numpy as np
import pytest

from conftest import run_harness, verilator_build
from sbr_model import llr, stimulus
from sbr_model import sova as sova_model
from sbr_model.params import FULL, SMALL

HARNESS = "dv/units/sova/sbr_sova_engine_tb.sv"
SOURCES = ["rtl/sbr_sova_engine.f", HARNESS]

CONFIGS = {
    "full": (FULL, ()),
    "small": (SMALL, ("SBR_SMALL",)),
}


@pytest.fixture(scope="module", params=sorted(CONFIGS))
def engine(request):
    package, defines = CONFIGS[request.param]
    binary = verilator_build(f"vmodel/sova_{request.param}", SOURCES, "sbr_sova_engine_tb",
                             defines=defines)
    return binary, package


def window_steps(package):
    return package.WIN_CORE + 2 * package.WIN_WARM


def run_engine(binary, package, tmp_path, queues, seed, idle_rate=0.0, clears=()):
    """Schedule, simulate and return (expected, actual, windows)."""
    rng = np.random.default_rng(seed + 1000)
    commands = stimulus.schedule(rng, queues, idle_rate, clears)
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stimulus.write_engine_stimulus(stim, commands)
    actual = [tuple(int(field) for field in line.split())
              for line in run_harness(binary, stim, out, seed + 1) if line.strip()]
    windows = [window for queue in queues for window in queue]
    expected = sova_model.engine_outputs(windows, clears, path_depth=package.PATH_DEPTH,
                                         rel_depth=package.REL_DEPTH)
    return expected, actual, windows


def describe(expected, actual):
    """First differing line of two output lists, for the failure message."""
    for index, (want, got) in enumerate(zip(expected, actual)):
        if want != got:
            return f"line {index}: expected {want}, RTL gave {got}"
    return f"{len(expected)} lines expected, RTL gave {len(actual)}"


def make_queues(rng, package, kinds, per_context, pair_choice, in_turn=False):
    """Windows of random kinds, or with in_turn of kinds[0], kinds[1] and so on."""
    steps = window_steps(package)
    queues = [[], []]
    for ctx in range(2):
        for number in range(per_context):
            pair = bool(pair_choice(rng))
            drawn = int(rng.integers(len(kinds)))
            kind = kinds[(ctx * per_context + number) % len(kinds) if in_turn else drawn]
            if kind == "channel":
                bm, truth = stimulus.channel_bm(rng, steps, pair, sigma=0.3, package=package)
            else:
                bm, truth = stimulus.random_bm(rng, steps, pair, package, kind), None
            queues[ctx].append(stimulus.EngineWindow(ctx, pair, bm,
                                                     stimulus.core_mask(steps, package.WIN_WARM),
                                                     truth))
    return queues


@pytest.mark.parametrize("seed,pair_mode", [(1, "one"), (2, "two"), (3, "mixed")])
def test_random_windows(engine, tmp_path, seed, pair_mode):
    """Random and channel-like metrics, back to back, both contexts, no stalls."""
    binary, package = engine
    rng = np.random.default_rng(seed)
    choice = {"one": lambda r: False, "two": lambda r: True,
              "mixed": lambda r: r.random() < 0.5}[pair_mode]
    queues = make_queues(rng, package, ["uniform", "channel", "channel"], 2, choice)
    expected, actual, _ = run_engine(binary, package, tmp_path, queues, seed)
    assert len(expected) == 2 * 2 * package.WIN_CORE
    assert actual == expected, describe(expected, actual)


@pytest.mark.parametrize("seed", [11, 12])
def test_extreme_metrics_with_stalls(engine, tmp_path, seed):
    """All-tie, all-BM_MAX and 0/BM_MAX metrics, with idle cycles in between. The
    kinds are given to the windows in turn, so every seed and size has all three."""
    binary, package = engine
    rng = np.random.default_rng(seed)
    queues = make_queues(rng, package, ["zero", "max", "extreme", "extreme"], 2,
                         lambda r: r.random() < 0.5, in_turn=True)
    expected, actual, _ = run_engine(binary, package, tmp_path, queues, seed, idle_rate=0.3)
    assert actual == expected, describe(expected, actual)


def test_clear_mid_window(engine, tmp_path):
    """A clear drops both windows in flight; the next windows start clean."""
    binary, package = engine
    rng = np.random.default_rng(21)
    queues = make_queues(rng, package, ["channel"], 2, lambda r: r.random() < 0.5)
    steps = window_steps(package)
    clears = (steps + steps // 2,)
    expected, actual, _ = run_engine(binary, package, tmp_path, queues, 21, clears=clears)
    assert actual == expected, describe(expected, actual)


def test_noiseless_and_sign_invariants(engine, tmp_path):
    """Noiseless matched input is decided without error, and every bit LLR has
    the sign of its decision, checked on the RTL's own outputs."""
    binary, package = engine
    rng = np.random.default_rng(31)
    steps = window_steps(package)
    queues = [[], []]
    for ctx in range(2):
        for pair in (False, True):
            bm, truth = stimulus.channel_bm(rng, steps, pair, sigma=0.0, package=package)
            queues[ctx].append(stimulus.EngineWindow(ctx, pair, bm,
                                                     stimulus.core_mask(steps, package.WIN_WARM),
                                                     truth))
    expected, actual, windows = run_engine(binary, package, tmp_path, queues, 31, idle_rate=0.1)

    # Outputs of one context come in window order, so split them back
    for ctx in range(2):
        lines = [line for line in actual if line[1] == ctx]
        offset = 0
        for window in queues[ctx]:
            core_steps = np.flatnonzero(window.core)
            chunk = np.array(lines[offset:offset + core_steps.size])
            offset += core_steps.size
            assert chunk.shape[0] == core_steps.size
            symbols = chunk[:, 3]
            errors = np.count_nonzero(symbols != window.truth[core_steps])
            assert errors == 0, f"ctx {ctx} pair {window.pair}: {errors} decision errors"
            posterior = llr.bit_llrs(chunk[:, 4:8], symbols, window.pair)
            tracks = 2 if window.pair else 1
            for bit in range(tracks):
                assert np.all((posterior[:, bit] < 0) == ((symbols >> bit) & 1).astype(bool))
    assert actual == expected, describe(expected, actual)


def test_mode_change_within_window(engine, tmp_path):
    """Windows that switch between one and two tracks in runs of steps. The
    engine follows each step's own flag, which exercises the one-track
    predecessors read through the two-track ones and the per-step output depth."""
    binary, package = engine
    rng = np.random.default_rng(41)
    steps = window_steps(package)
    queues = [[], []]
    for ctx in range(2):
        for _ in range(2):
            pair = np.zeros(steps, bool)
            position = 0
            while position < steps:
                run = int(rng.integers(1, 3 * package.PATH_DEPTH))
                pair[position:position + run] = rng.random() < 0.5
                position += run
            bm = np.where(pair[:, None, None],
                          stimulus.random_bm(rng, steps, True, package, "uniform"),
                          stimulus.random_bm(rng, steps, False, package, "uniform"))
            queues[ctx].append(stimulus.EngineWindow(ctx, pair, bm,
                                                     stimulus.core_mask(steps, package.WIN_WARM)))
    commands = stimulus.schedule(np.random.default_rng(1041), queues, idle_rate=0.2)

    lines = []
    idle = 0
    for command in commands:
        if command[0] == "idle":
            idle += 1
            continue
        if idle:
            lines.append(f"idle {idle}")
            idle = 0
        _, ctx, window, index = command
        flags = (ctx, int(window.pair[index]), int(index == 0), int(window.core[index]),
                 int(index == steps - 1))
        values = " ".join(str(int(value)) for value in window.bm[index].reshape(-1))
        lines.append("step " + " ".join(map(str, flags)) + " " + values)
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stim.write_text("\n".join(lines) + "\n")
    actual = [tuple(int(field) for field in line.split())
              for line in run_harness(binary, stim, out, 42) if line.strip()]

    windows = [window for queue in queues for window in queue]
    emitted = sova_model.sova(np.stack([window.bm for window in windows]),
                              np.stack([window.pair for window in windows]),
                              np.stack([window.core for window in windows]),
                              path_depth=package.PATH_DEPTH, rel_depth=package.REL_DEPTH)
    latency = 5
    expected = sorted((window.cycles[decided + package.PATH_DEPTH] + latency, window.ctx,
                       int(last), symbol, *rel)
                      for window, entries in zip(windows, emitted)
                      for decided, symbol, rel, last in entries)
    assert len(expected) == 2 * 2 * package.WIN_CORE
    assert any(window.pair.any() and not window.pair.all() for window in windows)
    assert actual == expected, describe(expected, actual)
