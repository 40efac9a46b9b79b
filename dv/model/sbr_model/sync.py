"""Sync and sector sequencer, bit for bit: preamble and mark search on the
tentative decisions, seq_t, start and end records and the buffer writes."""

from dataclasses import dataclass, field

from .params import FULL

GATE_DELAY = 21
# The read gate marks bits on the medium, which reach an eq word up to a word
# after the samples of its ADC word, so it pairs one cycle further back
READ_GATE_DELAY = 22
PREAMBLE_STEPS = 32
PREAMBLE_TOLERANCE_MAX = 2
# Soft mark search: preamble bits correlated ahead of the mark, the words its
# result lags the mark word, and the range of the filtered samples
SOFT_PREAMBLE_BITS = 8
SOFT_LAG = 2
SOFT_MIN, SOFT_MAX = -512, 511
# First found word after the rise, so the correlation sees only samples
# filtered with the zone loaded at the pop
SOFT_FIRST_WORD = 15


def known_bit(step, preamble_len, sync_len, pattern):
    """Bit of the sector format at an internal step outside the data."""
    length = min(sync_len, 32)
    j = 63 - step
    if 0 <= j < length:
        return (pattern >> j) & 1
    return 1 if (step + sync_len + preamble_len) % 4 in (0, 1) else 0


@dataclass
class Sector:
    slot: int
    tag: int
    mode: int
    data_len: int
    nbr_enable: int
    preamble_len: int
    sync_len: int
    sync_pattern: int
    sync_tolerance: int
    sync_window: int
    epoch: int = 0
    rise: int = None          # eq word x
    detect: int = None        # eq word d
    mark: int = None          # eq word s
    lane: int = 0
    end: int = None           # eq word z
    status: dict = field(default_factory=dict)
    sync_miss: int = 0
    dropped: int = None       # first cycle without the sector after a drain or reset
    index: int = 0            # position in push order
    push: int = None          # cycle of the CMD_PUSH write, None if queued from the start
    sync_threshold: int = 0   # 0 for the hard mark search
    sync_retry_limit: int = 0
    target_own: tuple = (0, 0, 0, 0)    # T0's own taps of the zone
    target_iti: tuple = (0, 0, 0)       # T0's taps of K
    var_floor: tuple = (0, 0, 0)        # zone's variance floor of each track, in units of 64
    mark_word: int = None     # eq word s_m holding the mark's last bit
    first_detect: int = None  # first detection, where seq.preamble rises
    retries: int = 0          # re-acquisitions made


def soft_taps(own, iti):
    """Taps of T0's ideal value with K's bits equal to T0's."""
    return (64 + iti[0], own[0] + iti[1], own[1] + iti[2], own[2], own[3])


def soft_known(sector):
    """The known bits ending with the mark as +1 or -1, x(0) at step 63."""
    count = min(sector.sync_len, 32) + SOFT_PREAMBLE_BITS
    return [2 * known_bit(63 - i, sector.preamble_len, sector.sync_len, sector.sync_pattern) - 1
            for i in range(count)]


def soft_correlation(sample, step, taps, known):
    """C(k) of the soft mark search, sample(k) giving T0's equalized sample."""
    total = 0
    for i, bit in enumerate(known):
        k = step - i
        filtered = sum(tap * sample(k + j) for j, tap in enumerate(taps)) >> 6
        total += bit * min(max(filtered, SOFT_MIN), SOFT_MAX)
    return total


