"""Retry of held sectors under the zone retry policy, at the top level."""

from collections import defaultdict

from test_top_onetrack import lay_sector, long_run, tb_run
from tb_run import Format, Script
from sbr_model import records as model_records
from tb_regs import (ABORT_OVERFLOW, BLOCK_STATUS, CTRL, ERR_COUNT, HOLD, IRQ_CLEAR, IRQ_CMD_RANGE,
                     IRQ_ENABLE, IRQ_RETRY_RANGE, IRQ_STATUS, NBR_ENABLE, RETRY, RETRY_PENDING,
                     STATUS_LEVEL)

SOFT_RESET = 0x2
EV_APR_DISCARD, EV_RETRY_REJECT = 5, 6
IRQ_RETRY_REJECT = 1 << (1 + EV_RETRY_REJECT)
COMMANDED, THREE, SCALE, APRIORI = range(4)
PASS_FIRST, PASS_RETRY = 0, 2
ONE_TRACK, TWO_TRACKS, THREE_TRACKS = range(3)
FULL_SECTOR = 36864
SEGMENT_STEPS = 2048
RUN_TIMEOUT = 1800


def policy_words(mode, retries=0, keep=0, actions=(COMMANDED,) * 3, scale=0):
    """Zone words for a mode with the retry policy in words 8 and 9."""
    words = tb_run.zone_words(mode)
    words[8] |= retries << 24 | keep << 26
    words[9] |= sum(action << (16 + 2 * n) for n, action in enumerate(actions)) | scale << 24
    return words


def setup(zones, data_len=1008, seed=7, snr=99):
    """Hardware reset and the given zones, {zone: words}."""
    s = Script().set("seed", seed).set("snr", snr).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), data_len)
    for zone, words in zones.items():
        tb_run.program_zone(s, zone, words)
    return s


def retry(s, tag, mode=0, llr_scale=8, release=False, apriori=False):
    """One RETRY write, then wait until the scheduler has taken it."""
    s.write_expect(RETRY, tag | mode << 8 | llr_scale << 12 | int(release) << 16
                   | int(apriori) << 17)
    s.poll(BLOCK_STATUS, RETRY_PENDING, 0)


def held_sector(s, tag, data_len=1008, mode=ONE_TRACK, zone=0, first=True, llr_scale=8,
                hold=True):
    lay_sector(s, tag, data_len, first=first, mode=mode, zone=zone, llr_scale=llr_scale,
               flags=NBR_ENABLE | (HOLD if hold else 0))
    s.add("wait_gate", 60000)


def wait_record(s, beats, tag, limit=60000):
    """Wait for a pass's LLRs, then read and pop its record, as firmware does
    before it sends the next retry."""
    s.add("wait_llr", beats, limit, tag)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, 1 << 8, reads=2000)
    tb_run.read_status(s, 1)


def read_counters(s):
    for address in ERR_COUNT:
        s.read(address)
    s.read(IRQ_STATUS)


def counters(records):
    """The last read of each error counter."""
    values = {}
    for access in records.reads():
        if access.addr in ERR_COUNT:
            values[ERR_COUNT.index(access.addr)] = access.data
    return values


