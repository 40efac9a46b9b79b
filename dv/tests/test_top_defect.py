"""Defects end to end: asperities and drop-outs through the front end, the
defect monitor and the erasure spans into detection, and a reader failing
mid-sector with the fallback to the zone's two-reader seeds."""

import pytest

from test_top_onetrack import compare_with_model, tb_run
from test_top_threetrack import (RUN_TIMEOUT, THREE_TRACKS, ZONES, beats, finish, sector,
                                 track_packets)
from tb_run import Format, Script
from tb_regs import READER_FAIL, SYNC_FAIL

READER_FAILED_SHIFT = 28

# Defect fields of the tests' zones. On the study's channel, with the AGC at
# its target of 160, random data gives |S| up to about 3,250 and Q down to
# about 140 front-end LSBs, so the asperity threshold sits above the first and
# the drop-out threshold (8 x 20 = 160) just above the second. The drop-out
# run then needs 16 quiet steps in a row, which data does not give.
DEFECT_ZONE = {"ta_threshold": 3600, "dropout_threshold": 20, "dropout_len": 16,
               "erase_pre": 8, "erase_post": 16, "fail_len": 400}
FULL_SCALE = 64
# Front-end word f is ADC word f - 7, and o_erase in cycle y is front-end
# word y - 29
FE_LATENCY = 7
ERASE_DELAY = 29
INTERPOLATOR_DELAY = 1
ADC_RAILS = (-64, 63)
FLAG_LIMIT_BITS = 8
SINGLE_STEP_HEIGHT = 2200
# The hold of cycle h stops the timing loop's update for the eq word of cycle
# h + 7, and an update is on the AFE ports 6 cycles after its eq word
HOLD_TO_CODES = 13

long_run = pytest.mark.long


def defect_zone_words(mode, zone=DEFECT_ZONE, fmt=Format(), design_snr=20.0):
    words = tb_run.zone_words(mode, fmt, snr_db=design_snr)
    words[7] = (zone["ta_threshold"] | zone["dropout_threshold"] << 16
                | zone.get("ta_adc_threshold", 0) << 26)
    words[8] = zone["dropout_len"] | zone["erase_pre"] << 8 | zone["erase_post"] << 16
    words[9] = zone["fail_len"]
    return words


def setup(data_len=1008, snr=99, seed=7, modes=(THREE_TRACKS,), zone=DEFECT_ZONE,
          design_snr=20.0):
    s = Script().set("seed", seed).set("snr", snr).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), data_len)
    for mode in modes:
        tb_run.program_zone(s, ZONES[mode], defect_zone_words(mode, zone, design_snr=design_snr))
    return s


def asperity(s, at, length=48, height=FULL_SCALE, readers=0b111):
    s.set("ta_reader", readers).set("ta_at", at).set("ta_len", length).set("ta_height", height)


# At the testbench's default gain of 0.1 a drop-out keeps about 4 ADC codes of
# signal, whose differences still sum above 160, so the tests collapse it further
def dropout(s, at, length=64, gain=0.02, readers=0b001):
    s.set("dropout_reader", readers).set("dropout_at", at).set("dropout_len", length)
    s.set("dropout_gain", gain)


def rows(records, name):
    return [[int(x) for x in row] for row in tb_run.trace(records.folder, name)]


def sector_rows(records, kind):
    return [row for row in tb_run.trace(records.folder, "sector.txt") if row[0] == kind]


# Block traces

def positions(records):
    return dict(tb_run.positions(records))


def fe_position(position, step):
    """Media position of the ADC sample in the lane of front-end step n."""
    word, lane = divmod(step, 4)
    return position[word - FE_LATENCY] + lane


def erased_fe_steps(records):
    steps = []
    for cycle, _, erase, *_ in rows(records, "defect.txt"):
        for lane in range(4):
            if erase >> lane & 1:
                steps.append(4 * (cycle - ERASE_DELAY) + lane)
    return steps


