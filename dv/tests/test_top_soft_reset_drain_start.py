"""A-priori beats around the first cycle of a soft reset's drain."""

import pytest

from test_top_onetrack import lay_sector, tb_run
from test_top_soft_reset_apriori import (PASS_LIMIT, SOFT_RESET_LIMIT, check_old_epoch_closed,
                                         first_read_after, pass_end)
from test_top_twotrack import RUN_TIMEOUT, check_with_model
from tb_run import Format, Script
from tb_regs import (APR_DISCARD, BLOCK_STATUS, CTRL, CTRL_ENABLE, CTRL_SOFT_RESET,
                     IRQ_CLEAR, IRQ_SOFT_RESET_DONE, IRQ_STATUS, STATUS_LEVEL)

PASS_FIRST = 0
BUSY = 0x1
EPOCH_SHIFT = 2
EPOCHS = 4
APR_RANDOM = 3
APR_MAGNITUDE = 60
# A packet that no sector waits for follows the one under test back to back,
# so a beat is offered in every cycle after that one's last beat
FOLLOWING_TAG = 202

# An APB transfer is recorded at its PREADY edge, two cycles after the setup
# phase in the cycle its command starts. The apr command offers beat 0 one
# cycle before c + D, c being the cycle it is given in and D its delay.
APB_RECORD_DELAY = 2
APR_OFFER_LEAD = 1
# Cycles between the apr commands and the CTRL write, enough for a delay that
# puts every beat of a six-beat packet before the write
WRITE_IDLE = 6
# Cycles after the soft reset for the held beats to be taken and counted
SETTLE = 60


def wait_stretches(records):
    """First cycle of every stretch in which an a-priori beat waited for
    TREADY, by its last cycle. A beat that waited is taken in the cycle after
    its stretch."""
    return {int(row[1]): int(row[0]) for row in tb_run.trace(records.folder, "apr_wait.txt")}


def apriori_beats(records):
    """(cycle, tag, epoch, tlast) of every a-priori handshake in order."""
    return [(int(row[0]), int(row[1]), int(row[2]), int(row[5]))
            for row in tb_run.trace(records.folder, "apr.txt")]


def drain_problems(records, where, write, clear, packet, following, beat, counted):
    """What goes wrong around one soft reset, as text. The packet under test
    has its beat number beat offered in the drain's first cycle, write + 1,
    and the beats ahead of it taken before. A packet in progress then is
    taken up to its TLAST, uncounted, and no beat is taken after that up to
    and including the clear cycle. counted is the rise of ERR_COUNT5 the
    interface requires over the case, its reads before the packet and after
    the held beats were taken."""
    problems = []
    waits = wait_stretches(records)
    total = len(packet)

    def offered(cycle):
        return waits.get(cycle - 1, cycle)

    # Placement of the write against the beats
    ahead = [b for b in packet if b[0] <= write]
    if len(ahead) != beat:
        problems.append(f"{where}: {len(ahead)} beats taken by the write's PREADY cycle "
                        f"{write}, wanted {beat}")
    elif beat and ahead[-1][0] != write:
        problems.append(f"{where}: beat {beat - 1} taken in cycle {ahead[-1][0]}, not in the "
                        f"write's PREADY cycle {write}")
    rest = packet[len(ahead):] if beat < total else following
    if rest and offered(rest[0][0]) != write + 1:
        problems.append(f"{where}: the beat after the write offered in cycle "
                        f"{offered(rest[0][0])}, not in the drain's first cycle {write + 1}")

    # The packet in progress, then TREADY low through the clear
    in_progress = 0 < len(ahead) < total and not ahead[-1][3]
    drained = [b for b in packet if write < b[0] <= clear]
    if in_progress:
        if len(drained) != total - len(ahead) or not drained[-1][3]:
            problems.append(f"{where}: {len(drained)} beats of the packet in progress taken in "
                            f"the drain, wanted its {total - len(ahead)} up to TLAST")
        end = drained[-1][0] if drained else write
    else:
        if drained:
            problems.append(f"{where}: no packet in progress, but {len(drained)} beats taken "
                            f"in the drain from cycle {drained[0][0]}")
        end = write
    held = [b for b in packet + following if end < b[0] <= clear]
    if held:
        problems.append(f"{where}: {len(held)} beats taken from cycle {held[0][0]}, after "
                        f"{'the packet in progress ended' if in_progress else 'the write'} "
                        f"in {end} and up to the clear in {clear}")
    waiting = [(first, last) for last, first in waits.items() if first == end + 1]
    if not waiting or waiting[0][1] < clear:
        problems.append(f"{where}: no beat waiting for TREADY from cycle {end + 1} through "
                        f"the clear in {clear}, stretches {waiting}")

    # Everything held is taken after the clear
    inside = [b for b in packet + following if write < b[0] <= clear]
    after = [b for b in packet + following if b[0] > clear]
    if len(ahead) + len(inside) + len(after) != total + len(following):
        problems.append(f"{where}: {len(ahead)} beats before the write, {len(inside)} in the "
                        f"drain and {len(after)} after the clear, of "
                        f"{total + len(following)} sent")

    # Counting
    reads = [r for r in records.reads(APR_DISCARD) if r.cycle < packet[0][0]]
    final = [r for r in records.reads(APR_DISCARD) if r.cycle > clear]
    if not reads or not final:
        problems.append(f"{where}: ERR_COUNT5 not read before and after")
    else:
        rise = (final[0].data - reads[-1].data) & 0xFFFF
        if rise != counted:
            problems.append(f"{where}: ERR_COUNT5 rose by {rise} ({reads[-1].data & 0xFFFF} to "
                            f"{final[0].data & 0xFFFF}), wanted {counted}")
    return problems


