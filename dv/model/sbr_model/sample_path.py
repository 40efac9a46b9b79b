"""Sample path of the whole block from the ADC words: front end, defect
monitor, equalizer, timing loop and sync, run cycle by cycle.

The units feed each other back (the sequencer drives the loops that produce
the decisions it searches), and the sync and defect models work on a whole
run. We therefore iterate: every round replays the run with the sequencer and
defect outputs of the round before, and stops when they no longer change.
Every round fixes at least the next sequencer event, so few rounds are needed.
"""

import copy

import numpy as np

from . import defect, records, sync
from .equalizer import Equalizer
from .frontend import Frontend
from .params import FULL
from .timing import Timing

MAX_ROUNDS = 40
SOFT_RESET = 1 << 1
FETCH_VISIBLE = 2
BEAT_BITS = 128
READER_FAIL = 0x0014
READERS = 3
# Sequencer outputs the replay reads
SEQ_KEYS = ("pop", "active", "mode", "slot", "preamble", "data", "sync_pulse", "end_pulse",
            "nbr_use", "seed_set", "step", "command")


def neighbor_fetches(commands, axi_r, package=FULL, axi_ar=()):
    """K bits, error flags and completion cycle of every fetched command.

    Fetches are served in push order with ARID 0, so R beats are handed out to
    them in that order. With the recorded AR requests, a fetch starts at the
    burst that reads its command's neighbor address, so a command that a
    datapath clear dropped before its fetch takes no beats.
    """
    beats = [(int(row[0]), int(row[2], 16), int(row[3])) for row in axi_r]
    taken_by = _fetch_beats(commands, beats, axi_ar) if len(axi_ar) else None
    fetches = {}
    position = 0
    for index, command in enumerate(commands):
        if not command.nbr_enable:
            continue
        count = -(-command.data_len // BEAT_BITS)
        if taken_by is None:
            taken = beats[position:position + count]
            position += count
        elif index in taken_by:
            taken = taken_by[index][:count]
        else:
            continue
        bits = np.zeros(command.data_len, dtype=np.int64)
        errors = np.zeros(command.data_len, bool)
        for number, (_, data, resp) in enumerate(taken):
            first = number * BEAT_BITS
            span = min(BEAT_BITS, command.data_len - first)
            bits[first:first + span] = [(data >> i) & 1 for i in range(span)]
            errors[first:first + span] = resp != 0
        complete = taken[-1][0] + FETCH_VISIBLE if len(taken) == count else None
        fetches[index] = {"bits": bits, "errors": errors, "complete": complete,
                          "first_beat": taken[0][0] if taken else None,
                          "error_bits": int(errors.sum())}
    return fetches


def _fetch_beats(commands, beats, axi_ar):
    """R beats of every command whose fetch has an AR in the recording. A
    fetch is the run of bursts from the one at the command's neighbor address,
    each burst reading on where the one before ended."""
    bursts, position = [], 0
    for row in axi_ar:
        length = int(row[3]) + 1
        bursts.append((int(row[2], 16), length, beats[position:position + length]))
        position += length
    taken_by = {}
    following = 0
    for index, command in enumerate(commands):
        if not command.nbr_enable:
            continue
        first = next((number for number in range(following, len(bursts))
                      if bursts[number][0] == command.nbr_addr), None)
        if first is None:
            continue
        taken, address, following = [], command.nbr_addr, first
        count = -(-command.data_len // BEAT_BITS)
        while (following < len(bursts) and len(taken) < count
               and bursts[following][0] == address):
            address += bursts[following][1] * BEAT_BITS // 8
            taken += bursts[following][2]
            following += 1
        taken_by[index] = taken
    return taken_by


def neighbor_store(command, fetch, package=FULL):
    """K by internal step with the edge bits in place, as the buffer holds it."""
    bias, length = package.STEP_BIAS, command.data_len
    zone = command.zone
    steps = bias + length + 256
    kbit = np.zeros(steps, dtype=np.int64)
    kerr = np.zeros(steps, bool)
    for step in list(range(30, bias)) + list(range(bias + length, bias + length + 32)):
        kbit[step] = sync.known_bit(step, zone["preamble_len"], zone["sync_len"],
                                    zone["sync_pattern"])
    if fetch is not None:
        kbit[bias:bias + length] = fetch["bits"]
        kerr[bias:bias + length] = fetch["errors"]
    return kbit, kerr


def _sectors(commands):
    sectors = []
    for index, command in enumerate(commands):
        zone = command.zone
        sector = sync.Sector(index % 4, command.tag, command.mode, command.data_len,
                             command.nbr_enable, zone["preamble_len"], zone["sync_len"],
                             zone["sync_pattern"], zone["sync_tolerance"], zone["sync_window"],
                             sync_threshold=zone["sync_threshold"],
                             sync_retry_limit=zone["sync_retry_limit"],
                             target_own=tuple(zone["own"][0]), target_iti=tuple(zone["iti"][0]),
                             var_floor=tuple(zone["var_floor"]))
        sector.index = index
        sector.push = command.cycle
        sectors.append(sector)
    return sectors


def fetch_starts(commands, axi_ar):
    """Cycle of the first AR of every fetched command. Fetches go out in push
    order, and each one starts at its command's neighbor address."""
    requests = [(int(row[0]), int(row[2], 16)) for row in axi_ar]
    starts = {}
    position = 0
    for index, command in enumerate(commands):
        if not command.nbr_enable:
            continue
        found = next((number for number in range(position, len(requests))
                      if requests[number][1] == command.nbr_addr), None)
        if found is None:
            continue
        starts[index] = requests[found][0]
        position = found + 1
    return starts


def _nbr_complete(total, commands, fetches, starts=None):
    """o_nbr_complete per cycle, slots handed out in turn.

    A slot's bit drops when the next fetch on it is accepted. Commands can be
    queued long before they are prepared, so we take the next fetch's first AR
    instead of its push, or its first R beat where the recording holds no AR
    of it. That fetch is accepted only once an older sector has ended, so the
    syncs that read the bit see the block's value, unless the fetch's first AR
    waits past its own sector's sync behind other bursts. With neither the bit
    stays set to the end of a recording cut short. A command dropped by a
    datapath clear before its fetch is passed over.
    """
    starts = starts or {}
    mask = np.zeros(total, dtype=np.int64)
    for index, command in enumerate(commands):
        fetch = fetches.get(index)
        if fetch is None or fetch["complete"] is None:
            continue
        stop = total
        later = [i for i in range(index + 4, len(commands), 4)
                 if commands[i].nbr_enable and i in fetches][:1]
        if later:
            following = starts.get(later[0], fetches[later[0]]["first_beat"])
            stop = following if following is not None else total
        mask[fetch["complete"]:stop] |= 1 << (index % 4)
    return mask


def _enable(total, ctrl):
    enable = np.zeros(total, dtype=np.int64)
    for cycle, value in ctrl:
        enable[cycle + 1:] = value & 1
    return enable


def reader_fail_clears(apb):
    """Cycles of the READER_FAIL writes and the readers each one clears.

    Every write acts on its whole data, whatever PSTRB is, and one without
    PSLVERR drives the clear of its readers in the cycle after it.
    """
    clears = []
    for cycle, kind, addr, data, _, slverr in apb:
        if kind == "W" and int(addr, 16) & ~3 == READER_FAIL and not int(slverr):
            mask = int(data, 16) & ((1 << READERS) - 1)
            if mask:
                clears.append((int(cycle), mask))
    return clears


def _fail_clear(total, writes):
    mask = np.zeros(total, dtype=np.int64)
    for cycle, value in writes:
        if cycle + 1 < total:
            mask[cycle + 1] |= value
    return mask


def _drain_and_epoch(total, ctrl, clears, resets):
    """o_drain from the cycle after a soft-reset write through its clear, or
    through a hardware reset that comes first, and the epoch, which steps at
    the end of every clear and is 0 after reset. A write whose first access
    cycle, the one before its record, falls in a drain has no effect."""
    drain = np.zeros(total, dtype=np.int64)
    for cycle, value in ctrl:
        if value & SOFT_RESET and not drain[cycle - 1]:
            later = [stop for stop in sorted(clears | resets) if stop > cycle]
            drain[cycle + 1:(later[0] + 1 if later else total)] = 1
    epoch = np.zeros(total, dtype=np.int64)
    value = 0
    for cycle in range(total):
        epoch[cycle] = value
        if cycle in resets:
            value = 0
        elif cycle in clears:
            value = (value + 1) % 4
    return drain, epoch


CHECKPOINT = 1024


def _copy_state(state):
    """Deep copy of the unit states. The zone and the K bits are never
    changed in place, so the copies share them to keep the checkpoints small."""
    shared = (state["zone"], state["equalizer"].neighbor)
    return copy.deepcopy(state, {id(value): value for value in shared if value is not None})


class _Replay:
    """Unit states along the run, kept every CHECKPOINT cycles so that a later
    round restarts at the first cycle whose sequencer or defect input changed."""

    def __init__(self, adc, commands, fetches, enable, nbr_complete, package, clears=(),
                 drain=None, epoch=None, fail_clear=None):
        self.adc, self.commands, self.fetches = adc, commands, fetches
        self.enable, self.nbr_complete, self.package = enable, nbr_complete, package
        self.clears = set(clears)
        self.drain = drain if drain is not None else np.zeros(len(adc), dtype=np.int64)
        self.epoch = epoch if epoch is not None else np.zeros(len(adc), dtype=np.int64)
        self.fail_clear = (fail_clear if fail_clear is not None
                           else np.zeros(len(adc), dtype=np.int64))
        self.zero_zone = records.empty_zone()
        self.checkpoints = {}
        self.fe_cycles, self.eq_cycles, self.afe = [], [], []

    def run(self, seq, defect_out, first_change=0):
        start = max([c for c in self.checkpoints if c <= first_change], default=None)
        if start is None:
            state = {"frontend": Frontend(), "timing": Timing(),
                     "equalizer": Equalizer(self.package), "zone": self.zero_zone}
            start = 0
        else:
            state = _copy_state(self.checkpoints[start])
        self.checkpoints = {c: v for c, v in self.checkpoints.items() if c <= start}
        del self.fe_cycles[start:], self.eq_cycles[start:], self.afe[start:]
        for cycle in range(start, len(self.adc)):
            if cycle % CHECKPOINT == 0 and cycle not in self.checkpoints:
                self.checkpoints[cycle] = _copy_state(state)
            self._cycle(cycle, state, seq, defect_out)

    def _cycle(self, cycle, state, seq, defect_out):
        frontend, timing, equalizer = state["frontend"], state["timing"], state["equalizer"]
        row = self.adc[cycle]
        rst_n, read_gate, servo_gate = int(row[1]), int(row[2]), int(row[3])
        clear = int(cycle in self.clears)
        if not rst_n or clear:
            state["zone"] = self.zero_zone
        if cycle and seq[cycle - 1]["pop"] and seq[cycle - 1]["command"] >= 0:
            popped = seq[cycle - 1]["command"]
            command = self.commands[popped]
            state["zone"] = command.zone
            kbit, _ = neighbor_store(command, self.fetches.get(popped), self.package)
            equalizer.neighbor = kbit
        zone = state["zone"]
        here = seq[cycle]
        hold, erase, failed, fallback, event, _ = defect_out[cycle]

        samples = [[int(value) for value in row[4 + 4 * r:8 + 4 * r]] for r in range(3)]
        fe = frontend.step({"rst_n": rst_n, "clear": clear, "servo_gate": servo_gate,
                            "active": here["active"], "data": here["data"], "hold": hold,
                            "failed": failed, "adc": samples}, zone)
        fe_samples = fe["samples"] if fe["known"] else [[0] * 4 for _ in range(3)]
        fe_valid = int(fe["known"] and fe["valid"])
        self.fe_cycles.append({"rst_n": rst_n, "clear": clear, "active": here["active"],
                               "fe_valid": fe_valid,
                               "fail_clear": int(self.fail_clear[cycle]),
                               "clip": fe.get("clip", 0), "samples": fe_samples,
                               "adc": samples})

        eq = equalizer.step({"rst_n": rst_n, "clear": clear, "fe_valid": fe_valid, "hold": hold,
                             "fallback": fallback, "reader_failed": failed, "seq": here,
                             "fe": fe_samples, "zone": zone})
        decisions = 0
        for track in range(3):
            for lane in range(4):
                decisions |= int(eq["decision"][track][lane]) << (4 * track + lane)
        timing_zone = {"kp": zone["kp"], "ki": zone["ki"], "lol_threshold": zone["lol_threshold"],
                       "lol_count": zone["lol_count"], "own": zone["own"][0]}
        loop = timing.step(cycle, {"rst_n": rst_n, "clear": clear, "active": here["active"],
                                   "preamble": here["preamble"], "data": here["data"],
                                   "nbr_use": here["nbr_use"], "hold": hold,
                                   "servo_gate": servo_gate, "fe_valid": fe_valid,
                                   "fe": fe_samples, "eq_valid": int(eq["valid"]),
                                   "z": [int(v) for v in eq["sample"][0]],
                                   "error": [int(v) for v in eq["error"][0]],
                                   "decisions": decisions & 0xF, "zone": timing_zone})
        self.afe.append((cycle, loop["phase"] % 64, loop["freq"]))
        self.eq_cycles.append({
            "rst_n": rst_n, "clear": clear, "drain": int(self.drain[cycle]),
            "enable": int(self.enable[cycle]), "epoch": int(self.epoch[cycle]),
            "read_gate": read_gate, "servo_gate": servo_gate,
            "eq_valid": int(eq["valid"]),
            "lock_lost": loop["lock_lost"], "nbr_complete": int(self.nbr_complete[cycle]),
            "buf_overflow": 0, "reader_failed": failed, "defect_event": event, "erase": erase,
            "decisions": decisions, "var": [int(v) for v in eq["var"]],
            "mse": [int(v) for v in eq["mse"]],
            "samples": [[int(v) for v in track] for track in eq["sample"]]})


def _first_change(old, new):
    return next((cycle for cycle, (a, b) in enumerate(zip(old, new)) if a != b), None)


def _first_seq_change(old, new):
    return next((cycle for cycle, (a, b) in enumerate(zip(old, new))
                 if any(a[key] != b[key] for key in SEQ_KEYS)), None)


def run(adc, commands, ctrl, axi_r, package=FULL, clears=(), fail_clears=(), axi_ar=()):
    """Converged sample path: AFE codes, sync lines and the per-cycle inputs.

    clears lists the cycles with the datapath clear high, from the recording,
    and fail_clears the READER_FAIL writes (see reader_fail_clears). axi_ar
    holds the recorded AR requests. Start and end lines get the command's
    index in push order appended.
    """
    total = len(adc)
    fetches = neighbor_fetches(commands, axi_r, package, axi_ar)
    resets = {cycle for cycle in range(total) if not adc[cycle][1]}
    drain, epoch = _drain_and_epoch(total, ctrl, set(clears), resets)
    replay = _Replay(adc, commands, fetches, _enable(total, ctrl),
                     _nbr_complete(total, commands, fetches, fetch_starts(commands, axi_ar)),
                     package, clears, drain, epoch,
                     _fail_clear(total, fail_clears))
    seq = [dict.fromkeys(SEQ_KEYS, 0) | {"command": -1} for _ in range(total)]
    defect_out = [(0, 0, 0, 0, 0, 0)] * total

    # The replay reads the sequencer lines of the last round as they are,
    # because a copy of them costs several hundred bytes a cycle on a long run
    change = 0
    for _ in range(MAX_ROUNDS):
        lines = None
        replay.run(seq, defect_out, change)
        lines = sync.run_sync(replay.eq_cycles, _sectors(commands), package)
        new_defect = _defect(replay.fe_cycles, _zone_per_cycle(lines["seq"], commands, total))
        changes = [c for c in (_first_seq_change(seq, lines["seq"]),
                               _first_change(defect_out, new_defect)) if c is not None]
        if not changes:
            break
        change = min(changes)
        seq, defect_out = lines["seq"], new_defect
    else:
        raise RuntimeError("sample path did not converge")
    lines["start"] = [line + (index,) for line, index in zip(lines["start"],
                                                             lines["start_command"])]
    lines["end"] = [line + (index,) for line, index in zip(lines["end"], lines["end_command"])]
    return {"afe": replay.afe, "sync": lines, "cycles": replay.eq_cycles, "fetches": fetches,
            "frontend": replay.fe_cycles, "defect": defect_out, "drain": drain}


def _zone_per_cycle(seq, commands, total):
    zones = []
    zone = records.empty_zone()
    for cycle in range(total):
        if cycle and seq[cycle - 1]["pop"] and seq[cycle - 1]["command"] >= 0:
            zone = commands[seq[cycle - 1]["command"]].zone
        zones.append(zone)
    return zones


def _defect(fe_cycles, zones):
    """Defect monitor over the run, with the zone of the first sector.

    The defect model takes one zone for a whole run.
    """
    zone = next((z for z in zones
                 if z["fail_len"] or z["ta_threshold"] or z.get("ta_adc_threshold")),
                zones[-1])
    out = defect.run_defect(fe_cycles, zone)
    return [tuple(int(v) for v in entry) for entry in out]