def spans(steps):
    """(first, last) runs of consecutive steps."""
    out = []
    for step in sorted(steps):
        if out and step == out[-1][1] + 1:
            out[-1][1] = step
        else:
            out.append([step, step])
    return [tuple(span) for span in out]


def hold_intervals(records):
    out = []
    for cycle, hold, *_ in rows(records, "defect.txt"):
        if hold and out and cycle == out[-1][1] + 1:
            out[-1][1] = cycle
        elif hold:
            out.append([cycle, cycle])
    return [tuple(interval) for interval in out]


def sector_writes(records):
    """Buffer writes of each sector, in start-record order."""
    starts = [[int(x) for x in r[1:]] for r in sector_rows(records, "S")]
    return writes_by_sector(starts, rows(records, "write.txt"))


def writes_by_sector(starts, writes):
    """Writes (cycle, slot, step, erase, ...) grouped by the start records
    (cycle, slot, ...). A write belongs to the latest start record of its slot."""
    sectors, current = [], {}
    events = [(start[0], 0, start) for start in starts]
    events += [(write[0], 1, write) for write in writes]
    for cycle, kind, row in sorted(events, key=lambda e: (e[0], e[1])):
        if kind == 0:
            current[int(row[1])] = len(sectors)
            sectors.append([])
        else:
            sectors[current[row[1]]].append(row)
    return sectors


# Model traces

def model_path(records):
    """The model's sample path on the run's ports, with its defect detection."""
    return tb_run.model_sample_path(records)


def model_writes(path):
    """The model's buffer writes of each sector, in start order."""
    first = tb_run.FIRST_COMPARED_CYCLE
    lines = path["sync"]
    return writes_by_sector([line for line in lines["start"] if line[0] >= first],
                            [line for line in lines["write"] if line[0] >= first])


def erased_data_bits(writes, data_len):
    bits = set()
    for _, _, step, erase, *_ in writes:
        for lane in range(4):
            bit = step + lane - tb_run.STEP_BIAS
            if erase >> lane & 1 and 0 <= bit < data_len:
                bits.add(bit)
    return bits


# Direct checks

def check_llrs_zero_on_span(records, index, tag, data_len, mode=THREE_TRACKS, llrs=None,
                            writes=None):
    """The LLRs of every detected track are zero exactly on the erased data
    steps, which by default are those of the model's own defect detection on
    the same samples. The sign rule makes every other LLR nonzero. llrs gives
    the tracks' LLRs where the tag alone does not pick the sector, and writes
    the sectors' writes when they are already read."""
    writes = writes if writes is not None else model_writes(model_path(records))
    erased = erased_data_bits(writes[index], data_len)
    for track in range(mode + 1):
        values = (llrs[track] if llrs
                  else track_packets(records.llr(), tag, 0, track, data_len, mode=mode))
        zero = {bit for bit, llr in enumerate(values) if llr == 0}
        assert zero == erased, (f"T{track}: zero LLRs off the span at "
                                f"{sorted(zero - erased)[:8]}, nonzero on it at "
                                f"{sorted(erased - zero)[:8]}")
    return erased


def check_loops_held(records):
    """The AFE codes do not move in the cycles whose update a hold stops:
    for every held cycle h, the codes of cycle h + 13 equal those of cycle
    h + 12. Returns the number of cycles checked."""
    codes = {cycle: (phase, freq) for cycle, phase, freq in records.afe()}
    checked = 0
    for first, last in hold_intervals(records):
        for held in range(first + HOLD_TO_CODES, last + HOLD_TO_CODES + 1):
            assert held in codes and held - 1 in codes, f"no AFE codes recorded for cycle {held}"
            assert codes[held] == codes[held - 1], \
                f"AFE codes move in cycle {held}, held from the hold of cycles {first} to {last}"
            checked += 1
    return checked


