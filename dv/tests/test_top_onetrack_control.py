"""One-track mode under flow control, errors and resets: backpressure, neighbor
timing, sync failure, an empty command queue, resets in mid-traffic."""

import pytest

from test_top_onetrack import (check_sector, check_status, compare_with_model, finish_sectors,
                               lay_sector, long_run, nbr_addr, sector, setup, tb_run)
from tb_run import Format
from tb_regs import (BLOCK_STATUS, CTRL, CTRL_SOFT_RESET, ERR_COUNT, IRQ_CLEAR, IRQ_ENABLE,
                     IRQ_SOFT_RESET_DONE, IRQ_STATUS, NBR_IN_TIME)

IRQ_EVENT = [1 << (1 + e) for e in range(8)]
READY_ALWAYS, READY_RANDOM, READY_PERIODIC = range(3)
APB_RECORD_DELAY = 3

# A 1024-bit preamble gives the decoder a TREADY-low allowance of 259 cycles,
# far more than the 160-bit minimum format
BACKPRESSURE_FORMAT = Format(preamble_len=1024)


def first_word_cycle(records, bit):
    """Cycle in which the block samples the ADC word whose lane 0 reaches the bit."""
    return next(c for c, p in tb_run.positions(records) if p >= bit)


def read_rows(records, name):
    return list(tb_run.trace(records.folder, name))


def check_event_interrupt(s, bit):
    """The sticky event bit is set, drives o_irq once enabled, and clears. It
    is checked at the end of a run so that the sectors keep their timing."""
    s.expect(IRQ_STATUS, bit, bit)
    s.add("irq_expect", 0)
    s.write_expect(IRQ_ENABLE, bit)
    s.add("irq_expect", 1)
    s.write_expect(IRQ_CLEAR, bit)
    s.add("irq_expect", 0)
    s.expect(IRQ_STATUS, 0, bit)


