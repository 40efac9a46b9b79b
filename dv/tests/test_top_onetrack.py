"""One-track mode end to end: ADC samples in, LLR packets and status out."""

import sys
from collections import defaultdict

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
from tb_run import COMMAND_WRITES, FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE, Format, Script  # noqa: E402
from tb_regs import (BLOCK_STATUS, CTRL, CTRL_ENABLE, ERR_COUNT, NBR_ENABLE, PREPARED,  # noqa: E402
                     SYNC_FAIL)

NBR_ADDR = 0x8_0000_1000


# The per-landing tier keeps the runs that prove the one-track path. Errors,
# resets and stalls run in make test-long.
long_run = pytest.mark.long


def setup(fmt=Format(), data_len=256, snr=99, seed=7, gap=400, sync_threshold=0):
    """Hardware reset and zone 0 programmed for one track. APB transfers get
    one idle cycle between them, back-to-back ones are a register test. A
    nonzero sync_threshold selects the soft mark search."""
    s = Script().set("seed", seed).set("snr", snr).set("gap", gap).set("apb_gap", 1)
    tb_run.media_format(s, fmt, data_len)
    words = tb_run.zone_words(0, fmt)
    words[0] |= sync_threshold << 16
    tb_run.program_zone(s, 0, words)
    return s


def nbr_addr(tag):
    return NBR_ADDR + 0x2000 * tag


def sector(s, tag, data_len, wait=True, first=False, mode=0, iterations=0):
    """Lay a sector with K's bits in memory, then push its command and wait
    until it is prepared. The block fetches K while it prepares the command,
    so K must be in memory first, and the sector is laid far enough ahead for
    the zone load and the fetch to finish before read gate. Every target
    carries K's ITI, so every sector fetches K. A command names the zone of
    its mode."""
    lay_one(s, tag, data_len, FIRST_SECTOR_PREAMBLE if first else MIN_PREAMBLE)
    tb_run.push_command(s, tag, data_len, mode=mode, zone=mode, iterations=iterations,
                        nbr_addr=nbr_addr(tag))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    if wait:
        s.add("wait_gate", 40000)


def lay_one(s, tag, data_len, preamble):
    """Lay one sector with K's bits at nbr_addr(tag), far enough ahead for its
    command to be pushed and prepared."""
    tb_run.lay_sectors(s, [(data_len, nbr_addr(tag))], first_preamble=preamble)


def back_to_back(s, sectors, push_writes=COMMAND_WRITES):
    """Lay every sector first so that each K is in memory before its fetch,
    then push their commands, start the block and wait for the first read
    gate. sectors holds (tag, data_len, mode), or (tag, data_len, mode,
    iterations), and a command names the zone of its mode."""
    tb_run.lay_sectors(s, [(length, nbr_addr(tag)) for tag, length, *_ in sectors],
                       push_writes=push_writes)
    for tag, length, mode, *rest in sectors:
        iterations = rest[0] if rest else 0
        tb_run.push_command(s, tag, length, mode=mode, zone=mode, iterations=iterations,
                            nbr_addr=nbr_addr(tag))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.add("wait_gate", 40000)


def push_sector_command(s, tag, data_len, mode=0, zone=0, iterations=0, llr_scale=8,
                        flags=NBR_ENABLE, nbr=None):
    """Stage and push a command with any word 0 flags. K is fetched from
    nbr_addr(tag) unless nbr gives another address."""
    address = nbr if nbr is not None else nbr_addr(tag)
    word0 = tag | zone << 8 | mode << 12 | iterations << 16 | llr_scale << 24 | flags
    s.write_expect(0x0040, word0)
    s.write_expect(0x0044, data_len)
    s.write_expect(0x0048, address & 0xFFFFFFFF)
    s.write_expect(0x004C, address >> 32)
    s.write_expect(0x0050, 1)


def lay_sector(s, tag, data_len, first=False, mode=0, zone=0, iterations=0, llr_scale=8,
               flags=NBR_ENABLE, ctrl=CTRL_ENABLE, preamble=None):
    """Lay a sector with K in memory, push its command with the given flags and
    wait until it is prepared, without waiting for the read gate."""
    lay_one(s, tag, data_len, preamble or (FIRST_SECTOR_PREAMBLE if first else MIN_PREAMBLE))
    push_sector_command(s, tag, data_len, mode, zone, iterations, llr_scale, flags)
    s.write_expect(CTRL, ctrl)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)


