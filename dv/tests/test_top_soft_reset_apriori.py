"""A datapath soft reset written while a sector waits for the a-priori data of
its next iteration, from the cycles right after the pass it waits behind.

The soft reset aborts every sector and may be written at any time, with APB
transfers served throughout (interface document, datapath soft reset), so
none of these runs may stop on an assertion. Each soft reset must complete:
CTRL.soft_reset and the busy bit fall, the epoch advances and the
soft-reset-done bit is set. A-priori beats of the old epoch sent after it are
dropped and counted in ERR_COUNT5 (streams document), and the sector after it
runs every pass as the model has it.
"""

import pytest

from test_top_apriori_start import read_records
from test_top_onetrack import lay_sector, nbr_addr, push_sector_command, sector, tb_run
from test_top_twotrack import PASS_FIRST, PASS_ITER, RUN_TIMEOUT, check_status, check_with_model
from tb_run import Format, Script
from tb_regs import (APR_DISCARD, BLOCK_STATUS, CTRL, CTRL_ENABLE, CTRL_SOFT_RESET,
                     IRQ_SOFT_RESET_DONE, IRQ_STATUS, PREPARED)

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = 0, 1, 2
MODES = (ONE_TRACK, TWO_TRACKS, THREE_TRACKS)
MODE_NAMES = ("onetrack", "twotrack", "threetrack")
DATA_LEN = 288
SNR_DB = 24
APR_RANDOM = 3
APR_MAGNITUDE = 60
# The answers of the sector after the soft reset, and the first answer of a
# sector that is cut while it waits for its second, come this many cycles
# after the pass they follow
APR_DELAY = 16

# wait_pass returns so that the next command starts in cycle T + 2, T being
# the edge that took the pass's last final beat. An APB transfer is recorded
# at its PREADY edge, two edges after its setup phase.
FIRST_START = 2
APB_RECORD_DELAY = 2
# Setup phase of the CTRL write, in cycles after T
OFFSETS = (2, 3, 5, 40)

BUSY = 0x1
EPOCH_SHIFT = 2
EPOCH_MASK = 0x3 << EPOCH_SHIFT
SOFT_RESET_LIMIT = 20000
PASS_LIMIT = 40000
# Cycles from a pass's last beat to its status record being in the queue, with
# room to spare
RECORD_SETTLE = 100


def tracks_of(mode):
    return (1 << (mode + 1)) - 1


def beats(mode, data_len=DATA_LEN):
    return (mode + 1) * data_len // 16


def setup(seed, modes):
    s = Script().set("seed", seed).set("snr", SNR_DB).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), DATA_LEN)
    for mode in modes:
        tb_run.program_zone(s, mode, tb_run.zone_words(mode))
    return s


def answer(s, index, tag, epoch, mode, iterations):
    """Register the answers to every pass of a sector but its last."""
    for number in range(iterations):
        if number == 0:
            s.add("apr_answer", index, tag, epoch, tracks_of(mode), APR_DELAY, APR_RANDOM,
                  APR_MAGNITUDE)
        else:
            s.add("apr_answer_iteration", index, tag, epoch, tracks_of(mode), number,
                  APR_DELAY, APR_RANDOM, APR_MAGNITUDE)


def soft_reset(s, offset):
    """The CTRL write with its setup phase offset cycles after the edge that
    took the awaited pass's last beat, then the registers that show the soft
    reset done, read in the first cycle after it."""
    assert offset >= FIRST_START
    if offset > FIRST_START:
        s.idle(offset - FIRST_START)
    s.write_expect(CTRL, CTRL_ENABLE | CTRL_SOFT_RESET)
    s.add("wait_soft_reset", SOFT_RESET_LIMIT)
    s.read(CTRL).read(BLOCK_STATUS).read(IRQ_STATUS).read(APR_DISCARD)


def late_answer(s, index, tag, mode):
    """The decoder, not reset, answers the cut sector with the old epoch."""
    s.add("apr", index, tag, 0, tracks_of(mode), 1, APR_RANDOM, APR_MAGNITUDE)
    s.idle(2 * beats(mode) + 20)
    s.read(APR_DISCARD)


def next_sector(s, index, tag, mode, iterations):
    """A sector after the soft reset, in epoch 1, answered after every pass but
    its last, and its records read once its last pass is out."""
    answer(s, index, tag, 1, mode, iterations)
    sector(s, tag, DATA_LEN, first=True, mode=mode, iterations=iterations)
    s.wait_pass(tag, 1, tracks_of(mode), iterations, PASS_LIMIT)
    s.idle(RECORD_SETTLE)
    read_records(s, iterations + 1)
    s.read(APR_DISCARD)


