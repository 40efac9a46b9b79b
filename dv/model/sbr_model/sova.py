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
    """Fixed compare tree over the candidates (..., 4); pair broadcasts.

    Returns the survivor and its candidate.
    """
    take_one = less(cand[..., 1], cand[..., 0])
    take_three = less(cand[..., 3], cand[..., 2])
    cand_low = np.where(take_one, cand[..., 1], cand[..., 0])
    cand_high = np.where(take_three, cand[..., 3], cand[..., 2])
    take_high = less(cand_high, cand_low) & pair
    surv = np.where(take_high, np.where(take_three, 3, 2), take_one.astype(np.int64))
    return surv, np.where(take_high, cand_high, cand_low)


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


# Flat predecessor tables for np.take along the state axis
PRED_FLAT = [PRED[0][:, :2].reshape(-1), PRED[1].reshape(-1)]


class SovaEngine:
    """One context's recursion for a batch of windows, stepped together."""

    def __init__(self, windows, path_depth=FULL.PATH_DEPTH, rel_depth=FULL.REL_DEPTH,
                 rel_max=FULL.REL_MAX):
        self.path_depth = path_depth
        self.rel_depth = rel_depth
        self.rel_max = rel_max
        self.entries = path_depth - 1
        self.pm = np.zeros((windows, 16), dtype=np.int32)
        # Path memory before a window is unspecified; it is never emitted
        self.sym = np.zeros((windows, 16, self.entries), dtype=np.int8)
        # Reliabilities and their sums stay below 2 REL_MAX, so bytes do when they can
        self.rel_type = np.uint8 if 2 * rel_max <= 255 else np.int16
        self.rel = np.full((windows, 16, self.entries, 4), rel_max, dtype=self.rel_type)
        self.base = (np.arange(windows) * 16)[:, None]

    def _gather(self, values, pair):
        """values (W, 16, ...) at pred(s', m), as (W, 16, 4, ...).

        One-track rows only fill m = 0 and 1; the caller masks m = 2 and 3.
        """
        rest = values.shape[2:]
        two = one = None
        if pair.any():
            two = np.take(values, PRED_FLAT[1], axis=1).reshape(values.shape[:1] + (16, 4) + rest)
        if not pair.all():
            one = np.take(values, PRED_FLAT[0], axis=1).reshape(values.shape[:1] + (16, 2) + rest)
            one = np.concatenate([one, one], axis=2)
        if one is None:
            return two
        if two is None:
            return one
        return np.where(pair.reshape((-1,) + (1,) * (two.ndim - 1)), two, one)

    def step(self, bm, pair, start):
        """Advance every window by one step. bm (W, 16, 4), pair/start (W,)."""
        pair = np.asarray(pair, bool)
        start = np.asarray(start, bool)
        bm = np.asarray(bm)
        rel_max = self.rel_max

        previous = self._gather(self.pm, pair)
        previous = np.where(start[:, None, None], 0, previous)
        cand = (previous + bm.astype(np.int32)) & PM_MASK
        surv, self.pm = survivor(cand, pair[:, None])                # (W, 16)
        cand_surv = self.pm[..., None]

        # Equation 11
        delta = np.minimum((cand - cand_surv) & PM_MASK, rel_max).astype(self.rel_type)
        delta[..., 2:] = np.where(pair[:, None, None], delta[..., 2:], rel_max)

        # Equation 12, and the frozen entries move along the survivor path
        survivor_pred = np.where(pair[:, None], PRED[1][np.arange(16), surv],
                                 PRED[0][np.arange(16), surv & 1])
        rows = (self.base + survivor_pred).reshape(-1)
        windows = len(pair)
        sym = np.empty_like(self.sym)
        rel = np.empty_like(self.rel)
        sym[..., 0] = surv
        moved = np.take(self.sym.reshape(windows * 16, -1), rows, axis=0)
        sym[..., 1:] = moved.reshape(self.sym.shape)[..., :-1]
        rel[..., 0, :] = delta
        moved = np.take(self.rel.reshape(windows * 16, -1), rows, axis=0)
        rel[..., self.rel_depth:, :] = moved.reshape(self.rel.shape)[:, :, self.rel_depth - 1:-1]

        # Equation 13: saturating after the minimum gives the same value
        branch_rel = self._gather(self.rel[:, :, :self.rel_depth - 1], pair)
        terms = branch_rel + delta[..., None, None]                  # (W, 16, 4, E', 4)
        low = np.minimum(terms[:, :, 0], terms[:, :, 1])
        if pair.any():
            high = np.minimum(terms[:, :, 2], terms[:, :, 3])
            low = np.minimum(low, high) if pair.all() else np.where(
                pair[:, None, None, None], np.minimum(low, high), low)
        np.minimum(low, rel_max, out=rel[..., 1:self.rel_depth, :])
        self.sym, self.rel = sym, rel

        best = best_state(self.pm)
        return best, pair

    def read(self, best, pair):
        """Symbol and reliabilities decided PATH_DEPTH steps ago, per window."""
        depth = np.where(pair, self.path_depth - 2, self.path_depth - 4)
        rows = np.arange(len(best))
        symbol = self.sym[rows, best, depth].astype(np.int64)
        rel = self.rel[rows, best, depth].astype(np.int64)
        rel[:, 2:] = np.where(pair[:, None], rel[:, 2:], self.rel_max)
        return symbol, rel