def finish_sectors(s, beats, status_count, limit=60000, tag=None):
    s.add("wait_llr", beats, limit, *([tag] if tag is not None else []))
    s.idle(200)
    tb_run.read_status(s, status_count)


def check_sector(records, index, tag, data_len, epoch=0):
    """Packets of T0's first pass, and every hard decision equal to the written bit."""
    llrs = tb_run.check_packets(records.llr(), tag, epoch, 0, data_len)
    bits = records.media()[(index, 1)]["bits"]
    errors = tb_run.bit_errors(llrs, bits)
    assert not errors, f"sector {index}: {len(errors)} bit errors, first at {errors[:8]}"


def check_status(record, tag, data_len, sync_fail=False):
    word0 = record[0]
    assert word0 & 0xFF == tag
    assert bool(word0 & SYNC_FAIL) == sync_fail, f"status {record[0]:08x}"
    assert (word0 >> 17) & 0xF == 0, f"abort bits in {word0:08x}"
    if not sync_fail:
        assert record[1] & 0xFFFF == tb_run.STEP_BIAS + data_len + 32


def compare_with_model(records, epoch=None, status_mask=None, block_status=None):
    """Every LLR beat, AFE code and status word against the reference model. On
    a mismatch the sample path's unit boundaries show where block and model part.
    Returns the model's result.

    With an epoch, only that epoch's beats are compared. The model leaves out
    a sector cut off by a soft reset, because where it is cut is the block's
    timing. Of a sector cut by a hardware reset, every track and pass the
    block sent must begin the model's beats of the sector run to its end.
    status_mask (six words) leaves out status fields that a test checks itself.
    block_status gives the block's records, as six words each, for a run that
    reads status words other than whole records in order.
    """
    try:
        return compare_ports(records, epoch, status_mask, block_status)
    except AssertionError as error:
        raise AssertionError(f"{error}\n{tb_run.describe_differences(records)}") from None


def compare_ports(records, epoch=None, status_mask=None, block_status=None):
    result = tb_run.model_top().run(records.folder)

    def beats_by_pass(beats):
        grouped = defaultdict(list)
        for beat in beats:
            if epoch is None or beat[1] == epoch:
                grouped[tuple(beat[:5])].append(tuple(beat[:10]) + (list(beat[10]),))
        return grouped

    got = beats_by_pass((b.tag, b.epoch, b.track, b.pass_, b.iteration, b.step, b.first, b.abort,
                         b.final, b.last, b.llrs) for b in records.llr())
    want = beats_by_pass(result.llr)
    cut = beats_by_pass(result.cut)
    assert want.keys() <= got.keys(), f"passes the block did not send: {want.keys() - got.keys()}"
    assert got.keys() <= want.keys() | cut.keys(), \
        f"passes the model does not expect: {got.keys() - want.keys() - cut.keys()}"
    for key in want:
        for index, (g, w) in enumerate(zip(got[key], want[key])):
            assert g == w, f"{key} beat {index}: block {g}, model {w}"
        assert len(got[key]) == len(want[key]), f"{key}: beat count"
    for key in got.keys() - want.keys():
        for index, (g, w) in enumerate(zip(got[key], cut[key])):
            assert g == w, f"{key} beat {index} before the reset: block {g}, model {w}"
        assert len(got[key]) <= len(cut[key]), f"{key}: beat count before the reset"
    afe = {c: (p, f) for c, p, f in records.afe(tb_run.FIRST_COMPARED_CYCLE)}
    for cycle, phase, freq in result.afe:
        if cycle >= tb_run.FIRST_COMPARED_CYCLE:
            assert afe[cycle] == (phase, freq), f"AFE codes in cycle {cycle}"
    mask = status_mask or (0xFFFFFFFF,) * 6
    if block_status is None:
        block_status = tb_run.status_records(records)
    got_status = [tuple(w & m for w, m in zip(r, mask)) for r in block_status]
    want_status = [tuple(w & m for w, m in zip(r, mask)) for r in result.status]
    assert tb_run.model_top().same_records(got_status, want_status), \
        f"status records: block {got_status}, model {want_status}"
    return result


def model_llrs(result, tag, track, pass_=0, epoch=0, iteration=0):
    """The model's LLRs of one track and pass, in step order."""
    beats = sorted((beat for beat in result.llr
                    if tuple(beat[:5]) == (tag, epoch, track, pass_, iteration)),
                   key=lambda beat: beat[5])
    return [value for beat in beats for value in beat[10]]


