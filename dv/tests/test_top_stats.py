"""Per-sector statistics in the status record and the block's error counters."""

from test_top_defect import check_llrs_zero_on_span, check_status_counts, model_writes
from test_top_onetrack import compare_with_model, lay_sector, long_run, tb_run
from tb_run import Format, Script
from tb_regs import BLOCK_STATUS, ERR_COUNT, IRQ_STATUS, NBR_ENABLE, STATUS_LEVEL, SYNC_FAIL

SYNC_MISS_SHIFT = 24
(EV_CMD_EMPTY, EV_SYNC_FAIL, EV_ABORT, EV_OVERFLOW, EV_NBR_ERROR, EV_APR_DISCARD,
 EV_RETRY_REJECT, EV_READER_FAIL) = range(8)
COUNTER_MAX = 0xFFFF
ONE_TRACK, TWO_TRACKS = 0, 1
AXI_OKAY = 0

# Eight-sample sums of this channel's data reach about 2,900 front-end units,
# so the asperity threshold sits above that. Failure detection is off.
DEFECT_ZONE = {"ta_threshold": 3200, "dropout_threshold": 20, "dropout_len": 16,
               "erase_pre": 8, "erase_post": 16, "fail_len": 0}


def defect_words(mode, zone=DEFECT_ZONE):
    words = tb_run.zone_words(mode)
    words[7] = zone["ta_threshold"] | zone["dropout_threshold"] << 16
    words[8] = (words[8] & ~0xFFFFFF) | zone["dropout_len"] | zone["erase_pre"] << 8 \
        | zone["erase_post"] << 16
    words[9] = (words[9] & ~0xFFFF) | zone["fail_len"]
    return words


def setup(zones, data_len, seed=7, snr=99):
    s = Script().set("seed", seed).set("snr", snr).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), data_len)
    for zone, words in zones.items():
        tb_run.program_zone(s, zone, words)
    return s


def read_counters(s):
    for address in ERR_COUNT:
        s.read(address)
    s.read(IRQ_STATUS)


def counters(records, after=0):
    """The last read of each error counter after a cycle."""
    values = {}
    for access in records.reads():
        if access.addr in ERR_COUNT and access.cycle >= after:
            values[ERR_COUNT.index(access.addr)] = access.data
    return values


def check_counters(records, result):
    """Every modelled counter against the model's events, and the neighbor
    error counter against the error beats the memory sent."""
    got = counters(records)
    for number, cycles in result.events.items():
        if number not in (EV_NBR_ERROR, EV_APR_DISCARD):
            assert got[number] == min(len(cycles), COUNTER_MAX), \
                f"ERR_COUNT{number} {got[number]}, model {len(cycles)}"
    errors = sum(1 for row in tb_run.trace(records.folder, "axi_r.txt")
                 if int(row[3]) != AXI_OKAY)
    assert got[EV_NBR_ERROR] == errors


def erased_llrs(records, tag):
    """LLRs of the sector that are exactly zero. Every unerased LLR is nonzero
    by the sign rule, so these are the erased data steps."""
    return sum(1 for beat in records.llr() if beat.tag == tag for value in beat.llrs
               if value == 0)


