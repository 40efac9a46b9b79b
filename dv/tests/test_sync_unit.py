"""Sync unit testbench: sbr_sync against a word model written from doc/sync.rst."""

import numpy as np
import pytest

from conftest import run_sim, verilator_build

SOURCES = ["rtl/sbr_sync.f", "dv/units/sync/sbr_sync_tb.sv"]
TRACKS = 3
LANES = 4
GATE_DELAY = 21
READ_GATE_DELAY = 22
RESET_CYCLES = 4
STEP_BIAS = 64
SOFT_PREAMBLE_BITS = 8
SOFT_LAG = 2
SOFT_FIRST_WORD = 15


@pytest.fixture(scope="module")
def sync():
    return verilator_build("front/sync", SOURCES, "sbr_sync_tb")


class Scenario:
    """Per-cycle port values of a run, built sector by sector in eq words."""

    def __init__(self, rng, cycles):
        self.rng = rng
        self.cycles = cycles
        self.bits = rng.integers(0, 2, size=(TRACKS, cycles * LANES))
        self.word_gate = np.zeros(cycles + READ_GATE_DELAY, dtype=int)
        self.word_servo = np.zeros(cycles + GATE_DELAY, dtype=int)
        self.lock = np.zeros(cycles, dtype=int)
        self.nbr = rng.integers(0, 16, size=cycles)
        self.overflow = np.zeros(cycles, dtype=int)
        self.failed = np.zeros(cycles, dtype=int)
        self.failed[cycles // 2:] = 2
        self.defect = (rng.random(cycles) < 0.05).astype(int)
        self.erase = rng.integers(0, 16, size=cycles) * (rng.random(cycles) < 0.2)
        self.var = rng.integers(0, 1 << 16, size=(cycles, TRACKS))
        self.mse = rng.integers(0, 1 << 16, size=(cycles, TRACKS))
        self.samples = rng.integers(-256, 256, size=(cycles, TRACKS, LANES))
        self.enable = np.ones(cycles, dtype=int)
        self.clear = np.zeros(cycles, dtype=int)
        self.drain = np.zeros(cycles, dtype=int)
        self.epoch = np.full(cycles, 2, dtype=int)
        self.commands = []
        self.next_tag = 1
        self.soft_words = []

    def sector(self, word, mode, length, preamble, pattern, sync_len, tolerance, window,
               slot=0, nbr_enable=1, mark_errors=(0, 0, 0), mark_offset=(0, 0, 0),
               gate_fall=None, command=True, post_extra=24, tag=None, preamble_errors=(),
               soft=None, noise=0, repeat=0):
        """Write one sector whose read gate rises at eq word `word`. Returns its end word.

        soft: zone fields of the soft search and re-acquisition (threshold, retry_limit,
        own, iti). T0's samples are then the target's ideal values of the true bits plus
        noise, while the decisions carry the mark errors. repeat: a second 2T stretch of
        this many bits and an intact mark follow the first mark.
        """
        start = LANES * word + 40
        mark_bits = [(pattern >> (sync_len - 1 - j)) & 1 for j in range(sync_len)]
        head = preamble + sync_len + (repeat + sync_len if repeat else 0)
        truth = None
        for track in range(TRACKS):
            first_mark = start + preamble + mark_offset[track]
            for k in range(start, first_mark):
                self.bits[track, k] = 1 if (k - start) % 4 < 2 else 0
            for position in preamble_errors:
                self.bits[track, start + position] ^= 1
            self.bits[track, first_mark:first_mark + sync_len] = mark_bits
            if repeat:
                second = first_mark + sync_len
                for k in range(second, second + repeat):
                    self.bits[track, k] = 1 if (k - second) % 4 < 2 else 0
                self.bits[track, second + repeat:second + repeat + sync_len] = mark_bits
            tail = start + head + length
            for k in range(tail, tail + 32 + post_extra):
                self.bits[track, k] = 1 if (k - start) % 4 < 2 else 0
            if track == 0:
                truth = self.bits[0].copy()
            mark = list(mark_bits)
            for position in self.rng.choice(sync_len, size=mark_errors[track], replace=False):
                mark[position] ^= 1
            self.bits[track, first_mark:first_mark + sync_len] = mark
        end_word = (start + head + length + 32 + post_extra) // LANES + 1
        fall = gate_fall if gate_fall is not None else end_word
        self.word_gate[word:fall] = 1
        if soft is not None:
            self.ideal_samples(truth, soft, word - 12, end_word + 4, noise)
        if command:
            self.commands.append((LANES * word // LANES - 30, dict(
                slot=slot, tag=tag if tag is not None else self.next_tag, mode=mode, length=length, nbr_enable=nbr_enable,
                preamble=preamble, sync_len=sync_len, pattern=pattern, tolerance=tolerance,
                window=window, soft=soft)))
            self.next_tag += 1
        return fall

    def ideal_samples(self, truth, soft, first_word, last_word, noise):
        """T0's samples over words first_word to last_word: half the target's ideal value."""
        taps = soft_taps(soft)
        for word in range(max(first_word, 1), min(last_word, self.cycles)):
            for lane in range(LANES):
                k = LANES * word + lane
                ideal = sum(taps[j] * (2 * int(truth[k - j]) - 1) for j in range(5))
                value = ideal // 2 + int(self.rng.normal(0, noise)) if noise else ideal // 2
                self.samples[word, 0, lane] = max(-256, min(255, value))

    def port_gate(self, cycle):
        return int(self.word_gate[cycle + READ_GATE_DELAY])

    def port_servo(self, cycle):
        return int(self.word_servo[cycle + GATE_DELAY])

    def decision_mask(self, cycle):
        mask = 0
        for track in range(TRACKS):
            for lane in range(LANES):
                mask |= int(self.bits[track, LANES * cycle + lane]) << (LANES * track + lane)
        return mask

    def write(self, path):
        lines = []
        pending = sorted(self.commands, key=lambda item: item[0])
        for cycle in range(self.cycles):
            while pending and pending[0][0] <= cycle:
                _, cmd = pending.pop(0)
                lines.append("command " + " ".join(str(cmd[key]) for key in (
                    "slot", "tag", "mode", "length", "nbr_enable", "preamble", "sync_len",
                    "pattern", "tolerance", "window")))
                if cmd["soft"] is not None:
                    soft = cmd["soft"]
                    lines.append("soft " + " ".join(str(int(v)) for v in (
                        soft["threshold"], soft["retry_limit"], *soft["own"], *soft["iti"])))
            rst = int(cycle >= RESET_CYCLES)
            fields = [rst, self.clear[cycle], self.drain[cycle], self.enable[cycle],
                      self.epoch[cycle], self.port_gate(cycle),
                      self.port_servo(cycle), self.lock[cycle], self.nbr[cycle],
                      self.overflow[cycle], self.failed[cycle], self.defect[cycle],
                      self.erase[cycle], self.decision_mask(cycle)]
            fields += list(self.var[cycle]) + list(self.mse[cycle])
            fields += list(self.samples[cycle].reshape(-1))
            lines.append("cycle " + " ".join(str(int(v)) for v in fields))
        path.write_text("\n".join(lines) + "\n")


