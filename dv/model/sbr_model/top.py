"""Sector-level composition of the detection path: windows, BMU lanes, engines
and LLR lanes for every pass over a buffered sector."""

import os
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import apriori, bmu, llr, records, sample_path, sova, windows
from .params import FULL, SMALL

PASS_FIRST, PASS_ITER, PASS_RETRY = 0, 1, 2
ENDED_DELAY = 8
ITI_NONE, ITI_KNOWN, ITI_DECIDED = 0, 1, 2
RETRY = 0x0060
RETRY_COMMANDED, RETRY_THREE, RETRY_SCALE, RETRY_APRIORI = range(4)
(EV_CMD_EMPTY, EV_SYNC_FAIL, EV_ABORT, EV_OVERFLOW, EV_NBR_ERROR, EV_APR_DISCARD,
 EV_RETRY_REJECT, EV_READER_FAIL) = range(8)

# Positions in the sequencer's start and end lines
START_EDGE_PRE, START_EDGE_POST, START_INDEX = 8, 9, 10
END_FIELDS = 19


@dataclass
class Packet:
    window: windows.Window
    track: int
    llrs: np.ndarray          # output LLRs of the core steps
    posterior: np.ndarray     # a-posteriori LLRs before extrinsic and scaling
    decisions: np.ndarray
    erase: np.ndarray


@dataclass
class Pass:
    kind: int
    iteration: int
    packets: list
    quality: int


def issued_windows(tiles, cfg):
    """Windows a pass issues: after an abort, those whose core starts below end_step."""
    if not cfg.get("aborted"):
        return list(tiles)
    return [window for window in tiles if window.core_first < cfg["end_step"]]


def _run_kind(tiles, kind_iti, store, cfg, pass_kind, apriori_on, package):
    """Symbols, reliabilities and sideband of the core steps of windows of one kind.

    A step's metrics do not depend on the window, so they are formed once over
    the steps of every window and cut into windows, which then run through
    the engine as one batch.
    """
    origin = min(window.first_step for window in tiles)
    end = max(window.last_step for window in tiles)
    desc = {"pass": pass_kind, "sub": tiles[0].sub, "track_low": tiles[0].track_low,
            "iti": kind_iti, "apriori": int(apriori_on), "first_step": origin,
            "last_step": end}
    metrics, side = bmu.lane_metrics(desc, cfg, store, package)

    longest = max(window.steps for window in tiles)
    batch = np.zeros((len(tiles), longest, 16, 4), dtype=np.int32)
    core = np.zeros((len(tiles), longest), bool)
    for index, window in enumerate(tiles):
        first = window.first_step - origin
        batch[index, :window.steps] = metrics[first:first + window.steps]
        offset = window.core_first - window.first_step
        core[index, offset:offset + window.core_last - window.core_first + 1] = True
    pair = np.array([window.pair for window in tiles])[:, None]
    emit, symbol, rel = sova.sova_arrays(batch, pair, core, package.PATH_DEPTH,
                                         package.REL_DEPTH, package.REL_MAX)

    out = []
    for index, window in enumerate(tiles):
        offset = window.core_first - window.first_step
        span = slice(offset, offset + window.core_last - window.core_first + 1)
        assert emit[index, span].all()
        first = window.core_first - origin
        out.append((symbol[index, span], rel[index, span],
                    side[first:first + window.core_last - window.core_first + 1]))
    return out


