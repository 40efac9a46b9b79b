"""State encoding, predecessors and ideal values of the two trellises."""

import numpy as np

NUM_STATES = 16
ONE_TRACK = 1
TWO_TRACKS = 2


def predecessor(state, dropped, tracks):
    """From-state of the branch into `state` that drops symbol `dropped`."""
    if tracks == ONE_TRACK:
        return ((state & 0b0111) << 1) | (dropped & 1)
    upper, lower = (dropped >> 1) & 1, dropped & 1
    return (((state >> 2) & 1) << 3) | (upper << 2) | ((state & 1) << 1) | lower


def next_state(state, symbol, tracks):
    if tracks == ONE_TRACK:
        return ((symbol & 1) << 3) | (state >> 1)
    upper, lower = (symbol >> 1) & 1, symbol & 1
    return (upper << 3) | (((state >> 3) & 1) << 2) | (lower << 1) | ((state >> 1) & 1)


def decided_symbol(state, tracks):
    """Symbol of the newest step held in a state."""
    if tracks == ONE_TRACK:
        return (state >> 3) & 1
    return (((state >> 3) & 1) << 1) | ((state >> 1) & 1)


def branches(tracks):
    return 2 if tracks == ONE_TRACK else 4


def predecessor_table(tracks):
    """pred[s', m] for every to-state and dropped symbol."""
    return np.array([[predecessor(state, dropped, tracks)
                      for dropped in range(branches(tracks))]
                     for state in range(NUM_STATES)], dtype=np.int64)


def branch_bits(tracks):
    """Bits of every branch, oldest first, as written levels +-1.

    One track: shape (16, 2, 5) holding a[k-4] .. a[k]. Two tracks: shape
    (16, 4, 2, 3) holding [track][b[k-2], b[k-1], b[k]] with track 0 the lower.
    """
    if tracks == ONE_TRACK:
        bits = np.zeros((NUM_STATES, 2, 5), dtype=np.int64)
        for state in range(NUM_STATES):
            for dropped in range(2):
                bits[state, dropped] = [dropped, state & 1, (state >> 1) & 1,
                                        (state >> 2) & 1, (state >> 3) & 1]
        return 2 * bits - 1
    bits = np.zeros((NUM_STATES, 4, 2, 3), dtype=np.int64)
    for state in range(NUM_STATES):
        for dropped in range(4):
            bits[state, dropped, 0] = [dropped & 1, state & 1, (state >> 1) & 1]
            bits[state, dropped, 1] = [(dropped >> 1) & 1, (state >> 2) & 1, (state >> 3) & 1]
    return 2 * bits - 1


def ideal_values(tracks, own, cross=None):
    """Noiseless target output of every branch, in target units.

    One track: own = [h1, h2, h3, h4] (the unit tap is implied), result (16, 2).
    Two tracks: own = [[h1, h2] lower, [h1, h2] upper] and cross = [c0, c1, c2],
    the taps of the lower trellis track into the upper one (c0 on b0[k]);
    result (16, 4, 2) with the last axis the track. Out-of-trellis ITI (K, or
    fed-back decisions) is subtracted from the samples before this.
    """
    bits = branch_bits(tracks).astype(float)
    if tracks == ONE_TRACK:
        taps = np.concatenate([np.asarray(own, float)[::-1], [1.0]])
        return bits @ taps
    own = np.asarray(own, float)
    cross = np.zeros(3) if cross is None else np.asarray(cross, float)
    lower = bits[..., 0, :] @ np.array([own[0][1], own[0][0], 1.0])
    upper = (bits[..., 1, :] @ np.array([own[1][1], own[1][0], 1.0])
             + bits[..., 0, :] @ cross[::-1])
    return np.stack([lower, upper], axis=-1)
