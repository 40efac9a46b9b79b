"""BMU lane against the reference model, through its harness with behavioral stores."""

import numpy as np
import pytest

from conftest import run_sim, verilator_build
from sbr_model import bmu, windows
from sbr_model.params import FULL

SOURCES = ["rtl/sbr_pkg.sv", "rtl/sbr_bmu_pkg.sv", "rtl/sbr_bmu_weight.sv",
           "rtl/sbr_bmu_fetch.sv", "rtl/sbr_bmu_metric.sv", "rtl/sbr_bmu_lane.sv",
           "dv/units/bmu/sbr_bmu_lane_tb.sv"]
STORE_STEPS = 1024
DATA_LEN = 864
WINDOW_SPACING = 3000


@pytest.fixture(scope="module")
def lane():
    return verilator_build("vmodel/bmu_lane", SOURCES, "sbr_bmu_lane_tb")


def random_sector(rng, kind):
    cfg = {
        "data_len": DATA_LEN,
        "var_sync": [int(value) for value in rng.choice([0, 300, 512, 1500, 6000, 40000, 65535], 3)],
        "var_end": [int(value) for value in rng.integers(100, 20000, 3)],
        "own": rng.integers(-128, 128, (3, 4)) if kind == "extreme" else rng.integers(-20, 50, (3, 4)),
        "iti": rng.integers(-128, 128, (3, 3)) if kind == "extreme" else rng.integers(-10, 40, (3, 3)),
    }
    if kind == "extreme":
        sample = rng.choice([-256, 255, 0, -1], (3, STORE_STEPS))
    else:
        sample = rng.integers(-100, 100, (3, STORE_STEPS))
    store = {
        "sample": sample,
        "erase": rng.random(STORE_STEPS) < 0.05,
        "kbit": rng.integers(0, 2, STORE_STEPS),
        "kerr": rng.random(STORE_STEPS) < 0.1,
        "dec": rng.integers(0, 2, STORE_STEPS),
        "apr": rng.choice([-128, 127, -50, 49, 0], (3, STORE_STEPS)) if kind == "extreme"
        else rng.integers(-128, 128, (3, STORE_STEPS)),
    }
    return cfg, store


def stimulus_lines(sectors, plan, bounds, aborts, run):
    lines = []
    for slot, (cfg, store) in sectors.items():
        own = " ".join(str(int(value)) for value in np.asarray(cfg["own"]).reshape(-1))
        iti = " ".join(str(int(value)) for value in np.asarray(cfg["iti"]).reshape(-1))
        lines.append(f"cfg {slot} {cfg['data_len']} " + " ".join(map(str, cfg["var_sync"]))
                     + " " + " ".join(map(str, cfg["var_end"])) + f" {own} {iti}")
        for step in range(STORE_STEPS):
            samples = " ".join(str(int(store["sample"][track][step])) for track in range(3))
            aprs = " ".join(str(int(store["apr"][track][step])) for track in range(3))
            lines.append(f"mem {slot} {step} {samples} {int(store['erase'][step])} "
                         f"{int(store['kbit'][step])} {int(store['kerr'][step])} "
                         f"{int(store['dec'][step])} {aprs}")
    for cycle, ctx, slot, desc in plan:
        lines.append(f"win {cycle} {ctx} {slot} {desc['pass']} {desc['sub']} {desc['track_low']} "
                     f"{desc['iti']} {desc['apriori']} {desc['first_step']} {desc['core_first']} "
                     f"{desc['core_last']} {desc['last_step']}")
    lines += [f"bound {cycle} {slot} {buf} {nbr} {dec}" for cycle, slot, buf, nbr, dec in bounds]
    lines += [f"abort {cycle} {slot} {end}" for cycle, slot, end in aborts]
    lines.append(f"run {run}")
    return "\n".join(lines) + "\n"


def parse(path):
    steps = {0: [], 1: []}
    sides = {0: [], 1: []}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "step":
            values = list(map(int, fields[1:]))
            steps[values[0]].append((*values[1:5], np.array(values[5:]).reshape(16, 4)))
        elif fields[0] == "side":
            values = list(map(int, fields[1:]))
            sides[values[0]].append(tuple(values[1:]))
    return steps, sides


def descriptor(window, pass_kind, iti_kind, apriori):
    return {"pass": pass_kind, "sub": window.sub, "track_low": window.track_low,
            "iti": iti_kind, "apriori": int(apriori), "first_step": window.first_step,
            "core_first": window.core_first, "core_last": window.core_last,
            "last_step": window.last_step}