def done_problems(records, where, clear, epoch):
    """The first reads after the clear see the soft reset finished."""
    ctrl = first_read_after(records, CTRL, clear).data
    status = first_read_after(records, BLOCK_STATUS, clear).data
    irq = first_read_after(records, IRQ_STATUS, clear).data
    problems = []
    if ctrl & 0x7 != CTRL_ENABLE:
        problems.append(f"{where}: CTRL {ctrl:#x} after the soft reset")
    if status & (BUSY | 0x3 << EPOCH_SHIFT | STATUS_LEVEL) != epoch << EPOCH_SHIFT:
        problems.append(f"{where}: BLOCK_STATUS {status:#x} after the soft reset, wanted epoch "
                        f"{epoch}, not busy and an empty status queue")
    if not irq & IRQ_SOFT_RESET_DONE:
        problems.append(f"{where}: IRQ_STATUS {irq:#x} after the soft reset")
    return problems


def soft_reset_cycles(records):
    """(write, clear) of every soft reset, the write's PREADY cycle and the
    clear cycle, after checking that each write has one clear after it."""
    writes = [a.cycle for a in records.apb()
              if a.write and a.addr == CTRL and a.data & CTRL_SOFT_RESET]
    clears = [int(row[0]) for row in tb_run.trace(records.folder, "clear.txt")]
    assert len(clears) == len(writes), f"soft resets written in {writes}, clears in {clears}"
    for write, clear in zip(writes, clears):
        assert clear > write, f"clear in cycle {clear}, soft reset written in {write}"
    return list(zip(writes, clears))


def soft_reset(s):
    s.write_expect(CTRL, CTRL_ENABLE | CTRL_SOFT_RESET)
    s.add("wait_soft_reset", SOFT_RESET_LIMIT)
    s.read(CTRL).read(BLOCK_STATUS).read(IRQ_STATUS)
    s.write_expect(IRQ_CLEAR, IRQ_SOFT_RESET_DONE)
    s.idle(SETTLE)
    s.read(APR_DISCARD)


# An idle block, with no sector waiting

IDLE_TAG = 201
IDLE_DATA_LEN = 96
IDLE_BEATS = IDLE_DATA_LEN // 16
# Beat of the packet offered in the drain's first cycle. At 0 the packet
# starts there, and at 6 it has ended in the write's PREADY cycle.
IDLE_PLACES = tuple(range(IDLE_BEATS + 1))


def idle_delay(beat):
    """Delay of the apr commands that puts beat number beat in the drain's
    first cycle, the one after the write's PREADY cycle."""
    return WRITE_IDLE + APB_RECORD_DELAY + 1 + APR_OFFER_LEAD - beat


def idle_counted(beat):
    """ERR_COUNT5's rise over one case: the beats taken before the drain, then
    every beat held through the soft reset, which carries the old epoch."""
    held_packet = IDLE_BEATS if beat == 0 else 0
    return beat + held_packet + IDLE_BEATS


def test_top_soft_reset_drain_start_idle():
    """A six-beat a-priori packet that no sector waits for, sent back to back
    from just before a CTRL write that starts a soft reset, with the drain's
    first cycle at each of its beats in turn, and at the beat after its last.
    Each case runs at the next epoch, so the last three wrap round to epochs
    0 to 2 again. The beats taken before the drain are counted, the rest of
    the packet is taken in the drain uncounted, and a packet that has not
    started by the drain's first cycle is held through the soft reset and
    counted after it."""
    s = Script().set("seed", 1040).set("gap", 200000)
    s.set("data_len", IDLE_DATA_LEN)
    s.write_expect(CTRL, CTRL_ENABLE)
    s.add("sector")
    for number, beat in enumerate(IDLE_PLACES):
        epoch = number % EPOCHS
        s.read(APR_DISCARD)
        s.add("apr", 0, IDLE_TAG, epoch, 1, idle_delay(beat), APR_RANDOM, APR_MAGNITUDE)
        s.add("apr", 0, FOLLOWING_TAG, epoch, 1, idle_delay(beat), APR_RANDOM, APR_MAGNITUDE)
        s.idle(WRITE_IDLE)
        soft_reset(s)
    records = tb_run.run(s, "soft_reset_drain_start_idle", timeout=RUN_TIMEOUT)

    resets = soft_reset_cycles(records)
    assert len(resets) == len(IDLE_PLACES)
    beats = apriori_beats(records)
    problems = []
    starts = [r.cycle for r in records.reads(APR_DISCARD)][0::2]
    for number, (beat, (write, clear)) in enumerate(zip(IDLE_PLACES, resets)):
        epoch = number % EPOCHS
        where = f"drain's first cycle at beat {beat}, epoch {epoch}"
        ends = starts[number + 1] if number + 1 < len(starts) else records.apb()[-1].cycle + 1
        own = [b for b in beats if starts[number] < b[0] < ends]
        packet = [b for b in own if b[1:3] == (IDLE_TAG, epoch)]
        following = [b for b in own if b[1:3] == (FOLLOWING_TAG, epoch)]
        if len(packet) != IDLE_BEATS or len(following) != IDLE_BEATS:
            problems.append(f"{where}: {len(packet)} and {len(following)} beats taken of "
                            f"{IDLE_BEATS} each")
            continue
        problems += drain_problems(records, where, write, clear, packet, following, beat,
                                   idle_counted(beat))
        problems += done_problems(records, where, clear, (epoch + 1) % EPOCHS)
        print(f"{where}: write {write}, clear {clear}, beats "
              f"{[b[0] for b in packet]} then {[b[0] for b in following]}")
    assert not problems, "\n".join(problems)