def test_top_onetrack_noiseless():
    s = setup(data_len=1008)
    sector(s, 0x11, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1)
    records = tb_run.run(s, "onetrack_noiseless")
    check_sector(records, 0, 0x11, 1008)
    check_status(tb_run.status_records(records)[0], 0x11, 1008)


# Sectors from this SNR up must all sync. Below it the hard mark search loses
# some marks to slicer errors, and the model must lose the same ones.
SYNC_EVERY_SECTOR_DB = 24


@pytest.mark.parametrize("snr", [14, 18, 24])
def test_top_onetrack_noisy_bitexact(snr):
    s = setup(data_len=512, snr=snr, seed=100 + snr)
    sector(s, 0x20 + snr, 512, first=True)
    sector(s, 0x40 + snr, 512)

    # Every sector leaves a status record, synced or not. Passing runs have
    # their last LLR about 1,000 cycles after the second sector's read gate.
    s.idle(3000)
    tb_run.read_status(s, 2)
    records = tb_run.run(s, f"onetrack_snr{snr}")
    compare_with_model(records)

    synced = [r for r in tb_run.status_records(records) if not r[0] & SYNC_FAIL]
    model_synced = [r for r in tb_run.model_top().run(records.folder).status
                    if not r[0] & SYNC_FAIL]
    assert len(synced) == len(model_synced)
    if snr >= SYNC_EVERY_SECTOR_DB:
        assert len(synced) == 2


# About 0.55 of the soft search's noiseless peak for the 0xA3B5 mark and the
# one-track zone that tb_run designs
SOFT_SYNC_THRESHOLD = 830


@long_run
@pytest.mark.parametrize("snr", [14, 18])
def test_top_onetrack_soft_sync(snr):
    # The same sectors as the hard-search runs above, which lose marks at
    # these SNRs. With the soft search both sectors must sync.
    s = setup(fmt=Format(sync_tolerance=2), data_len=512, snr=snr, seed=100 + snr,
              sync_threshold=SOFT_SYNC_THRESHOLD)
    sector(s, 0x20 + snr, 512, first=True)
    sector(s, 0x40 + snr, 512)
    s.idle(3000)
    tb_run.read_status(s, 2)
    records = tb_run.run(s, f"onetrack_soft_snr{snr}")
    compare_with_model(records)
    synced = [r for r in tb_run.status_records(records) if not r[0] & SYNC_FAIL]
    assert len(synced) == 2


def test_top_onetrack_back_to_back_short():
    lengths = [64, 16, 128, 48, 256]
    s = setup(data_len=64)

    # The first gap counts the five writes of each later push, without CTRL
    back_to_back(s, [(0x80 + index, length, 0) for index, length in enumerate(lengths)],
                 push_writes=5)
    finish_sectors(s, sum(lengths) // 16, len(lengths))
    records = tb_run.run(s, "onetrack_back_to_back")
    for index, length in enumerate(lengths):
        check_sector(records, index, 0x80 + index, length)
    status = tb_run.status_records(records)
    assert len(status) == len(lengths)
    for record, (index, length) in zip(status, enumerate(lengths)):
        check_status(record, 0x80 + index, length)
    compare_with_model(records)


# Frequency settling figure of the timing loop
SETTLED_CYCLES = 512
SETTLED_ERROR = 0.1


@pytest.mark.parametrize("ppm", [-300, 300])
def test_top_onetrack_frequency_offset(ppm):
    # The frequency path's time constant is 512 cycles with kp 1 and ki 2
    length = 8192
    s = setup(data_len=length)
    s.set("offset_ppm", ppm)
    sector(s, 0x31, length, first=True)
    finish_sectors(s, length // 16, 1)
    records = tb_run.run(s, f"onetrack_ppm{ppm}")
    check_sector(records, 0, 0x31, length)

    # The settled code wanders around the offset's code, so its mean over the
    # last 512 cycles before the last data bit is checked against 10 %
    media = records.media()[(0, 1)]
    end = media["data_start"] + length
    cycle = next(c for c, p in tb_run.positions(records) if p >= end)
    codes = [f for c, _, f in records.afe() if cycle - SETTLED_CYCLES < c <= cycle]
    mean = sum(codes) / len(codes)
    wanted = -ppm * 1e-6 * 2 ** 18
    assert len(codes) == SETTLED_CYCLES
    assert abs(mean - wanted) < SETTLED_ERROR * abs(wanted), \
        f"mean freq code {mean:.1f}, offset needs {wanted:.1f}"
    compare_with_model(records)