@long_run
def test_top_onetrack_llr_backpressure():
    # No sector follows, so no low read gate adds to the allowance
    fmt = BACKPRESSURE_FORMAT
    allowance = tb_run.tready_allowance(fmt)
    patterns = {
        "free": (),
        "random": (READY_RANDOM, 30, 0),
        "periodic": (READY_PERIODIC, 3, 17),
        "hold": (),
    }
    runs, holds = {}, []
    for name, ready in patterns.items():
        s = setup(fmt=fmt, data_len=1008, snr=18, seed=21)
        if ready:
            s.add("llr_ready", *ready)

        # The hold follows the first beat, with the rest of window 0 behind it
        if name == "hold":
            holds.append(tb_run.hold_llr(s, 0x51, 1, allowance, 1008, 1))
        lay_sector(s, 0x51, 1008, preamble=fmt.preamble_len)
        finish_sectors(s, 1008 // 16, 1, limit=200000)
        # One initial state for every run, so that only TREADY differs
        runs[name] = tb_run.run(s, f"onetrack_ready_{name}", seed="onetrack_ready")

    # A beat of the open packet waited through the whole allowance
    print(tb_run.check_llr_holds(runs["hold"], holds))
    for hold, start, _, waited in tb_run.hold_outcomes(runs["hold"].folder, holds):
        assert waited == hold.cycles, \
            f"a beat waited in {waited} of {hold.cycles} cycles from {start}"
    cycles = [b.cycle for b in runs["hold"].llr()]
    assert max(b - a for a, b in zip(cycles, cycles[1:])) > allowance

    # Both patterns stalled beats
    for name in ("random", "periodic"):
        waited = sum(last - first + 1 for first, last, _, _ in tb_run.llr_waits(runs[name].folder))
        print(f"{name} pattern: beats waited {waited} cycles in all")
        assert waited, f"{name}: no beat waited on TREADY"

    # Stalls change timing and never values. The random and periodic patterns
    # go far past the contract's allowance, which one track can absorb.
    reference = [(b.step, b.llrs) for b in runs["free"].llr()]
    for name, records in runs.items():
        tb_run.check_packets(records.llr(), 0x51, 0, 0, 1008)
        check_status(tb_run.status_records(records)[0], 0x51, 1008)
        assert [(b.step, b.llrs) for b in records.llr()] == reference, name
    for records in runs.values():
        compare_with_model(records)


@long_run
@pytest.mark.parametrize("latency, in_time", [(4, True), (2500, False)])
def test_top_onetrack_neighbor_timing(latency, in_time):
    s = setup(data_len=512, snr=99, seed=33)
    s.set("axi_lat_min", latency).set("axi_lat_max", latency + 3)
    sector(s, 0x61, 512, first=True)
    finish_sectors(s, 512 // 16, 1, limit=200000)
    records = tb_run.run(s, f"onetrack_nbr_{latency}")

    # One INCR burst of 16-byte beats from the command's address, ID 0
    ar = read_rows(records, "axi_ar.txt")
    r = read_rows(records, "axi_r.txt")
    assert [(int(row[1]), int(row[2], 16), int(row[3]), int(row[4]), int(row[5]))
            for row in ar] == [(0, nbr_addr(0x61), 512 // 128 - 1, 4, 1)]
    assert len(r) == 512 // 128

    # The stimulus is early or late as the parameter says: the last beat in
    # before the sync mark starts, or after the last data word
    media = records.media()[(0, 1)]
    mark_start = media["data_start"] - tb_run.Format().sync_len
    last_beat = int(r[-1][0])
    if in_time:
        assert last_beat < first_word_cycle(records, mark_start)
    else:
        assert last_beat > first_word_cycle(records, media["data_start"] + 512)

    status = tb_run.status_records(records)[0]
    check_status(status, 0x61, 512)
    assert bool(status[0] & NBR_IN_TIME) == in_time

    # A late K stalls detection: no beat leaves before the R beat that
    # carries K's bit under the beat's last step
    for beat in records.llr():
        carrier = (beat.step + 15) // 128
        assert beat.cycle > int(r[carrier][0]), f"step {beat.step} left before K's beat {carrier}"
    compare_with_model(records)
    check_sector(records, 0, 0x61, 512)


@long_run
def test_top_onetrack_sync_fail():
    s = setup(data_len=256)

    # The media's mark is not the zone's, so the search window runs out
    s.set("sync_pattern", "5c4a")
    sector(s, 0x71, 256, first=True)
    s.idle(400)
    s.set("sync_pattern", "a3b5")
    sector(s, 0x72, 256)
    finish_sectors(s, 256 // 16, 2)
    s.expect(ERR_COUNT[1], 1)
    check_event_interrupt(s, IRQ_EVENT[tb_run.EVENT_SYNC_FAIL])
    records = tb_run.run(s, "onetrack_sync_fail")

    assert not [b for b in records.llr() if b.tag == 0x71], "LLRs from a sync-fail sector"
    status = tb_run.status_records(records)
    check_status(status[0], 0x71, 256, sync_fail=True)
    check_status(status[1], 0x72, 256)
    compare_with_model(records)
    check_sector(records, 1, 0x72, 256)


@long_run
def test_top_onetrack_empty_command_queue():
    s = setup(data_len=256)
    s.write_expect(CTRL, 0x1)
    s.set("nbr_addr", -1)
    s.add("sector")
    s.add("wait_gate", 40000)
    s.idle(100)
    s.expect(ERR_COUNT[0], 1)
    s.expect(BLOCK_STATUS, 0, 0xF << 8)
    sector(s, 0x81, 256, first=True)
    finish_sectors(s, 256 // 16, 1)
    s.expect(ERR_COUNT[0], 1)
    check_event_interrupt(s, IRQ_EVENT[tb_run.EVENT_CMD_EMPTY])
    records = tb_run.run(s, "onetrack_cmd_empty")

    assert all(b.tag == 0x81 for b in records.llr())
    status = tb_run.status_records(records)
    assert len(status) == 1
    check_status(status[0], 0x81, 256)
    compare_with_model(records)
    check_sector(records, 1, 0x81, 256)


def reset_cycles(records):
    """Cycles with i_rst_n low after the testbench's own reset at the start."""
    low = [row[0] for row in records.adc() if not row[1]]
    first_high = next(row[0] for row in records.adc() if row[1])
    return [c for c in low if c > first_high]


def soft_reset_start(records):
    """Cycle of the write that starts the soft reset. It takes effect at the
    edge the write is recorded at."""
    writes = [a.cycle for a in records.apb()
              if a.write and a.addr == CTRL and a.data & CTRL_SOFT_RESET]
    assert len(writes) == 1, f"soft reset writes in cycles {writes}"
    return writes[0]


def read_bursts(records):
    """(AR cycle, last R cycle) of every read burst. The memory answers in
    order, so the R beats are split among the bursts by their lengths."""
    beats = [int(row[0]) for row in read_rows(records, "axi_r.txt")]
    bursts, taken = [], 0
    for row in read_rows(records, "axi_ar.txt"):
        taken += int(row[3]) + 1
        bursts.append((int(row[0]), beats[taken - 1]))
    return bursts


def test_top_onetrack_hw_reset_mid_traffic():
    s = setup(data_len=1008)
    s.add("llr_ready", READY_PERIODIC, 1, 3)
    sector(s, 0x91, 1008, first=True)
    s.add("wait_llr", 8, 40000)
    s.reset(5)

    # First cycle after reset, then a clean sector with the zone still loaded
    s.expect(BLOCK_STATUS, 0)
    s.expect(CTRL, 0)
    s.add("llr_ready", READY_ALWAYS, 0, 0)
    sector(s, 0x92, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1, limit=80000, tag=0x92)
    records = tb_run.run(s, "onetrack_hw_reset")

    # The read's setup phase is the first cycle after reset, and the record
    # is taken at its third edge (one wait state)
    reset = reset_cycles(records)
    assert reset, "no reset in mid-traffic"
    first = next(a for a in records.apb() if a.cycle > reset[-1])
    assert (first.addr, first.cycle) == (BLOCK_STATUS, reset[-1] + APB_RECORD_DELAY)

    # The reset lands inside the first sector, of which nothing leaves after it
    before = [b for b in records.llr() if b.tag == 0x91]
    assert 8 <= len(before) < 1008 // 16, f"{len(before)} beats of the first sector"
    assert all(b.cycle < reset[0] for b in before)
    after = [b for b in records.llr() if b.tag == 0x92]
    tb_run.check_packets(after, 0x92, 0, 0, 1008)
    status = tb_run.status_records(records)
    assert len(status) == 1
    check_status(status[0], 0x92, 1008)
    check_sector_beats(records, after, 1, 1008)

    # Both sectors against the model, the cut one by the beats it sent before the
    # reset and the absence of its status record
    compare_with_model(records)


def test_top_onetrack_soft_reset_mid_traffic():
    s = setup(data_len=1008)
    s.add("llr_ready", READY_PERIODIC, 1, 3)
    sector(s, 0xA1, 1008, first=True)
    s.add("wait_llr", 8, 40000)
    s.write_expect(CTRL, 0x3)
    s.add("wait_soft_reset", 40000)

    # First cycle after the soft reset: new epoch, queues empty
    s.expect(BLOCK_STATUS, 1 << 2)
    s.add("llr_ready", READY_ALWAYS, 0, 0)
    sector(s, 0xA2, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1, limit=80000, tag=0xA2)
    s.expect(CTRL, 0x1)
    s.expect(IRQ_STATUS, IRQ_SOFT_RESET_DONE, IRQ_SOFT_RESET_DONE)
    records = tb_run.run(s, "onetrack_soft_reset")

    # The first access starts in the cycle after the clear
    clear = [int(row[0]) for row in read_rows(records, "clear.txt")]
    assert len(clear) == 1
    first = next(a for a in records.apb() if a.cycle > clear[0])
    assert (first.addr, first.cycle) == (BLOCK_STATUS, clear[0] + APB_RECORD_DELAY)

    # An extra beat closes the packet only if the last one sent left it open.
    # It carries zero LLRs and the step after the last beat, with first clear.
    beats = records.llr()
    before = [b for b in beats if b.tag == 0xA1]
    data_beats = [b for b in before if not b.abort]
    assert 8 <= len(data_beats) < 1008 // 16, f"{len(data_beats)} beats before the soft reset"
    assert all(b.epoch == 0 for b in before)
    closing = before[-1]
    assert closing.last == 1, "the interrupted packet was not closed"
    if closing.abort:
        assert len(before) == len(data_beats) + 1
        assert closing.final == 1 and not any(closing.llrs)
        assert before[-2].last == 0, "closing beat after a complete packet"
        assert (closing.first, closing.step, closing.track, closing.pass_) == \
            (0, before[-2].step + 16, before[-2].track, before[-2].pass_), \
            f"closing beat {closing} after {before[-2]}"
    after = [b for b in beats if b.tag == 0xA2]
    assert all(b.epoch == 1 for b in after)
    tb_run.check_packets(after, 0xA2, 1, 0, 1008)
    status = tb_run.status_records(records)
    assert len(status) == 1
    assert status[0][0] & 0xFF == 0xA2 and (status[0][0] >> 8) & 3 == 1
    compare_with_model(records, epoch=1)
    check_sector_beats(records, after, 1, 1008)


def check_sector_beats(records, beats, index, data_len):
    llrs = [x for b in sorted(beats, key=lambda b: b.step) for x in b.llrs]
    bits = records.media()[(index, 1)]["bits"]
    errors = tb_run.bit_errors(llrs[:data_len], bits)
    assert not errors, f"sector {index}: {len(errors)} bit errors, first at {errors[:8]}"


@long_run
def test_top_onetrack_random_initial_state():
    s = setup(data_len=512, snr=99, seed=44)
    sector(s, 0xB1, 512, first=True)
    finish_sectors(s, 512 // 16, 1)
    records = tb_run.run(s, "onetrack_rand_init", seed=12345)
    check_status(tb_run.status_records(records)[0], 0xB1, 512)
    compare_with_model(records)
    check_sector(records, 0, 0xB1, 512)


@long_run
def test_top_onetrack_soft_reset_fetch_outstanding():
    # Slow memory so that K's fetch is still open when the soft reset starts,
    # and an a-priori packet arriving during the drain
    s = setup(data_len=1008, seed=45)
    s.set("max_cycles", 20000)
    s.set("axi_lat_min", 150).set("axi_lat_max", 200)
    sector(s, 0xC1, 1008, first=True)
    s.add("apr", 0, 0xC1, 0, 1, 0, 0, 20)
    s.set("apr_gap", 50)
    s.write_expect(CTRL, 0x3)
    s.add("wait_soft_reset", 10000)
    s.expect(BLOCK_STATUS, 1 << 2)

    # The next sector must see only its own K
    s.set("axi_lat_min", 4).set("axi_lat_max", 8).set("apr_gap", 0)
    sector(s, 0xC2, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1, limit=80000, tag=0xC2)
    s.idle(2000)
    records = tb_run.run(s, "onetrack_soft_reset_fetch")

    # Every burst's data was taken, none was left hanging
    ar = read_rows(records, "axi_ar.txt")
    r = read_rows(records, "axi_r.txt")
    assert len(r) == sum(int(row[3]) + 1 for row in ar)
    assert len(read_rows(records, "apr.txt")) == 1008 // 16

    # K's burst had its address taken and its last beat still to come when
    # the soft reset started, and the clear waited for that beat
    start = soft_reset_start(records)
    bursts = read_bursts(records)
    open_bursts = [(address, last) for address, last in bursts if address <= start < last]
    assert open_bursts, f"no fetch open at the soft reset in cycle {start}, bursts {bursts}"
    clear = [int(row[0]) for row in read_rows(records, "clear.txt")]
    assert len(clear) == 1
    assert clear[0] > max(last for _, last in open_bursts)

    # The a-priori packet was taken during the drain, from the cycle of the
    # reset's write to before the clear
    apr_cycles = [int(row[0]) for row in read_rows(records, "apr.txt")]
    assert start <= min(apr_cycles) and max(apr_cycles) < clear[0], \
        f"a-priori beats in cycles {min(apr_cycles)} to {max(apr_cycles)}, drain {start} to {clear[0]}"

    after = [b for b in records.llr() if b.tag == 0xC2]
    assert all(b.epoch == 1 for b in after)
    tb_run.check_packets(after, 0xC2, 1, 0, 1008)
    check_sector_beats(records, after, 1, 1008)
    status = tb_run.status_records(records)
    assert status[0][0] & NBR_IN_TIME


@long_run
def test_top_onetrack_neighbor_error_response():
    s = setup(data_len=512, snr=99, seed=46)
    s.add("axi_error", 1)
    sector(s, 0xD1, 512, first=True)
    finish_sectors(s, 512 // 16, 1)
    s.expect(ERR_COUNT[4], 1)
    records = tb_run.run(s, "onetrack_nbr_error")

    # One 128-bit beat of K carries 128 data bits, none of which may add ITI
    status = tb_run.status_records(records)[0]
    check_status(status, 0xD1, 512)
    assert status[3] & 0xFFFF == 128
    r = read_rows(records, "axi_r.txt")
    assert int(r[1][3]) == 2
    tb_run.check_packets(records.llr(), 0xD1, 0, 0, 512)
    compare_with_model(records)
