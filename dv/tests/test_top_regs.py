"""Register block at the top level: reset values, access rules, queues, interrupts."""

import random
import sys

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
import test_top_onetrack as onetrack  # noqa: E402
from sbr_model import records as model_records  # noqa: E402
from tb_run import Script  # noqa: E402
from tb_regs import (AXI_CFG, BLOCK_STATUS, BUSY, CAPTURE_ADDR_HI, CAPTURE_ADDR_LO,  # noqa: E402
                     CAPTURE_BEATS, CAPTURE_CFG, CAPTURE_STATUS, CAPTURE_WRITTEN, CMD_DROPPED,
                     CMD_PUSH, CMD_WORD, CTRL, CTRL_ENABLE, CTRL_SOFT_RESET, ERR_COUNT,
                     IRQ_CLEAR, IRQ_ENABLE, IRQ_STATUS, IRQ_CMD_RANGE, IRQ_RETRY_RANGE,
                     IRQ_SOFT_RESET_DONE, NBR_ENABLE, PREPARED, PREPARING, READER_FAIL, RETRY,
                     RETRY_PENDING, RETRY_REJECT_COUNT, STATUS_AVAILABLE, STATUS_LEVEL, STATUS_POP,
                     STATUS_WORD)

ZONE = 0x2000

# Reset value and writable bits of each read-write register
RW = {
    CTRL: (0x0, 0x5),
    AXI_CFG: (0x403, 0xF7F),
    CAPTURE_ADDR_LO: (0x0, 0xFFFFFFFF),
    CAPTURE_ADDR_HI: (0x0, 0xFF),
    CAPTURE_BEATS: (0x0, 0xFFFF),
    IRQ_ENABLE: (0x0, 0xFFF),
    CAPTURE_CFG: (0x0, 0xFFFF0033),
}
CMD_MASK = [0x0F7337FF, 0xFFFF, 0xFFFFFFFF, 0xFF]
READ_ONLY = [BLOCK_STATUS, IRQ_STATUS, CAPTURE_STATUS, CAPTURE_WRITTEN] + STATUS_WORD
WRITE_ONLY = [IRQ_CLEAR, CMD_PUSH, RETRY, STATUS_POP]
COUNTERS = ERR_COUNT + [CMD_DROPPED]
UNMAPPED = [0x001C, 0x002C, 0x003C, 0x0058, 0x005C, 0x0064, 0x007C, 0x009C, 0x00BC,
            0x00E0, 0x0100, 0x1000, 0x1FFC, 0x4000, 0x8000, 0xFFFC]

EPOCH_SHIFT = 2
CMD_LEVEL_SHIFT = 4
STATUS_LEVEL_SHIFT = 8


def zone_addr(zone, word):
    return ZONE + 1024 * zone + 4 * word


def strobe_merge(old, new, strb):
    out = old
    for byte in range(4):
        if strb >> byte & 1:
            mask = 0xFF << (8 * byte)
            out = (out & ~mask) | (new & mask)
    return out


def disabled_start(gap=1):
    """Every test starts from a hardware reset with the block disabled. The
    APB host leaves an idle cycle between transfers unless told otherwise."""
    return Script().set("seed", 11).set("apb_gap", gap)


def test_top_regs_reset_values():
    s = disabled_start()
    for addr, (reset, _) in RW.items():
        s.expect(addr, reset)
    for addr in READ_ONLY + WRITE_ONLY + COUNTERS + [READER_FAIL]:
        s.expect(addr, 0)
    tb_run.run(s, "regs_reset")


def test_top_regs_read_write():
    rng = random.Random(3)
    s = disabled_start()
    for addr, (_, mask) in RW.items():
        for value in (0xFFFFFFFF, 0x0, 0xA5A5A5A5, 0x5A5A5A5A, rng.getrandbits(32)):
            if addr == CTRL:
                value &= ~0x2
            s.write_expect(addr, value)
            s.expect(addr, value & mask)
    for addr, mask in zip(CMD_WORD, CMD_MASK):
        for value in (0xFFFFFFFF, 0x0, rng.getrandbits(32)):
            s.write_expect(addr, value)
            s.expect(addr, value & mask)

    # Every bit of the zone table is kept, in every zone
    words = {}
    for zone in range(8):
        for word in (0, 1, 77, 159, 160, 255):
            words[(zone, word)] = rng.getrandbits(32)
            s.write_expect(zone_addr(zone, word), words[(zone, word)])
    for (zone, word), value in words.items():
        s.expect(zone_addr(zone, word), value)

    # PADDR[1:0] is ignored
    s.write_expect(CAPTURE_BEATS | 0x3, 0x1234)
    s.expect(CAPTURE_BEATS | 0x1, 0x1234)
    tb_run.run(s, "regs_rw")