def sova_arrays(bm, pair, core, path_depth=FULL.PATH_DEPTH, rel_depth=FULL.REL_DEPTH,
                rel_max=FULL.REL_MAX):
    """Emitted decisions of a batch of windows as arrays indexed by decided step.

    Returns emit (W, n) bool, symbol (W, n) and rel (W, n, 4), where entry k
    holds the output for step k when emit[:, k] is set. The last flag of an
    output is set when core[:, k + 1] is clear.
    """
    bm = np.asarray(bm)
    windows, steps = bm.shape[:2]
    pair = np.broadcast_to(np.asarray(pair, bool), (windows, steps))
    core = np.broadcast_to(np.asarray(core, bool), (windows, steps))
    engine = SovaEngine(windows, path_depth, rel_depth, rel_max)
    emit = np.zeros((windows, steps), bool)
    symbol = np.zeros((windows, steps), dtype=np.int64)
    rel = np.zeros((windows, steps, 4), dtype=np.int64)

    for step in range(steps):
        best, step_pair = engine.step(bm[:, step], pair[:, step], np.full(windows, step == 0))
        decided = step - path_depth
        if decided < 0 or not core[:, decided].any():
            continue
        emit[:, decided] = core[:, decided]
        symbol[:, decided], rel[:, decided] = engine.read(best, step_pair)
    return emit, symbol, rel


def sova(bm, pair, core, path_depth=FULL.PATH_DEPTH, rel_depth=FULL.REL_DEPTH,
         rel_max=FULL.REL_MAX):
    """Run windows through one engine context each.

    bm is (W, n, 16, 4) (one-track windows may carry anything in m = 2, 3),
    pair and core are (W, n) or broadcastable, and lengths (W,) may be given by
    padding with core = 0 past the end. Returns, per window, a list of emitted
    steps as (step index k of the decision, symbol, rel[4], last).
    """
    bm = np.asarray(bm)
    windows, steps = bm.shape[:2]
    core = np.broadcast_to(np.asarray(core, bool), (windows, steps))
    emit, symbol, rel = sova_arrays(bm, pair, core, path_depth, rel_depth, rel_max)
    following = np.zeros((windows, steps), bool)
    following[:, :-1] = core[:, 1:]
    out = []
    for window in range(windows):
        decided = np.flatnonzero(emit[window])
        out.append([(int(k), int(symbol[window, k]), rel[window, k].tolist(),
                     not following[window, k]) for k in decided])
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
