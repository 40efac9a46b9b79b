"""Sample-path model rules checked on the model alone."""

import copy
import pickle

import numpy as np
import pytest

from sbr_model import equalizer, frontend, records, sample_path, stimulus, sync, timing
from sbr_model.params import FULL

MARK = 0xA3B5
# T0's taps in the one-track zone the testbench designs at 20 dB, g = 88, 59, 11, 0, 0
OWN = (59, 11, 0, 0)
ITI = (24, 0, 0)
THRESHOLD = 830
START, END = 0, 1
WRITE_STEP, WRITE_SAMPLES = 2, 4


def ideal(taps, bits, step):
    """T0's ideal sample at a step with K's bits equal to T0's."""
    level = sum(tap * (2 * bits[step - j] - 1) for j, tap in enumerate(taps))
    return level // 2


@pytest.mark.parametrize("mark, length, peak, side", [
    (MARK, 16, 1517, (602, 59)),
    (0x5A3C9D, 24, 2529, (1325, 55)),
])
def test_soft_correlation_example(mark, length, peak, side):
    # The document's examples behind a 160-bit preamble: C at the mark and the
    # largest side lobe in the preamble. The first data bits (0 then 1) are the
    # ones that give exactly the peaks the document quotes.
    sector = sync.Sector(0, 0, 0, 64, 0, 160, length, mark, 1, 64)
    taps = sync.soft_taps(OWN, ITI)
    assert taps == (88, 59, 11, 0, 0)
    bits = {step: sync.known_bit(step, 160, length, mark) for step in range(-160, 64)}
    bits.update({64: 0, 65: 1, 66: 0, 67: 0})
    known = sync.soft_known(sector)
    assert len(known) == length + 8

    def sample(step):
        return ideal(taps, bits, step) if step - 4 >= -160 and step <= 67 else 0

    correlation = {step: sync.soft_correlation(sample, step, taps, known)
                   for step in range(-100, 64)}
    assert correlation[63] == peak
    assert max((value, step) for step, value in correlation.items() if step < 63) == side


def plan(**fields):
    base = {"mode": 0, "data_len": 256, "preamble_len": 160, "sync_len": 16, "pattern": MARK,
            "tolerance": 1, "window": 64, "slot": 0, "tag": 1, "nbr_enable": 1,
            "nbr_complete": 0b1111, "own": OWN, "iti": ITI}
    base.update(fields)
    return base


def run(seed, plans):
    cycles, commands = stimulus.sync_run(np.random.default_rng(seed), plans)
    return cycles, sync.run_sync(cycles, copy.deepcopy(commands))


def pulses(lines, field):
    return [cycle for cycle, entry in enumerate(lines["seq"]) if entry[field]]


def check_mark_samples(lines, taps, preamble_len=160):
    """The written T0 samples of steps 32 to 63 are the ideal values of the
    known bits, so the writes start exactly at the mark."""
    bits = {step: sync.known_bit(step, preamble_len, 16, MARK) for step in range(20, 64)}
    written = {}
    for line in lines["write"][:8]:
        for lane in range(4):
            written[line[WRITE_STEP] + lane] = line[WRITE_SAMPLES + lane]
    assert [written[step] for step in range(36, 64)] == \
        [ideal(taps, bits, step) for step in range(36, 64)]


@pytest.mark.parametrize("mode", [0, 2])
def test_soft_search_keeps_mark_timing(mode):
    # On clean samples and decisions the soft and the hard search find the
    # same mark. The soft one raises the pulse two cycles later with the step
    # 8 further on, and everything tied to the mark word stays where it was.
    _, hard = run(5, [plan(mode=mode)])
    _, soft = run(5, [plan(mode=mode, threshold=THRESHOLD)])
    assert [cycle + 2 for cycle in pulses(hard, "sync_pulse")] == pulses(soft, "sync_pulse")
    pulse = pulses(soft, "sync_pulse")[0]
    assert soft["seq"][pulse]["step"] == hard["seq"][pulse - 2]["step"] + 8
    assert soft["write"] == hard["write"]
    assert [line[:4] for line in soft["start"]] == [line[:4] for line in hard["start"]]
    assert [line[-2:] for line in soft["start"]] == [line[-2:] for line in hard["start"]]
    assert soft["start"][0][0] == pulse + 2
    assert [line[2:8] for line in soft["end"]] == [line[2:8] for line in hard["end"]]
    assert [line[17:] for line in soft["end"]] == [line[17:] for line in hard["end"]]
    check_mark_samples(soft, sync.soft_taps(OWN, ITI))


