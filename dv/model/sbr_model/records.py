"""Port recordings of a top-level run and the register writes decoded from them."""

from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from .params import FULL

ZONE_BASE = 0x2000
ZONE_WORDS = 256
CTRL = 0x0000
IRQ_STATUS = 0x0020
IRQ_CLEAR = 0x0028
CMD_WORD0 = 0x0040
CMD_PUSH = 0x0050
RETRY = 0x0060
STATUS_WORD0 = 0x0080
STATUS_POP = 0x0098
MAX_FIR_TAPS = 7
MODE_UNUSED = 3
IRQ_CMD_RANGE = 1 << 10
IRQ_RETRY_RANGE = 1 << 11


def rows(path):
    path = Path(path)
    if not path.exists():
        return []
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


# The ADC record carries i_rst_n, so it is the reset trace of a run, and it is
# read whole. In the sector record the cycle follows the record's kind.
RESET_TRACE = "adc.txt"
CYCLE_FIELD = {"sector.txt": 1}


def release_cycle(folder, missing_ok=False):
    """First cycle of a recording with i_rst_n high. With missing_ok, None
    while the reset trace does not reach it yet (a run still going)."""
    path = Path(folder) / RESET_TRACE
    if path.exists():
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.endswith("\n"):
                    continue
                fields = line.split(maxsplit=2)
                if len(fields) >= 2 and fields[1] == "1":
                    return int(fields[0])
    if missing_ok:
        return None
    raise ValueError(f"no cycle with i_rst_n high in {path}")