def code_moves(records, first, last):
    """Cycles from first to last in which the AFE codes change."""
    codes = {cycle: (phase, freq) for cycle, phase, freq in records.afe()}
    return sum(codes[c] != codes[c - 1] for c in range(first, last + 1) if c - 1 in codes)


def check_status_counts(records, status, index, path=None):
    """erased_steps and defect_events of the record against the model's writes
    and defect events on the same samples, counted as the status record
    specifies."""
    path = path or model_path(records)
    writes = model_writes(path)[index]
    erased = sum(bin(row[3]).count("1") for row in writes)
    assert status[2] & 0xFFFF == min(erased, 0xFFFF), \
        f"erased_steps {status[2] & 0xFFFF}, model {erased}"
    sectors = [(start, end) for _, start, end in tb_run.model_top().sector_lines(path["sync"])
               if start[0] >= tb_run.FIRST_COMPARED_CYCLE]
    start, end = sectors[index]
    events = sum(line[4] for line in path["defect"][start[0]:end[0]])
    assert (status[2] >> 16) & 0xFF == min(events, 0xFF), \
        f"defect_events {(status[2] >> 16) & 0xFF}, model {events}"


def event_positions(records, pre=DEFECT_ZONE["erase_pre"]):
    """Media positions of the first event of every span. It lies erase_pre
    steps after the span's first erased step, and with both margins zero every
    erased step is an event step. A clip flag belongs to the ADC sample in its
    own lane. The sums work on front-end samples, which the interpolator delays
    by one bit at the tests' zero delay, so such an event lies a bit earlier."""
    position = positions(records)
    clipped = set()
    for row in records.adc():
        for lane in range(4):
            if any(row[4 + 4 * reader + lane] in ADC_RAILS for reader in range(3)):
                clipped.add(4 * row[0] + lane)
    out = []
    for first, _ in spans(erased_fe_steps(records)):
        step = first + min(pre, 63)
        if step - 4 * FE_LATENCY < 0:
            continue
        sample = step - 4 * FE_LATENCY
        out.append(fe_position(position, step) - (0 if sample in clipped else INTERPOLATOR_DELAY))
    return out


def flag_latencies(records, onsets, pre=DEFECT_ZONE["erase_pre"]):
    """For each onset (media position in bits), the position of the first
    event at or after it less the onset, or None."""
    events = event_positions(records, pre)
    out = []
    for onset in onsets:
        later = [p for p in events if p >= onset - 1]
        out.append(min(later) - onset if later else None)
    return out


def onset(records, index, at):
    return records.media()[(index, 1)]["data_start"] + at


# Tests

def asperity_run(name, seed, tag, at, length, height=FULL_SCALE, snr=99):
    s = setup(seed=seed, snr=snr)
    asperity(s, at=at, length=length, height=height)
    sector(s, tag, 1008, first=True)
    finish(s, beats(1008), 1)
    records = tb_run.run(s, name, timeout=RUN_TIMEOUT)
    compare_with_model(records)
    return records


def test_top_defect_asperity():
    # Noise keeps the timing loop updating, so its codes would move during the
    # hold if the hold did not stop them
    records = asperity_run("defect_asperity", 61, 0x31, at=300, length=64, snr=24)

    found = spans(erased_fe_steps(records))
    assert len(found) == 1, f"spans {found}"
    latency = flag_latencies(records, [onset(records, 0, 300)])[0]
    assert latency is not None and latency <= FLAG_LIMIT_BITS, f"flagged {latency} bits late"
    path = model_path(records)
    erased = check_llrs_zero_on_span(records, 0, 0x31, 1008, writes=model_writes(path))
    assert 300 in erased
    status = tb_run.status_records(records)[0]
    check_status_counts(records, status, 0, path)
    assert (status[2] >> 16) & 0xFF == 1

    holds = hold_intervals(records)
    assert len(holds) == 1, f"holds {holds}"
    first, last = holds[0]
    assert check_loops_held(records) == last - first + 1
    assert code_moves(records, first + HOLD_TO_CODES - 200, first + HOLD_TO_CODES - 1) > 0, \
        "the AFE codes never move before the hold, so the check cannot tell a hold"


