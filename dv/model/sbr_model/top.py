"""Sector-level composition of the detection path: windows, BMU lanes, engines
and LLR lanes for one pass over a buffered sector."""

import os
from dataclasses import dataclass

import numpy as np

from . import bmu, llr, records, sample_path, sova, windows
from .params import FULL, SMALL

PASS_FIRST, PASS_ITER, PASS_RETRY = 0, 1, 2
ENDED_DELAY = 8
ITI_NONE, ITI_KNOWN, ITI_DECIDED = 0, 1, 2


@dataclass
class Packet:
    window: windows.Window
    track: int
    llrs: np.ndarray          # output LLRs of the core steps
    posterior: np.ndarray     # a-posteriori LLRs before extrinsic and scaling
    decisions: np.ndarray


def _run_windows(tiles, kind_iti, store, cfg, pass_kind, apriori, package):
    """Engine outputs of windows of one kind, vectorized over windows."""
    bms = []
    sides = []
    for window in tiles:
        desc = {"pass": pass_kind, "sub": window.sub, "track_low": window.track_low,
                "iti": kind_iti, "apriori": int(apriori), "first_step": window.first_step,
                "core_first": window.core_first, "core_last": window.core_last,
                "last_step": window.last_step}
        steps, side = bmu.lane_window(desc, cfg, store, package)
        core = [entry[2] for entry in steps]
        bms.append(np.stack([entry[4] for entry in steps]))
        sides.append(np.array(side)[np.flatnonzero(core)])

    longest = max(len(bm) for bm in bms)
    batch = np.zeros((len(tiles), longest, 16, 4), dtype=np.int64)
    core = np.zeros((len(tiles), longest), bool)
    for index, (window, bm) in enumerate(zip(tiles, bms)):
        batch[index, :len(bm)] = bm
        offset = window.core_first - window.first_step
        core[index, offset:offset + window.core_last - window.core_first + 1] = True
    pair = np.array([window.pair for window in tiles])[:, None]
    emitted = sova.sova(batch, pair, core, package.PATH_DEPTH, package.REL_DEPTH,
                        package.REL_MAX)
    return emitted, sides


def detect_pass(mode, cfg, store, pass_kind=PASS_FIRST, apriori=False, llr_scale=8,
                nbr_enable=True, package=FULL):
    """LLR packets of one pass, in the order windows of each kind leave.

    mode is 1, 2 or 3 tracks. store holds the per-step arrays of the sample
    buffer (sample (3, n), erase), the neighbor store (kbit, kerr, with the
    edge bits in place) and the decision store (dec, holding T0's edge bits;
    the lower windows' decisions are written into a copy of it), and apr
    (3, n) for iteration passes. cfg is as for bmu.lane_window.
    """
    tiles = windows.tile(mode, cfg["data_len"], package)
    store = dict(store)
    store["dec"] = np.array(store["dec"], dtype=np.int64).copy()
    lower = [window for window in tiles if window.sub != windows.SUB_UPPER]
    upper = [window for window in tiles if window.sub == windows.SUB_UPPER]
    iti_kind = ITI_KNOWN if nbr_enable else ITI_NONE

    packets = []
    for kind, kind_iti in ((lower, iti_kind), (upper, ITI_DECIDED)):
        if not kind:
            continue
        emitted, sides = _run_windows(kind, kind_iti, store, cfg, pass_kind, apriori, package)
        for window, entries, side in zip(kind, emitted, sides):
            symbols = np.array([entry[1] for entry in entries])
            rels = np.array([entry[2] for entry in entries])
            posterior = llr.bit_llrs(rels, symbols, window.pair)
            out = llr.llr(rels, symbols, window.pair, side[:, 1:], side[:, 0], llr_scale)
            if window.sub == windows.SUB_LOWER:
                store["dec"][window.core_first:window.core_last + 1] = symbols & 1
            for bit in range(2 if window.pair else 1):
                track = window.track_low + bit
                if track in window.out_tracks:
                    packets.append(Packet(window, track, out[:, bit], posterior[:, bit],
                                          (symbols >> bit) & 1))
    return packets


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
    llr: list          # (tag, epoch, track, pass, iteration, step, first, abort, final, tlast, llrs)
    afe: list          # (cycle, phase, freq)
    status: list       # six status words per record, in queue order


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
    edge_pre, edge_post = start[-2], start[-1]
    for i in range(package.NBR_EDGE_PRE):
        dec[30 + i] = (edge_pre >> i) & 1
    for i in range(package.EDGE_STEPS):
        dec[package.STEP_BIAS + command.data_len + i] = (edge_post >> i) & 1
    return {"sample": sample, "erase": erase, "kbit": kbit, "kerr": kerr, "dec": dec,
            "apr": np.zeros((3, steps), dtype=np.int64)}


