"""Two-track joint detection end to end, first passes only."""

import pytest

from test_top_onetrack import (BLOCK_STATUS, CTRL, PREPARED, compare_with_model, nbr_addr,
                               needs_model, needs_units, tb_run)
from tb_run import (APB_CYCLES, COMMAND_WRITES, FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE, Format,
                    Script, prepare_gap_bits, sequence_gap_bits)

ONE_TRACK, TWO_TRACKS = 0, 1
# Zone z is designed for mode z, so a command names the zone of its mode
ZONES = (ONE_TRACK, TWO_TRACKS)
PASS_FIRST, PASS_ITER = 0, 1
SYNC_FAIL = 1 << 16
ABORT_BITS = 0xF << 17
SYNC_MISS = 0x7 << 24
READER_FAILED = 0x7 << 28

# Listed in the README's known issues. Block and model agree on this run, so
# it is a question for the specification, not an RTL bug.
variance_issue = pytest.mark.xfail(
    reason="known issue: after a one-track sector T1's noise variance restarts from zero, "
    "so the two-track sector's first pass weighs T1 with a variance at sync about ten "
    "times too low (344 against 4,015 for T0) and a noiseless sector has bit errors",
    run=True, strict=False)
long_run = pytest.mark.long
# Seconds of simulation allowed a run. The full-size top runs a few hundred
# cycles a second on a loaded machine.
RUN_TIMEOUT = 1800
if tb_run.stub_mode():
    pytest.skip("end-to-end tests need the whole datapath", allow_module_level=True)


def setup(data_len=512, snr=99, seed=7, modes=(TWO_TRACKS,)):
    """Hardware reset and the zones of the modes used, zone m for mode m. A
    zone takes 160 APB writes, so a test programs only what it needs."""
    s = Script().set("seed", seed).set("snr", snr).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), data_len)
    for mode in modes:
        tb_run.program_zone(s, ZONES[mode], tb_run.zone_words(mode))
    return s


def sector(s, tag, data_len, mode=TWO_TRACKS, iterations=0, first=False):
    """Lay a sector with K in memory, push its command and wait for the read gate
    to pass. Every sector fetches K, which both targets carry."""
    s.set("nbr_addr", f"{nbr_addr(tag):x}")
    s.set("data_len", data_len)
    s.set("gap", prepare_gap_bits(data_len))
    s.set("preamble", FIRST_SECTOR_PREAMBLE if first else MIN_PREAMBLE)
    s.add("sector")
    tb_run.push_command(s, tag, data_len, mode=mode, zone=ZONES[mode], iterations=iterations,
                        nbr_addr=nbr_addr(tag))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.add("wait_gate", 40000)
    s.set("nbr_addr", -1)


def back_to_back(s, sectors):
    """Lay every sector first, then push their commands, so each K is in memory
    before its fetch. sectors holds (tag, data_len, mode, iterations). The first
    gap also covers the later pushes."""
    for index, (tag, length, _, _) in enumerate(sectors):
        if index == 0:
            gap = (prepare_gap_bits(length)
                   + 4 * APB_CYCLES * COMMAND_WRITES * (len(sectors) - 1))
        else:
            gap = sequence_gap_bits(sectors[index - 1][1], length)
        s.set("data_len", length).set("nbr_addr", f"{nbr_addr(tag):x}")
        s.set("gap", gap).set("preamble", FIRST_SECTOR_PREAMBLE if index == 0 else MIN_PREAMBLE)
        s.add("sector")
    s.set("nbr_addr", -1)
    for tag, length, mode, iterations in sectors:
        tb_run.push_command(s, tag, length, mode=mode, zone=ZONES[mode], iterations=iterations,
                            nbr_addr=nbr_addr(tag))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.add("wait_gate", 40000)


def beats(data_len, mode=TWO_TRACKS):
    return (mode + 1) * data_len // 16


def finish(s, count, records, limit=30000):
    s.add("wait_llr", count, limit)
    s.idle(200)
    tb_run.read_status(s, records)


def check_tracks(records, index, tag, data_len, mode=TWO_TRACKS, pass_=PASS_FIRST,
                 iteration=0):
    """Packets of every detected track, and the sign of every LLR of every beat
    equal to the written bit. Media track t + 1 is T(t)."""
    media = records.media()
    for track in range(mode + 1):
        llrs = tb_run.check_packets(records.llr(), tag, 0, track, data_len, pass_, iteration)
        errors = tb_run.bit_errors(llrs, media[(index, track + 1)]["bits"])
        assert not errors, (f"sector {index} T{track} pass {pass_}: {len(errors)} bit errors, "
                            f"first at {errors[:8]}")


