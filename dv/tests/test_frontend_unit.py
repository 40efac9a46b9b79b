"""Front-end unit testbench: sbr_frontend against a cycle model written from doc/frontend.rst."""

import numpy as np
import pytest

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_frontend.f", "dv/units/frontend/sbr_frontend_tb.sv"]
READERS = 3
LANES = 4
LATENCY = 7
# The AGC tracks data with the zone's shift plus this
DATA_SHIFT_STEP = 4
RESET_CYCLES = 4

COEF = [
    [0, 256, 0, 0], [-5, 247, 17, -3], [-9, 236, 34, -5], [-12, 224, 52, -8],
    [-14, 210, 70, -10], [-16, 195, 89, -12], [-16, 179, 107, -14], [-17, 162, 126, -15],
    [-16, 144, 144, -16], [-15, 126, 162, -17], [-14, 107, 179, -16], [-12, 89, 195, -16],
    [-10, 70, 210, -14], [-8, 52, 224, -12], [-5, 34, 236, -9], [-3, 17, 247, -5],
]


@pytest.fixture(scope="module")
def frontend():
    return verilator_build("front/frontend", SOURCES, "sbr_frontend_tb")


def sat(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return min(max(value, low), high)


def make_stimulus(rng, cycles, zone):
    """Per-cycle inputs: a 2T-like signal with offset, noise, rails and gaps."""
    rst = np.ones(cycles, dtype=int)
    rst[:RESET_CYCLES] = 0
    servo = np.zeros(cycles, dtype=int)
    for start in rng.integers(200, cycles - 50, size=3):
        servo[start:start + rng.integers(3, 20)] = 1
    active = np.zeros(cycles, dtype=int)
    active[20:] = 1
    for start in rng.integers(100, cycles - 100, size=4):
        active[start:start + rng.integers(5, 40)] = 0
    data = np.zeros(cycles, dtype=int)
    data[cycles // 3:] = 1
    hold = (rng.random(cycles) < 0.03).astype(int)
    failed = np.zeros(cycles, dtype=int)
    failed[cycles // 2:cycles // 2 + 300] = 1 << int(rng.integers(0, READERS))
    steps = np.arange(cycles * LANES)
    adc = np.zeros((cycles, READERS, LANES), dtype=int)
    for reader in range(READERS):
        wave = rng.uniform(15, 45) * np.sin(np.pi / 2 * steps + rng.uniform(0, 2 * np.pi))
        wave += rng.uniform(-12, 12) + rng.normal(0, 3, size=steps.size)
        for start in rng.integers(0, steps.size - 40, size=5):
            wave[start:start + 30] += 60
        adc[:, reader, :] = np.clip(np.round(wave), -64, 63).astype(int).reshape(cycles, LANES)
    return dict(rst=rst, servo=servo, active=active, data=data, hold=hold,
                failed=failed, adc=adc, zone=zone)


def write_stimulus(path, stim):
    zone = stim["zone"]
    values = [zone["dc_shift"], zone["agc_shift"], zone["agc_target"]]
    values += zone["delay_int"] + zone["delay_frac"]
    lines = ["zone " + " ".join(str(v) for v in values),
             f"preamble {zone['preamble_len']} {zone['agc_pre_target']}"]
    for cycle in range(len(stim["rst"])):
        fields = [stim["rst"][cycle], 0, stim["servo"][cycle], stim["active"][cycle],
                  stim["data"][cycle], stim["hold"][cycle], stim["failed"][cycle]]
        fields += list(stim["adc"][cycle].reshape(-1))
        lines.append("cycle " + " ".join(str(int(v)) for v in fields))
    path.write_text("\n".join(lines) + "\n")


def pair(first, second):
    high, low = max(abs(first), abs(second)), min(abs(first), abs(second))
    return max(high, high - (high >> 3) + (low >> 1))


def preamble_words(stim):
    """Per cycle, whether the AGC update of that cycle is on a preamble word."""
    cycles = len(stim["rst"])
    count = np.zeros(cycles, dtype=int)
    for cycle in range(RESET_CYCLES + 1, cycles):
        count[cycle] = min(count[cycle - 1] + 1, 1023) if stim["active"][cycle - 1] else 0
    return 4 * count + 80 <= stim["zone"]["preamble_len"]


def model(stim):
    """Samples, clip flags and valid per cycle. Words before reset ends are zero."""
    zone = stim["zone"]
    cycles = len(stim["rst"])
    first = RESET_CYCLES
    preamble = preamble_words(stim)
    samples = np.zeros((cycles, READERS, LANES), dtype=int)
    clips = np.zeros((cycles, READERS, LANES), dtype=int)
    valid = np.zeros(cycles, dtype=int)
    for cycle in range(first + LATENCY, cycles):
        valid[cycle] = 1 - stim["servo"][cycle - LATENCY]
    for reader in range(READERS):
        # dc_acc[t] and gain_acc[t] are the values standing in cycle t
        dc_acc = np.zeros(cycles + 8, dtype=np.int64)
        gain_acc = np.full(cycles + 8, 1 << 20, dtype=np.int64)
        scaled = np.zeros((cycles, LANES), dtype=np.int64)
        corrected = {}

        def enabled(cycle):
            return (stim["active"][cycle] and not stim["hold"][cycle]
                    and not (stim["failed"][cycle] >> reader) & 1)

        for cycle in range(cycles):
            dc_acc[cycle + 1] = dc_acc[cycle]
            gain_acc[cycle + 1] = gain_acc[cycle]
            word = cycle - 3
            if word >= first and enabled(cycle) and not stim["servo"][word]:
                step = (sum(corrected[word]) * 256) >> zone["dc_shift"]
                dc_acc[cycle + 1] = sat(int(dc_acc[cycle]) + step, 21)
            word = cycle - 6
            tracking = stim["data"][cycle]
            if (word >= first and enabled(cycle) and not stim["servo"][word]
                    and (tracking or preamble[cycle])):
                v = [int(value) for value in scaled[word]]
                if tracking:
                    error = 4 * zone["agc_target"] - sum(abs(value) for value in v)
                    shift = zone["agc_shift"] + DATA_SHIFT_STEP
                else:
                    error = 2 * zone["agc_pre_target"] - pair(v[0], v[1]) - pair(v[2], v[3])
                    shift = max(zone["agc_shift"] - 2, 0)
                gain_acc[cycle + 1] = min(max(int(gain_acc[cycle]) + ((error * 1024) >> shift), 0),
                                          (1 << 24) - 1)
            # A rise of the hold takes both loops back to their values of 11
            # and 8 cycles earlier
            rise = stim["hold"][cycle] and not (cycle > first and stim["hold"][cycle - 1])
            if cycle >= first and rise:
                dc_acc[cycle + 1] = dc_acc[max(cycle - 11, 0)]
                gain_acc[cycle + 1] = gain_acc[max(cycle - 8, 0)]
            word = cycle - 1
            if word >= first:
                offset = int(dc_acc[word + 1]) >> 8
                corrected[word] = [32 * int(x) - offset for x in stim["adc"][word, reader]]
                gain = int(gain_acc[word + 2]) >> 10
                scaled[word] = [sat((u * gain + 2048) >> 12, 12) for u in corrected[word]]
        flat = scaled.reshape(-1)
        coef = COEF[zone["delay_frac"][reader]]
        delay = zone["delay_int"][reader]
        for word in range(first, cycles - LATENCY):
            for lane in range(LANES):
                n = LANES * word + lane
                acc = sum(coef[tap] * (int(flat[n - delay - tap]) if n - delay - tap >= 0 else 0)
                          for tap in range(4))
                samples[word + LATENCY, reader, lane] = sat((acc + 128) >> 8, 10)
                clips[word + LATENCY, reader, lane] = int(stim["adc"][word, reader, lane]
                                                          in (-64, 63))
    return samples, clips, valid


def parse(path):
    rows = [list(map(int, line.split())) for line in path.read_text().splitlines()]
    valid = np.array([row[1] for row in rows])
    clips = np.array([[[(row[2] >> (4 * reader + lane)) & 1 for lane in range(LANES)]
                       for reader in range(READERS)] for row in rows])
    samples = np.array([row[3:] for row in rows]).reshape(len(rows), READERS, LANES)
    return samples, clips, valid


ZONES = {
    "aligned": dict(dc_shift=8, agc_shift=6, agc_target=256, delay_int=[0, 0, 0],
                    delay_frac=[0, 0, 0], preamble_len=400, agc_pre_target=700),
    "delays": dict(dc_shift=10, agc_shift=7, agc_target=300, delay_int=[15, 3, 7],
                   delay_frac=[5, 8, 15], preamble_len=160, agc_pre_target=600),
    "fast": dict(dc_shift=2, agc_shift=0, agc_target=480, delay_int=[1, 9, 0],
                 delay_frac=[1, 12, 3], preamble_len=4095, agc_pre_target=1023),
}


@pytest.mark.parametrize("name", sorted(ZONES))
def test_frontend_unit(frontend, tmp_path, name):
    rng = np.random.default_rng(sorted(ZONES).index(name) + 11)
    stim = make_stimulus(rng, 3000, ZONES[name])
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    write_stimulus(stim_path, stim)
    run_sim(frontend, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    got_samples, got_clips, got_valid = parse(out_path)
    want_samples, want_clips, want_valid = model(stim)
    start = RESET_CYCLES + LATENCY
    assert np.array_equal(got_valid[start:], want_valid[start:])
    assert np.array_equal(got_clips[start:], want_clips[start:])
    mismatch = np.argwhere(got_samples[start:] != want_samples[start:])
    assert mismatch.size == 0, f"first sample mismatch at cycle {mismatch[0][0] + start}"
    # The AGC must have acted: the output is neither flat nor at the rails
    assert 50 < np.mean(np.abs(got_samples[-500:])) < 500


def tone_stimulus(cycles, phases, zone):
    """A clean 2T tone per reader at its own sampling phase, acquired with seq.data low."""
    steps = np.arange(cycles * LANES)
    adc = np.zeros((cycles, READERS, LANES), dtype=int)
    for reader, phase in enumerate(phases):
        wave = 30 * np.sin(np.pi / 2 * (steps + phase))
        adc[:, reader, :] = np.round(wave).astype(int).reshape(cycles, LANES)
    rst = np.ones(cycles, dtype=int)
    rst[:RESET_CYCLES] = 0
    active = np.zeros(cycles, dtype=int)
    active[20:] = 1
    zeros = np.zeros(cycles, dtype=int)
    return dict(rst=rst, servo=zeros, active=active, data=zeros, hold=zeros, failed=zeros,
                adc=adc, zone=zone)


def test_frontend_preamble_gain(frontend, tmp_path):
    """On a 2T preamble the loop settles at the preamble target whatever the
    sampling phase. Two neighbouring output samples of the tone are 90 degrees
    apart, so their root sum of squares is the tone's amplitude at the output."""
    target = 400
    zone = dict(dc_shift=8, agc_shift=4, agc_target=100, delay_int=[0, 0, 0],
                delay_frac=[0, 0, 0], preamble_len=4095, agc_pre_target=target)
    stim = tone_stimulus(1200, (0.0, 0.25, 0.5), zone)
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    write_stimulus(stim_path, stim)
    run_sim(frontend, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    samples, _, _ = parse(out_path)
    want_samples, _, _ = model(stim)
    assert np.array_equal(samples[RESET_CYCLES + LATENCY:], want_samples[RESET_CYCLES + LATENCY:])
    tail = samples[-200:].astype(float)
    amplitudes = []
    for reader in range(READERS):
        flat = tail[:, reader, :].reshape(-1)
        amplitudes.append(np.mean(np.hypot(flat[:-1], flat[1:])))
    # pair() reads the amplitude within -3.0 % and +0.8 %; one LSB of rounding each side
    for amplitude in amplitudes:
        assert target / 1.008 - 1 <= amplitude <= target / 0.970 + 1, amplitudes
    assert max(amplitudes) / min(amplitudes) < 1.04, amplitudes