def _beats(packets, command, epoch, aborted, package):
    beats = []
    last_window = {}
    for packet in packets:
        last_window[packet.track] = max(last_window.get(packet.track, -1), packet.window.index)
    for packet in packets:
        final = int(packet.window.index == last_window[packet.track])
        abort = int(aborted and final)
        first_step = packet.window.core_first - package.STEP_BIAS
        count = len(packet.llrs) // package.WORD_STEPS
        for number in range(count):
            values = packet.llrs[16 * number:16 * number + 16]
            beats.append((command.tag, epoch, packet.track, PASS_FIRST, 0,
                          first_step + 16 * number, int(number == 0), abort, final,
                          int(number == count - 1), [int(v) for v in values]))
    return beats


def _table_end_step(end, writes, package):
    """Sector table end step: an aborted sector stops at what the buffer holds,
    and a slot that got no write has o_written 0."""
    aborted = any(end[3:8])
    return end[2] if writes or not aborted else 0


def _status_words(command, start, end, epoch, quality, error_bits, end_step):
    (_, _, _, sync_fail, lock, servo, overflow, read_gate, _, _, _, mse0, mse1, mse2,
     sync_miss, failed, sync_offset, erased, defects) = end
    nbr_in_time = start[4] if start is not None else 0
    word0 = (command.tag | epoch << 8 | sync_fail << 16 | lock << 17 | servo << 18
             | overflow << 19 | read_gate << 20 | nbr_in_time << 21 | sync_miss << 24
             | failed << 28)
    return (word0, end_step | sync_offset << 16, erased | defects << 16,
            error_bits | min(quality, 65535) << 16, mse0 | mse1 << 16, mse2)


def run(folder, package=None):
    """Expected LLR beats, AFE codes and status records of a recorded top-level run.

    One-track sectors, first pass only.
    """
    if package is None:
        package = SMALL if os.environ.get("SBR_TB_SMALL") == "1" else FULL
    recording = records.load(folder)
    commands, ctrl, _ = records.decode_apb(recording.apb)
    path = sample_path.run(recording.adc, commands, ctrl, recording.axi_r, package)
    lines = path["sync"]

    beats, status = [], []
    for index, (start, end) in enumerate(zip(lines["start"], lines["end"])):
        ready = end[0] + ENDED_DELAY
        command = commands[index]
        slot = start[1]
        sector_writes = [w for w in lines["write"] if w[1] == slot and start[0] <= w[0] <= end[0]]
        epoch = start[3]
        fetch = path["fetches"].get(index)
        error_bits = fetch["error_bits"] if fetch else 0
        if end[3]:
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
        packets = detect_pass(command.mode + 1, cfg, store, PASS_FIRST, False,
                              command.llr_scale, bool(command.nbr_enable), package)
        quality = 0
        for packet in packets:
            first = packet.window.core_first
            erase = store["erase"][first:first + len(packet.llrs)]
            quality += llr.quality(packet.posterior[:, None], erase, [True])
        beats += _beats(packets, command, epoch, aborted, package)
        words = _status_words(command, start, end, epoch, quality, error_bits, cfg["end_step"])
        status.append((max(ready, start[0] + _pass_cycles(packets, package)), words))

    # Records are queued as passes complete, and a pass without windows
    # completes as soon as the sector has ended
    status.sort(key=lambda entry: entry[0])
    return Result(beats, path["afe"], [words for _, words in status])


def _pass_cycles(packets, package):
    """Rough lower bound on the cycles from the start record to the end of a pass.

    Each engine runs two contexts, one step of a window every second cycle.
    The bound only orders the status records of sectors that end close
    together. It is not a cycle-exact scheduler model.
    """
    lengths = [packet.window.last_step - packet.window.first_step + 1 for packet in packets]
    if not lengths:
        return 0
    return max(2 * max(lengths), 2 * sum(lengths) // package.NUM_ENGINES)
