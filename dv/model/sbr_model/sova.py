"""SOVA engine, bit for bit: one context on one window, vectorized over windows."""

import numpy as np

from . import trellis
from .params import FULL

PM_MOD = 1 << FULL.PM_W
PM_MASK = PM_MOD - 1
HALF = PM_MOD >> 1

# pred[pair][s', m]; one-track branches 2 and 3 alias 0 and 1 and are masked
PRED = np.stack([
    np.array([[trellis.predecessor(state, dropped & 1, trellis.ONE_TRACK)
               for dropped in range(4)] for state in range(16)]),
    trellis.predecessor_table(trellis.TWO_TRACKS),
])


def less(x, y):
    """Bit 10 of the modulo difference."""
    return ((x - y) & PM_MASK) >= HALF


def survivor(cand, pair):
    """Fixed compare tree over the candidates (..., 4); pair broadcasts."""
    low = less(cand[..., 1], cand[..., 0]).astype(np.int64)
    high = np.where(less(cand[..., 3], cand[..., 2]), 3, 2)
    cand_low = np.take_along_axis(cand, low[..., None], -1)[..., 0]
    cand_high = np.take_along_axis(cand, high[..., None], -1)[..., 0]
    two = np.where(less(cand_high, cand_low), high, low)
    return np.where(pair, two, low)


def best_state(pm):
    """Balanced tree of 8, 4, 2, 1 nodes, lower index on equal metrics."""
    index = np.broadcast_to(np.arange(16), pm.shape).copy()
    value = pm.copy()
    while index.shape[-1] > 1:
        left_index, right_index = index[..., 0::2], index[..., 1::2]
        left, right = value[..., 0::2], value[..., 1::2]
        take_right = less(right, left)
        index = np.where(take_right, right_index, left_index)
        value = np.where(take_right, right, left)
    return index[..., 0]


class SovaEngine:
    """One context's recursion for a batch of windows, stepped together."""

    def __init__(self, windows, path_depth=FULL.PATH_DEPTH, rel_depth=FULL.REL_DEPTH,
                 rel_max=FULL.REL_MAX):
        self.path_depth = path_depth
        self.rel_depth = rel_depth
        self.rel_max = rel_max
        self.entries = path_depth - 1
        self.pm = np.zeros((windows, 16), dtype=np.int64)
        # Path memory before a window is unspecified; it is never emitted
        self.sym = np.zeros((windows, 16, self.entries), dtype=np.int64)
        self.rel = np.full((windows, 16, self.entries, 4), rel_max, dtype=np.int64)
        self.rows = np.arange(windows)[:, None]

    def step(self, bm, pair, start):
        """Advance every window by one step. bm (W, 16, 4), pair/start (W,)."""
        pair = np.asarray(pair, bool)[:, None]
        start = np.asarray(start, bool)[:, None, None]
        pred = np.where(pair[..., None], PRED[1], PRED[0])

        previous = np.take_along_axis(self.pm, pred.reshape(len(pred), -1), 1).reshape(pred.shape)
        previous = np.where(start, 0, previous)
        cand = (previous + bm) & PM_MASK
        surv = survivor(cand, pair)                                  # (W, 16)
        cand_surv = np.take_along_axis(cand, surv[..., None], -1)
        self.pm = cand_surv[..., 0]

        # Equation 11
        delta = np.minimum((cand - cand_surv) & PM_MASK, self.rel_max)
        delta[..., 2:] = np.where(pair[..., None], delta[..., 2:], self.rel_max)

        # Equations 12 and 13 over the register-exchange memory
        survivor_pred = np.take_along_axis(pred, surv[..., None], -1)[..., 0]
        rows = self.rows
        sym = np.empty_like(self.sym)
        rel = np.empty_like(self.rel)
        sym[..., 0] = surv
        sym[..., 1:] = self.sym[rows, survivor_pred, :-1]
        rel[..., 0, :] = delta

        updated = self.rel_depth - 1
        branch_rel = self.rel[rows[..., None], pred, :updated, :]   # (W, 16, 4, E', 4)
        terms = np.minimum(branch_rel + delta[..., None, None], self.rel_max)
        rel[..., 1:self.rel_depth, :] = terms.min(axis=2)
        rel[..., self.rel_depth:, :] = self.rel[rows, survivor_pred, self.rel_depth - 1:-1, :]
        self.sym, self.rel = sym, rel

        best = best_state(self.pm)
        return best, pair[:, 0]

    def read(self, best, pair):
        """Symbol and reliabilities decided PATH_DEPTH steps ago, per window."""
        depth = np.where(pair, self.path_depth - 2, self.path_depth - 4)
        rows = np.arange(len(best))
        symbol = self.sym[rows, best, depth]
        rel = self.rel[rows, best, depth].copy()
        rel[:, 2:] = np.where(pair[:, None], rel[:, 2:], self.rel_max)
        return symbol, rel


