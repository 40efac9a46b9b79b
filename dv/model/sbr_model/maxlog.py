"""Floating-point Max-Log-MAP detector on the same trellises and targets.

This is the accuracy reference: no quantization, no windows, no clipping. Costs
are w (r - d)^2 per track plus the a-priori cost of each bit, so with
w = 1 / (2 sigma^2) the LLRs come out in natural units (positive means 0).
"""

import numpy as np

from . import trellis


def apriori_cost(llr):
    """Cost of bit 0 and of bit 1 for a-priori LLRs (positive means 0)."""
    llr = np.asarray(llr, float)
    return np.maximum(-llr, 0.0), np.maximum(llr, 0.0)


def branch_costs(samples, tracks, own, cross=None, weights=None, apriori=None):
    """gamma[k, s', m] for every step. samples (n,) or (n, 2), ITI already removed."""
    samples = np.asarray(samples, float)
    ideal = trellis.ideal_values(tracks, own, cross)
    if tracks == trellis.ONE_TRACK:
        weight = 1.0 if weights is None else float(np.atleast_1d(weights)[0])
        gamma = weight * (samples[:, None, None] - ideal[None]) ** 2
    else:
        weight = np.ones(2) if weights is None else np.asarray(weights, float)
        gamma = ((samples[:, None, None, :] - ideal[None]) ** 2 * weight).sum(-1)

    if apriori is not None:
        apriori = np.asarray(apriori, float).reshape(samples.shape[0], -1)
        symbols = np.array([trellis.decided_symbol(state, tracks)
                            for state in range(trellis.NUM_STATES)])
        for bit in range(tracks):
            cost0, cost1 = apriori_cost(apriori[:, bit])
            ones = (symbols >> bit) & 1
            gamma += np.where(ones[None, :, None], cost1[:, None, None], cost0[:, None, None])
    return gamma


def forward_backward(gamma, tracks, start=None, end=None):
    """Max-Log-MAP over one block. start/end: optional known state metrics (16,)."""
    steps = gamma.shape[0]
    pred = trellis.predecessor_table(tracks)
    width = trellis.branches(tracks)
    succ = np.array([[trellis.next_state(state, symbol, tracks) for symbol in range(width)]
                     for state in range(trellis.NUM_STATES)])
    dropped = np.array([np.flatnonzero(pred[succ[state, 0]] == state)[0]
                        for state in range(trellis.NUM_STATES)])

    alpha = np.zeros((steps + 1, trellis.NUM_STATES))
    if start is not None:
        alpha[0] = start
    for step in range(steps):
        metric = (alpha[step][pred] + gamma[step]).min(axis=1)
        alpha[step + 1] = metric - metric.min()

    beta = np.zeros((steps + 1, trellis.NUM_STATES))
    if end is not None:
        beta[steps] = end
    rows = np.arange(trellis.NUM_STATES)[:, None]
    for step in range(steps - 1, -1, -1):
        metric = (gamma[step][succ, dropped[rows]] + beta[step + 1][succ]).min(axis=1)
        beta[step] = metric - metric.min()

    total = alpha[:-1][:, pred] + gamma + beta[1:][:, :, None]
    return total


def bit_llrs(total, tracks):
    """A-posteriori bit LLRs (steps, tracks) from branch totals."""
    symbols = np.array([trellis.decided_symbol(state, tracks)
                        for state in range(trellis.NUM_STATES)])
    out = np.zeros((total.shape[0], tracks))
    flat = total.min(axis=2)
    for bit in range(tracks):
        ones = ((symbols >> bit) & 1).astype(bool)
        out[:, bit] = flat[:, ones].min(axis=1) - flat[:, ~ones].min(axis=1)
    return out


def detect(samples, tracks, own, cross=None, weights=None, apriori=None):
    """A-posteriori and extrinsic LLRs (steps, tracks) of one block."""
    gamma = branch_costs(samples, tracks, own, cross, weights, apriori)
    posterior = bit_llrs(forward_backward(gamma, tracks), tracks)
    prior = 0.0 if apriori is None else np.asarray(apriori, float).reshape(posterior.shape)
    return posterior, posterior - prior