def compare(records, tags=None, epoch=None):
    """LLR beats and status records against the model, for the given tags.
    Returns the model's result."""
    result = tb_run.model_top().run(records.folder)
    got, want = defaultdict(list), defaultdict(list)
    for b in records.llr():
        if (tags is None or b.tag in tags) and (epoch is None or b.epoch == epoch):
            got[(b.tag, b.epoch, b.track, b.pass_, b.iteration)].append(
                (b.step, b.first, b.abort, b.final, b.last, list(b.llrs)))
    for beat in result.llr:
        if (tags is None or beat[0] in tags) and (epoch is None or beat[1] == epoch):
            want[tuple(beat[:5])].append(tuple(beat[5:10]) + (list(beat[10]),))
    assert sorted(got) == sorted(want), f"passes: block {sorted(got)}, model {sorted(want)}"
    for key in want:
        for index, (g, w) in enumerate(zip(got[key], want[key])):
            assert g == w, f"{key} beat {index}: block {g[:5]}, model {w[:5]}" + (
                "" if g[:5] != w[:5] else f", LLRs {g[5]} and {w[5]}")
        assert len(got[key]) == len(want[key]), f"{key}: {len(got[key])} beats"
    got_status = [r for r in tb_run.status_records(records) if tags is None or r[0] & 0xFF in tags]
    want_status = [tuple(r) for r in result.status if tags is None or r[0] & 0xFF in tags]
    def text(status):
        return "; ".join(" ".join(f"{x:08x}" for x in r) for r in status)

    assert tb_run.model_top().same_records(got_status, want_status), \
        f"records: block {text(got_status)}, model {text(want_status)}"
    return result


def passes(records, tag):
    """(pass, iteration) of the sector's records in queue order."""
    return [((r[0] >> 10) & 3, (r[0] >> 12) & 3) for r in tb_run.status_records(records)
            if r[0] & 0xFF == tag]


@long_run
def test_top_retry_onetrack():
    # A zone with no policy allows one retry as commanded, after which the
    # sector is released. A retry while the retry pass runs and one after the
    # release are rejected.
    tag = 0x71
    s = setup({0: policy_words(ONE_TRACK)})
    held_sector(s, tag)
    wait_record(s, 63, tag)
    retry(s, tag, mode=ONE_TRACK, llr_scale=12)
    retry(s, tag, mode=ONE_TRACK, llr_scale=12)
    wait_record(s, 2 * 63, tag)
    retry(s, tag, llr_scale=12)
    s.idle(50)
    read_counters(s)
    records = tb_run.run(s, "retry_onetrack")

    assert passes(records, tag) == [(PASS_FIRST, 0), (PASS_RETRY, 1)]
    result = compare(records)
    assert len(result.retry_rejects) == 2
    assert counters(records)[EV_RETRY_REJECT] == len(result.retry_rejects)
    irq = [a.data for a in records.reads() if a.addr == IRQ_STATUS][-1]
    assert irq & IRQ_RETRY_REJECT, f"IRQ_STATUS {irq:03x}"


@long_run
def test_top_retry_twotrack_policy():
    # Two retries kept: the policy's scale, then a three-track pass. A third
    # retry is rejected, a release frees the sector, and a retry after that
    # finds nothing held.
    tag = 0x72
    beats = 2 * 63
    s = setup({1: policy_words(TWO_TRACKS, retries=2, keep=1, actions=(SCALE, THREE, COMMANDED),
                               scale=5)})
    held_sector(s, tag, mode=TWO_TRACKS, zone=1)
    wait_record(s, beats, tag)
    retry(s, tag)
    wait_record(s, 2 * beats, tag)
    retry(s, tag)
    wait_record(s, 2 * beats + 3 * 63, tag)
    retry(s, tag)
    retry(s, tag, release=True)
    retry(s, tag)
    s.idle(50)
    read_counters(s)
    records = tb_run.run(s, "retry_twotrack_policy", timeout=RUN_TIMEOUT)

    assert passes(records, tag) == [(PASS_FIRST, 0), (PASS_RETRY, 1), (PASS_RETRY, 2)]
    result = compare(records)
    assert len(result.retry_rejects) == 2
    assert counters(records)[EV_RETRY_REJECT] == 2


@long_run
def test_top_retry_threetrack():
    tag = 0x73
    beats = 3 * 63
    s = setup({2: policy_words(THREE_TRACKS, retries=1, actions=(THREE, COMMANDED, COMMANDED))})
    held_sector(s, tag, mode=THREE_TRACKS, zone=2)
    wait_record(s, beats, tag)
    retry(s, tag, mode=ONE_TRACK)
    wait_record(s, 2 * beats, tag)
    records = tb_run.run(s, "retry_threetrack", timeout=RUN_TIMEOUT)

    assert passes(records, tag) == [(PASS_FIRST, 0), (PASS_RETRY, 1)]
    compare(records)