def test_top_defect_asperity_shortest_hold():
    # A one-bit asperity decays by up to e^-3 before its only sample, so it is
    # made high enough to clip the ADC there on every reader. That single
    # event step holds the loops for the erase_post steps after it, which
    # span five words.
    records = asperity_run("defect_asperity_short", 68, 0x34, at=500, length=1,
                           height=SINGLE_STEP_HEIGHT, snr=24)
    holds = hold_intervals(records)
    assert len(holds) == 1, f"holds {holds}"
    first, last = holds[0]
    assert last - first + 1 == DEFECT_ZONE["erase_post"] // 4 + 1, f"hold of cycles {holds[0]}"
    assert check_loops_held(records) == last - first + 1
    assert code_moves(records, first + HOLD_TO_CODES - 200, first + HOLD_TO_CODES - 1) > 0, \
        "the AFE codes never move before the hold, so the check cannot tell a hold"
    check_llrs_zero_on_span(records, 0, 0x34, 1008)


@long_run
def test_top_defect_dropout():
    s = setup(seed=62)
    dropout(s, at=400, length=96, readers=0b010)
    sector(s, 0x32, 1008, first=True)
    finish(s, beats(1008), 1)
    records = tb_run.run(s, "defect_dropout", timeout=RUN_TIMEOUT)
    compare_with_model(records)

    # The drop-out opens its span once its run reaches dropout_len, so the
    # span's first event is that many quiet steps into it
    found = spans(erased_fe_steps(records))
    assert len(found) == 1, f"spans {found}"
    path = model_path(records)
    erased = check_llrs_zero_on_span(records, 0, 0x32, 1008, writes=model_writes(path))
    assert 400 + DEFECT_ZONE["dropout_len"] + FLAG_LIMIT_BITS in erased
    status = tb_run.status_records(records)[0]
    check_status_counts(records, status, 0, path)
    assert check_loops_held(records) > 0


@long_run
@pytest.mark.parametrize("stuck", [False, True], ids=["dead", "stuck"])
def test_top_defect_reader_failure(stuck):
    # Reader 1 dies 200 bits into the first sector. It is failed fail_len quiet
    # steps later, the equalizer takes seed set 2, and the state lasts through
    # the next sector until firmware clears it. The reader stays dead, so the
    # third sector fails it again.
    reader, tags = 1, (0x41, 0x42, 0x43)
    s = setup(seed=63 + int(stuck))
    s.set("dead_reader", reader).set("dead_at", 200)
    if stuck:
        s.set("dead_stuck", 1).set("dead_value", 5)
    sector(s, tags[0], 1008, first=True)
    s.idle(3000)
    s.expect(READER_FAIL, 1 << reader, 0x7)
    sector(s, tags[1], 1008)
    s.idle(3000)
    s.expect(READER_FAIL, 1 << reader, 0x7)
    s.write_expect(READER_FAIL, 1 << reader)
    s.expect(READER_FAIL, 0, 0x7)
    sector(s, tags[2], 1008)
    s.idle(3000)
    tb_run.read_status(s, 3)
    records = tb_run.run(s, f"defect_reader_{'stuck' if stuck else 'dead'}", timeout=RUN_TIMEOUT)
    compare_with_model(records)

    status = tb_run.status_records(records)
    assert [r[0] & 0xFF for r in status] == list(tags)
    assert [(r[0] >> READER_FAILED_SHIFT) & 0x7 for r in status] == [1 << reader] * 3

    # The failure is found fail_len quiet steps after the reader went quiet,
    # that is within the quiet detector's eight-step window of fail_len after
    # the death, and seed_set follows one cycle later
    defect = rows(records, "defect.txt")
    rises = [row[0] for previous, row in zip(defect, defect[1:])
             if row[3] >> reader & 1 and not previous[3] >> reader & 1]
    assert len(rises) == 2, f"failures at cycles {rises}"
    # o_reader_failed rises in cycle f + 6 for the front-end word f
    late = fe_position(positions(records), 4 * (rises[0] - 6)) - onset(records, 0, 200)
    assert DEFECT_ZONE["fail_len"] - 4 <= late <= DEFECT_ZONE["fail_len"] + 16, \
        f"failed {late} bits after the death"
    seq = {row[0]: row for row in rows(records, "seq.txt")}
    for rise in rises:
        assert seq[rise][10] == 0 and seq[rise + 1][10] == 1 + reader, "seed_set"

    # Erasures: the span of the first sector runs from the drop-out flag to
    # erase_post steps past the failure, and the second sector, with the
    # reader already masked, has none
    path = model_path(records)
    writes = model_writes(path)
    assert erased_data_bits(writes[0], 1008), "no erasure around the failure"
    assert not erased_data_bits(writes[1], 1008), "erasures with the reader masked"
    for index, tag in enumerate(tags):
        check_llrs_zero_on_span(records, index, tag, 1008, writes=writes)
        check_status_counts(records, status[index], index, path)
    assert check_loops_held(records) > 0


