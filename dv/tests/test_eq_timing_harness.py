"""Equalizer and timing-loop harnesses: they build, run from random initial state
with assertions on, and show a few properties read straight from
doc/equalizer.rst and doc/timing.rst. The bit-exact comparison with the
reference model is in test_equalizer.py and test_timing.py."""

import math
import random

import pytest

from conftest import run_harness, verilator_build

EQ_LATENCY = 14
STREAM_LATENCY = 6
LANES = 4
READERS = 3
TRACKS = 3
EQ_FIELDS = 5 + TRACKS * 3 * LANES + 2 * TRACKS


def eq_cycle(samples, rst_n=1, clear=0, valid=1, hold=0, fallback=0, failed=0,
             active=1, mode=0, slot=0, preamble=0, data=0, sync=0, end=0,
             nbr_use=0, seed_set=0, step=0, stream=0):
    fields = [rst_n, clear, valid, hold, fallback, failed, active, mode, slot,
              preamble, data, sync, end, nbr_use, seed_set, step, stream]
    flat = [samples[r][l] for r in range(READERS) for l in range(LANES)]
    return "cycle " + " ".join(str(v) for v in fields + flat)


def tm_cycle(fe, eq, decisions, rst_n=1, clear=0, active=0, preamble=0, hold=0,
             servo=0, fe_valid=1, eq_valid=1):
    fields = [rst_n, clear, active, preamble, hold, servo, fe_valid]
    flat = [fe[r][l] for r in range(READERS) for l in range(LANES)]
    return "cycle " + " ".join(str(v) for v in fields + flat + [eq_valid] + eq + [decisions])


def run(binary, lines, tmp_path, name, seed):
    stim = tmp_path / f"{name}.stim"
    out = tmp_path / f"{name}.out"
    stim.write_text("\n".join(lines) + "\n")
    return [list(map(int, row.split())) for row in run_harness(binary, stim, out, seed)]


@pytest.fixture(scope="module")
def eq_binary():
    return verilator_build("eq_harness", ["rtl/sbr_equalizer.f",
                                          "dv/units/equalizer/sbr_equalizer_tb.sv"],
                           "sbr_equalizer_tb")


@pytest.fixture(scope="module")
def timing_binary():
    return verilator_build("timing_harness", ["rtl/sbr_timing.f",
                                              "dv/units/timing/sbr_timing_tb.sv"],
                           "sbr_timing_tb")


def test_equalizer_pass_through(eq_binary, tmp_path):
    """A unit seed on reader 0 tap 0 and zero targets: z is x, a is z >= 0."""
    rng = random.Random(11)
    lines = ["seed 0 0 0 0 512", "shift 15 15"]
    inputs = []
    for cycle in range(200):
        samples = [[rng.randint(-512, 511) for _ in range(LANES)] for _ in range(READERS)]
        valid = 0 if cycle < 4 else int(rng.random() > 0.1)
        # Hold keeps LMS off, so the unit seed stays.
        lines.append(eq_cycle(samples, rst_n=int(cycle >= 3), valid=valid, hold=1,
                              active=int(cycle >= 3)))
        inputs.append((valid, samples[0]))
    rows = run(eq_binary, lines, tmp_path, "pass", 1)
    assert len(rows) == len(inputs)
    for cycle in range(EQ_LATENCY + 4, len(rows)):
        row = rows[cycle]
        assert len(row) == EQ_FIELDS
        valid, x = inputs[cycle - EQ_LATENCY]
        assert row[1] == valid, f"cycle {cycle}"
        t0 = row[5:5 + 3 * LANES]
        if not valid:
            assert t0 == [0] * (3 * LANES) and row[5 + 3 * LANES:5 + 9 * LANES] == [0] * 24
            continue
        for lane in range(LANES):
            z = max(-256, min(255, x[lane]))
            a = int(z >= 0)
            assert t0[lane] == z, f"cycle {cycle} lane {lane}"
            assert t0[LANES + lane] == a
            assert t0[2 * LANES + lane] == z - 32 * (2 * a - 1)
        # One-track mode: T1 and T2 drive zeros
        assert row[5 + 3 * LANES:5 + 9 * LANES] == [0] * 24


def test_equalizer_stream_request(eq_binary, tmp_path):
    """The K stream starts the cycle after a sync word with nbr_use."""
    zeros = [[0] * LANES for _ in range(READERS)]
    lines = [eq_cycle(zeros, rst_n=0, active=0)] * 3
    lines += [eq_cycle(zeros, active=1, preamble=1)] * 10
    sync_step = 135
    lines.append(eq_cycle(zeros, active=1, sync=1, nbr_use=1, slot=2, step=sync_step,
                          data=1))
    for k in range(1, 20):
        lines.append(eq_cycle(zeros, active=1, nbr_use=1, slot=2, step=sync_step + 4 * k,
                              data=1))
    rows = run(eq_binary, lines, tmp_path, "stream", 2)
    sync_cycle = 13
    starts = [i for i, row in enumerate(rows) if row[2]]
    assert starts == [sync_cycle + 1]
    assert rows[sync_cycle + 1][3] == 2
    assert rows[sync_cycle + 1][4] == sync_step + LANES * (STREAM_LATENCY - 4)