def pass_end(records, tag, epoch, mode, pass_, iteration):
    """Cycle of the pass's last final beat, after checking that every track
    closed its final packet once."""
    ends = [b for b in records.llr() if (b.tag, b.epoch, b.pass_, b.iteration)
            == (tag, epoch, pass_, iteration) and b.final and b.last and not b.abort]
    assert sorted(b.track for b in ends) == list(range(mode + 1)), \
        f"final beats of tag {tag:#x} pass {pass_} iteration {iteration}: {ends}"
    return max(b.cycle for b in ends)


def soft_reset_write(records):
    writes = [a for a in records.apb() if a.write and a.addr == CTRL and a.data & CTRL_SOFT_RESET]
    assert len(writes) == 1, f"soft reset writes {writes}"
    assert writes[0].slverr == 0
    return writes[0].cycle


def clear_cycle(records, write):
    clears = [int(row[0]) for row in tb_run.trace(records.folder, "clear.txt")]
    assert len(clears) == 1, f"clears in cycles {clears}"
    assert clears[0] > write, f"clear in cycle {clears[0]}, soft reset written in {write}"
    return clears[0]


def first_read_after(records, addr, cycle):
    found = [r for r in records.reads(addr) if r.cycle > cycle]
    assert found, f"no read of {addr:#06x} after cycle {cycle}"
    return found[0]


def check_soft_reset_done(records, clear):
    """The first accesses after the clear see the soft reset finished: enable
    kept, soft_reset and busy clear, epoch 1, the done bit set, and nothing
    discarded yet, because no a-priori beat was sent before."""
    ctrl = first_read_after(records, CTRL, clear).data
    status = first_read_after(records, BLOCK_STATUS, clear).data
    irq = first_read_after(records, IRQ_STATUS, clear).data
    discarded = first_read_after(records, APR_DISCARD, clear).data & 0xFFFF
    assert ctrl & 0x7 == CTRL_ENABLE, f"CTRL {ctrl:#x} after the soft reset"
    assert status & (BUSY | EPOCH_MASK) == 1 << EPOCH_SHIFT, \
        f"BLOCK_STATUS {status:#x} after the soft reset"
    assert irq & IRQ_SOFT_RESET_DONE, f"IRQ_STATUS {irq:#x} after the soft reset"
    assert discarded == 0, f"ERR_COUNT5 {discarded} before any a-priori beat"


def check_late_answer(records, tag, mode, write, clear):
    """Every beat of the old epoch's late answer is taken after the clear and
    counted, and nothing is counted after them."""
    late = [int(row[0]) for row in tb_run.trace(records.folder, "apr.txt")
            if (int(row[1]), int(row[2])) == (tag, 0) and int(row[0]) > write]
    assert len(late) == beats(mode), f"{len(late)} old-epoch a-priori beats of {beats(mode)}"
    assert min(late) > clear, f"old-epoch beat in cycle {min(late)}, clear in {clear}"
    counts = [r.data & 0xFFFF for r in records.reads(APR_DISCARD) if r.cycle > clear]
    assert len(counts) == 3, f"ERR_COUNT5 read {len(counts)} times after the clear"
    assert counts[1:] == [beats(mode)] * (len(counts) - 1), \
        f"ERR_COUNT5 {counts} after the clear, {beats(mode)} old-epoch beats sent"


def check_next_sector(records, tag, mode, iterations):
    """Every pass of the sector after the soft reset: packets of every track,
    its a-priori beats all taken, and a clean record for each pass."""
    llr = [b for b in records.llr() if b.tag == tag and b.epoch == 1]
    for number in range(iterations + 1):
        pass_ = PASS_ITER if number else PASS_FIRST
        for track in range(mode + 1):
            tb_run.check_packets(llr, tag, 1, track, DATA_LEN, pass_, number,
                                 windows=tb_run.track_windows(DATA_LEN, mode, track))
    taken = [row for row in tb_run.trace(records.folder, "apr.txt")
             if (int(row[1]), int(row[2])) == (tag, 1)]
    assert len(taken) == iterations * beats(mode), \
        f"{len(taken)} a-priori beats of epoch 1 taken of {iterations * beats(mode)}"
    status = tb_run.status_records(records)
    assert len(status) == iterations + 1, f"{len(status)} status records read"
    for number, record in enumerate(status):
        assert any(record), f"status record {number + 1} missing"
        check_status(record, tag, DATA_LEN, PASS_ITER if number else PASS_FIRST, number,
                     epoch=1)