def test_top_stats_defects():
    # An asperity on every reader and a drop-out on reader 0 inside the data,
    # far enough apart to open two spans. Steps outside the data are clean, so
    # the erased steps are exactly the zero LLRs.
    tag = 0x81
    length = 2048
    s = setup({0: defect_words(ONE_TRACK)}, length)
    s.set("ta_reader", 7).set("ta_at", 400).set("ta_len", 40).set("ta_height", 60)
    s.set("dropout_reader", 1).set("dropout_at", 1400).set("dropout_len", 60)
    s.set("dropout_gain", 0)
    lay_sector(s, tag, length, first=True)
    s.add("wait_gate", 40000)
    s.add("wait_llr", length // 16, 40000)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, 1 << 8, reads=500)
    tb_run.read_status(s, 1)
    read_counters(s)
    records = tb_run.run(s, "stats_defects")

    (record,) = tb_run.status_records(records)
    erased = record[2] & 0xFFFF
    spans = (record[2] >> 16) & 0xFF
    assert erased == erased_llrs(records, tag)
    # A flag can outlast its defect by the eight-step windows of the detectors,
    # and each span adds both margins
    margins = DEFECT_ZONE["erase_pre"] + DEFECT_ZONE["erase_post"]
    assert 0 < erased <= 40 + 60 + 2 * (margins + 16), f"{erased} erased steps"
    assert spans == 2, f"{spans} defect spans"
    assert record[4] & 0xFFFF and not record[4] >> 16 and not record[5] & 0xFFFF, \
        f"MSE words {record[4]:08x} {record[5]:08x}"

    # Both counts and the zero LLRs against the model's own defect detection
    path = tb_run.model_sample_path(records)
    check_status_counts(records, record, 0, path)
    check_llrs_zero_on_span(records, 0, tag, length, mode=ONE_TRACK, writes=model_writes(path))
    result = compare_with_model(records)
    check_counters(records, result)


@long_run
def test_top_stats_sync():
    # Readers 1 and 2 are inverted over the mark of the first sector, so T0
    # finds the mark and T1 is flagged in sync_miss. Every reader is inverted over
    # the second sector's mark, which then fails. The third sector reads a
    # neighbor with one error beat.
    s = setup({1: tb_run.zone_words(TWO_TRACKS)}, 512)
    s.set("dropout_reader", 6).set("dropout_at", -16).set("dropout_len", 16)
    s.set("dropout_gain", -1)
    lay_sector(s, 0x82, 512, first=True, mode=TWO_TRACKS, zone=1)
    s.add("wait_gate", 40000)
    s.set("dropout_reader", 7)
    lay_sector(s, 0x83, 512, mode=TWO_TRACKS, zone=1)
    s.add("wait_gate", 40000)
    s.set("dropout_reader", 0)
    s.add("axi_error", 9)
    lay_sector(s, 0x84, 512, mode=TWO_TRACKS, zone=1, flags=NBR_ENABLE)
    s.add("wait_gate", 40000)
    s.add("wait_llr", 4 * 512 // 16, 40000)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, 3 << 8, reads=500)
    tb_run.read_status(s, 3)
    read_counters(s)
    records = tb_run.run(s, "stats_sync", timeout=1800)

    status = {record[0] & 0xFF: record for record in tb_run.status_records(records)}
    assert (status[0x82][0] >> SYNC_MISS_SHIFT) & 7 == 0b010, f"{status[0x82][0]:08x}"
    assert status[0x83][0] & SYNC_FAIL
    assert status[0x84][3] & 0xFFFF == 128, f"nbr_error_bits {status[0x84][3]:08x}"
    result = tb_run.model_top().run(records.folder)
    compare_with_model(records)
    check_counters(records, result)


@long_run
def test_top_stats_counter_saturation():
    # A-priori beats for a tag that no sector waits for are all discarded.
    # Ten packets of a 4 KB sector's three tracks are 69,120 beats, past the
    # counter's range. A sector laid with no command raises EV_CMD_EMPTY once.
    length = 36864
    s = setup({}, length)
    s.write_expect(0x0000, 0x1)
    s.add("sector")
    s.add("wait_gate", 20000)
    for _ in range(10):
        s.add("apr", 0, 0x5A, 0, 7, 10, 0, 20)
    s.idle(70000)
    read_counters(s)
    s.write_expect(ERR_COUNT[EV_APR_DISCARD], 0, 0)
    read_counters(s)
    s.add("apr", 0, 0x5A, 0, 1, 10, 0, 20)
    s.idle(2400)
    read_counters(s)
    records = tb_run.run(s, "stats_saturation", timeout=3600)

    clear = next(access.cycle for access in records.apb()
                 if access.write and access.addr == ERR_COUNT[EV_APR_DISCARD])
    beats = [int(row[0]) for row in tb_run.trace(records.folder, "apr.txt")]
    assert len([cycle for cycle in beats if cycle < clear]) == 10 * 3 * length // 16
    saturated = counters(records)
    reads = [access for access in records.reads() if access.addr in ERR_COUNT]
    first = {ERR_COUNT.index(a.addr): a.data for a in reads[:8]}
    cleared = {ERR_COUNT.index(a.addr): a.data for a in reads[8:16]}
    assert first[EV_APR_DISCARD] == COUNTER_MAX
    assert first[EV_CMD_EMPTY] == 1
    assert cleared[EV_APR_DISCARD] == 0, "a write with no strobes did not clear the counter"
    assert cleared[EV_CMD_EMPTY] == 1, "clearing one counter cleared another"
    assert saturated[EV_APR_DISCARD] == len([cycle for cycle in beats if cycle > clear])
    irq = [a.data for a in records.reads() if a.addr == IRQ_STATUS][0]
    assert irq & (1 << (1 + EV_APR_DISCARD)) and irq & (1 << (1 + EV_CMD_EMPTY))


@long_run
def test_top_stats_counter_clear_in_stream():
    # A clear in the middle of a stream of discarded a-priori beats, one a
    # cycle, then a read at once. The event of the clearing write's cycle
    # counts, and the read data is taken in the first cycle of the access, so
    # the read returns one event for every cycle from the write's to the one
    # before that first cycle.
    s = setup({}, 1008)
    s.add("sector")
    s.add("wait_gate", 20000)
    s.add("apr", 0, 0x5B, 0, 7, 10, 0, 20)
    s.idle(60)
    s.write_expect(ERR_COUNT[EV_APR_DISCARD], 0)
    s.read(ERR_COUNT[EV_APR_DISCARD])
    s.idle(300)
    records = tb_run.run(s, "stats_clear_in_stream")

    write = next(a.cycle for a in records.apb()
                 if a.write and a.addr == ERR_COUNT[EV_APR_DISCARD])
    read = next(a for a in records.reads() if a.addr == ERR_COUNT[EV_APR_DISCARD])
    beats = {int(row[0]) for row in tb_run.trace(records.folder, "apr.txt")}
    assert all(cycle in beats for cycle in range(write - 30, read.cycle + 1)), \
        "the a-priori stream was not continuous around the clear"
    assert read.data == read.cycle - write - 1, \
        f"read {read.data} at cycle {read.cycle} after the clear at {write}"


@long_run
def test_top_stats_sync_retries():
    # Every reader is inverted over the mark, so the first mark window closes
    # empty and the one re-acquisition the zone allows is made. The detector
    # finds the postamble's 2T run, no mark follows it, and the sector ends
    # with sync_fail when read gate falls.
    fmt = Format(sync_window=16)
    words = tb_run.zone_words(ONE_TRACK, fmt)
    words[0] |= 1 << 28
    s = Script().set("seed", 7).set("snr", 99).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, fmt, 512)
    tb_run.program_zone(s, 0, words)
    s.set("dropout_reader", 7).set("dropout_at", -16).set("dropout_len", 16)
    s.set("dropout_gain", -1)
    lay_sector(s, 0x85, 512, first=True)
    s.add("wait_gate", 40000)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, 1 << 8, reads=500)
    tb_run.read_status(s, 1)
    read_counters(s)
    records = tb_run.run(s, "stats_sync_retries")

    (record,) = tb_run.status_records(records)
    assert record[0] & SYNC_FAIL, f"status {record[0]:08x}"
    assert record[2] >> 24 == 1, f"sync_retries in {record[2]:08x}"
    result = tb_run.model_top().run(records.folder)
    compare_with_model(records)
    check_counters(records, result)