def sova(bm, pair, core, path_depth=FULL.PATH_DEPTH, rel_depth=FULL.REL_DEPTH,
         rel_max=FULL.REL_MAX):
    """Run windows through one engine context each.

    bm is (W, n, 16, 4) (one-track windows may carry anything in m = 2, 3),
    pair and core are (W, n) or broadcastable, and lengths (W,) may be given by
    padding with core = 0 past the end. Returns, per window, a list of emitted
    steps as (step index k of the decision, symbol, rel[4], last).
    """
    bm = np.asarray(bm, dtype=np.int64)
    windows, steps = bm.shape[:2]
    pair = np.broadcast_to(np.asarray(pair, bool), (windows, steps))
    core = np.broadcast_to(np.asarray(core, bool), (windows, steps))
    engine = SovaEngine(windows, path_depth, rel_depth, rel_max)

    out = [[] for _ in range(windows)]
    start = np.zeros(windows, bool)
    for step in range(steps):
        start[:] = step == 0
        best, step_pair = engine.step(bm[:, step], pair[:, step], start)
        decided = step - path_depth
        if decided < 0:
            continue
        emit = core[:, decided]
        if not emit.any():
            continue
        symbol, rel = engine.read(best, step_pair)
        following = core[:, decided + 1] if decided + 1 < steps else np.zeros(windows, bool)
        for window in np.flatnonzero(emit):
            out[window].append((decided, int(symbol[window]), rel[window].tolist(),
                                not following[window]))
    return out


def engine_outputs(windows, clears=(), latency=5, path_depth=FULL.PATH_DEPTH,
                   rel_depth=FULL.REL_DEPTH, rel_max=FULL.REL_MAX):
    """Expected o_step lines of one engine for scheduled windows.

    Each window carries ctx, pair, bm, core and the cycles at which its steps
    were presented (a window cut short by a clear has fewer cycles than steps).
    An output leaves `latency` cycles after its emitting step unless a clear
    falls in between: a clear at cycle x drops the steps of cycles x - 4 to x.
    Returns sorted (cycle, ctx, last, symbol, rel0, rel1, rel2, rel3) tuples.
    """
    if not windows:
        return []
    longest = max(len(window.bm) for window in windows)
    bm = np.zeros((len(windows), longest, 16, 4), dtype=np.int64)
    core = np.zeros((len(windows), longest), bool)
    pair = np.zeros((len(windows), longest), bool)
    for index, window in enumerate(windows):
        steps = len(window.bm)
        bm[index, :steps] = window.bm
        core[index, :steps] = window.core
        pair[index] = window.pair

    emitted = sova(bm, pair, core, path_depth, rel_depth, rel_max)
    clears = np.array(sorted(clears))
    lines = []
    for window, entries in zip(windows, emitted):
        for decided, symbol, rel, last in entries:
            emitting = decided + path_depth
            if emitting >= len(window.cycles):
                continue
            presented = window.cycles[emitting]
            if clears.size and np.any((clears >= presented) & (clears <= presented + latency - 1)):
                continue
            lines.append((presented + latency, window.ctx, int(last), symbol, *rel))
    return sorted(lines)