# A sector waiting for its answer

SECTOR_TAG = 0x51
SECTOR_DATA_LEN = 192
SECTOR_BEATS = SECTOR_DATA_LEN // 16
SECTOR_SNR_DB = 24
# Cycles from wait_pass's return to the CTRL write's setup phase. The answer
# can be taken from T + 4, T being the edge that took the pass's last beat.
SECTOR_WRITE_IDLE = 10
PASS_RETURN = 2
APR_HOLD_END = 4
SECTOR_PLACES = (0, 1, 6, SECTOR_BEATS - 1)


@pytest.mark.parametrize("beat", SECTOR_PLACES, ids=[f"beat{beat}" for beat in SECTOR_PLACES])
def test_top_soft_reset_drain_start_waiting(beat):
    """A one-track sector with one iteration is answered after its first pass
    so that its answer's beat number beat is offered in the drain's first
    cycle of a soft reset. The soft reset aborts the sector, which sends no
    iteration, and its status record is cleared with the queue. The answer's
    beats ahead of the drain go to the waiting sector and are not counted,
    nor is the rest of the answer taken in the drain. An answer that has not
    started by the drain's first cycle is held through the soft reset and
    then counted, as its epoch is old."""
    s = Script().set("seed", 1050 + beat).set("snr", SECTOR_SNR_DB).set("gap", 400)
    s.set("apb_gap", 1)
    tb_run.media_format(s, Format(), SECTOR_DATA_LEN)
    tb_run.program_zone(s, 0, tb_run.zone_words(0))
    delay = PASS_RETURN + SECTOR_WRITE_IDLE + APB_RECORD_DELAY + 1 - beat
    assert delay >= APR_HOLD_END
    s.add("apr_answer", 0, SECTOR_TAG, 0, 1, delay, APR_RANDOM, APR_MAGNITUDE)
    s.read(APR_DISCARD)
    lay_sector(s, SECTOR_TAG, SECTOR_DATA_LEN, first=True, iterations=1, flags=0)
    s.wait_pass(SECTOR_TAG, 0, 1, 0, PASS_LIMIT)
    s.add("apr", 0, FOLLOWING_TAG, 0, 1, 1, APR_RANDOM, APR_MAGNITUDE)
    s.idle(SECTOR_WRITE_IDLE)
    soft_reset(s)
    records = tb_run.run(s, f"soft_reset_drain_start_waiting_{beat}", timeout=RUN_TIMEOUT)

    where = f"answer's beat {beat} in the drain's first cycle"
    (write, clear), = soft_reset_cycles(records)
    end = pass_end(records, SECTOR_TAG, 0, 0, PASS_FIRST, 0)
    assert write == end + PASS_RETURN + SECTOR_WRITE_IDLE + APB_RECORD_DELAY, \
        f"soft reset recorded in cycle {write}, first pass ended in {end}"
    beats = apriori_beats(records)
    packet = [b for b in beats if b[1:3] == (SECTOR_TAG, 0)]
    following = [b for b in beats if b[1:3] == (FOLLOWING_TAG, 0)]
    assert len(packet) == SECTOR_BEATS and len(following) == SECTOR_BEATS, \
        f"{len(packet)} and {len(following)} beats taken of {SECTOR_BEATS} each"
    counted = (SECTOR_BEATS if beat == 0 else 0) + SECTOR_BEATS
    problems = drain_problems(records, where, write, clear, packet, following, beat, counted)
    problems += done_problems(records, where, clear, 1)
    cut = [b for b in records.llr() if b.epoch == 0]
    if any(b.pass_ != PASS_FIRST for b in cut) or max(b.cycle for b in cut) != end:
        problems.append(f"{where}: the aborted sector sent beats after its first pass")
    check_old_epoch_closed(records, clear)
    print(f"{where}: pass end {end}, write {write}, clear {clear}, answer "
          f"{[b[0] for b in packet]}, then {[b[0] for b in following]}")
    assert not problems, "\n".join(problems)
    check_with_model(records)
