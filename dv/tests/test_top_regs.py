"""Register block at the top level: reset values, access rules, queues, interrupts."""

import random
import sys

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
import test_top_onetrack as onetrack  # noqa: E402
from sbr_model import records as model_records  # noqa: E402
from tb_run import Script  # noqa: E402
from tb_regs import (AXI_CFG, BLOCK_STATUS, CAPTURE_ADDR_HI, CAPTURE_ADDR_LO,  # noqa: E402
                     CAPTURE_BEATS, CAPTURE_CFG, CAPTURE_STATUS, CAPTURE_WRITTEN, CMD_DROPPED,
                     CMD_PUSH, CMD_WORD, CTRL, ERR_COUNT, IRQ_CLEAR, IRQ_ENABLE, IRQ_STATUS,
                     IRQ_CMD_RANGE, IRQ_RETRY_RANGE, NBR_ENABLE, PREPARED, READER_FAIL, RETRY,
                     STATUS_POP, STATUS_WORD)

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
