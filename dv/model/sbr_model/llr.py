"""LLR lane arithmetic: bit LLRs from symbol reliabilities, extrinsic, scaling."""

import numpy as np

from .params import FULL


def bit_llrs(rel, symbol, pair):
    """A-posteriori bit LLRs (..., 2) with the tie rule; bit 1 is zero unless pair."""
    rel = np.asarray(rel, dtype=np.int64)
    symbol = np.asarray(symbol, dtype=np.int64)
    pair = np.asarray(pair, bool)
    low = np.minimum(rel[..., 1], rel[..., 3]) - np.minimum(rel[..., 0], rel[..., 2])
    high = np.minimum(rel[..., 2], rel[..., 3]) - np.minimum(rel[..., 0], rel[..., 1])
    low = np.where(pair, low, rel[..., 1] - rel[..., 0])
    llr = np.stack([low, high], axis=-1)

    # A metric tie takes one LSB with the sign of the decision
    decided = np.stack([symbol & 1, (symbol >> 1) & 1], axis=-1)
    llr = np.where(llr == 0, 1 - 2 * decided, llr)
    llr[..., 1] = np.where(pair, llr[..., 1], 0)
    return llr


def scale(extrinsic, llr_scale, llr_max=FULL.LLR_MAX):
    """Multiply by S/8, round half away from zero, saturate to +-127."""
    product = np.asarray(extrinsic, dtype=np.int64) * int(llr_scale)
    magnitude = np.minimum((np.abs(product) + 4) >> 3, llr_max)
    return np.sign(product) * magnitude


def llr(rel, symbol, pair, apriori, erase, llr_scale):
    """Output LLRs (..., 2) of one lane: extrinsic, scaled, zero when erased."""
    posterior = bit_llrs(rel, symbol, pair)
    out = scale(posterior - np.asarray(apriori, dtype=np.int64), llr_scale)
    return np.where(np.asarray(erase, bool)[..., None], 0, out)


def quality(posterior, erase, sent_tracks):
    """Window quality: sent, unerased LLRs with |L| < 8."""
    posterior = np.asarray(posterior)
    keep = ~np.asarray(erase, bool)[..., None] & np.asarray(sent_tracks, bool)
    return int(((np.abs(posterior) < 8) & keep).sum())