def test_top_regs_pstrb():
    rng = random.Random(5)
    s = disabled_start()
    targets = [(a, m) for a, (_, m) in RW.items() if a != CTRL]
    targets += list(zip(CMD_WORD, CMD_MASK))
    targets += [(zone_addr(2, 40), 0xFFFFFFFF), (zone_addr(7, 255), 0xFFFFFFFF)]
    for addr, mask in targets:
        value = rng.getrandbits(32)
        s.write_expect(addr, value)
        for strb in range(16):
            new = rng.getrandbits(32)
            s.write_expect(addr, new, strb)
            value = strobe_merge(value, new, strb)
            s.expect(addr, value & mask)

    # CTRL with bit 1 kept clear so no soft reset starts
    s.write_expect(CTRL, 0x5, 0x0)
    s.expect(CTRL, 0x0)
    s.write_expect(CTRL, 0x5, 0x1)
    s.expect(CTRL, 0x5)
    s.write_expect(CTRL, 0x0, 0xE)
    s.expect(CTRL, 0x5)
    tb_run.run(s, "regs_pstrb")


def test_top_regs_pslverr():
    s = disabled_start()
    for addr in UNMAPPED:
        s.expect(addr, 0, slverr=1)
        s.write_expect(addr, 0xFFFFFFFF, slverr=1)
        s.expect(addr, 0, slverr=1)

    # Read-only registers refuse writes and keep their value
    for addr in READ_ONLY:
        s.write_expect(addr, 0xFFFFFFFF, slverr=1)
        s.expect(addr, 0)

    # Write-only registers read 0 without an error
    for addr in WRITE_ONLY:
        s.expect(addr, 0)

    # An empty status queue refuses a pop
    s.write_expect(STATUS_POP, 1, slverr=1)
    s.expect(BLOCK_STATUS, 0)

    # A refused write leaves neighbors alone
    s.write_expect(CAPTURE_BEATS, 0xBEEF)
    s.write_expect(0x001C, 0, slverr=1)
    s.expect(CAPTURE_BEATS, 0xBEEF)
    tb_run.run(s, "regs_pslverr")


def test_top_regs_back_to_back():
    # Setup phase straight after an access phase, PSEL held high
    s = disabled_start(gap=0)
    s.write_expect(CAPTURE_BEATS, 0x1111)
    s.write_expect(CAPTURE_ADDR_LO, 0x2222)
    s.expect(CAPTURE_BEATS, 0x1111)
    s.expect(CAPTURE_ADDR_LO, 0x2222)
    s.expect(AXI_CFG, RW[AXI_CFG][0])
    s.write_expect(0x001C, 0, slverr=1)
    s.expect(CAPTURE_BEATS, 0x1111)
    records = tb_run.run(s, "regs_back_to_back")
    cycles = [r.cycle for r in records.apb()]
    assert len(cycles) == 7, cycles
    assert all(b - a == 3 for a, b in zip(cycles, cycles[1:])), cycles


def push_command(s, tag, data_len=256, mode=0, zone=0, strb=0xF):
    s.write_expect(CMD_WORD[0], tag | zone << 8 | mode << 12)
    s.write_expect(CMD_WORD[1], data_len)
    s.write_expect(CMD_PUSH, 1, strb)


def test_top_regs_cmd_queue_full():
    s = disabled_start()
    for count in range(8):
        # A trigger register acts on any write, whatever PSTRB is
        push_command(s, 0x10 + count, strb=0x0 if count == 3 else 0xF)
        s.expect(BLOCK_STATUS, (count + 1) << CMD_LEVEL_SHIFT, 0xF << CMD_LEVEL_SHIFT)
    s.write_expect(CMD_WORD[0], 0x99)
    s.write_expect(CMD_PUSH, 1, slverr=1)
    s.expect(BLOCK_STATUS, 8 << CMD_LEVEL_SHIFT, 0xF << CMD_LEVEL_SHIFT)
    s.expect(CMD_DROPPED, 1)
    s.write_expect(CMD_PUSH, 1, slverr=1)
    s.expect(CMD_DROPPED, 2)
    s.expect(CMD_WORD[0], 0x99)

    # Clear on any write
    s.write_expect(CMD_DROPPED, 0, 0x0)
    s.expect(CMD_DROPPED, 0)
    tb_run.run(s, "regs_cmd_full")