def test_soft_search_below_threshold():
    # A threshold above the clean peak finds nothing, and the window closes
    # with sync_fail
    _, lines = run(6, [plan(threshold=1700)])
    assert not pulses(lines, "sync_pulse")
    assert lines["end"][0][3] == 1 and not lines["write"]


@pytest.mark.parametrize("threshold", [0, THRESHOLD], ids=["hard", "soft"])
def test_reacquisition(threshold):
    # The written preamble is 160 bits longer than the zone says, so the first
    # window (N = 56 words) closes before the mark. Without retries the sector
    # fails. With them each window closes, the search starts over, and the
    # mark is found in a later window while seq.preamble stays high.
    long_preamble = dict(written_preamble=320, threshold=threshold)
    _, failed = run(7, [plan(**long_preamble)])
    assert failed["end"][0][3] == 1, "expected sync_fail without retries"
    assert failed["end"][0][19] == 0
    assert not failed["write"]

    _, lines = run(7, [plan(retry_limit=5, **long_preamble)])
    end = lines["end"][0]
    assert end[3:8] == (0, 0, 0, 0, 0), f"status {end[3:8]}"
    assert end[2] == 64 + 256 + 32
    retries = end[19]
    assert 1 <= retries <= 5
    check_mark_samples(lines, sync.soft_taps(OWN, ITI))

    # One rise of seq.preamble, held to the pulse through every re-acquisition
    preamble = pulses(lines, "preamble")
    pulse = pulses(lines, "sync_pulse")[0]
    assert preamble == list(range(preamble[0], pulse))

    # Too few retries for the distance fail as before, and count what they made
    _, short = run(7, [plan(retry_limit=retries - 1, **long_preamble)])
    assert short["end"][0][3] == 1 and short["end"][0][19] == retries - 1


def test_reader_fail_clear():
    # READER_FAIL writes clear their readers in the cycle after the write
    # edge, a write with PSLVERR or of zero bits clears nothing
    apb = [("100", "W", "0014", "00000002", "1", "0"),
           ("120", "W", "0014", "fffffff5", "0", "0"),
           ("130", "W", "0014", "00000001", "f", "1"),
           ("140", "W", "0014", "00000000", "f", "0"),
           ("150", "R", "0014", "00000002", "0", "0"),
           ("160", "W", "0010", "00000007", "f", "0")]
    writes = sample_path.reader_fail_clears(apb)
    assert writes == [(100, 0b010), (120, 0b101)]
    mask = sample_path._fail_clear(200, writes)
    assert [int(c) for c in np.nonzero(mask)[0]] == [101, 121]
    assert (mask[101], mask[121]) == (0b010, 0b101)


def test_variance_seed_of_new_track():
    # At a sector start a track detected in the new mode and not at the last
    # start takes T0's V as held in that cycle, and T0 is never seeded
    modes = [0, 1, 0, 2, 2, 1]
    sectors = [stimulus.EqSector(mode, 256, True, slot=index % 4)
               for index, mode in enumerate(modes)]
    rng = np.random.default_rng(8)
    cycles, zones, neighbors = stimulus.equalizer_run(rng, sectors)
    model = equalizer.Equalizer(FULL)
    pending = list(neighbors)
    seeded = []
    for index, entry in enumerate(cycles):
        while pending and pending[0][0] == index:
            model.neighbor = pending.pop(0)[1]
        held = model.variance.copy()
        model.step(dict(entry, zone=zones[min(index + 1, len(zones) - 1)]))
        if entry["seq"]["active"] and not (index and cycles[index - 1]["seq"]["active"]):
            seeded.append([track for track in (1, 2) if model.variance[track] == held[0]
                           and held[track] != held[0]])
            if seeded[1:]:
                assert held[0] > 0

    # One to two tracks seeds T1, one to three T1 and T2, three to three and
    # three to two nothing
    assert seeded == [[], [1], [], [1, 2], [], []]