def check_old_epoch_closed(records, clear):
    """Every packet of the old epoch is closed, and nothing of it leaves after
    the clear. A closing beat of the soft reset carries zero LLRs and both
    flags, after a beat that left its packet open."""
    old = [b for b in records.llr() if b.epoch == 0]
    assert all(b.cycle <= clear for b in old), "old-epoch beat after the clear"
    groups, left_open = tb_run.packets(old)
    assert not left_open, f"old-epoch packets left open: {sorted(left_open)}"
    for packet_list in groups.values():
        for packet in packet_list:
            closing = packet[-1]
            if closing.abort and len(packet) > 1 and not packet[-2].abort:
                assert closing.final and not any(closing.llrs), f"closing beat {closing}"


def run_case(name, script, checks):
    records = tb_run.run(script, name, timeout=RUN_TIMEOUT)
    checks(records)
    check_with_model(records, epoch=1)


# Directed case: one sector, cut while it waits for its first answer

@pytest.mark.parametrize("offset", OFFSETS, ids=[f"T+{offset}" for offset in OFFSETS])
@pytest.mark.parametrize("iterations", (1, 2, 3), ids=lambda n: f"iter{n}")
@pytest.mark.parametrize("mode", MODES, ids=MODE_NAMES)
def test_top_soft_reset_waiting_first_answer(mode, iterations, offset):
    """A sector with no neighbor fetch and no hold sends its first pass with
    TREADY always high, and the CTRL write that starts the soft reset has its
    setup phase offset cycles after the edge that took the pass's last beat,
    before the decoder has answered. The sector sends nothing more. The
    decoder then answers it in the old epoch, and a sector with the same tag,
    mode and iterations follows in epoch 1."""
    tag = 0x40 + 0x10 * mode + 4 * (iterations - 1) + OFFSETS.index(offset)
    seed = 900 + 16 * mode + 4 * iterations + OFFSETS.index(offset)
    s = setup(seed, (mode,))
    lay_sector(s, tag, DATA_LEN, first=True, mode=mode, zone=mode, iterations=iterations,
               flags=0)
    s.wait_pass(tag, 0, tracks_of(mode), 0, PASS_LIMIT)
    soft_reset(s, offset)
    late_answer(s, 0, tag, mode)
    next_sector(s, 1, tag, mode, iterations)

    def checks(records):
        end = pass_end(records, tag, 0, mode, PASS_FIRST, 0)
        write = soft_reset_write(records)
        assert write == end + offset + APB_RECORD_DELAY, \
            f"soft reset recorded in cycle {write}, first pass ended in {end}"
        clear = clear_cycle(records, write)
        cut = [b for b in records.llr() if b.epoch == 0]
        assert all(b.pass_ == PASS_FIRST for b in cut), "the cut sector sent an iteration"
        assert max(b.cycle for b in cut) == end, "the cut sector sent a beat after its pass"
        check_soft_reset_done(records, clear)
        check_late_answer(records, tag, mode, write, clear)
        check_next_sector(records, tag, mode, iterations)

    run_case(f"soft_reset_apriori_{MODE_NAMES[mode]}_{iterations}_{offset}", s, checks)


# A sector cut while it waits for its second answer