def test_top_regs_hw_reset_mid_traffic():
    s = disabled_start()
    for addr, (_, mask) in RW.items():
        s.write_expect(addr, 0xFFFFFFFF & ~0x2)
    for tag in range(3):
        push_command(s, tag)
    s.write_expect(IRQ_ENABLE, 0x3FF)
    s.write_expect(CTRL, 0x1)
    s.set("data_len", 256)
    s.add("sector")
    s.idle(60)
    s.reset(3)

    # The first access is in the first cycle after reset
    s.expect(AXI_CFG, RW[AXI_CFG][0])
    s.expect(BLOCK_STATUS, 0)
    for addr, (reset, _) in RW.items():
        s.expect(addr, reset)
    s.expect(IRQ_STATUS, 0)
    s.add("wait_gate", 4000)

    # No command may be taken after reset, because enable is clear
    s.expect(BLOCK_STATUS, 0)
    s.expect(ERR_COUNT[0], 0)
    records = tb_run.run(s, "regs_hw_reset")

    resets = [r for r in records.adc() if r[1] == 0]
    first_after = max(r[0] for r in resets) + 1
    setups = [r for r in records.apb() if r.cycle > first_after]
    # Setup in the first cycle, one wait state, so it completes two edges later
    assert setups and setups[0].cycle == first_after + 2, "first access not in the first cycle"


# A zone-table write against a hardware reset
#
# A write takes effect at the end of its PREADY cycle, and PREADY is low only
# from the first edge with i_rst_n low. So a write whose PREADY cycle is the
# first cycle of a reset completes at that edge and must be in the table after
# the reset, which keeps the RAM. A write with i_rst_n low from its first
# access cycle never reaches PREADY and must leave the word as it was.
# The reset starts this many cycles after the write's first access cycle.
RESET_PLACEMENTS = {"first_access": 0, "pready": 1, "after_pready": 2}
# With apb_gap 1 an idle cycle and the setup cycle come between a transfer's
# PREADY cycle and the next transfer's first access cycle
FIRST_ACCESS_AFTER_RECORD = 3


def zone_reset_cases(rng):
    """(placement, PSTRB, zone, word, old, new) of every case. Every byte of
    the new word differs from the old one, so each strobe shows."""
    cases = []
    for placement in RESET_PLACEMENTS:
        for strb in range(16):
            index = len(cases)
            old = rng.getrandbits(32)
            flips = sum(rng.randrange(1, 256) << (8 * byte) for byte in range(4))
            cases.append((placement, strb, index % 8, 2 * index + 1, old, old ^ flips))
    return cases


@pytest.mark.parametrize("cycles", [1, 3, 6])
def test_top_regs_zone_write_reset(cycles):
    """Every PSTRB with i_rst_n low from the write's first access cycle, from
    its PREADY cycle and from the cycle after, for the given reset length. The
    word is read back after the reset, with its neighbor and word 0 of every
    zone, which no case writes."""
    rng = random.Random(7 + cycles)
    cases = zone_reset_cases(rng)
    sentinels = {zone: rng.getrandbits(32) for zone in range(8)}
    s = disabled_start()
    for zone, value in sentinels.items():
        s.write_expect(zone_addr(zone, 0), value)
    neighbors = {}
    for placement, strb, zone, word, old, new in cases:
        neighbors[(zone, word)] = rng.getrandbits(32)
        s.write_expect(zone_addr(zone, word + 1), neighbors[(zone, word)])
        s.write_expect(zone_addr(zone, word), old)
        s.write_reset(zone_addr(zone, word), new, strb, RESET_PLACEMENTS[placement], cycles)
        s.read(zone_addr(zone, word))
        s.read(zone_addr(zone, word + 1))
    for zone in sentinels:
        s.read(zone_addr(zone, 0))
    records = tb_run.run(s, f"regs_zone_reset_{cycles}")

    rst_n = {row[0]: row[1] for row in records.adc()}
    apb = records.apb()
    problems = []
    for placement, strb, zone, word, old, new in cases:
        addr = zone_addr(zone, word)
        where = f"{placement} PSTRB {strb:x} zone {zone} word {word}"
        before = [i for i, r in enumerate(apb) if r.write and r.addr == addr and r.data == old]
        assert len(before) == 1, f"{where}: writes of the old word {before}"
        first_access = apb[before[0]].cycle + FIRST_ACCESS_AFTER_RECORD
        reset_from = first_access + RESET_PLACEMENTS[placement]

        # Where the reset fell
        held = [rst_n[c] for c in range(reset_from - 1, reset_from + cycles + 1)]
        assert held == [1] + [0] * cycles + [1], \
            f"{where}: i_rst_n {held} from cycle {reset_from - 1}, reset expected from {reset_from}"
        written = [r for r in apb if r.write and r.addr == addr and r.data == new]
        if placement == "first_access":
            assert not written, f"{where}: the write completed in cycle {written[0].cycle}"
            expected = old
        else:
            assert len(written) == 1, f"{where}: {len(written)} records of the write"
            record = written[0]
            assert record.cycle == first_access + 1, \
                f"{where}: PREADY in cycle {record.cycle}, expected {first_access + 1}"
            assert (record.strb, record.slverr) == (strb, 0), \
                f"{where}: PSTRB {record.strb:x} PSLVERR {record.slverr}"
            assert rst_n[record.cycle] == (0 if placement == "pready" else 1), \
                f"{where}: i_rst_n {rst_n[record.cycle]} in the PREADY cycle {record.cycle}"
            expected = strobe_merge(old, new, strb)

        # Read back after the reset
        reads = [r for r in apb if not r.write and r.addr == addr and r.cycle > reset_from]
        neighbor = [r for r in apb if not r.write and r.addr == addr + 4 and r.cycle > reset_from]
        assert reads and neighbor, f"{where}: no read after the reset"
        if reads[0].data != expected:
            problems.append(f"{where}: old {old:08x} new {new:08x}, read {reads[0].data:08x}, "
                            f"expected {expected:08x}")
        if neighbor[0].data != neighbors[(zone, word)]:
            problems.append(f"{where}: word {word + 1} read {neighbor[0].data:08x}, expected "
                            f"{neighbors[(zone, word)]:08x}")
    for zone, value in sentinels.items():
        got = records.reads(zone_addr(zone, 0))[-1].data
        if got != value:
            problems.append(f"zone {zone} word 0: read {got:08x}, expected {value:08x}")
    assert not problems, f"{len(problems)} of {len(cases)} cases:\n" + "\n".join(problems)