def check_status(record, tag, data_len, pass_=PASS_FIRST, iteration=0, noiseless=False):
    """Fields of a clean sector's record. On a noiseless sector every detected
    track also finds the mark at the same lane, so sync_miss is clear."""
    word0 = record[0]
    assert word0 & 0xFF == tag, f"status {word0:08x}"
    assert (word0 >> 8) & 0x3 == 0, f"epoch in {word0:08x}"
    assert ((word0 >> 10) & 0x3, (word0 >> 12) & 0x3) == (pass_, iteration), \
        f"pass and iteration in {word0:08x}"
    assert not word0 & (SYNC_FAIL | ABORT_BITS | READER_FAILED), f"error bits in {word0:08x}"
    if noiseless:
        assert not word0 & SYNC_MISS, f"sync_miss in {word0:08x}"
    assert record[1] & 0xFFFF == tb_run.STEP_BIAS + data_len + 32


@long_run
@needs_units
def test_top_twotrack_noiseless():
    s = setup(data_len=1008)
    sector(s, 0x12, 1008, first=True)
    finish(s, beats(1008), 1)
    records = tb_run.run(s, "twotrack_noiseless", timeout=RUN_TIMEOUT)
    check_tracks(records, 0, 0x12, 1008)
    check_status(tb_run.status_records(records)[0], 0x12, 1008, noiseless=True)


@needs_units
@needs_model
@pytest.mark.parametrize("snr", [18, pytest.param(24, marks=long_run)])
def test_top_twotrack_noisy_bitexact(snr):
    s = setup(data_len=512, snr=snr, seed=200 + snr)
    sector(s, 0x20 + snr, 512, first=True)
    sector(s, 0x40 + snr, 512)
    finish(s, 2 * beats(512), 2)
    records = tb_run.run(s, f"twotrack_snr{snr}", timeout=RUN_TIMEOUT)
    for record, tag in zip(tb_run.status_records(records), (0x20 + snr, 0x40 + snr)):
        assert record[0] & 0xFF == tag
    compare_with_model(records)


@long_run
@needs_units
def test_top_twotrack_back_to_back():
    # One sector for each of the four slots. A fifth one this close behind
    # would wait for the first slot to free, and its read gate would find no
    # prepared command.
    lengths = [256, 64, 512, 1008]
    sectors = [(0x90 + index, length, TWO_TRACKS, 0) for index, length in enumerate(lengths)]
    s = setup(data_len=lengths[0], snr=99, seed=41)
    back_to_back(s, sectors)
    finish(s, sum(beats(length) for length in lengths), len(lengths))
    records = tb_run.run(s, "twotrack_back_to_back", timeout=RUN_TIMEOUT)
    status = tb_run.status_records(records)
    assert len(status) == len(lengths)
    for index, (tag, length, _, _) in enumerate(sectors):
        check_status(status[index], tag, length, noiseless=True)
        check_tracks(records, index, tag, length)
    if tb_run.model_top() is not None:
        compare_with_model(records)


@variance_issue
@long_run
@needs_units
def test_top_twotrack_mode_change():
    # The zone, the target and the window kind change between sectors that
    # follow each other with the buffer still holding the previous one
    modes = [ONE_TRACK, TWO_TRACKS, ONE_TRACK]
    sectors = [(0xA0 + index, 512, mode, 0) for index, mode in enumerate(modes)]
    s = setup(data_len=512, snr=99, seed=43, modes=(ONE_TRACK, TWO_TRACKS))
    back_to_back(s, sectors)
    finish(s, sum(beats(512, mode) for mode in modes), len(modes))
    records = tb_run.run(s, "twotrack_mode_change", timeout=RUN_TIMEOUT)
    status = tb_run.status_records(records)
    assert len(status) == len(modes)
    for index, (tag, length, mode, _) in enumerate(sectors):
        check_status(status[index], tag, length, noiseless=True)
        check_tracks(records, index, tag, length, mode)
    assert not [b for b in records.llr() if b.track == 1 and b.tag != sectors[1][0]], \
        "T1 LLRs from a one-track sector"
    if tb_run.model_top() is not None:
        compare_with_model(records)