def detect_pass(mode, cfg, store, pass_kind=PASS_FIRST, apriori=False, llr_scale=8,
                nbr_enable=True, package=FULL):
    """LLR packets of one pass, lower (or only) windows first, then upper windows.

    mode is 1, 2 or 3 tracks. store holds the per-step arrays of the sample
    buffer (sample (3, n), erase), the neighbor store (kbit, kerr, with the
    edge bits in place) and the decision store (dec, holding T0's edge bits;
    the lower windows' decisions are written into a copy of it), and apr
    (3, n) for iteration passes. cfg is as for bmu.lane_window.
    """
    tiles = issued_windows(windows.tile(mode, cfg["data_len"], package), cfg)
    store = dict(store)
    store["dec"] = np.array(store["dec"], dtype=np.int64).copy()
    lower = [window for window in tiles if window.sub != windows.SUB_UPPER]
    upper = [window for window in tiles if window.sub == windows.SUB_UPPER]
    iti_kind = ITI_KNOWN if nbr_enable else ITI_NONE

    packets = []
    for kind, kind_iti in ((lower, iti_kind), (upper, ITI_DECIDED)):
        if not kind:
            continue
        results = _run_kind(kind, kind_iti, store, cfg, pass_kind, apriori, package)
        for window, (symbols, rels, side) in zip(kind, results):
            posterior = llr.bit_llrs(rels, symbols, window.pair)
            out = llr.llr(rels, symbols, window.pair, side[:, 1:], side[:, 0], llr_scale)
            if window.sub == windows.SUB_LOWER:
                store["dec"][window.core_first:window.core_last + 1] = symbols & 1
            for bit in range(2 if window.pair else 1):
                track = window.track_low + bit
                if track in window.out_tracks:
                    packets.append(Packet(window, track, out[:, bit], posterior[:, bit],
                                          (symbols >> bit) & 1, side[:, 0].astype(bool)))
    return packets


def pass_quality(packets):
    """Sum of the window quality counts of a pass."""
    return sum(llr.quality(packet.posterior[:, None], packet.erase, [True])
               for packet in packets)


def detect_sector(mode, cfg, store, apriori_source=None, iterations=0, llr_scale=8,
                  nbr_enable=True, package=FULL):
    """Every pass of a sector: the first pass, then up to `iterations` global iterations.

    apriori_source(iteration, passes) gives the a-priori LLRs (3, n) by
    internal step for an iteration, in the order the decoder sent them, or
    None when they never arrive (the pass then never runs). An aborted sector
    runs no iteration.
    """
    first = detect_pass(mode, cfg, store, PASS_FIRST, False, llr_scale, nbr_enable, package)
    passes = [Pass(PASS_FIRST, 0, first, pass_quality(first))]
    if cfg.get("aborted") or apriori_source is None:
        return passes
    for iteration in range(1, iterations + 1):
        values = apriori_source(iteration, passes)
        if values is None:
            break
        pass_store = dict(store)
        pass_store["apr"] = values
        packets = detect_pass(mode, cfg, pass_store, PASS_ITER, True, llr_scale, nbr_enable,
                              package)
        passes.append(Pass(PASS_ITER, iteration, packets, pass_quality(packets)))
    return passes


def track_llrs(packets, track, data_len):
    """Concatenate a track's packets into per-data-bit arrays."""
    values = np.zeros(data_len, dtype=np.int64)
    posterior = np.zeros(data_len, dtype=np.int64)
    decisions = np.zeros(data_len, dtype=np.int64)
    for packet in packets:
        if packet.track != track:
            continue
        first = packet.window.core_first - FULL.STEP_BIAS
        span = slice(first, first + len(packet.llrs))
        values[span] = packet.llrs
        posterior[span] = packet.posterior
        decisions[span] = packet.decisions
    return values, posterior, decisions


@dataclass
class Result:
    # (tag, epoch, track, pass, iteration, step, first, abort, final, tlast, llrs)
    llr: list
    afe: list          # (cycle, phase, freq)
    status: list       # six status words per record, in queue order
    retry_rejects: list = None   # cycles of the RETRY writes the scheduler rejects
    events: dict = None          # event number: cycles in which the model raises it
    # Beats of the sectors a hardware reset cut, as llr, of which the block
    # sends a leading part of every track and pass
    cut: list = field(default_factory=list)