def run_sync(cycles, commands, package=FULL):
    """Expected harness lines for a run.

    cycles: per cycle dict with rst_n, clear, drain, enable, epoch, read_gate,
    servo_gate, lock_lost, nbr_complete, buf_overflow, reader_failed,
    defect_event, erase, decisions (mask, bit 4t + l), var, mse, samples (3 x 4).
    commands: Sector objects in queue order. Returns a dict of line lists:
    seq (every cycle), start, end and write.
    """
    total = len(cycles)
    queue = list(commands)
    resets = [cycle for cycle, entry in enumerate(cycles) if not entry["rst_n"] or entry["clear"]]
    hardware = {cycle for cycle, entry in enumerate(cycles) if not entry["rst_n"]}

    def reset_release(word):
        before = [cycle for cycle in resets if cycle < word]
        return before[-1] + 1 if before else 0

    def gate(name, word):
        """Gate paired with eq word `word`; the delay line starts low after reset."""
        source = word - (READ_GATE_DELAY if name == "read_gate" else GATE_DELAY)
        if source < 0 or source < reset_release(word):
            return 0
        return cycles[source][name]

    def blocked(cycle):
        """From the cycle after i_drain is seen high, or after a reset cycle, the
        unit sends nothing."""
        return 0 < cycle <= total and (bool(cycles[cycle - 1].get("drain", 0))
                                       or cycle - 1 in hardware)

    def decision(track, step):
        word, lane = divmod(step, 4)
        if word < 0 or word >= total:
            return 0
        return (cycles[word]["decisions"] >> (4 * track + lane)) & 1

    def sample(step):
        word, lane = divmod(step, 4)
        if word < 0 or word >= total:
            return 0
        return cycles[word]["samples"][0][lane]

    # Idle until a read-gate rise; a sector then runs to its end word
    sectors = []
    empty_events = []
    word = 0
    previous_gate = 0
    while word < total:
        if word in resets:
            # Reset and clear empty the command queue
            queue = [sector for sector in queue if sector.push is None or sector.push >= word]
            previous_gate = 0
            word += 1
            continue
        read_gate = gate("read_gate", word)
        if read_gate and not previous_gate and word + 3 < total:
            control = cycles[word + 3]
            if control["enable"] and not control.get("drain", 0) and not blocked(word + 3):
                ready = [sector for sector in queue if sector.push is None or sector.push < word + 3]
                if ready:
                    sector = ready[0]
                    queue.remove(sector)
                    sector.rise = word
                    sector.epoch = control["epoch"]
                    sectors.append(sector)
                    _search(sector, word, cycles, gate, decision, total, package, blocked,
                            sample)
                    if sector.end >= total:
                        break
                    previous_gate = gate("read_gate", sector.end)
                    word = sector.end + 1
                    continue
                empty_events.append(word + 4)
        previous_gate = read_gate
        word += 1
    return _lines(cycles, sectors, empty_events, package)


def _search(sector, rise, cycles, gate, decision, total, package, blocked=lambda cycle: False,
            sample=lambda step: 0):
    """Preamble detection, mark search, re-acquisitions and end word of one sector."""
    tracks = {0: 1, 1: 2}.get(sector.mode, 3)
    bias = package.STEP_BIAS
    fail_limit = 2 * min(sector.sync_tolerance, PREAMBLE_TOLERANCE_MAX)
    length = min(sector.sync_len, 32)
    soft = sector.sync_threshold > 0
    taps = soft_taps(sector.target_own, sector.target_iti)
    known = soft_known(sector)

    def hard_lanes(track, word):
        lanes = []
        for lane in range(4):
            step = 4 * word + lane
            errors = sum(decision(track, step - j) ^ ((sector.sync_pattern >> j) & 1)
                         for j in range(length))
            if errors <= sector.sync_tolerance:
                lanes.append(lane)
        return lanes

    def acquire(first_counted):
        """Preamble search state: steps before first_counted count as failed."""
        return ([[1] * PREAMBLE_STEPS for _ in range(tracks)], [None] * tracks, first_counted)

    # Steps before lane 0 of eq word x + 2 count as failed checks
    fails, detected_in, first_counted = acquire(4 * (rise + 2))
    limit = None
    word = rise + 1
    while word < total:
        # A drain or a reset drops the sector from the cycle that evaluates this word on
        if blocked(word + 3):
            sector.dropped = word + 3
            sector.end = word - 1
            return

        # Preamble checks from lane 0 of word x + 2
        if word >= rise + 2:
            for track in range(tracks):
                for lane in range(4):
                    step = 4 * word + lane
                    differs = (step >= first_counted
                               and decision(track, step) != decision(track, step - 2))
                    fails[track] = fails[track][1:] + [0 if differs else 1]
                    if sum(fails[track]) <= fail_limit and detected_in[track] is None:
                        detected_in[track] = word
            if sector.detect is None and any(value is not None for value in detected_in):
                sector.detect = word
                if sector.first_detect is None:
                    sector.first_detect = word
                limit = word + ((sector.preamble_len + sector.sync_window) >> 2)

        # Mark search in the window after detection. The soft search takes its
        # candidates from the mark word two words back.
        found = None
        if sector.mark is None and sector.detect is not None and not soft \
                and sector.detect < word <= limit:
            matches = {}
            for track in range(tracks):
                if detected_in[track] is None or detected_in[track] >= word:
                    continue
                lanes = hard_lanes(track, word)
                if lanes:
                    matches[track] = lanes
            if matches:
                lane = matches[min(matches)][0]
                miss = sum(1 << track for track in range(tracks)
                           if lane not in matches.get(track, []))
                found = (lane, miss, word)
        if sector.mark is None and sector.detect is not None and soft \
                and sector.detect + SOFT_LAG < word <= limit and word >= rise + SOFT_FIRST_WORD:
            mark_word = word - SOFT_LAG
            lanes = [lane for lane in range(4)
                     if soft_correlation(sample, 4 * mark_word + lane, taps, known)
                     >= sector.sync_threshold]
            if lanes:
                lane = lanes[0]
                miss = sum(1 << track for track in range(tracks)
                           if lane not in hard_lanes(track, mark_word))
                found = (lane, miss, mark_word)

        # End conditions of this word
        # The gates and lock are checked through the word of the last
        # postamble step, so the word after it ends the sector normally
        status = {}
        if sector.mark is not None:
            last_word = sector.mark_word + (bias + sector.data_len + 31 - (63 - sector.lane)) // 4
            if word == last_word + 1:
                status["normal"] = 1
        if not status:
            if gate("servo_gate", word):
                status["abort_servo"] = 1
            if cycles[word]["lock_lost"]:
                status["abort_lock"] = 1
            if not gate("read_gate", word):
                status["abort_read_gate" if sector.mark is not None else "sync_fail"] = 1
        window_closed = sector.mark is None and limit is not None and word == limit + 1
        if window_closed and not status and sector.retries < sector.sync_retry_limit:
            # Re-acquisition: detections cleared, a new d and window to come
            sector.retries += 1
            sector.detect = None
            limit = None
            fails, detected_in, first_counted = acquire(4 * (word + 4))
        elif window_closed:
            status["sync_fail"] = 1
        aborting = any(key != "normal" for key in status)
        if found is not None and not aborting:
            sector.mark = word
            sector.lane, sector.sync_miss, sector.mark_word = found
        if status:
            sector.end = word
            sector.status = status
            return
        word += 1
    sector.end = total + 100


