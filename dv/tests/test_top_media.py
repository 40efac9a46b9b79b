"""The testbench's head, media and AFE models against the interface contract,
recomputed here from the recorded codes and the written bits."""

import math
import sys

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
from tb_run import Format, Script  # noqa: E402

H_SIDE = 0.4026
V_PEAK = (1 + 2 * H_SIDE) ** 2
ADC_PEAK = 40.0
SINC_HALF = 8
AFE_LATENCY = 2

def sector_bits(fmt, data):
    """Every track's bits from the first preamble bit to the last postamble bit."""
    two_t = [1, 1, 0, 0]
    mark = [(fmt.sync_pattern >> (fmt.sync_len - 1 - j)) & 1 for j in range(fmt.sync_len)]
    head = [two_t[i % 4] for i in range(fmt.preamble_len)] + mark
    tail_start = len(head) + len(data)
    tail = [two_t[(tail_start + i) % 4] for i in range(fmt.postamble_len)]
    return head + list(data) + tail


def kernel(x):
    if abs(x) >= SINC_HALF:
        return 0.0
    if abs(x) < 1e-9:
        return 1.0
    return math.sin(math.pi * x) / (math.pi * x) * 0.5 * (1 + math.cos(math.pi * x / SINC_HALF))


def clean(rows, reader, k):
    """The study's separable 3x3 response at bit position k of one reader."""
    total = 0.0
    for dj in (-1, 0, 1):
        for dk in (-1, 0, 1):
            weight = (1 if dj == 0 else H_SIDE) * (1 if dk == 0 else H_SIDE)
            total += weight * (2 * rows[reader + 1 + dj][k - dk] - 1)
    return total


def code(value):
    rounded = int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)
    return max(-64, min(63, rounded))


@pytest.mark.parametrize("ppm", [0, 250])
def test_top_media_samples(ppm):
    fmt = Format(preamble_len=96, postamble_len=48)
    s = Script().set("seed", 3).set("snr", 300).set("gap", 40).set("offset_ppm", ppm)
    tb_run.media_format(s, fmt, 64)
    s.add("sector")
    s.add("wait_gate", 4000)
    records = tb_run.run(s, f"media_ppm{ppm}")

    media = records.media()
    first = media[(0, 0)]["first"]
    rows = [sector_bits(fmt, media[(0, track)]["bits"]) for track in range(5)]
    span = len(rows[0])
    adc = {r[0]: r for r in records.adc()}
    codes = {c: (p, f) for c, p, f in records.afe()}
    position = dict(tb_run.positions(records))

    # The AFE contract: word k uses the codes of cycle k - 2. The offset is set
    # after the opening reset, so the check starts past it.
    cycles = [c for c in sorted(position) if c > 16]
    for previous, cycle in zip(cycles, cycles[1:]):
        phase_old, freq_old = codes.get(previous - AFE_LATENCY, (0, 0))
        phase_new, _ = codes.get(cycle - AFE_LATENCY, (0, 0))
        step = ((phase_new - phase_old + 32) % 64) - 32
        spacing = (1 + ppm * 1e-6) * (1 + freq_old * 2.0 ** -18)
        assert position[cycle] == pytest.approx(
            position[previous] + 4 * spacing + step / 64, abs=2e-4), f"cycle {cycle}"

    checked = 0
    gate_cycles = []
    for cycle, lane0 in position.items():
        if cycle not in adc:
            continue
        _, freq = codes.get(cycle - AFE_LATENCY, (0, 0))
        spacing = (1 + ppm * 1e-6) * (1 + freq * 2.0 ** -18)
        if adc[cycle][2]:
            gate_cycles.append(cycle)
        for lane in range(4):
            t = lane0 + lane * spacing - first
            base = math.floor(t)
            if base - SINC_HALF - 1 < 0 or base + SINC_HALF + 2 >= span:
                continue
            for reader in range(3):
                value = sum(clean(rows, reader, k) * kernel(t - k)
                            for k in range(base - SINC_HALF + 1, base + SINC_HALF + 1))
                scaled = value * ADC_PEAK / V_PEAK
                got = adc[cycle][4 + 4 * reader + lane]
                # Rounding may go either way within a hair of a half LSB
                near_half = abs(abs(scaled) % 1.0 - 0.5) < 0.01
                assert abs(got - code(scaled)) <= (1 if near_half else 0), \
                    f"cycle {cycle} reader {reader} lane {lane}: {got}, want {scaled:.3f}"
                checked += 1
    assert checked > 3 * 4 * 40

    # Read gate covers exactly the words whose lane 0 lies on the sector
    on_sector = [c for c, p in position.items() if first <= p < first + span and c in adc]
    assert gate_cycles == on_sector