def _stores(sector_writes, start, command, fetch, package):
    """Buffer, neighbor and decision stores of one sector by internal step."""
    steps = package.STEP_BIAS + command.data_len + 256
    sample = np.zeros((3, steps), dtype=np.int64)
    erase = np.zeros(steps, bool)
    for write in sector_writes:
        first = write[2]
        for lane in range(4):
            erase[first + lane] = (write[3] >> lane) & 1
            for track in range(3):
                sample[track, first + lane] = write[4 + 4 * track + lane]
    kbit, kerr = sample_path.neighbor_store(command, fetch, package)
    dec = np.zeros(steps, dtype=np.int64)
    edge_pre, edge_post = start[START_EDGE_PRE], start[START_EDGE_POST]
    for i in range(package.NBR_EDGE_PRE):
        dec[30 + i] = (edge_pre >> i) & 1
    for i in range(package.EDGE_STEPS):
        dec[package.STEP_BIAS + command.data_len + i] = (edge_post >> i) & 1
    return {"sample": sample, "erase": erase, "kbit": kbit, "kerr": kerr, "dec": dec,
            "apr": np.zeros((3, steps), dtype=np.int64)}


def llr_beats(passes, command, epoch, aborted, package):
    beats = []
    for sector_pass in passes:
        last_window = {}
        for packet in sector_pass.packets:
            last_window[packet.track] = max(last_window.get(packet.track, -1),
                                            packet.window.index)
        for packet in sector_pass.packets:
            final = int(packet.window.index == last_window[packet.track])
            abort = int(aborted and final)
            first_step = packet.window.core_first - package.STEP_BIAS
            count = len(packet.llrs) // package.WORD_STEPS
            for number in range(count):
                values = packet.llrs[16 * number:16 * number + 16]
                beats.append((command.tag, epoch, packet.track, sector_pass.kind,
                              sector_pass.iteration, first_step + 16 * number, int(number == 0),
                              abort, final, int(number == count - 1), [int(v) for v in values]))
    return beats


def _table_end_step(end, writes, package):
    """Sector table end step: an aborted sector stops at what the buffer holds,
    and a slot that got no write has o_written 0."""
    aborted = any(end[3:8])
    return end[2] if writes or not aborted else 0


def _status_words(command, start, end, epoch, quality, error_bits, end_step, kind=PASS_FIRST,
                  iteration=0):
    (_, _, _, sync_fail, lock, servo, overflow, read_gate, _, _, _, mse0, mse1, mse2,
     sync_miss, failed, sync_offset, erased, defects) = end[:END_FIELDS]
    # An end line with sync_retries holds it after defect_events, ahead of the
    # command index that sample_path appends
    sync_retries = end[END_FIELDS] if len(end) > END_FIELDS + 1 else 0
    nbr_in_time = start[4] if start is not None else 0
    word0 = (command.tag | epoch << 8 | kind << 10 | iteration << 12 | sync_fail << 16
             | lock << 17 | servo << 18 | overflow << 19 | read_gate << 20 | nbr_in_time << 21
             | sync_miss << 24 | failed << 28)
    return (word0, end_step | sync_offset << 16, erased | defects << 16 | sync_retries << 24,
            error_bits | min(quality, 65535) << 16, mse0 | mse1 << 16, mse2)