def test_top_regs_cmd_empty_counter_and_irq():
    s = disabled_start()
    s.set("data_len", 128)
    s.write_expect(CTRL, 0x1)
    for _ in range(3):
        s.add("sector")
        s.add("wait_gate", 4000)
        s.idle(40)
    s.expect(ERR_COUNT[0], 3)
    s.expect(IRQ_STATUS, 1 << 1, 1 << 1)

    # The level output follows the enable in the same cycle
    s.add("irq_expect", 0)
    s.write_expect(IRQ_ENABLE, 1 << 1)
    s.add("irq_expect", 1)
    s.write_expect(IRQ_ENABLE, 1 << 0)
    s.add("irq_expect", 0)
    s.write_expect(IRQ_ENABLE, 1 << 1)

    # The write clears the count and the sticky bit
    s.write_expect(ERR_COUNT[0], 0)
    s.expect(ERR_COUNT[0], 0)
    s.write_expect(IRQ_CLEAR, 1 << 1, 0x0)
    s.expect(IRQ_STATUS, 0, 1 << 1)
    s.add("irq_expect", 0)
    tb_run.run(s, "regs_cmd_empty")


def test_top_regs_status_queue_order():
    # Sectors with a sync mark that never appears end in sync fail, one status
    # record each, in command order
    s = disabled_start()
    s.set("data_len", 128).set("sync_pattern", "0000ffff").set("sync_len", 16)
    write_zone(s, 0, preamble_len=128, sync_pattern=0x3C5A, sync_len=16, sync_window=32)
    tags = [0x21, 0x05, 0xC3]
    for tag in tags:
        push_command(s, tag, data_len=128)
    s.write_expect(CTRL, 0x1)
    for _ in tags:
        s.poll(BLOCK_STATUS, 1 << 12, 1 << 12)
        s.add("sector")
        s.add("wait_gate", 6000)
        s.idle(400)
    s.expect(BLOCK_STATUS, 3 << STATUS_LEVEL_SHIFT, 0xF << STATUS_LEVEL_SHIFT)
    for tag in tags:
        s.expect(STATUS_WORD[0], tag | 1 << 16, 0xFF | 1 << 16)
        s.write_expect(STATUS_POP, 1)
    s.expect(BLOCK_STATUS, 0, 0xF << STATUS_LEVEL_SHIFT)
    s.expect(STATUS_WORD[0], 0)
    s.write_expect(STATUS_POP, 1, slverr=1)
    tb_run.run(s, "regs_status_order")


def test_top_regs_soft_reset():
    s = disabled_start()
    s.write_expect(CAPTURE_BEATS, 0x77)
    s.write_expect(IRQ_ENABLE, 1 << 9)
    for tag in range(4):
        push_command(s, tag)
    s.write_expect(CTRL, 0x2)

    # The next access starts in the first cycle after o_drain falls
    s.add("wait_soft_reset", 5000)
    s.expect(BLOCK_STATUS, 1 << EPOCH_SHIFT)
    s.expect(CTRL, 0)
    s.expect(IRQ_STATUS, 1 << 9, 1 << 9)
    s.expect(CAPTURE_BEATS, 0x77)
    s.add("wait_irq", 2)
    s.write_expect(CTRL, 0x2)
    s.add("wait_soft_reset", 5000)
    s.expect(BLOCK_STATUS, 2 << EPOCH_SHIFT)
    tb_run.run(s, "regs_soft_reset")