@pytest.mark.parametrize("seed", [3, 4])
def test_equalizer_random_with_assertions(eq_binary, tmp_path, seed):
    """Random traffic in every mode with fallbacks and holds: no assertion fires."""
    rng = random.Random(seed)
    lines = []
    for track in range(TRACKS):
        for tap in range(4):
            lines.append(f"own {track} {tap} {rng.randint(-40, 40)}")
        for tap in range(3):
            lines.append(f"iti {track} {tap} {rng.randint(-30, 30)}")
        for seed_set in range(4):
            for reader in range(READERS):
                for tap in range(7):
                    value = 512 if tap == 3 and reader == track % READERS else rng.randint(-60, 60)
                    lines.append(f"seed {seed_set} {track} {reader} {tap} {value}")
    lines.append(f"shift {rng.randint(6, 12)} {rng.randint(2, 8)}")
    failed = 0
    step = 0
    for cycle in range(1500):
        phase = cycle % 500
        active = int(20 <= phase < 480)
        preamble = int(40 <= phase < 120)
        sync = int(phase == 120)
        data = int(120 <= phase < 460)
        if sync:
            step = 135
        elif data:
            step += 4
        else:
            step = 0
        fallback = 0
        if cycle == 700:
            failed = 1 << rng.randint(0, 2)
            fallback = 1
        samples = [[rng.randint(-300, 300) for _ in range(LANES)] for _ in range(READERS)]
        lines.append(eq_cycle(samples, rst_n=int(cycle >= 2), clear=int(cycle == 1000),
                              valid=int(rng.random() > 0.02), hold=int(rng.random() < 0.05),
                              fallback=fallback, failed=failed, active=active,
                              mode=(cycle // 500) % 3, slot=cycle // 500 % 4,
                              preamble=preamble, data=data, sync=sync,
                              nbr_use=int(data and seed == 3), step=step,
                              stream=rng.randint(0, 15)))
    rows = run(eq_binary, lines, tmp_path, f"random{seed}", seed)
    assert len(rows) == 1500
    assert all(len(row) == EQ_FIELDS for row in rows)


def ideal_levels(bits, below, own, iti):
    """Target response in 1/64 units, bits before the first step taken as 0."""
    level = lambda a: 2 * a - 1
    get = lambda seq, i: seq[i] if i >= 0 else 0
    out = []
    for n in range(len(bits)):
        value = 64 * level(bits[n])
        value += sum(own[i - 1] * level(get(bits, n - i)) for i in range(1, 5))
        if below is not None:
            value += sum(iti[j] * level(get(below, n - j)) for j in range(3))
        out.append(value)
    return out


def test_equalizer_noiseless_matching_target(eq_binary, tmp_path):
    """Noiseless three-track input on a matching target is sliced without error."""
    rng = random.Random(21)
    words = 300
    steps = LANES * words
    own = [[2 * rng.randint(-20, 20) for _ in range(4)] for _ in range(TRACKS)]
    iti = [[0, 0, 0]] + [[2 * rng.randint(-15, 15) for _ in range(3)] for _ in range(2)]
    preamble_words = range(20, 60)
    bits = []
    for track in range(TRACKS):
        row = [rng.randint(0, 1) for _ in range(steps)]
        for word in preamble_words:
            row[LANES * word:LANES * word + LANES] = [1, 1, 0, 0]
        bits.append(row)
    samples = []
    for track in range(TRACKS):
        below = bits[track - 1] if track else None
        samples.append([v // 2 for v in ideal_levels(bits[track], below, own[track], iti[track])])
    lines = [f"own {t} {j} {own[t][j]}" for t in range(TRACKS) for j in range(4)]
    lines += [f"iti {t} {j} {iti[t][j]}" for t in range(TRACKS) for j in range(3)]
    lines += [f"seed 0 {t} {t} 0 512" for t in range(TRACKS)]
    lines.append("shift 8 4")
    zeros = [[0] * LANES for _ in range(READERS)]
    lines += [eq_cycle(zeros, rst_n=0, valid=0, active=0)] * 3
    for word in range(words):
        x = [samples[r][LANES * word:LANES * word + LANES] for r in range(READERS)]
        lines.append(eq_cycle(x, active=1, mode=2, preamble=int(word in preamble_words),
                              data=int(word >= 70)))
    rows = run(eq_binary, lines, tmp_path, "noiseless", 9)
    checked = 0
    for word in range(words):
        row = rows[3 + word + EQ_LATENCY] if 3 + word + EQ_LATENCY < len(rows) else None
        if row is None:
            break
        assert row[1] == 1
        for track in range(TRACKS):
            base = 5 + 12 * track
            assert row[base + 4:base + 8] == bits[track][LANES * word:LANES * word + LANES], \
                f"word {word} track {track}"
            assert row[base + 8:base + 12] == [0] * LANES, f"word {word} track {track}"
            checked += 1
    assert checked > 200 * TRACKS


def test_timing_idle_holds_codes(timing_binary, tmp_path):
    """Outside a sector the loop never moves the codes."""
    rng = random.Random(5)
    lines = ["gains 2 4 100 8"]
    for cycle in range(300):
        fe = [[rng.randint(-512, 511) for _ in range(LANES)] for _ in range(READERS)]
        eq = [rng.randint(-256, 255) for _ in range(LANES)]
        lines.append(tm_cycle(fe, eq, rng.randint(0, 15), rst_n=int(cycle >= 2)))
    rows = run(timing_binary, lines, tmp_path, "idle", 5)
    assert len(rows) == 300
    assert all(row[1:] == [0, 0, 0] for row in rows[3:])


@pytest.mark.parametrize("theta_deg", [10.0, 37.0, 52.0, 80.0, 133.0, 301.0])
def test_timing_zero_phase_start(timing_binary, tmp_path, theta_deg):
    """A clean 2T preamble at angle theta: one jump to 45 degrees modulo 90."""
    amplitude = 100
    lines = ["gains 3 6 4000 0"]

    # The trigger measures the words of cycles trigger - 25 to trigger - 18,
    # so the wave runs only there and the other words are large and random
    trigger = 40
    rng = random.Random(int(theta_deg))
    for cycle in range(100):
        if trigger - 25 <= cycle <= trigger - 18:
            fe = [[round(amplitude * math.sin(math.pi * lane / 2 + math.radians(theta_deg)))
                   for lane in range(LANES)] for _ in range(READERS)]
        else:
            fe = [[rng.randint(-300, 300) for _ in range(LANES)] for _ in range(READERS)]
        lines.append(tm_cycle(fe, [0] * LANES, 0, rst_n=int(cycle >= 2),
                              active=int(cycle >= 5), preamble=int(cycle >= trigger),
                              eq_valid=0))
    rows = run(timing_binary, lines, tmp_path, f"zps{int(theta_deg)}", 6)
    phases = [row[1] for row in rows]
    jump_cycle = trigger + 1
    assert all(p == 0 for p in phases[:jump_cycle])
    assert all(p == phases[jump_cycle] for p in phases[jump_cycle:])
    wanted = (45.0 - theta_deg) % 90.0
    if wanted >= 45.0:
        wanted -= 90.0
    code = phases[jump_cycle] - 64 if phases[jump_cycle] >= 32 else phases[jump_cycle]
    assert abs(code - wanted * 64 / 90) <= 1.5, (code, wanted * 64 / 90)
    assert all(row[2] == 0 and row[3] == 0 for row in rows)


@pytest.mark.parametrize("seed", [7, 8])
def test_timing_random_with_assertions(timing_binary, tmp_path, seed):
    """Random sectors, holds, servo gates and decisions: no assertion fires."""
    rng = random.Random(seed)
    lines = [f"gains {rng.randint(0, 6)} {rng.randint(0, 10)} {rng.randint(0, 300)} "
             f"{rng.randint(0, 20)}"]
    for tap in range(4):
        lines.append(f"own {tap} {rng.randint(-60, 60)}")
    for cycle in range(1500):
        phase = cycle % 400
        fe = [[rng.randint(-512, 511) for _ in range(LANES)] for _ in range(READERS)]
        eq = [rng.randint(-256, 255) for _ in range(LANES)]
        lines.append(tm_cycle(fe, eq, rng.randint(0, 15), rst_n=int(cycle >= 2),
                              clear=int(cycle == 900), active=int(10 <= phase < 390),
                              preamble=int(30 <= phase < 90), hold=int(rng.random() < 0.05),
                              servo=int(rng.random() < 0.02),
                              fe_valid=int(rng.random() > 0.02),
                              eq_valid=int(rng.random() > 0.02)))
    rows = run(timing_binary, lines, tmp_path, f"trandom{seed}", seed)
    assert len(rows) == 1500
    assert all(0 <= row[1] < 64 and -512 <= row[2] < 512 for row in rows)