@long_run
def test_top_retry_apriori():
    # The decoder answers the retry with the written bits at magnitude 20.
    # Beats marked for the wrong retry come first and are discarded.
    tag = 0x74
    s = setup({0: policy_words(ONE_TRACK, retries=1, actions=(APRIORI, COMMANDED, COMMANDED))})
    held_sector(s, tag)
    wait_record(s, 63, tag)
    retry(s, tag)
    s.add("apr", 0, tag, 0, 1, 10, 0, 20, 2)
    s.add("apr", 0, tag, 0, 1, 400, 0, 20, 1)
    wait_record(s, 2 * 63, tag)
    read_counters(s)
    records = tb_run.run(s, "retry_apriori", timeout=RUN_TIMEOUT)

    assert passes(records, tag) == [(PASS_FIRST, 0), (PASS_RETRY, 1)]
    compare(records)
    assert counters(records)[EV_APR_DISCARD] == 1008 // 16


SHORT_APRIORI = 192


def test_top_retry_apriori_at_write():
    # The decoder offers the answer's first beat in the cycle after the RETRY
    # write, before the scheduler shows the sector waiting. The beat waits one
    # cycle, nothing is discarded and both passes match the model.
    tag = 0x7C
    beats = SHORT_APRIORI // 16
    s = setup({0: policy_words(ONE_TRACK, retries=1, actions=(APRIORI, COMMANDED, COMMANDED))},
              data_len=SHORT_APRIORI)
    held_sector(s, tag, SHORT_APRIORI)
    wait_record(s, beats, tag)
    s.add("apr_after_write", 0, tag, 0, 1, 1, 0, 20, 1)
    retry(s, tag)
    wait_record(s, 2 * beats, tag)
    read_counters(s)
    records = tb_run.run(s, "retry_apriori_at_write")

    writes = [r.cycle for r in records.apb() if r.write and r.addr == RETRY]
    assert len(writes) == 1
    write = writes[0]
    waits = [tuple(int(x) for x in row) for row in tb_run.trace(records.folder, "apr_wait.txt")]
    assert waits == [(write + 1, write + 1, tag, 1)], f"RETRY written in {write}, waits {waits}"
    taken = [(int(row[0]), int(row[4])) for row in tb_run.trace(records.folder, "apr.txt")
             if int(row[1]) == tag and int(row[7]) == 1]
    assert len(taken) == beats
    assert taken[0] == (write + 2, 0), f"RETRY written in {write}, first beat {taken[0]}"
    assert passes(records, tag) == [(PASS_FIRST, 0), (PASS_RETRY, 1)]
    compare(records)
    assert counters(records)[EV_APR_DISCARD] == 0


@long_run
def test_top_retry_overflow():
    # Two held 4 KB sectors take 38 of the 40 segments. The third sector
    # overflows on its third segment, at step 4,096, and the held sectors'
    # samples stay as they were, which their retry passes show.
    first, second, third, fourth = 0x75, 0x76, 0x77, 0x78
    beats = FULL_SECTOR // 16
    s = setup({0: policy_words(ONE_TRACK)}, data_len=FULL_SECTOR)
    held_sector(s, first, FULL_SECTOR)
    held_sector(s, second, FULL_SECTOR, first=False)
    held_sector(s, third, FULL_SECTOR, first=False, hold=False)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, 3 << 8, reads=30000)
    tb_run.read_status(s, 3)
    retry(s, first)
    wait_record(s, 2 * beats, first, limit=100000)
    retry(s, second, release=True)
    held_sector(s, fourth, 1008, first=False, hold=False)
    wait_record(s, 63, fourth)
    read_counters(s)
    records = tb_run.run(s, "retry_overflow", timeout=3600)

    # Two segments are left, so the word of step 4,096 is the first to find
    # none, and the end step stops at that segment boundary
    status = {r[0] & 0xFF: r for r in tb_run.status_records(records)}
    overflowed = status[third]
    assert overflowed[0] & ABORT_OVERFLOW, f"status {overflowed[0]:08x}"
    assert overflowed[1] & 0xFFFF == 2 * SEGMENT_STEPS, f"end_step {overflowed[1]:08x}"
    assert counters(records)[3] == 1
    assert passes(records, first) == [(PASS_FIRST, 0), (PASS_RETRY, 1)]
    assert passes(records, second) == [(PASS_FIRST, 0)]

    # The model does not hold the buffer's segments, so the overflowed sector
    # is checked above and left out here
    compare(records, tags={first, second, fourth})