def _lines(cycles, sectors, empty_events, package):
    total = len(cycles)
    bias = package.STEP_BIAS
    seq = [dict(pop=0, active=0, mode=0, slot=0, preamble=0, data=0, sync_pulse=0, end_pulse=0,
                nbr_use=0, seed_set=0, step=0, ev_cmd_empty=0, ev_sync_fail=0, ev_abort=0,
                ev_overflow=0, drained=0, command=-1) for _ in range(total)]
    starts, ends, writes = [], [], []
    start_commands, end_commands = [], []

    # o_drained from the cycle after i_drain is seen until the clear
    for cycle in range(1, total):
        previous = cycles[cycle - 1]
        if previous.get("drain", 0) and previous["rst_n"] and not previous["clear"]:
            seq[cycle]["drained"] = 1

    # seed_set follows reader_failed of the previous cycle
    for cycle in range(1, total):
        if not cycles[cycle - 1]["rst_n"] or cycles[cycle - 1]["clear"]:
            continue
        failed = cycles[cycle - 1]["reader_failed"]
        seq[cycle]["seed_set"] = 0 if not failed else 1 + ((failed & -failed).bit_length() - 1)
    for cycle in empty_events:
        if cycle < total:
            seq[cycle]["ev_cmd_empty"] = 1

    mode, slot = 0, 0
    for index, sector in enumerate(sectors):
        x, z = sector.rise, sector.end
        following = sectors[index + 1].rise + 4 if index + 1 < len(sectors) else total
        if x + 3 < total:
            seq[x + 3]["pop"] = 1
            seq[x + 3]["command"] = sector.index
        for cycle in range(x + 4, min(following, total)):
            seq[cycle]["mode"] = sector.mode
            seq[cycle]["slot"] = sector.slot
        # active ends the cycle before end_pulse, so it drops between sectors
        for cycle in range(x + 4, min(z + 4, total)):
            seq[cycle]["active"] = 1
        if z + 4 < total and sector.dropped is None:
            seq[z + 4]["end_pulse"] = 1
        if sector.first_detect is not None:
            stop = sector.mark + 4 if sector.mark is not None else z + 4
            for cycle in range(sector.first_detect + 4, min(stop, z + 4, total)):
                seq[cycle]["preamble"] = 1
        data_steps = bias + sector.data_len
        nbr_in_time = 0
        if sector.mark is not None:
            s, lane = sector.mark, sector.lane
            pulse = s + 4
            if pulse < total:
                seq[pulse]["sync_pulse"] = 1
            sample_cycle = s + 3
            if sample_cycle < total:
                nbr_in_time = int(sector.nbr_enable
                                  and (cycles[sample_cycle]["nbr_complete"] >> sector.slot) & 1)
            first_step = 135 - lane + 4 * (s - sector.mark_word)
            for cycle in range(pulse, min(z + 4, total)):
                step = first_step + 4 * (cycle - pulse)
                seq[cycle]["step"] = step
                seq[cycle]["nbr_use"] = nbr_in_time
                seq[cycle]["data"] = int(step <= data_steps - 1)

        # Records and writes
        status = dict(sector.status)
        start_cycle = sector.mark_word + 8 if sector.mark is not None else z + 15
        record_cycle = z + 16 if sector.dropped is None else min(sector.dropped, total)
        overflow_cycle = None
        for cycle in range(start_cycle, min(record_cycle, total)):
            if cycles[cycle]["buf_overflow"]:
                overflow_cycle = cycle
                break
        writes_made = 0
        erased = 0
        if sector.mark is not None:
            s, lane = sector.mark_word, sector.lane
            count = (sector.data_len + 64) // 4
            for m in range(count):
                cycle = s + 9 + m
                if cycle >= record_cycle or cycle >= total:
                    break
                if overflow_cycle is not None and cycle > overflow_cycle:
                    break
                erase_bits = 0
                samples = [[0] * 4 for _ in range(3)]
                for j in range(4):
                    source_lane = (j + 1 + lane) % 4
                    source_word = s - 8 + m + (j + 1 + lane) // 4
                    for track in range(3):
                        samples[track][j] = cycles[source_word]["samples"][track][source_lane]
                    erase_cycle = source_word + 15
                    if erase_cycle < total and (cycles[erase_cycle]["erase"] >> source_lane) & 1:
                        erase_bits |= 1 << j
                erased += bin(erase_bits).count("1")
                writes.append((cycle, sector.slot, 32 + 4 * m, erase_bits,
                               *[value for track in samples for value in track]))
                writes_made += 1

        edge_pre = edge_post = 0
        var_sync = [0, 0, 0]
        if sector.mark is not None:
            for i in range(34):
                edge_pre |= known_bit(30 + i, sector.preamble_len, sector.sync_len,
                                      sector.sync_pattern) << i
            for i in range(32):
                edge_post |= known_bit(data_steps + i, sector.preamble_len, sector.sync_len,
                                       sector.sync_pattern) << i
            var_sync = [max(value, floor << package.VAR_FLOOR_SHIFT)
                        for value, floor in zip(cycles[sector.mark]["var"], sector.var_floor)]
        if start_cycle < (total if sector.dropped is None else min(sector.dropped, total)):
            start_commands.append(sector.index)
            starts.append((start_cycle, sector.slot, sector.tag, sector.epoch,
                           nbr_in_time if sector.mark is not None else 0, *var_sync,
                           edge_pre, edge_post))

        if overflow_cycle is not None and overflow_cycle < record_cycle - 1:
            record_cycle = overflow_cycle + 1
            status = {"abort_overflow": 1}
            var_end = mse = [0, 0, 0]
        else:
            if overflow_cycle is not None:
                status["abort_overflow"] = 1
            last_data_word = z
            if sector.mark is not None:
                candidate = sector.mark_word + (data_steps - 1 - (63 - sector.lane)) // 4
                last_data_word = min(candidate, z)
            var_end = list(cycles[last_data_word]["var"])
            mse = list(cycles[last_data_word]["mse"])
        defects = sum(cycles[c]["defect_event"] for c in range(start_cycle, min(record_cycle, total)))
        if record_cycle < total and sector.dropped is None:
            end_commands.append(sector.index)
            failed = cycles[record_cycle - 1]["reader_failed"]
            ends.append((record_cycle, sector.slot, 32 + 4 * writes_made,
                         status.get("sync_fail", 0), status.get("abort_lock", 0),
                         status.get("abort_servo", 0), status.get("abort_overflow", 0),
                         status.get("abort_read_gate", 0), *var_end, *mse,
                         sector.sync_miss if sector.mark is not None else 0, failed,
                         min(4 * (sector.mark_word - sector.detect) + sector.lane, 4095)
                         if sector.mark is not None else 0,
                         min(erased, 65535), min(defects, 255), sector.retries))
            seq[record_cycle]["ev_sync_fail"] = status.get("sync_fail", 0)
            seq[record_cycle]["ev_abort"] = int(any(key.startswith("abort") for key in status))
            seq[record_cycle]["ev_overflow"] = status.get("abort_overflow", 0)
    return {"seq": seq, "start": starts, "end": ends, "write": writes,
            "start_command": start_commands, "end_command": end_commands}