def write_zone(s, zone, preamble_len=128, sync_pattern=0xA3B5, sync_len=16, sync_window=64,
               postamble_len=64, words=None):
    """The sector-format words of a zone, the rest zero unless given."""
    table = {w: 0 for w in range(160)}
    table[0] = preamble_len
    table[1] = sync_pattern
    table[2] = sync_len | sync_window << 16
    table[3] = postamble_len
    table.update(words or {})
    for word, value in table.items():
        s.write_expect(zone_addr(zone, word), value)


# Commands out of range, as (the model's reason, word 0 flags and mode,
# data_len, offset of nbr_addr from the tag's aligned address). Each asks for
# a fetch, so a command that got through would show as an AR.
BAD_COMMANDS = [
    ("data_len 0", NBR_ENABLE, 0, 0),
    ("data_len 8", NBR_ENABLE, 8, 0),
    ("data_len 36880", NBR_ENABLE, 36880, 0),
    ("data_len 65409", NBR_ENABLE, 0xFF81, 0),
    ("mode 3", NBR_ENABLE | 3 << 12, 256, 0),
    ("nbr_addr", NBR_ENABLE, 256, 8),
]
CMD_LEVEL = 0xF << CMD_LEVEL_SHIFT
APB_TRANSFER_CYCLES = 4


def push_bad(s, tag, flags, data_len, offset):
    """Stage and push a command out of range, which must be refused, then
    see the sticky bit and clear it."""
    address = onetrack.nbr_addr(tag) + offset
    s.write_expect(CMD_WORD[0], tag | flags)
    s.write_expect(CMD_WORD[1], data_len)
    s.write_expect(CMD_WORD[2], address & 0xFFFFFFFF)
    s.write_expect(CMD_WORD[3], address >> 32)
    s.write_expect(CMD_PUSH, 1, slverr=1)
    s.expect(IRQ_STATUS, IRQ_CMD_RANGE, IRQ_CMD_RANGE | IRQ_RETRY_RANGE)
    s.write_expect(IRQ_CLEAR, IRQ_CMD_RANGE)