def known_bit(step, sync_len, preamble_len, pattern):
    if STEP_BIAS - sync_len <= step < STEP_BIAS:
        return (pattern >> (STEP_BIAS - 1 - step)) & 1
    return 1 if (step + sync_len + preamble_len) % 4 < 2 else 0


def soft_taps(soft):
    own, iti = soft["own"], soft["iti"]
    return [64 + iti[0], own[0] + iti[1], own[1] + iti[2], own[2], own[3]]


def correlation(scn, cmd, k):
    """C(k) of the soft search on T0's samples, as doc/sync.rst defines it."""
    taps = soft_taps(cmd["soft"])
    q = min(cmd["sync_len"], 32)
    z = lambda n: int(scn.samples[n // LANES, 0, n % LANES]) if 0 <= n < LANES * scn.cycles else 0
    total = 0
    for i in range(q + SOFT_PREAMBLE_BITS):
        x = 2 * known_bit(STEP_BIAS - 1 - i, q, cmd["preamble"], cmd["pattern"]) - 1
        u = sum(taps[j] * z(k - i + j) for j in range(5)) >> 6
        total += x * max(-512, min(511, u))
    return total


def model(scn):
    """Expected outputs from the port values, following doc/sync.rst."""
    cycles = scn.cycles
    queue = sorted(scn.commands, key=lambda item: item[0])
    gate = lambda c: scn.word_gate[c] if c >= 0 else 0
    servo = lambda c: scn.word_servo[c] if c >= 0 else 0
    bit = lambda track, k: int(scn.bits[track, k])
    seq = {key: np.zeros(cycles + 40, dtype=int) for key in (
        "pop", "active", "mode", "slot", "preamble", "data", "sync_pulse", "end_pulse",
        "nbr_use", "step", "ev_cmd_empty", "ev_sync_fail", "ev_abort", "ev_overflow")}
    starts, ends, writes = [], [], []
    state = "idle"
    sector = None
    mode = slot = 0
    for c in range(0, cycles - 3):
        y = c + 3
        if y < RESET_CYCLES + READ_GATE_DELAY:
            continue
        if state == "idle":
            if gate(c) and not gate(c - 1) and scn.enable[y]:
                ready = [item for item in queue if item[0] <= y]
                if ready:
                    cmd = ready[0][1]
                    queue.remove(ready[0])
                    seq["pop"][y] = 1
                    sector = dict(cmd=cmd, x=c, epoch=scn.epoch[y],
                                  fails=[[1] * 32 for _ in range(TRACKS)],
                                  detected=[0] * TRACKS, d=None, s=None, lane=None,
                                  miss=[0] * TRACKS, captured=None, retries=0,
                                  checks_from=c + 2, first_d=None, sm=None)
                    mode, slot = cmd["mode"], cmd["slot"]
                    state = "pre"
                else:
                    seq["ev_cmd_empty"][y + 1] = 1
            continue
        cmd = sector["cmd"]
        mask = [1, 1 if cmd["mode"] >= 1 else 0, 1 if cmd["mode"] >= 2 else 0]
        length = cmd["length"]
        q = min(cmd["sync_len"], 32)
        # Preamble checks from word x + 2 on, at most two failures per tolerated error
        detect = [0] * TRACKS
        limit = 2 * min(cmd["tolerance"], 2)
        soft = cmd["soft"] is not None and cmd["soft"]["threshold"] > 0
        if c >= sector["checks_from"]:
            for track in range(TRACKS):
                for lane in range(LANES):
                    k = LANES * c + lane
                    failed = int(bit(track, k) == bit(track, k - 2))
                    sector["fails"][track] = sector["fails"][track][1:] + [failed]
                    if sum(sector["fails"][track]) <= limit:
                        detect[track] = 1
        word_step = None
        if state == "data":
            word_step = STEP_BIAS - 1 - sector["lane"] + LANES * (c - sector["sm"])
        end = None
        if state == "data" and word_step >= STEP_BIAS + length + 32:
            end = dict()
        elif not gate(c) or servo(c) or scn.lock[c]:
            end = dict(abort_servo=servo(c), abort_lock=scn.lock[c])
            if not gate(c):
                end["abort_read_gate" if state == "data" else "sync_fail"] = 1
        elif state == "search" and c - sector["d"] > (cmd["preamble"] + cmd["window"]) >> 2:
            limit_retry = cmd["soft"]["retry_limit"] if cmd["soft"] is not None else 0
            if sector["retries"] < limit_retry:
                # Re-acquisition: detections cleared, steps before word c + 4 failed
                sector["retries"] += 1
                sector["detected"] = [0] * TRACKS
                sector["fails"] = [[1] * 32 for _ in range(TRACKS)]
                sector["checks_from"] = c + 4
                state = "pre"
            else:
                end = dict(sync_fail=1)
        elif state == "search":
            def matches(track, at_word, lane):
                k = LANES * at_word + lane
                wrong = sum(bit(track, k - j) ^ ((cmd["pattern"] >> j) & 1) for j in range(q))
                return wrong <= cmd["tolerance"]

            owner = None
            if soft:
                if c - sector["d"] > SOFT_LAG and c - sector["x"] >= SOFT_FIRST_WORD:
                    mark_word = c - SOFT_LAG
                    lanes = [lane for lane in range(LANES) if correlation(
                        scn, cmd, LANES * mark_word + lane) >= cmd["soft"]["threshold"]]
                    if lanes:
                        owner, lane = 0, lanes[0]
                        sector["miss"] = [int(mask[t] and not matches(t, mark_word, lane))
                                          for t in range(TRACKS)]
            else:
                mark_word = c
                searched = [sector["detected"][t] and mask[t] for t in range(TRACKS)]
                hits = [[int(searched[t] and matches(t, c, lane)) for lane in range(LANES)]
                        for t in range(TRACKS)]
                owner = next((t for t in range(TRACKS) if any(hits[t])), None)
                if owner is not None:
                    lane = hits[owner].index(1)
                    sector["miss"] = [int(mask[t] and not hits[t][lane]) for t in range(TRACKS)]
            if owner is not None:
                sector.update(s=c, sm=mark_word, lane=lane)
                sector["offset"] = min(LANES * (mark_word - sector["d"]) + lane, 4095)
                sector["nbr_in_time"] = int(cmd["nbr_enable"] and (scn.nbr[y] >> cmd["slot"]) & 1)
                sector["var_sync"] = list(scn.var[c])
                state = "data"
            else:
                sector["detected"] = [sector["detected"][t] or (detect[t] and mask[t])
                                      for t in range(TRACKS)]
        elif state == "pre":
            if any(detect[t] and mask[t] for t in range(TRACKS)):
                sector["d"] = c
                if sector["first_d"] is None:
                    sector["first_d"] = c
                sector["detected"] = [int(detect[t] and mask[t]) for t in range(TRACKS)]
                state = "search"
        if end is None and state == "data" and word_step is not None:
            last = STEP_BIAS + length - 1
            if word_step <= last < word_step + LANES:
                sector["captured"] = (list(scn.var[c]), list(scn.mse[c]))
        if end is None:
            continue
        # End word z = c
        z = c
        x = sector["x"]
        synced = sector["s"] is not None
        for cycle in range(x + 4, z + 4):
            seq["active"][cycle] = 1
        seq["end_pulse"][z + 4] = 1
        for cycle in range(x + 4, cycles + 40):
            seq["mode"][cycle], seq["slot"][cycle] = cmd["mode"], cmd["slot"]
        if sector["first_d"] is not None:
            stop = sector["s"] + 4 if synced else z + 4
            seq["preamble"][sector["first_d"] + 4:stop] = 1
        record = dict(slot=cmd["slot"], sync_fail=end.get("sync_fail", 0),
                      abort_lock=end.get("abort_lock", 0), abort_servo=end.get("abort_servo", 0),
                      abort_overflow=0, abort_read_gate=end.get("abort_read_gate", 0))
        var_end, mse_end = sector["captured"] or (list(scn.var[z]), list(scn.mse[z]))
        record.update(var=var_end, mse=mse_end, miss=0, offset=0)
        end_cycle = z + 16
        nwrites = 0
        erased = 0
        events = 0
        if synced:
            s, lane, sm = sector["s"], sector["lane"], sector["sm"]
            seq["sync_pulse"][s + 4] = 1
            for cycle in range(s + 4, z + 4):
                seq["step"][cycle] = 135 - lane + LANES * (s - sm) + LANES * (cycle - s - 4)
                seq["data"][cycle] = int(seq["step"][cycle] <= STEP_BIAS + length - 1)
                seq["nbr_use"][cycle] = sector["nbr_in_time"]
            record.update(miss=sum(b << t for t, b in enumerate(sector["miss"])),
                          offset=sector["offset"])
            edge_pre = sum(known_bit(30 + i, q, cmd["preamble"], cmd["pattern"]) << i
                           for i in range(34))
            edge_post = sum(known_bit(STEP_BIAS + length + i, q, cmd["preamble"], cmd["pattern"])
                            << i for i in range(32))
            starts.append((sm + 8, cmd["slot"], cmd["tag"], sector["epoch"],
                           sector["nbr_in_time"], *sector["var_sync"], edge_pre, edge_post))
            overflow_at = next((cycle for cycle in range(sm + 8, end_cycle)
                                if scn.overflow[cycle]), None)
            if overflow_at is not None:
                end_cycle = overflow_at + 1
                if overflow_at < z + 15:
                    record.update(sync_fail=0, abort_lock=0, abort_servo=0, abort_read_gate=0,
                                  var=[0] * 3, mse=[0] * 3)
                    sector["swallow"] = True
                record["abort_overflow"] = 1
            total = length // 4 + 16
            for m in range(total):
                cycle = sm + 9 + m
                if cycle >= end_cycle:
                    break
                values, flags = [], 0
                for j in range(LANES):
                    source = j + 1 + lane
                    word = sm - 8 + m + source // 4
                    flags |= ((int(scn.erase[word + 15]) >> (source % 4)) & 1) << j
                    values.append([int(scn.samples[word, t, source % 4]) for t in range(TRACKS)])
                samples = [values[j][t] for t in range(TRACKS) for j in range(LANES)]
                writes.append((cycle, cmd["slot"], 32 + 4 * m, flags, *samples))
                erased += bin(flags).count("1")
                nwrites += 1
            events = min(sum(int(scn.defect[cycle]) for cycle in range(sm + 8, end_cycle)), 255)
        else:
            starts.append((z + 15, cmd["slot"], cmd["tag"], sector["epoch"], 0, 0, 0, 0, 0, 0))
        record.update(end_step=32 + 4 * nwrites, erased=erased, events=events,
                      failed=int(scn.failed[end_cycle - 1]))
        ends.append((end_cycle, record["slot"], record["end_step"], record["sync_fail"],
                     record["abort_lock"], record["abort_servo"], record["abort_overflow"],
                     record["abort_read_gate"], *record["var"], *record["mse"], record["miss"],
                     record["failed"], record["offset"], record["erased"], record["events"],
                     sector["retries"]))
        seq["ev_sync_fail"][end_cycle] = record["sync_fail"]
        seq["ev_abort"][end_cycle] = int(any(record[key] for key in (
            "abort_lock", "abort_servo", "abort_overflow", "abort_read_gate")))
        seq["ev_overflow"][end_cycle] = record["abort_overflow"]
        state = "idle"
    return seq, starts, ends, writes


def parse(path):
    seq_rows, starts, ends, writes = [], [], [], []
    for line in path.read_text().splitlines():
        kind, *values = line.split()
        values = list(map(int, values))
        {"seq": seq_rows, "start": starts, "end": ends, "write": writes}[kind].append(tuple(values))
    return seq_rows, starts, ends, writes


SEQ_FIELDS = ["pop", "active", "mode", "slot", "preamble", "data", "sync_pulse", "end_pulse",
              "nbr_use", "seed_set", "step", "ev_cmd_empty", "ev_sync_fail", "ev_abort",
              "ev_overflow", "drained"]


def check(scn, out_path, low=RESET_CYCLES + READ_GATE_DELAY + 4, high=None):
    """Compare every output of the cycles low to high - 1 with the model of scn."""
    seq_rows, starts, ends, writes = parse(out_path)
    want_seq, want_starts, want_ends, want_writes = model(scn)
    high = high if high is not None else scn.cycles - 20
    inside = lambda items: [item for item in items if low <= item[0] < high]
    assert inside(starts) == inside(want_starts)
    assert inside(ends) == inside(want_ends)
    got_writes, exp_writes = inside(writes), inside(want_writes)
    for got, exp in zip(got_writes, exp_writes):
        assert got == exp, f"write differs: got {got[:4]}, expected {exp[:4]}"
    assert len(got_writes) == len(exp_writes)
    cycles = [row[0] for row in seq_rows if low <= row[0] < high]
    assert cycles == list(range(low, high)), \
        f"seq lines for {len(cycles)} of the {high - low} cycles {low} to {high - 1}"
    for row in seq_rows:
        cycle = row[0]
        if cycle < low or cycle >= high:
            continue
        for index, name in enumerate(SEQ_FIELDS):
            if name == "seed_set":
                failed = int(scn.failed[cycle - 1])
                want = 0 if failed == 0 else (failed & -failed).bit_length()
            elif name == "drained":
                want = 0
            else:
                want = want_seq[name][cycle]
            assert row[1 + index] == want, f"seq.{name} in cycle {cycle}: {row[1 + index]} != {want}"
    return want_starts, want_ends, want_writes


def test_sectors_normal_and_errors(sync, tmp_path):
    rng = np.random.default_rng(7)
    scn = Scenario(rng, 2600)
    pattern16 = 0xB38F
    pattern24 = 0x5A3C9D
    word = 60
    # Clean one-track sector
    word = scn.sector(word, mode=0, length=96, preamble=120, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, slot=1) + 5
    # Two tracks: T0 with two mark errors, T1 mark one bit early (flagged)
    word = scn.sector(word, mode=1, length=64, preamble=130, pattern=pattern24, sync_len=24,
                      tolerance=2, window=80, slot=2, mark_errors=(2, 0, 0),
                      mark_offset=(0, -1, 0)) + 3
    # Three tracks: T0 misses, T1 sets the position
    word = scn.sector(word, mode=2, length=128, preamble=140, pattern=pattern16, sync_len=16,
                      tolerance=0, window=64, slot=3, mark_errors=(4, 0, 1)) + 7
    # Sync fail: the mark is too damaged on the only track
    word = scn.sector(word, mode=0, length=64, preamble=120, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, slot=0, mark_errors=(5, 5, 5)) + 6
    # Read gate with no command
    word = scn.sector(word, mode=0, length=64, preamble=120, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, command=False) + 6
    # Loss of lock in the data
    fall = scn.sector(word, mode=1, length=256, preamble=120, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, slot=1)
    scn.lock[word + 70] = 1
    word = fall + 4
    # Servo gate inside the preamble
    fall = scn.sector(word, mode=0, length=64, preamble=160, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, slot=2)
    scn.word_servo[word + 12:word + 16] = 1
    word = fall + 4
    # Read gate falling in the postamble
    scn.sector(word, mode=0, length=64, preamble=120, pattern=pattern24, sync_len=24,
               tolerance=1, window=64, slot=3, gate_fall=word + (40 + 120 + 24 + 64 + 20) // 4)
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    starts, ends, writes = check(scn, out_path)
    outcome = [(e[3], e[4], e[5], e[6], e[7]) for e in ends]
    # Every planned case must have happened: 3 good, fail, lock, servo, read gate
    assert outcome.count((0, 0, 0, 0, 0)) == 3
    assert (1, 0, 0, 0, 0) in outcome
    assert (0, 1, 0, 0, 0) in outcome
    assert (0, 0, 1, 0, 0) in outcome
    assert (0, 0, 0, 0, 1) in outcome
    assert len(starts) == len(ends) == 7
    misses = [e[14] for e in ends]
    assert 0b010 in misses, "T1 disagreement not flagged"
    assert 0b101 in misses, "T0 and T2 misses not flagged"


def test_preamble_errors(sync, tmp_path):
    """Slicer errors every 30 bits of the preamble: a tolerance of one finds it, zero does not."""
    rng = np.random.default_rng(11)
    scn = Scenario(rng, 1400)
    pattern16 = 0xB38F
    errors = tuple(range(20, 200, 30))
    word = 60
    fall = scn.sector(word, mode=0, length=64, preamble=200, pattern=pattern16, sync_len=16,
                      tolerance=0, window=64, slot=0, preamble_errors=errors)
    word = fall + 6
    fall = scn.sector(word, mode=0, length=64, preamble=200, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, slot=1, preamble_errors=errors)
    word = fall + 6
    # Two errors in every window of 32 steps need a tolerance of two
    pairs = tuple(sorted(set(range(20, 200, 30)) | set(range(31, 200, 30))))
    scn.sector(word, mode=0, length=64, preamble=200, pattern=pattern16, sync_len=16,
               tolerance=2, window=64, slot=2, preamble_errors=pairs)
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    starts, ends, writes = check(scn, out_path)
    assert len(ends) == 3
    assert [e[3] for e in ends] == [1, 0, 0], "sync_fail per sector"
    assert len(starts) == 3


def test_overflow_and_back_to_back(sync, tmp_path):
    rng = np.random.default_rng(21)
    scn = Scenario(rng, 2000)
    word = 60
    ends_at = []
    for index in range(4):
        fall = scn.sector(word, mode=index % 3, length=64 + 32 * index, preamble=100,
                          pattern=0x9D2B7, sync_len=20, tolerance=2, window=40, slot=index,
                          post_extra=0)
        ends_at.append(fall)
        word = fall + 2
    scn.overflow[ends_at[1] + 60] = 1
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    starts, ends, writes = check(scn, out_path)
    assert len(ends) == 4
    assert sum(e[6] for e in ends) == 1, "overflow abort expected once"


@pytest.mark.parametrize("soft", [None, dict(threshold=830, retry_limit=2, own=[59, 11, 0, 0],
                                               iti=[24, 0, 0])])
def test_drain_and_clear_mid_sector(sync, tmp_path, soft):
    def build(with_first):
        scn = Scenario(np.random.default_rng(33), 1400)
        if with_first:
            scn.sector(60, mode=1, length=512, preamble=120, pattern=0xB38F, sync_len=16,
                       tolerance=1, window=64, slot=2, soft=soft)
        scn.sector(600, mode=0, length=128, preamble=120, pattern=0xC5A1, sync_len=16,
                   tolerance=1, window=64, slot=1, tag=9, soft=soft)
        return scn

    scn = build(True)
    drain_start, drain_end, clear_cycle = 170, 180, 181
    scn.drain[drain_start:drain_end] = 1
    scn.clear[clear_cycle:clear_cycle + 2] = 1
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    seq_rows, starts, ends, writes = parse(out_path)
    # Before the drain the run follows the model, writes included
    check(scn, out_path, high=drain_start + 1)
    assert any(w[0] <= drain_start for w in writes), "the drained sector never wrote"
    # Nothing leaves during the drain and the clear, and drained follows i_drain
    quiet = range(drain_start + 1, clear_cycle + 3)
    assert not [item for item in starts + ends + writes if item[0] in quiet]
    drained = {row[0]: row[-1] for row in seq_rows}
    assert all(drained[c] == 1 for c in range(drain_start + 1, drain_end + 1))
    assert all(drained[c] == 0 for c in range(drain_end + 1, drain_end + 40))
    # After the clear, the next sector is exactly what it would be on its own
    check(build(False), out_path, low=clear_cycle + 2 + READ_GATE_DELAY + 8)
    assert len([e for e in ends if e[0] > clear_cycle]) == 1


@pytest.mark.parametrize("seed,soft_share", [(3, 0), (4, 0), (5, 0), (6, 0.7), (8, 0.7)])
def test_random_sectors(sync, tmp_path, seed, soft_share):
    rng = np.random.default_rng(seed)
    scn = Scenario(rng, 3000)
    word = 60
    while word < 600:
        sync_len = int(rng.integers(8, 33))
        length = 16 * int(rng.integers(1, 17))
        preamble = int(rng.integers(80, 200))
        soft = None
        if soft_share and rng.random() < soft_share:
            soft = dict(threshold=int(rng.integers(0, 2500)), retry_limit=int(rng.integers(0, 3)),
                        own=[int(v) for v in rng.integers(-128, 128, size=4)],
                        iti=[int(v) for v in rng.integers(-128, 128, size=3)])
        fall = scn.sector(
            word, mode=int(rng.integers(0, 3)), length=length, preamble=preamble,
            pattern=int(rng.integers(0, 1 << sync_len)), sync_len=sync_len,
            tolerance=int(rng.integers(0, 4)), window=sync_len + int(rng.integers(0, 80)),
            slot=int(rng.integers(0, 4)), nbr_enable=int(rng.integers(0, 2)),
            mark_errors=tuple(int(v) for v in rng.integers(0, 4, size=3)),
            mark_offset=tuple(int(v) for v in rng.choice([0, 0, 0, -1, 1], size=3)),
            command=bool(rng.random() < 0.9), post_extra=int(rng.integers(0, 40)),
            soft=soft, noise=float(rng.integers(0, 40)) if soft else 0)
        span = fall - word
        event = rng.random()
        if event < 0.1:
            scn.lock[word + int(rng.integers(1, span))] = 1
        elif event < 0.2:
            scn.word_servo[word + int(rng.integers(1, span))] = 1
        elif event < 0.3:
            fall = word + int(rng.integers(2, span))
            scn.word_gate[fall:word + span] = 0
        word = fall + int(rng.integers(1, 12))
    for cycle in rng.integers(300, 2800, size=2):
        scn.overflow[cycle] = 1
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    starts, ends, writes = check(scn, out_path)
    assert len(ends) >= 4
    assert len(writes) > 30


# One-track zone that the testbench designs at 20 dB, and 0.55 of its noiseless peak
ZONE_SOFT = dict(threshold=830, retry_limit=0, own=[59, 11, 0, 0], iti=[24, 0, 0])


def mark_positions(scn, out_path):
    """Step index of the mark's last bit for every sync pulse, from seq.step."""
    seq_rows = parse(out_path)[0]
    positions = []
    for row in seq_rows:
        if row[7]:
            # the front-end word of cycle y is eq word y + 14 and carries step seq.step
            positions.append(LANES * (row[0] + 14) - (row[11] - (STEP_BIAS - 1)))
    return positions


def test_soft_search(sync, tmp_path):
    """Marks the decisions miss are found on T0's samples, with noise and in every mode."""
    rng = np.random.default_rng(41)
    scn = Scenario(rng, 2600)
    pattern16 = 0xA3B5
    pattern24 = 0x5A3C9D
    truth = []
    word = 60
    # Five decision errors in the mark, clean samples
    truth.append(LANES * word + 40 + 160 + 16 - 1)
    word = scn.sector(word, mode=0, length=96, preamble=160, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, slot=1, mark_errors=(5, 0, 0),
                      soft=ZONE_SOFT) + 5
    # Two tracks, noisy samples, T0's decisions miss the mark (flagged), T1's do not
    truth.append(LANES * word + 40 + 200 + 16 - 1)
    word = scn.sector(word, mode=1, length=128, preamble=200, pattern=pattern16, sync_len=16,
                      tolerance=1, window=64, slot=2, mark_errors=(4, 0, 0),
                      soft=ZONE_SOFT, noise=10) + 3
    # Three tracks and a 24-bit mark, whose side lobe eight steps early is 1,325 of a
    # peak of 2,529, so the threshold sits midway between them
    zone24 = dict(ZONE_SOFT, threshold=1900)
    truth.append(LANES * word + 40 + 180 + 24 - 1)
    word = scn.sector(word, mode=2, length=64, preamble=180, pattern=pattern24, sync_len=24,
                      tolerance=2, window=64, slot=3, mark_errors=(6, 6, 6),
                      soft=zone24, noise=6) + 7
    # Threshold above the peak: the window closes without a mark
    scn.sector(word, mode=0, length=64, preamble=160, pattern=pattern16, sync_len=16,
               tolerance=1, window=32, slot=0, soft=dict(ZONE_SOFT, threshold=4000))
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    starts, ends, writes = check(scn, out_path)
    assert [e[3] for e in ends] == [0, 0, 0, 1], "sync_fail per sector"
    assert mark_positions(scn, out_path) == truth, "soft search position"
    assert ends[1][14] == 0b001, "T0's decisions do not show the mark"
    assert ends[2][14] == 0b111


def test_reacquisition(sync, tmp_path):
    """A damaged first mark: the window closes, the preamble search starts over and finds
    the second stretch and its mark. Without a retry left the sector fails."""
    rng = np.random.default_rng(43)
    scn = Scenario(rng, 2400)
    pattern16 = 0xB38F
    retry = dict(ZONE_SOFT, threshold=0, retry_limit=1)
    word = 60
    second = LANES * word + 40 + 160 + 16 + 160 + 16 - 1
    word = scn.sector(word, mode=1, length=128, preamble=160, pattern=pattern16, sync_len=16,
                      tolerance=1, window=16, slot=1, mark_errors=(5, 5, 5), repeat=160,
                      soft=retry) + 5
    word = scn.sector(word, mode=0, length=128, preamble=160, pattern=pattern16, sync_len=16,
                      tolerance=1, window=16, slot=2, mark_errors=(5, 5, 5), repeat=160,
                      soft=dict(retry, retry_limit=0)) + 5
    # Soft search with two retries allowed, and a drop-out over the first mark's samples
    third = LANES * word + 40 + 160 + 16 + 160 + 16 - 1
    scn.sector(word, mode=0, length=64, preamble=160, pattern=pattern16, sync_len=16,
               tolerance=1, window=16, slot=3, repeat=160, soft=dict(ZONE_SOFT, retry_limit=2))
    first_mark = LANES * word + 40 + 160
    scn.samples[(first_mark - 8) // LANES:(first_mark + 24) // LANES, 0, :] = 0
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    starts, ends, writes = check(scn, out_path)
    assert [(e[3], e[19]) for e in ends[:2]] == [(0, 1), (1, 0)], "sync_fail and sync_retries"
    assert (ends[2][3], ends[2][19]) == (0, 1)
    positions = mark_positions(scn, out_path)
    assert positions == [second, third]


def test_minimum_postamble(sync, tmp_path):
    """A 32-bit postamble: read gate high through the port cycle that pairs with the eq
    word holding the last postamble step, low from the next, ends normally. One cycle
    less is abort_read_gate."""
    rng = np.random.default_rng(47)
    scn = Scenario(rng, 1400)
    outcomes = []
    word = 60
    for soft, shorten in ((None, 0), (ZONE_SOFT, 0), (None, 1)):
        start = LANES * word + 40
        last_word = (start + 160 + 16 + 128 + 31) // LANES
        fall = last_word + 1 - shorten
        scn.sector(word, mode=0, length=128, preamble=160, pattern=0xA3B5, sync_len=16,
                   tolerance=1, window=64, slot=len(outcomes), post_extra=0, gate_fall=fall,
                   soft=soft)
        # The port gate of the ADC word that carries the 32nd postamble bit
        assert scn.port_gate(last_word - READ_GATE_DELAY) == 1 - shorten
        assert scn.port_gate(last_word - READ_GATE_DELAY + 1) == 0
        outcomes.append(last_word)
        word = fall + 3
    stim_path = tmp_path / "stim.txt"
    out_path = tmp_path / "out.txt"
    scn.write(stim_path)
    run_sim(sync, [f"stim={stim_path}", f"out={out_path}"], timeout=120)
    starts, ends, writes = check(scn, out_path)
    assert [e[3:8] for e in ends] == [(0, 0, 0, 0, 0), (0, 0, 0, 0, 0), (0, 0, 0, 0, 1)]
    assert [e[2] for e in ends[:2]] == [STEP_BIAS + 128 + 32] * 2