def compare(expected_steps, expected_sides, got_steps, got_sides):
    for ctx in range(2):
        assert len(got_steps[ctx]) == len(expected_steps[ctx]), f"ctx {ctx} step count"
        for index, (want, got) in enumerate(zip(expected_steps[ctx], got_steps[ctx])):
            assert want[:4] == got[:4], f"ctx {ctx} step {index} flags {want[:4]} vs {got[:4]}"
            if not np.array_equal(want[4], got[4]):
                state, branch = np.argwhere(want[4] != got[4])[0]
                raise AssertionError(
                    f"ctx {ctx} step {index}: bm[{state}][{branch}] expected "
                    f"{want[4][state, branch]}, RTL gave {got[4][state, branch]}")
        assert got_sides[ctx] == expected_sides[ctx], f"ctx {ctx} sideband"


@pytest.mark.parametrize("seed,kind", [(1, "random"), (2, "extreme"), (3, "random")])
def test_lane_windows(lane, tmp_path, seed, kind):
    """Every trellis, ITI source and pass, with a-priori, stalls on late data."""
    rng = np.random.default_rng(seed)
    sectors = {slot: random_sector(rng, kind) for slot in (0, 2)}
    single = windows.tile(1, DATA_LEN)
    three = windows.tile(3, DATA_LEN)
    lower = [w for w in three if w.sub == windows.SUB_LOWER]
    upper = [w for w in three if w.sub == windows.SUB_UPPER]
    pair = windows.tile(2, DATA_LEN)
    choices = [
        (single[0], 0, 1, False), (pair[1], 1, 1, True), (lower[1], 0, 1, True),
        (upper[0], 2, 2, True), (single[1], 1, 0, True), (upper[1], 1, 2, False),
    ]
    plan = []
    expected_steps = {0: [], 1: []}
    expected_sides = {0: [], 1: []}
    for index, (window, pass_kind, iti_kind, apriori) in enumerate(choices):
        ctx = index % 2
        slot = (0, 2)[(index // 2) % 2]
        cycle = (index // 2) * WINDOW_SPACING + ctx
        desc = descriptor(window, pass_kind, iti_kind, apriori)
        plan.append((cycle, ctx, slot, desc))
        cfg, store = sectors[slot]
        steps, sides = bmu.lane_window(desc, cfg, store)
        expected_steps[ctx] += steps
        expected_sides[ctx] += sides

    # Stores fill progressively so that lanes stall on the bounds
    bounds = []
    for cycle in range(0, 2400, 150):
        bound = min(32 + cycle // 2, STORE_STEPS)
        for slot in (0, 2):
            bounds.append((cycle, slot, bound, bound, bound))
    bounds += [(2400, slot, STORE_STEPS, STORE_STEPS, STORE_STEPS) for slot in (0, 2)]

    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    run = WINDOW_SPACING * (len(choices) // 2) + 500
    stim.write_text(stimulus_lines(sectors, plan, bounds, [], run))
    run_sim(lane, [f"stim={stim}", f"out={out}", f"seed={seed}"], timeout=120, seed=seed)
    got_steps, got_sides = parse(out)
    compare(expected_steps, expected_sides, got_steps, got_sides)


def test_aborted_sector(lane, tmp_path):
    """Steps at or past end_step are erased and never wait for data."""
    rng = np.random.default_rng(41)
    cfg, store = random_sector(rng, "random")
    end_step = FULL.STEP_BIAS + 400
    cfg.update(aborted=True, end_step=end_step)
    window = windows.tile(2, DATA_LEN)[0]
    desc = descriptor(window, 1, 1, True)
    steps, sides = bmu.lane_window(desc, cfg, store)
    expected_steps = {0: steps, 1: []}
    expected_sides = {0: sides, 1: []}

    # Nothing past the end is ever written to the stores
    bounds = [(0, 1, end_step, end_step, end_step)]
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stim.write_text(stimulus_lines({1: (cfg, store)}, [(2, 0, 1, desc)], bounds,
                                   [(0, 1, end_step)], 3000))
    run_sim(lane, [f"stim={stim}", f"out={out}", "seed=41"], timeout=120, seed=41)
    got_steps, got_sides = parse(out)
    compare(expected_steps, expected_sides, got_steps, got_sides)
