"""Sector-level composition of the detection path: windows, BMU lanes, engines
and LLR lanes for one pass over a buffered sector."""

from dataclasses import dataclass

import numpy as np

from . import bmu, llr, sova, windows
from .params import FULL

PASS_FIRST, PASS_ITER, PASS_RETRY = 0, 1, 2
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