def test_top_regs_cmd_range():
    # Good one-track sectors queued back to back with two bad commands after
    # each of the first three. Only the good ones may fetch, start and send,
    # bit-exact with the model, which refuses the same pushes.
    good = [(0x61, 256), (0x62, 128), (0x63, 256), (0x64, 64)]
    bad_tags = [0xB0 + index for index in range(len(BAD_COMMANDS))]
    # The first gap covers every transfer after the first push up to the
    # enable: five a good push, seven a bad one and two reads. Each takes four
    # cycles (setup, two access cycles and the idle cycle), and lay_sectors
    # counts three, so we give it two writes a push to spare.
    later = 5 * (len(good) - 1) + 7 * len(BAD_COMMANDS) + 2
    push_writes = -(-APB_TRANSFER_CYCLES * later // (tb_run.APB_CYCLES * (len(good) - 1))) + 2
    s = onetrack.setup(data_len=256)
    s.write_expect(IRQ_ENABLE, IRQ_CMD_RANGE)
    tb_run.lay_sectors(s, [(length, onetrack.nbr_addr(tag)) for tag, length in good],
                       push_writes=push_writes)
    bad = iter(zip(bad_tags, BAD_COMMANDS))
    for index, (tag, length) in enumerate(good):
        onetrack.push_sector_command(s, tag, length)
        for _ in range(2 if index < 3 else 0):
            bad_tag, (_, flags, data_len, offset) = next(bad)
            push_bad(s, bad_tag, flags, data_len, offset)
    s.expect(BLOCK_STATUS, len(good) << CMD_LEVEL_SHIFT, CMD_LEVEL)
    s.expect(CMD_DROPPED, len(BAD_COMMANDS))
    s.add("irq_expect", 0)
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    onetrack.finish_sectors(s, sum(length for _, length in good) // 16, len(good))
    s.expect(BLOCK_STATUS, 0, CMD_LEVEL | PREPARED)
    s.read(IRQ_STATUS)
    records = tb_run.run(s, "regs_cmd_range")

    # The model refuses exactly the pushes the block refused
    refusals, irq_reads = model_records.range_checks(
        model_records.rows(records.folder / "apb.txt"))
    pushes = [r for r in records.apb() if r.write and r.addr == CMD_PUSH]
    reasons = [r.reason for r in refusals]
    assert len(reasons) == len(BAD_COMMANDS), reasons
    assert all(got.startswith(want) for got, (want, *_) in zip(reasons, BAD_COMMANDS)), reasons
    assert [r.cycle for r in pushes if r.slverr] == [r.cycle for r in refusals]
    got_irq = [(r.cycle, r.data & (IRQ_CMD_RANGE | IRQ_RETRY_RANGE))
               for r in records.reads(IRQ_STATUS)]
    assert got_irq == irq_reads, f"IRQ_STATUS bits 10 and 11: block {got_irq}, model {irq_reads}"

    # No fetch, start, beat or record for a bad command
    assert sorted(tb_run.start_cycles(records)) == [tag for tag, _ in good]
    spans = [(onetrack.nbr_addr(tag), onetrack.nbr_addr(tag) + length // 8) for tag, length in good]
    for row in model_records.rows(records.folder / "axi_ar.txt"):
        address = int(row[2], 16)
        assert any(first <= address < last for first, last in spans), f"AR at {address:#x}"
    assert {b.tag for b in records.llr()} == {tag for tag, _ in good}
    assert sorted(r[0] & 0xFF for r in tb_run.status_records(records)) == [t for t, _ in good]
    for index, (tag, length) in enumerate(good):
        onetrack.check_sector(records, index, tag, length)
    onetrack.compare_with_model(records)


# An access whose first access cycle meets the soft reset's clear
#
# The register block takes the read data and every decision that depends on
# the block's state (an empty status queue, a soft reset in progress) in the
# first cycle of the access phase, and a write takes effect at the end of its
# PREADY cycle. The clear empties the queues and increments the epoch at the
# end of its own cycle, and o_drain falls then. So an access whose first access
# cycle is the clear cycle still sees the old queues and the soft reset in
# progress, and completes normally, and one a cycle later sees the cleared
# queues and the new epoch.
#
# With nothing in flight the clear is high three cycles after the CTRL write's
# PREADY cycle. That comes from the units' drained flags, which the interface
# does not time, so every run reads in clear.txt and apb.txt where the clear
# and its transfer fell, and fails if the transfer missed its placement.
CLEAR_AFTER_WRITE = 3
# With apb_gap 0 the next transfer's setup cycle is the cycle after the CTRL
# write's PREADY cycle, plus the idle cycles asked for, and its PREADY cycle,
# which apb.txt records, follows its first access cycle
FIRST_ACCESS_AFTER_WRITE = 2
FIRST_ACCESS_BEFORE_RECORD = 1
# First access cycle of the transfer against the clear cycle
PLACEMENTS = {"before": -1, "at": 0, "after": 1}
EPOCH = 0x3 << EPOCH_SHIFT

# Finished one-track sectors of one beat each, whose records wait in the
# status queue when the soft reset starts, and the sectors run after it
QUEUED_TAG = 0x40
QUEUED_LEN = 16
NEXT_SECTORS = [(0x50, 64), (0x51, 16)]
# No sector has this tag, so the scheduler rejects a retry that the register
# block takes
RETRY_TAG = 0x7E
# The next sectors are laid before the soft reset, so that the command pushed
# in the meeting has K in memory. Their first gap must also cover the
# transfers from the laying to the first push (four staging words, the CTRL
# write, the meeting, the poll, the checks and the push), at most this many of
# four cycles each.
LAID_AHEAD_TRANSFERS = 40


def meeting_slverr(kind, offset):
    """PSLVERR of the transfer. A STATUS_POP is refused on an empty queue,
    which it sees only from the cycle after the clear. CMD_PUSH and RETRY are
    refused while the soft reset is in progress, which it is up to the end of
    the clear cycle. A read of a status word is never refused."""
    if kind == "pop":
        return int(offset > 0)
    if kind in ("push", "retry"):
        return int(offset <= 0)
    return 0


def settled_bits(kind, offset):
    """BLOCK_STATUS bits known to be clear just after the soft reset. A retry
    taken after the clear is pending until the scheduler takes it, which the
    interface does not time, so retry_pending is checked only at the end then."""
    return 0 if kind == "retry" and offset > 0 else RETRY_PENDING


def meeting_access(s, kind, offset):
    slverr = meeting_slverr(kind, offset)
    if kind == "pop":
        s.write_expect(STATUS_POP, 1, slverr=slverr)
    elif kind == "push":
        s.write_expect(CMD_PUSH, 1, slverr=slverr)
    elif kind == "retry":
        s.write_expect(RETRY, RETRY_TAG, slverr=slverr)
    else:
        # The head record's tag, epoch 0 and the first pass while the queue
        # still holds it, 0 once it is cleared. The whole word is checked
        # against the head record after the run.
        if offset <= 0:
            s.expect(STATUS_WORD[0], QUEUED_TAG, 0xFFF)
        else:
            s.expect(STATUS_WORD[0], 0)


def stage_command(s, tag, data_len):
    """The command words of a one-track sector as push_sector_command writes
    them, without the push."""
    address = onetrack.nbr_addr(tag)
    s.write_expect(CMD_WORD[0], tag | 8 << 24 | NBR_ENABLE)
    s.write_expect(CMD_WORD[1], data_len)
    s.write_expect(CMD_WORD[2], address & 0xFFFFFFFF)
    s.write_expect(CMD_WORD[3], address >> 32)


def meeting_script(kind, placement, queued):
    """Records queued, the soft reset, the access placed against its clear,
    then the queues and the next sectors."""
    offset = PLACEMENTS[placement]
    accepted_push = kind == "push" and offset > 0
    dropped = int(kind == "push" and not accepted_push)
    rejected = int(kind == "retry" and offset > 0)

    s = onetrack.setup(data_len=QUEUED_LEN)
    onetrack.back_to_back(s, [(QUEUED_TAG + index, QUEUED_LEN, 0) for index in range(queued)],
                          push_writes=5)
    s.add("wait_llr", queued, 40000)
    s.idle(200)
    # Nothing in flight, the records queued, the head record read
    s.expect(BLOCK_STATUS, queued << STATUS_LEVEL_SHIFT)
    for addr in STATUS_WORD:
        s.read(addr)

    push_writes = -(-APB_TRANSFER_CYCLES * LAID_AHEAD_TRANSFERS
                    // (tb_run.APB_CYCLES * (len(NEXT_SECTORS) - 1)))
    tb_run.lay_sectors(s, [(length, onetrack.nbr_addr(tag)) for tag, length in NEXT_SECTORS],
                       push_writes=push_writes)
    stage_command(s, *NEXT_SECTORS[0])

    s.set("apb_gap", 0)
    s.write_expect(CTRL, CTRL_ENABLE | CTRL_SOFT_RESET)
    idle = CLEAR_AFTER_WRITE + offset - FIRST_ACCESS_AFTER_WRITE
    if idle:
        s.idle(idle)
    meeting_access(s, kind, offset)
    s.set("apb_gap", 1)
    s.poll(BLOCK_STATUS, BUSY, 0, reads=16)

    # Queues cleared, epoch 1: no record, no word, no pop
    s.read(BLOCK_STATUS)
    for addr in STATUS_WORD:
        s.expect(addr, 0)
    s.write_expect(STATUS_POP, 1, slverr=1)
    s.expect(BLOCK_STATUS, 1 << EPOCH_SHIFT,
             EPOCH | STATUS_LEVEL | BUSY | settled_bits(kind, offset))
    s.expect(CMD_DROPPED, dropped)
    s.expect(IRQ_STATUS, IRQ_SOFT_RESET_DONE,
             IRQ_SOFT_RESET_DONE | STATUS_AVAILABLE | IRQ_CMD_RANGE | IRQ_RETRY_RANGE)
    s.expect(CTRL, CTRL_ENABLE)

    # The next sectors. A refused push left the staging words as they were.
    if not accepted_push:
        s.write_expect(CMD_PUSH, 1)
    onetrack.push_sector_command(s, *NEXT_SECTORS[1])
    last_tag, last_len = NEXT_SECTORS[-1]
    onetrack.finish_sectors(s, last_len // 16, len(NEXT_SECTORS), tag=last_tag)

    # Each record came out once, and nothing else was counted
    s.expect(BLOCK_STATUS, 1 << EPOCH_SHIFT)
    s.write_expect(STATUS_POP, 1, slverr=1)
    s.expect(CMD_DROPPED, dropped)
    s.expect(RETRY_REJECT_COUNT, rejected)
    s.expect(IRQ_STATUS, 0, STATUS_AVAILABLE | IRQ_CMD_RANGE | IRQ_RETRY_RANGE)
    return s


def check_meeting(records, kind, placement, queued):
    offset = PLACEMENTS[placement]
    apb = records.apb()

    # Where the clear and the transfer fell
    writes = [index for index, a in enumerate(apb)
              if a.write and a.addr == CTRL and a.data & CTRL_SOFT_RESET]
    assert len(writes) == 1, f"soft reset writes at {[apb[i].cycle for i in writes]}"
    write, access = apb[writes[0]], apb[writes[0] + 1]
    clear = [int(row[0]) for row in tb_run.trace(records.folder, "clear.txt")]
    assert len(clear) == 1, f"clear in cycles {clear}"
    first_access = access.cycle - FIRST_ACCESS_BEFORE_RECORD
    assert first_access - clear[0] == offset, \
        (f"{kind} {placement} the clear not hit: CTRL write's PREADY in cycle {write.cycle}, "
         f"clear in {clear[0]}, first access cycle {first_access}")
    assert access.slverr == meeting_slverr(kind, offset)

    # The head record as read before the soft reset, and the status words read
    # after it
    status_reads = [r for r in records.reads() if STATUS_WORD[0] <= r.addr <= STATUS_WORD[-1]]
    head = tuple(r.data for r in status_reads[:6])
    assert all(r.cycle < write.cycle for r in status_reads[:6])
    onetrack.check_status(head, QUEUED_TAG, QUEUED_LEN)
    assert head[0] >> 8 & 0xF == 0, f"head record {head[0]:08x}: epoch or pass"
    if kind == "read":
        assert access.data == (head[0] if offset <= 0 else 0), \
            f"STATUS_WORD0 in the first access cycle {first_access}: {access.data:08x}"

    # First BLOCK_STATUS read after the soft reset: epoch 1, queues empty, and
    # the pushed command alone when the push was taken
    zero_from = next(r.cycle for r in status_reads if r.cycle > access.cycle)
    after = [r.data for r in records.reads(BLOCK_STATUS) if access.cycle < r.cycle < zero_from][-1]
    assert after & (EPOCH | BUSY | STATUS_LEVEL | settled_bits(kind, offset)) == 1 << EPOCH_SHIFT, \
        f"BLOCK_STATUS {after:08x} after the soft reset"
    level, preparing = after >> CMD_LEVEL_SHIFT & 0xF, bool(after & PREPARING)
    if kind == "push" and offset > 0:
        assert level + preparing == 1, f"BLOCK_STATUS {after:08x}: the pushed command"
    else:
        assert after & (CMD_LEVEL | PREPARING | PREPARED) == 0, f"BLOCK_STATUS {after:08x}"

    # The queued sectors before, the next sectors after, once each
    for index in range(queued):
        onetrack.check_sector(records, index, QUEUED_TAG + index, QUEUED_LEN)
    beats = records.llr()
    assert not [b for b in beats if b.abort], "a beat with abort set"
    for index, (tag, length) in enumerate(NEXT_SECTORS):
        assert {b.epoch for b in beats if b.tag == tag} == {1}, f"tag {tag:#x} epochs"
        onetrack.check_sector(records, queued + index, tag, length, epoch=1)
    reads = status_reads[-6 * len(NEXT_SECTORS):]
    after_records = [tuple(r.data for r in reads[i:i + 6]) for i in range(0, len(reads), 6)]
    assert sorted(r[0] & 0xFFF for r in after_records) == \
        [tag | 1 << 8 for tag, _ in NEXT_SECTORS], \
        f"records after the soft reset: {[f'{r[0]:08x}' for r in after_records]}"
    for record in after_records:
        length = dict(NEXT_SECTORS)[record[0] & 0xFF]
        onetrack.check_status(record, record[0] & 0xFF, length)

    # The model pops the head only with a pop taken no later than the clear
    popped = [head] if kind == "pop" and offset < 0 else []
    result = onetrack.compare_with_model(records, block_status=popped + after_records)
    assert len(result.retry_rejects) == int(kind == "retry" and offset > 0)


def run_meeting(kind, placement, queued):
    s = meeting_script(kind, placement, queued)
    records = tb_run.run(s, f"regs_meet_{kind}_{placement}_{queued}")
    check_meeting(records, kind, placement, queued)


@pytest.mark.parametrize("queued", [1, 2, 3])
@pytest.mark.parametrize("placement", list(PLACEMENTS))
def test_top_regs_soft_reset_pop(placement, queued):
    """A STATUS_POP whose first access cycle is one before, at or one after
    the soft reset's clear cycle, with one to three records queued. Before and
    at the clear it ends without PSLVERR, after it with PSLVERR. No assertion
    may stop the run, the queue is empty after the soft reset, and the next
    sectors' records come out once each, as the model has them."""
    run_meeting("pop", placement, queued)


@pytest.mark.parametrize("queued", [1, 2, 3])
@pytest.mark.parametrize("placement", list(PLACEMENTS))
@pytest.mark.parametrize("kind", ["push", "retry", "read"])
def test_top_regs_soft_reset_meets(kind, placement, queued):
    """The same placements for the other accesses decided in the first access
    cycle. CMD_PUSH and RETRY are refused while the soft reset is in progress,
    up to the clear cycle, a refused push counted in CMD_DROPPED, and taken
    from the cycle after. A status word read up to the clear cycle gives the
    head record, and 0 after it."""
    run_meeting(kind, placement, queued)