@long_run
def test_top_defect_asperity_on_sync_mark():
    # The asperity covers the mark's 16 bits, so the block may miss the mark.
    # What it does must match the model, and a found mark must carry the span.
    s = setup(seed=65)
    asperity(s, at=-20, length=40)
    sector(s, 0x51, 1008, first=True)
    s.idle(3000)
    tb_run.read_status(s, 1)
    records = tb_run.run(s, "defect_sync_mark", timeout=RUN_TIMEOUT)
    compare_with_model(records)
    latency = flag_latencies(records, [onset(records, 0, -20)])[0]
    assert latency is not None and latency <= FLAG_LIMIT_BITS, f"flagged {latency} bits late"
    status = tb_run.status_records(records)[0]
    if not status[0] & SYNC_FAIL:
        erased = check_llrs_zero_on_span(records, 0, 0x51, 1008)
        assert 0 in erased


@long_run
def test_top_defect_dropout_at_data_start():
    s = setup(seed=66)
    dropout(s, at=0, length=80, readers=0b001)
    sector(s, 0x52, 1008, first=True)
    finish(s, beats(1008), 1)
    records = tb_run.run(s, "defect_dropout_start", timeout=RUN_TIMEOUT)
    compare_with_model(records)
    path = model_path(records)
    erased = check_llrs_zero_on_span(records, 0, 0x52, 1008, writes=model_writes(path))
    assert DEFECT_ZONE["dropout_len"] + FLAG_LIMIT_BITS in erased
    check_status_counts(records, tb_run.status_records(records)[0], 0, path)


@long_run
def test_top_defect_overlapping_spans():
    # An asperity on reader 0 inside a drop-out on reader 2. Their spans
    # overlap, so they merge into one span and one event.
    s = setup(seed=67)
    dropout(s, at=300, length=160, readers=0b100)
    asperity(s, at=380, length=48, readers=0b001)
    sector(s, 0x53, 1008, first=True)
    finish(s, beats(1008), 1)
    records = tb_run.run(s, "defect_overlap", timeout=RUN_TIMEOUT)
    compare_with_model(records)
    found = spans(erased_fe_steps(records))
    assert len(found) == 1, f"spans {found}"
    path = model_path(records)
    erased = check_llrs_zero_on_span(records, 0, 0x53, 1008, writes=model_writes(path))
    assert {330, 380, 420} <= erased
    status = tb_run.status_records(records)[0]
    check_status_counts(records, status, 0, path)
    assert (status[2] >> 16) & 0xFF == 1