def trace(folder, name, first=None):
    """Rows of a per-cycle trace taken from the release of reset on, or from
    cycle first when one is given.

    Before the first edge the flops hold random values, and the records of
    that cycle can look like a handshake, a start or an overflow. Nothing may
    happen while reset is applied (the testbench's reset assertions check the
    ports), so readers that look for events start at the release. Rows are
    read line by line, because a long run's traces hold millions."""
    first = release_cycle(folder) if first is None else first
    column = CYCLE_FIELD.get(name, 0)
    path = Path(folder) / name
    if not path.exists():
        return
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if int(fields[column]) >= first:
                yield fields


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def field_of(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def decode_zone(words):
    """zone_cfg_t fields from the 160 words of one zone."""
    zone = {
        "preamble_len": field_of(words[0], 0, 12),
        "sync_threshold": field_of(words[0], 16, 12),
        "sync_retry_limit": field_of(words[0], 28, 4),
        "sync_pattern": words[1],
        "sync_len": field_of(words[2], 0, 6),
        "sync_tolerance": field_of(words[2], 8, 4),
        "sync_window": field_of(words[2], 16, 12),
        "postamble_len": field_of(words[3], 0, 8),
        "dc_shift": field_of(words[3], 8, 4),
        "agc_shift": field_of(words[3], 12, 4),
        "agc_target": field_of(words[3], 16, 10),
        "delay_int": [field_of(words[4], 4 * r, 4) for r in range(3)],
        "delay_frac": [field_of(words[4], 4 * r + 16, 4) for r in range(3)],
        "kp": field_of(words[5], 0, 4),
        "ki": field_of(words[5], 4, 4),
        "lms_shift": field_of(words[5], 8, 4),
        "var_shift": field_of(words[5], 12, 4),
        "agc_pre_target": field_of(words[5], 16, 10),
        "lol_threshold": field_of(words[6], 0, 12),
        "lol_count": field_of(words[6], 16, 8),
        "ta_threshold": field_of(words[7], 0, 12),
        "ta_adc_threshold": field_of(words[7], 26, 6),
        "dropout_threshold": field_of(words[7], 16, 10),
        "dropout_len": field_of(words[8], 0, 8),
        "erase_pre": field_of(words[8], 8, 8),
        "erase_post": field_of(words[8], 16, 8),
        "fail_len": field_of(words[9], 0, 16),
        "retry": {"retries": field_of(words[8], 24, 2), "keep": field_of(words[8], 26, 1),
                  "action": [field_of(words[9], 16 + 2 * n, 2) for n in range(3)],
                  "scale": field_of(words[9], 24, 4)},
    }
    zone["own"] = [[signed(field_of(words[10 + t], 8 * j, 8), 8) for j in range(4)]
                   for t in range(3)]
    zone["iti"] = [[signed(field_of(words[13 + t], 8 * j, 8), 8) for j in range(3)]
                   for t in range(3)]
    zone["var_floor"] = [field_of(words[13 + t], 24, 8) for t in range(3)]
    seed = np.zeros((4, 3, 3, MAX_FIR_TAPS), dtype=np.int64)
    for s in range(4):
        for t in range(3):
            for r in range(3):
                n = 9 * s + 3 * t + r
                for k in range(MAX_FIR_TAPS):
                    word = words[16 + 4 * n + k // 2]
                    seed[s, t, r, k] = signed(field_of(word, 16 if k % 2 else 0, 12), 12)
    zone["seed"] = seed
    return zone


def empty_zone():
    return decode_zone([0] * 160)


@dataclass
class Command:
    cycle: int                # CMD_PUSH write
    tag: int
    zone_index: int
    mode: int
    iterations: int
    hold: int
    nbr_enable: int
    capture: int
    llr_scale: int
    data_len: int
    nbr_addr: int
    zone: dict = field(default_factory=dict)


def _merge(old, data, strb):
    mask = sum(0xFF << (8 * byte) for byte in range(4) if (strb >> byte) & 1)
    return (old & ~mask) | (data & mask)


def command_fault(staged, package=FULL):
    """Why CMD_PUSH refuses the four staged words, or None for a command in
    range. The neighbor address is checked only when K is fetched."""
    word0 = staged[0]
    length = field_of(staged[1], 0, 16)
    if length == 0 or length % package.WORD_STEPS or length > package.MAX_DATA_STEPS:
        return f"data_len {length}"
    if field_of(word0, 12, 2) == MODE_UNUSED:
        return "mode 3"
    address = staged[2] | field_of(staged[3], 0, 8) << 32
    if field_of(word0, 21, 1) and address % (package.AXI_DATA_W // 8):
        return f"nbr_addr {address:#x}"
    return None


def retry_fault(value):
    """Why RETRY refuses a written word, or None."""
    return "mode 3" if field_of(value, 8, 2) == MODE_UNUSED else None


def _staging(lines, resets):
    """APB records in order, each with the staged command words as they stand
    when it completes. A hardware reset clears the staging words."""
    resets = sorted(resets)
    staged = [0, 0, 0, 0]
    position = 0
    for line in lines:
        cycle = int(line[0])
        while position < len(resets) and resets[position] < cycle:
            staged = [0, 0, 0, 0]
            position += 1
        kind, addr = line[1], int(line[2], 16) & ~3
        if kind == "W" and not int(line[5]) and CMD_WORD0 <= addr < CMD_WORD0 + 16:
            slot = (addr - CMD_WORD0) // 4
            staged[slot] = _merge(staged[slot], int(line[3], 16), int(line[4], 16))
        yield line, staged, position


@dataclass
class Refusal:
    cycle: int
    register: str
    reason: str
    slverr: int            # PSLVERR of the recorded write


def range_checks(lines, package=FULL, resets=()):
    """The CMD_PUSH and RETRY writes of a recording that the range check must
    refuse, and the bits 10 and 11 that each IRQ_STATUS read must show, as
    (cycle, bits). A refused write sets its bit at its last cycle, IRQ_CLEAR
    clears the bits written, and a hardware reset clears both."""
    refusals, reads = [], []
    sticky, reset_count = 0, 0
    for (cycle, kind, addr, data, _, slverr), staged, position in _staging(lines, resets):
        if position != reset_count:
            sticky, reset_count = 0, position
        cycle, addr, data = int(cycle), int(addr, 16) & ~3, int(data, 16)
        if kind == "R":
            if addr == IRQ_STATUS:
                reads.append((cycle, sticky))
            continue
        if addr == CMD_PUSH:
            reason, bit, name = command_fault(staged, package), IRQ_CMD_RANGE, "CMD_PUSH"
        elif addr == RETRY:
            reason, bit, name = retry_fault(data), IRQ_RETRY_RANGE, "RETRY"
        else:
            if addr == IRQ_CLEAR:
                sticky &= ~data
            continue
        if reason:
            refusals.append(Refusal(cycle, name, reason, int(slverr)))
            sticky |= bit
    return refusals, reads


def decode_apb(lines, package=FULL, resets=()):
    """Commands with their zone snapshots, the CTRL writes and the status reads.

    A command's zone is taken as the table at its push. The tests write every
    zone before pushing, so this equals the snapshot of the later zone load.
    A push that the block refused, or whose staged command is out of range, is
    left out whatever the block answered.
    resets lists the cycles with i_rst_n low. A hardware reset returns CTRL
    and the staging words to 0 and keeps the zone table, so CTRL gets an
    entry of 0 at the first reset cycle after a nonzero value.
    """
    table = {}
    commands = []
    ctrl = []
    status_reads = []
    pending = sorted(resets)
    for (cycle, kind, addr, data, strb, slverr), staged, _ in _staging(lines, resets):
        cycle, addr, data, strb = int(cycle), int(addr, 16) & ~3, int(data, 16), int(strb, 16)

        # Hardware resets before this transfer
        earlier = [reset for reset in pending if reset < cycle]
        if earlier:
            pending = pending[len(earlier):]
            if ctrl and ctrl[-1][1]:
                ctrl.append((earlier[0], 0))

        if kind == "R":
            if STATUS_WORD0 <= addr < STATUS_WORD0 + 24:
                status_reads.append((cycle, (addr - STATUS_WORD0) // 4, data))
            continue
        if int(slverr):
            continue
        if ZONE_BASE <= addr < ZONE_BASE + 8 * ZONE_WORDS * 4:
            index = (addr - ZONE_BASE) // 4
            table[index] = _merge(table.get(index, 0), data, strb)
        elif addr == CMD_PUSH and not command_fault(staged, package):
            word0 = staged[0]
            zone_index = field_of(word0, 8, 3)
            base = zone_index * ZONE_WORDS
            words = [table.get(base + w, 0) for w in range(160)]
            commands.append(Command(
                cycle, field_of(word0, 0, 8), zone_index, field_of(word0, 12, 2),
                field_of(word0, 16, 2), field_of(word0, 20, 1), field_of(word0, 21, 1),
                field_of(word0, 22, 1), field_of(word0, 24, 4), field_of(staged[1], 0, 16),
                staged[2] | (field_of(staged[3], 0, 8) << 32), decode_zone(words)))
        elif addr == CTRL:
            ctrl.append((cycle, _merge(ctrl[-1][1] if ctrl else 0, data, strb)))
    return commands, ctrl, status_reads


def reset_cycles(adc):
    """Cycles with the hardware reset low, from the ADC record."""
    return [int(cycle) for cycle in adc[adc[:, 1] == 0, 0]] if len(adc) else []


@dataclass
class Recording:
    adc: np.ndarray           # cycle rst_n read_gate servo_gate s0..s11
    apb: list
    axi_ar: list
    axi_r: list
    apr: list
    clear: list = field(default_factory=list)   # cycles with the datapath clear high


def load(folder):
    folder = Path(folder)
    adc = np.array([[int(value) for value in row] for row in rows(folder / "adc.txt")],
                   dtype=np.int64)
    return Recording(adc, list(trace(folder, "apb.txt")), list(trace(folder, "axi_ar.txt")),
                     list(trace(folder, "axi_r.txt")), list(trace(folder, "apr.txt")),
                     [int(row[0]) for row in trace(folder, "clear.txt")])