def run(folder, package=None, beat_tags=None):
    """Expected LLR beats, AFE codes and status records of a recorded top-level run.

    Every mode, the first pass and the global iterations whose a-priori packets
    are in the recording. With beat_tags, only the beats of those tags are
    kept, which saves memory on long runs. Every sector is still detected,
    because its status records carry the pass quality.

    A datapath clear and a hardware reset both empty the queues and the
    a-priori ring and end the sectors in flight. Where that cuts a sector
    is the block's timing. After a clear the sector is left out. After a
    hardware reset its beats go to Result.cut, because every beat sent
    before the reset is one of the sector as it would have run. A-priori
    beats taken in a soft reset's drain reach no sector, and a sector takes
    none after the clear or reset that ends it.
    """
    if package is None:
        package = SMALL if os.environ.get("SBR_TB_SMALL") == "1" else FULL
    recording = records.load(folder)
    resets = records.reset_cycles(recording.adc)
    commands, ctrl, status_reads = records.decode_apb(recording.apb, package, resets)
    seen = record_reads(status_reads)
    clears = list(recording.clear)
    cuts = sorted(set(clears) | set(resets))
    # Firmware clears of failed readers, where the sample-path model takes them
    fail_clears = getattr(sample_path, "reader_fail_clears", None)
    extra = (fail_clears(recording.apb),) if fail_clears else ()
    path = sample_path.run(recording.adc, commands, ctrl, recording.axi_r, package, clears,
                           *extra, axi_ar=recording.axi_ar)
    lines = path["sync"]
    stream = apriori.Stream(recording.apr, path["drain"])
    retries = retry_writes(recording.apb)

    beats, status, cut = [], [], []
    first_pass_done = 0
    for index, start, end in sector_lines(lines):
        command = commands[index]
        slot = start[1]
        epoch = start[3]
        fetch = path["fetches"].get(index)
        since = max((c for c in cuts if c < start[0]), default=-1)
        following = next((c for c in cuts if c >= start[0]), None)
        reset_cut = following is not None and following not in clears
        if end is None:
            if reset_cut and (beat_tags is None or command.tag in beat_tags):
                writes = [w for w in lines["write"]
                          if w[1] == slot and start[0] <= w[0] <= following]
                cut += _cut_first_pass(command, start, writes, fetch, epoch, package)
            continue
        ready = end[0] + ENDED_DELAY
        sector_writes = [w for w in lines["write"] if w[1] == slot and start[0] <= w[0] <= end[0]]
        error_bits = fetch["error_bits"] if fetch else 0
        if end[3]:
            if not any(start[0] <= clear <= ready for clear in cuts):
                end_step = _table_end_step(end, sector_writes, package)
                status.append((ready, _status_words(command, start, end, epoch, 0, error_bits,
                                                    end_step)))
            continue
        zone = command.zone
        aborted = any(end[4:8])
        cfg = {"data_len": command.data_len, "var_sync": list(start[5:8]),
               "var_end": list(end[8:11]), "own": np.array(zone["own"]),
               "iti": np.array(zone["iti"]), "aborted": aborted,
               "end_step": _table_end_step(end, sector_writes, package)}
        store = _stores(sector_writes, start, command, fetch, package)
        tracks = command.mode + 1
        arrivals = []

        def source(iteration, passes):
            taken = stream.take(command.tag, epoch, tracks, command.data_len,
                                store["sample"].shape[1], package, since=since,
                                until=following)
            if taken is None:
                return None
            arrivals.append(taken[1])
            return taken[0]

        passes = detect_sector(tracks, cfg, store, source, command.iterations,
                               command.llr_scale, bool(command.nbr_enable), package)

        # First-pass windows retire in issue order through one queue, so a
        # short sector's first pass never completes before the sector ahead of
        # it. Records of later passes follow the a-priori data they wait for.
        done = max(ready, start[0] + _pass_cycles(passes[0].packets, package))
        if passes[0].packets:
            done = max(done, first_pass_done + 1)
            first_pass_done = done
        records_done = []
        for number, sector_pass in enumerate(passes):
            if number:
                done = _apriori_pass_done(done, arrivals[number - 1], sector_pass.packets,
                                          package)
            words = _status_words(command, start, end, epoch, sector_pass.quality, error_bits,
                                  cfg["end_step"], sector_pass.kind, sector_pass.iteration)
            key = (command.tag, epoch, sector_pass.kind, sector_pass.iteration)
            records_done.append((min(done, seen.get(key, done)), words))

        # A held sector runs the retries of its zone's policy, each one taken
        # from a RETRY write for its tag that comes after the previous record
        # and before any clear. The block's own order of events decides closer
        # calls.
        if command.hold:
            held = records_done[-1][0]
            for sector_pass, words in retry_passes(command, cfg, store, stream, epoch, retries,
                                                   cuts, held, error_bits, start, end,
                                                   package, seen, since, following):
                passes.append(sector_pass)
                records_done.append(words)
                done = words[0]

        # A clear or reset cuts a sector short at a point only the block's
        # timing decides. The pass times are rough and LLR backpressure can
        # hold a sector's beats well after its end, so a sector counts as
        # cut by a hardware reset unless firmware read all its records before it.
        keys = [(command.tag, epoch, each.kind, each.iteration) for each in passes]
        if reset_cut and not all(seen.get(key, following) < following for key in keys):
            if beat_tags is None or command.tag in beat_tags:
                cut += llr_beats(passes, command, epoch, aborted, package)
            status += [entry for entry, key in zip(records_done, keys)
                       if seen.get(key, following) < following]
            continue
        if any(start[0] <= clear <= done for clear in cuts):
            continue
        if beat_tags is None or command.tag in beat_tags:
            beats += llr_beats(passes, command, epoch, aborted, package)
        status += records_done

    # Records are queued as passes complete, and a pass without windows
    # completes as soon as the sector has ended
    status.sort(key=lambda entry: entry[0])
    rejected = sorted(entry.cycle for entry in retries if entry.rejected or not entry.used)
    return Result(beats, path["afe"], records_read(status, recording.apb, cuts), rejected,
                  event_cycles(lines["seq"], path["defect"], rejected), cut)