def state_sizes(unit, step, count, every=500):
    """Pickled size of a unit's state every `every` of `count` cycles."""
    sizes = []
    for cycle in range(count):
        step(cycle)
        if cycle % every == every - 1:
            sizes.append(len(pickle.dumps(unit)))
    return sizes


def test_replay_states_stay_bounded():
    # The sample path is replayed from deep copies of these states every
    # CHECKPOINT cycles, so a state that grows with the run makes the model's
    # memory grow with the square of a recording's length
    rng = np.random.default_rng(12)
    cycles, zone = stimulus.timing_run(rng, [{"data_cycles": 6000, "preamble_cycles": 40}])
    loop = timing.Timing()
    sizes = {"timing": state_sizes(
        loop, lambda cycle: loop.step(cycle, dict(cycles[cycle], zone=zone)), len(cycles))}

    eq_cycles, zones, neighbors = stimulus.equalizer_run(
        rng, [stimulus.EqSector(1, 4 * 6000, True)])
    model = equalizer.Equalizer(FULL, neighbors[0][1])
    sizes["equalizer"] = state_sizes(
        model, lambda cycle: model.step(dict(eq_cycles[cycle],
                                             zone=zones[min(cycle + 1, len(zones) - 1)])),
        len(eq_cycles))

    entries, _ = stimulus.frontend_run(rng, cycles_total=6000)
    front = frontend.Frontend()
    fe_zone = dict(records.empty_zone(), dc_shift=6, agc_shift=8, agc_target=256,
                   agc_pre_target=587, preamble_len=160)
    sizes["front end"] = state_sizes(front, lambda cycle: front.step(entries[cycle], fe_zone),
                                     len(entries))

    for name, values in sizes.items():
        assert len(values) >= 10, name
        settled = values[2:]
        assert max(settled) - min(settled) < 2048, f"{name} state grows: {values}"


@pytest.mark.parametrize("second_push", ["before", "after"])
def test_hardware_reset_drops_sector(second_push):
    # A reset in the middle of the first sector's writes ends it with no end
    # record or pulse, and empties the command queue. A command pushed before
    # the reset never starts. One pushed after the first read gate has fallen
    # runs on the second gate as it would without the reset.
    cycles, commands = stimulus.sync_run(np.random.default_rng(9),
                                         [plan(tag=1), plan(tag=2, gap=200)])
    clean = sync.run_sync(cycles, copy.deepcopy(commands))
    assert [line[2] for line in clean["start"]] == [1, 2] and len(clean["end"]) == 2
    first_writes = [line[0] for line in clean["write"] if line[0] < clean["end"][0][0]]
    reset = first_writes[len(first_writes) // 2]
    for cycle in range(reset, reset + 5):
        cycles[cycle]["rst_n"] = 0
    first_end = clean["end"][0][0]
    commands[0].push = 10
    commands[1].push = 10 if second_push == "before" else first_end
    lines = sync.run_sync(cycles, copy.deepcopy(commands))

    assert lines["start"][0] == clean["start"][0]
    assert [line for line in lines["write"] if line[0] <= reset] == \
        [line for line in clean["write"] if line[0] <= reset]
    assert not [line for line in lines["write"] if reset < line[0] <= first_end]
    active = pulses(lines, "active")
    assert reset in active and not [c for c in active if reset < c <= first_end]
    assert not [c for c in pulses(lines, "end_pulse") if c <= first_end]
    if second_push == "before":
        assert len(lines["start"]) == 1 and not lines["end"]
        assert [c for c in pulses(lines, "ev_cmd_empty") if c > first_end]
    else:
        assert lines["start"][1:] == clean["start"][1:] and lines["end"] == clean["end"][1:]
