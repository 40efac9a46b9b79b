"""One-track mode end to end: ADC samples in, LLR packets and status out."""

import sys
from collections import defaultdict

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
from tb_run import APB_CYCLES, FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE, Format, Script  # noqa: E402
from tb_run import prepare_gap_bits, sequence_gap_bits  # noqa: E402

BLOCK_STATUS = 0x0018
CTRL = 0x0000
ERR_COUNT = [0x00C0 + 4 * i for i in range(8)]
PREPARED = 1 << 12
SYNC_FAIL = 1 << 16
NBR_IN_TIME = 1 << 21
NBR_ADDR = 0x8_0000_1000

needs_units = pytest.mark.xfail(
    bool(tb_run.missing_units()),
    reason=f"units not yet in rtl/: {', '.join(tb_run.missing_units())}", run=True)
needs_model = pytest.mark.xfail(
    tb_run.model_top() is None, reason="top-level run of the reference model not there yet",
    run=True)


# Listed in the README's known issues. The control tests carry the general
# mark and the tests below name their fault. Block and model agree on each of
# those faults, so it lies in the sample path's specification.
known_issue = pytest.mark.xfail(
    reason="known issue: one-track sectors not yet shown error-free at full size with the "
    "minimum preamble", run=True, strict=False)


def known_fault(reason):
    return pytest.mark.xfail(reason=f"known issue: {reason}", run=True, strict=False)


# At 14 and 18 dB the hard mark search loses some marks to slicer errors
MARK_MISSED = "{} in sync_fail, the mark misread by T0's sliced bits, in block and model alike"


# The per-landing tier keeps the runs that prove the one-track path. Errors,
# resets and stalls run in make test-long.
long_run = pytest.mark.long
if tb_run.stub_mode():
    pytest.skip("end-to-end tests need the whole datapath", allow_module_level=True)


def setup(fmt=Format(), data_len=256, snr=99, seed=7, gap=400):
    """Hardware reset and zone 0 programmed for one track. APB transfers get
    one idle cycle between them, back-to-back ones are a register test."""
    s = Script().set("seed", seed).set("snr", snr).set("gap", gap).set("apb_gap", 1)
    tb_run.media_format(s, fmt, data_len)
    tb_run.program_zone(s, 0, tb_run.zone_words(0, fmt))
    return s


def nbr_addr(tag):
    return NBR_ADDR + 0x2000 * tag


def sector(s, tag, data_len, wait=True, first=False):
    """Lay a sector with K's bits in memory, then push its command and wait
    until it is prepared. The block fetches K while it prepares the command,
    so K must be in memory first, and the sector is laid far enough ahead for
    the zone load and the fetch to finish before read gate. The one-track
    target carries K's ITI, so every sector fetches K."""
    s.set("nbr_addr", f"{nbr_addr(tag):x}")
    s.set("data_len", data_len)
    s.set("gap", prepare_gap_bits(data_len))
    s.set("preamble", FIRST_SECTOR_PREAMBLE if first else MIN_PREAMBLE)
    s.add("sector")
    tb_run.push_command(s, tag, data_len, nbr_addr=nbr_addr(tag))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    if wait:
        s.add("wait_gate", 40000)
    s.set("nbr_addr", -1)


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


def compare_with_model(records, epoch=None):
    """Every LLR beat, AFE code and status word against the reference model. On
    a mismatch the sample path's unit boundaries show where block and model part.

    With an epoch, only that epoch's beats are compared. The model leaves out a
    sector cut off by a soft reset, because where it is cut is the block's timing.
    """
    try:
        compare_ports(records, epoch)
    except AssertionError as error:
        raise AssertionError(f"{error}\n{tb_run.describe_differences(records)}") from None


def compare_ports(records, epoch=None):
    result = tb_run.model_top().run(records.folder)
    got = defaultdict(list)
    for b in records.llr():
        if epoch is not None and b.epoch != epoch:
            continue
        got[(b.tag, b.epoch, b.track, b.pass_, b.iteration)].append(
            (b.tag, b.epoch, b.track, b.pass_, b.iteration, b.step, b.first, b.abort, b.final,
             b.last, list(b.llrs)))
    want = defaultdict(list)
    for beat in result.llr:
        if epoch is not None and beat[1] != epoch:
            continue
        want[tuple(beat[:5])].append(tuple(beat[:10]) + (list(beat[10]),))
    assert got.keys() == want.keys()
    for key in want:
        for index, (g, w) in enumerate(zip(got[key], want[key])):
            assert g == w, f"{key} beat {index}: block {g}, model {w}"
        assert len(got[key]) == len(want[key]), f"{key}: beat count"
    afe = {c: (p, f) for c, p, f in records.afe()}
    for cycle, phase, freq in result.afe:
        if cycle >= tb_run.FIRST_COMPARED_CYCLE:
            assert afe[cycle] == (phase, freq), f"AFE codes in cycle {cycle}"
    assert tb_run.status_records(records) == [tuple(r) for r in result.status]