def _cut_first_pass(command, start, writes, fetch, epoch, package):
    """Beats of the first pass of a sector that a hardware reset cut before
    its end, over the steps written before the reset. A window sends LLRs
    only once its steps are written, so the beats the block sent are among
    those of the sector run to its end."""
    zone = command.zone
    cfg = {"data_len": command.data_len, "var_sync": list(start[5:8]),
           "var_end": list(start[5:8]), "own": np.array(zone["own"]),
           "iti": np.array(zone["iti"]), "aborted": False, "end_step": 0}
    store = _stores(writes, start, command, fetch, package)
    packets = detect_pass(command.mode + 1, cfg, store, PASS_FIRST, False, command.llr_scale,
                          bool(command.nbr_enable), package)
    first = Pass(PASS_FIRST, 0, packets, 0)
    return llr_beats([first], command, epoch, False, package)


def event_cycles(seq, defect_lines, rejected):
    """Cycles of the error events the model raises, by event number. The
    neighbor errors and a-priori discards are not modelled here: the
    testbench counts the former from its R beats."""
    events = {number: [] for number in range(8)}
    for cycle, line in enumerate(seq):
        for number, name in ((EV_CMD_EMPTY, "ev_cmd_empty"), (EV_SYNC_FAIL, "ev_sync_fail"),
                             (EV_ABORT, "ev_abort"), (EV_OVERFLOW, "ev_overflow")):
            if line.get(name):
                events[number].append(cycle)
    events[EV_READER_FAIL] = [cycle for cycle, line in enumerate(defect_lines) if line[5]]
    events[EV_RETRY_REJECT] = list(rejected)
    return events


def sector_key(words):
    """Tag and epoch of a status record, from word 0."""
    return words[0] & 0x3FF


def same_records(block, model, partial=False):
    """Whether two lists of status records agree in the order the block may
    give them.

    A sector's records leave in pass order, because its next pass waits until
    its record is accepted. Records of different sectors leave as their passes
    complete, which the model times only roughly, so their order between
    sectors is not compared. Both lists must hold the same records, or with
    partial, every sector's block records must begin its model records (a
    run cut short or read in part).
    """
    def by_sector(records_list):
        grouped = {}
        for words in records_list:
            grouped.setdefault(sector_key(words), []).append(tuple(words))
        return grouped

    got, want = by_sector(block), by_sector(model)
    if partial:
        return all(want.get(key, [])[:len(value)] == value for key, value in got.items())
    return len(block) == len(model) and got == want