@long_run
def test_top_retry_soft_reset():
    # The soft reset drops the held sector, so a retry for it afterwards is
    # rejected, and the next sector runs in epoch 1
    tag, after = 0x79, 0x7A
    s = setup({0: policy_words(ONE_TRACK)})
    held_sector(s, tag)
    wait_record(s, 63, tag)
    s.write_expect(CTRL, 0x1 | SOFT_RESET)
    s.add("wait_soft_reset", 20000)
    retry(s, tag)
    held_sector(s, after, hold=False)
    wait_record(s, 63, after)
    read_counters(s)
    records = tb_run.run(s, "retry_soft_reset")

    assert passes(records, tag) == [(PASS_FIRST, 0)]
    assert not [b for b in records.llr() if b.tag == tag and b.pass_ == PASS_RETRY]
    result = compare(records)
    assert len(result.retry_rejects) == 1
    assert counters(records)[EV_RETRY_REJECT] == 1


MODE_OUT_OF_RANGE = 3
SHORT_SECTOR = 256


def test_top_retry_mode_range():
    # A retry and a release with mode 3 are refused, so the held sector keeps
    # its one retry for the good command after them, which runs bit-exact
    tag = 0x7B
    beats = SHORT_SECTOR // 16
    s = setup({0: policy_words(ONE_TRACK)}, data_len=SHORT_SECTOR)
    s.write_expect(IRQ_ENABLE, IRQ_RETRY_RANGE)
    held_sector(s, tag, SHORT_SECTOR)
    wait_record(s, beats, tag)
    for release in (0, 1):
        s.add("irq_expect", 0)
        s.write_expect(RETRY, tag | MODE_OUT_OF_RANGE << 8 | 12 << 12 | release << 16, slverr=1)
        s.expect(BLOCK_STATUS, 0, RETRY_PENDING)
        s.expect(IRQ_STATUS, IRQ_RETRY_RANGE, IRQ_RETRY_RANGE | IRQ_CMD_RANGE)
        s.add("irq_expect", 1)
        s.write_expect(IRQ_CLEAR, IRQ_RETRY_RANGE)
    retry(s, tag, mode=ONE_TRACK, llr_scale=12)
    wait_record(s, 2 * beats, tag)
    read_counters(s)
    records = tb_run.run(s, "retry_mode_range")

    assert passes(records, tag) == [(PASS_FIRST, 0), (PASS_RETRY, 1)]
    result = compare(records)
    assert result.retry_rejects == []
    assert counters(records)[EV_RETRY_REJECT] == 0
    refusals, irq_reads = model_records.range_checks(
        model_records.rows(records.folder / "apb.txt"))
    retries = [r for r in records.apb() if r.write and r.addr == RETRY]
    assert [r.cycle for r in refusals] == [r.cycle for r in retries if r.slverr]
    assert len(refusals) == 2
    got_irq = [(r.cycle, r.data & (IRQ_CMD_RANGE | IRQ_RETRY_RANGE))
               for r in records.reads(IRQ_STATUS)]
    assert got_irq == irq_reads, f"IRQ_STATUS bits 10 and 11: block {got_irq}, model {irq_reads}"