@pytest.mark.parametrize("iterations", (2, 3), ids=lambda n: f"iter{n}")
@pytest.mark.parametrize("mode", MODES, ids=MODE_NAMES)
def test_top_soft_reset_waiting_second_answer(mode, iterations):
    """As above, but the sector is answered after its first pass and runs
    iteration 1, and the soft reset's setup phase is in the second cycle
    after the edge that took iteration 1's last beat, while the sector waits
    for the a-priori data of iteration 2."""
    tag = 0x80 + 0x10 * mode + iterations
    seed = 960 + 4 * mode + iterations
    s = setup(seed, (mode,))
    s.add("apr_answer", 0, tag, 0, tracks_of(mode), APR_DELAY, APR_RANDOM, APR_MAGNITUDE)
    lay_sector(s, tag, DATA_LEN, first=True, mode=mode, zone=mode, iterations=iterations,
               flags=0)
    s.wait_pass(tag, 0, tracks_of(mode), 1, PASS_LIMIT)
    soft_reset(s, FIRST_START)
    late_answer(s, 0, tag, mode)
    next_sector(s, 1, tag, mode, iterations)

    def checks(records):
        end = pass_end(records, tag, 0, mode, PASS_ITER, 1)
        write = soft_reset_write(records)
        assert write == end + FIRST_START + APB_RECORD_DELAY, \
            f"soft reset recorded in cycle {write}, iteration 1 ended in {end}"
        clear = clear_cycle(records, write)
        cut = [b for b in records.llr() if b.epoch == 0]
        for track in range(mode + 1):
            tb_run.check_packets(cut, tag, 0, track, DATA_LEN, PASS_ITER, 1,
                                 windows=tb_run.track_windows(DATA_LEN, mode, track))
        assert not [b for b in cut if b.pass_ == PASS_ITER and b.iteration > 1], \
            "the cut sector sent iteration 2"
        assert max(b.cycle for b in cut) == end, "the cut sector sent a beat after iteration 1"
        answered = [int(row[0]) for row in tb_run.trace(records.folder, "apr.txt")
                    if (int(row[1]), int(row[2])) == (tag, 0) and int(row[0]) < write]
        assert len(answered) == beats(mode), \
            f"{len(answered)} beats of the first answer taken of {beats(mode)}"
        check_soft_reset_done(records, clear)
        check_late_answer(records, tag, mode, write, clear)
        check_next_sector(records, tag, mode, iterations)

    run_case(f"soft_reset_apriori_second_{MODE_NAMES[mode]}_{iterations}", s, checks)


# Four sectors of mixed modes in flight, one of them waiting for its answer

# (tag, data_len, mode, iterations). The first ends its first pass first, and
# waits for its answer while the others are still detected.
IN_FLIGHT = [(0xC0, 288, TWO_TRACKS, 2), (0xC1, 192, ONE_TRACK, 0),
             (0xC2, 288, THREE_TRACKS, 1), (0xC3, 480, ONE_TRACK, 1)]
LATE_OFFSET = 130


def test_top_soft_reset_waiting_with_sectors_in_flight():
    """Four sectors back to back, the first with two iterations. The soft
    reset's setup phase is 130 cycles after the edge that took the first
    sector's last first-pass beat, while it waits for its answer and a later
    sector's first pass is still running, so the drain lasts well past the
    waiting sector's abort. Every old-epoch packet is closed and nothing of
    it leaves after the clear. Then the waiting sector's late answer is
    dropped and counted, and a sector with its tag, mode and iterations runs
    in epoch 1."""
    waiting, _, waiting_mode, iterations = IN_FLIGHT[0]
    s = setup(980, (ONE_TRACK, TWO_TRACKS, THREE_TRACKS))
    tb_run.lay_sectors(s, [(length, nbr_addr(tag)) for tag, length, _, _ in IN_FLIGHT])
    for tag, length, mode, count in IN_FLIGHT:
        push_sector_command(s, tag, length, mode=mode, zone=mode, iterations=count)
    s.write_expect(CTRL, CTRL_ENABLE)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.wait_pass(waiting, 0, tracks_of(waiting_mode), 0, PASS_LIMIT)
    soft_reset(s, LATE_OFFSET)
    late_answer(s, 0, waiting, waiting_mode)
    next_sector(s, len(IN_FLIGHT), waiting, waiting_mode, iterations)

    def checks(records):
        end = pass_end(records, waiting, 0, waiting_mode, PASS_FIRST, 0)
        write = soft_reset_write(records)
        assert write == end + LATE_OFFSET + APB_RECORD_DELAY, \
            f"soft reset recorded in cycle {write}, first pass ended in {end}"
        clear = clear_cycle(records, write)
        old = [b for b in records.llr() if b.epoch == 0]
        running = [tag for tag, _, mode, _ in IN_FLIGHT[1:]
                   if len({b.track for b in old if b.tag == tag and b.pass_ == PASS_FIRST
                           and b.final and b.last and not b.abort and b.cycle < write})
                   < mode + 1]
        assert running, "every first pass was complete when the soft reset was written"
        assert not [b for b in old if b.tag == waiting and b.pass_ != PASS_FIRST], \
            "the waiting sector sent an iteration"
        check_old_epoch_closed(records, clear)
        check_soft_reset_done(records, clear)
        check_late_answer(records, waiting, waiting_mode, write, clear)
        check_next_sector(records, waiting, waiting_mode, iterations)
        print(f"soft reset written in cycle {write}, clear in {clear}, first passes running: "
              f"{[hex(tag) for tag in running]}")

    run_case("soft_reset_apriori_in_flight", s, checks)