def records_read(status, apb, clears):
    """Status words firmware reads, from (queued cycle, words) in queue order.

    A record leaves the queue with a STATUS_POP write, and a datapath clear or
    a hardware reset (clears holds both) empties the queue at the end of its
    cycle, so a record still queued then is never read. Records left queued
    at the end of the run are kept.
    """
    pops = [int(row[0]) for row in apb
            if row[1] == "W" and int(row[2], 16) & ~3 == records.STATUS_POP and not int(row[5])]
    events = sorted([(cycle, 0, words) for cycle, words in status]
                    + [(cycle, 1, None) for cycle in pops]
                    + [(cycle, 2, None) for cycle in clears], key=lambda event: event[:2])
    queue, read = deque(), []
    for _, kind, words in events:
        if kind == 0:
            queue.append(words)
        elif kind == 1 and queue:
            read.append(queue.popleft())
        elif kind == 2:
            queue.clear()
    return read + list(queue)


@dataclass
class Retry:
    cycle: int
    tag: int
    mode: int
    llr_scale: int
    release_hold: int
    apriori: int = 0
    used: bool = False
    rejected: bool = False


def retry_writes(apb):
    """RETRY writes that the register block accepted, in order. A write with a
    field out of range is left out whatever the block answered."""
    retries = []
    for cycle, kind, addr, data, _, slverr in apb:
        if kind != "W" or int(addr, 16) & ~3 != RETRY or int(slverr):
            continue
        value = int(data, 16)
        if records.retry_fault(value):
            continue
        retries.append(Retry(int(cycle), value & 0xFF, (value >> 8) & 3, (value >> 12) & 0xF,
                             (value >> 16) & 1, (value >> 17) & 1))
    return retries


def retry_pass(mode, cfg, store, llr_scale, nbr_enable, package, number=1):
    """A retry pass without a-priori input, weights from the end variances."""
    packets = detect_pass(mode, cfg, store, PASS_RETRY, False, llr_scale, nbr_enable, package)
    return Pass(PASS_RETRY, number, packets, pass_quality(packets))


def retry_setting(policy, number, command, retry):
    """Tracks, LLR scale and a-priori input of retry `number` (from 1)."""
    action = policy["action"][number - 1]
    if action == RETRY_COMMANDED:
        return retry.mode + 1, retry.llr_scale, bool(retry.apriori)
    if action == RETRY_THREE:
        return 3, command.llr_scale, False
    if action == RETRY_SCALE:
        return command.mode + 1, policy["scale"], False
    return command.mode + 1, command.llr_scale, True


def record_reads(status_reads):
    """First cycle at which firmware read each record's word 0, by (tag, epoch,
    pass, iteration). The record was in the queue by then, which bounds the
    model's rough pass times."""
    seen = {}
    for cycle, word, data in status_reads:
        if word == 0:
            key = (data & 0xFF, (data >> 8) & 3, (data >> 10) & 3, (data >> 12) & 3)
            seen.setdefault(key, cycle)
    return seen