@needs_units
def test_top_onetrack_noiseless():
    s = setup(data_len=1008)
    sector(s, 0x11, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1)
    records = tb_run.run(s, "onetrack_noiseless")
    check_sector(records, 0, 0x11, 1008)
    check_status(tb_run.status_records(records)[0], 0x11, 1008)


@needs_units
@needs_model
@pytest.mark.parametrize("snr", [
    pytest.param(14, marks=known_fault(MARK_MISSED.format("both sectors end"))),
    pytest.param(18, marks=known_fault(MARK_MISSED.format("the second sector ends"))),
    24,
])
def test_top_onetrack_noisy_bitexact(snr):
    s = setup(data_len=512, snr=snr, seed=100 + snr)
    sector(s, 0x20 + snr, 512, first=True)
    sector(s, 0x40 + snr, 512)

    # Passing runs end near cycle 2,600, so a lost sector need not simulate the
    # default 60,000 cycles at full size
    finish_sectors(s, 2 * 512 // 16, 2, limit=10000)
    records = tb_run.run(s, f"onetrack_snr{snr}")
    compare_with_model(records)


@needs_units
def test_top_onetrack_back_to_back_short():
    lengths = [64, 16, 128, 48, 256]
    s = setup(data_len=64)

    # Lay every sector first so that each K is in memory before its fetch. The
    # first gap also covers the other commands' pushes.
    for index, length in enumerate(lengths):
        if index == 0:
            gap = prepare_gap_bits(length) + 4 * APB_CYCLES * 5 * (len(lengths) - 1)
        else:
            gap = sequence_gap_bits(lengths[index - 1], length)
        s.set("data_len", length).set("nbr_addr", f"{nbr_addr(0x80 + index):x}")
        s.set("gap", gap).set("preamble", FIRST_SECTOR_PREAMBLE if index == 0 else MIN_PREAMBLE)
        s.add("sector")
    for index, length in enumerate(lengths):
        tb_run.push_command(s, 0x80 + index, length, nbr_addr=nbr_addr(0x80 + index))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.add("wait_gate", 40000)
    finish_sectors(s, sum(lengths) // 16, len(lengths))
    records = tb_run.run(s, "onetrack_back_to_back")
    for index, length in enumerate(lengths):
        check_sector(records, index, 0x80 + index, length)
    for record, (index, length) in zip(tb_run.status_records(records), enumerate(lengths)):
        check_status(record, 0x80 + index, length)
    if tb_run.model_top() is not None:
        compare_with_model(records)


@needs_units
@pytest.mark.parametrize("ppm", [
    -300,
    pytest.param(300, marks=known_fault(
        "the frequency code reaches -40 of the -79 the offset needs by the last data bit, "
        "in block and model alike")),
])
def test_top_onetrack_frequency_offset(ppm):
    s = setup(data_len=2000 // 16 * 16)
    s.set("offset_ppm", ppm)
    sector(s, 0x31, 1984, first=True)
    finish_sectors(s, 1984 // 16, 1)
    records = tb_run.run(s, f"onetrack_ppm{ppm}")
    check_sector(records, 0, 0x31, 1984)

    # By the end of the sector the frequency code has taken up the offset:
    # (1 + ppm 1e-6)(1 + f 2^-18) = 1 gives f = -0.262 ppm
    media = records.media()[(0, 1)]
    end = media["data_start"] + 1984
    cycle = next(c for c, p in tb_run.positions(records) if p >= end)
    freq = dict((c, f) for c, _, f in records.afe())[cycle]
    wanted = -ppm * 1e-6 * 2 ** 18
    assert abs(freq - wanted) < 0.4 * abs(wanted), f"freq code {freq}, offset needs {wanted:.0f}"
    if tb_run.model_top() is not None:
        compare_with_model(records)