def retry_passes(command, cfg, store, stream, epoch, retries, clears, held, error_bits, start,
                 end, package, seen=None, since=-1, until=None):
    """Retry passes of a held sector and their (done cycle, status words).

    The sector is held from `held`, the cycle its last commanded record is
    made. Each RETRY write of its tag after that, up to a clear or a hardware
    reset (clears holds both), is taken in
    turn: a release ends the hold, a retry with none of the policy's retries
    left is rejected, and any other runs retry n. After retry n the hold ends
    unless retries are left or the policy keeps the sector. A RETRY write that
    this leaves unused is rejected (see run). A retry waiting for a-priori
    beats that never come never completes.
    """
    policy = command.zone.get("retry", {"retries": 0, "keep": 0, "action": [0, 0, 0],
                                        "scale": 0})
    allowed = max(1, policy["retries"])
    number = 0
    out = []
    for entry in retries:
        if entry.used or entry.tag != command.tag or entry.cycle <= held:
            continue
        if any(held <= clear <= entry.cycle for clear in clears):
            break
        entry.used = True
        if entry.release_hold:
            break
        if number >= allowed:
            entry.rejected = True
            continue
        number += 1
        tracks, llr_scale, take_apriori = retry_setting(policy, number, command, entry)
        take_apriori = take_apriori and not cfg.get("aborted")
        pass_store, ready = store, entry.cycle
        if take_apriori:
            taken = stream.take(command.tag, epoch, tracks, command.data_len,
                                store["sample"].shape[1], package, retry=number, since=since,
                                until=until)
            if taken is None:
                break
            pass_store = dict(store, apr=taken[0])
            ready = max(ready, taken[1])
        packets = detect_pass(tracks, cfg, pass_store, PASS_RETRY, take_apriori, llr_scale,
                              bool(command.nbr_enable), package)
        sector_pass = Pass(PASS_RETRY, number, packets, pass_quality(packets))
        if take_apriori:
            held = _apriori_pass_done(entry.cycle, ready, packets, package)
        else:
            held = ready + _pass_cycles(packets, package)
        held = min(held, (seen or {}).get((command.tag, epoch, PASS_RETRY, number), held))
        out.append((sector_pass, (held, _status_words(command, start, end, epoch,
                                                      sector_pass.quality, error_bits,
                                                      cfg["end_step"], PASS_RETRY, number))))
        if number >= allowed and not policy["keep"]:
            break
    return out


def sector_lines(lines):
    """(command index, start line, end line or None) of every started sector.

    A line that carries the command index is matched by it. Otherwise the
    n-th start belongs to the n-th command, and its end is the next end line
    of the same slot before the slot starts again. A sector dropped by a
    drain has no end line.
    """
    starts, ends = lines["start"], lines["end"]
    if starts and len(starts[0]) > START_INDEX:
        by_index = {end[-1]: end for end in ends if len(end) > END_FIELDS}
        return [(start[START_INDEX], start, by_index.get(start[START_INDEX]))
                for start in starts]
    out = []
    used = set()
    for index, start in enumerate(starts):
        later = [other[0] for other in starts[index + 1:] if other[1] == start[1]]
        stop = later[0] if later else None
        match = None
        for number, end in enumerate(ends):
            if (number not in used and end[1] == start[1] and end[0] >= start[0]
                    and (stop is None or end[0] < stop)):
                match = number
                break
        if match is not None:
            used.add(match)
        out.append((index, start, ends[match] if match is not None else None))
    return out


def _pass_cycles(packets, package):
    """Rough lower bound on the cycles a pass takes once it can start.

    Each engine runs two contexts, one step of a window every second cycle,
    so the engines take one step a cycle each. The bound only orders the
    status records of sectors that end close together. It is not a
    cycle-exact scheduler model.
    """
    lengths = [window.steps for window in {packet.window for packet in packets}]
    if not lengths:
        return 0
    return max(2 * max(lengths), sum(lengths) // package.NUM_ENGINES)


def _apriori_pass_done(start, arrival, packets, package):
    """Rough completion of a pass fed from the a-priori stream.

    Its windows are issued as their a-priori data comes in, so the pass ends
    one window after its last beat, or one pass after it could start when the
    data was all there early.
    """
    lengths = {packet.window: packet.window.steps for packet in packets}
    if not lengths:
        return max(start, arrival)
    last = max(lengths, key=lambda window: window.core_first)
    return max(start + _pass_cycles(packets, package), arrival + 2 * lengths[last])
