"""Branch-metric lane arithmetic: ITI removal, ideal values, weights, a-priori."""

import numpy as np

from . import trellis
from .params import FULL

# R(i) = round(8192 / (64 + i))
RECIPROCAL = np.floor(8192.0 / (64 + np.arange(64)) + 0.5).astype(np.int64)


def level(bits):
    return 2 * np.asarray(bits, dtype=np.int64) - 1


def weight(variance):
    """12-bit weight of a track from its 16-bit variance."""
    value = max(int(variance), 1)
    lead = value.bit_length() - 1
    index = (value << 6 >> lead) & 63 if lead < 6 else (value >> (lead - 6)) & 63
    if lead <= 14:
        return min(int(RECIPROCAL[index]) << (14 - lead), 4095)
    return (int(RECIPROCAL[index]) + 1) >> 1


def iti(bits, errors, taps):
    """sum g_j x(z[k-j]) for j = 0..2; bits/errors (n + 2,) hold z[k-2..], oldest first."""
    bits = np.asarray(bits, dtype=np.int64)
    keep = ~np.asarray(errors, bool)
    steps = bits.size - 2
    total = np.zeros(steps, dtype=np.int64)
    for delay in range(3):
        window = slice(2 - delay, 2 - delay + steps)
        total += np.where(keep[window], int(taps[delay]) * level(bits[window]), 0)
    return total


def channel_term(residual, ideal, weight_value, c_max):
    """min(floor(floor(e^2 / 64) * w / 1024), C_MAX) elementwise."""
    error = np.asarray(residual, dtype=np.int64)[..., None] - np.asarray(ideal, dtype=np.int64)
    square = (error * error) >> 6
    return np.minimum((square * int(weight_value)) >> 10, c_max)


def one_track_ideal(own):
    """I_A over v = {a[k], a[k-1], .., a[k-4]} as a 32-entry table (index v)."""
    table = np.zeros(32, dtype=np.int64)
    for v in range(32):
        bits = [(v >> (4 - delay)) & 1 for delay in range(5)]       # a[k-delay]
        table[v] = 64 * (2 * bits[0] - 1) + sum(int(own[delay - 1]) * (2 * bits[delay] - 1)
                                                for delay in range(1, 5))
    return table


def two_track_ideals(own_low, own_high, cross):
    """I_B over u = {b0[k], b0[k-1], b0[k-2]} and I_A over v = {b1[k..k-2], b0[k..k-2]}."""
    lower = np.zeros(8, dtype=np.int64)
    for u in range(8):
        bits = [(u >> (2 - delay)) & 1 for delay in range(3)]
        lower[u] = (64 * (2 * bits[0] - 1) + int(own_low[0]) * (2 * bits[1] - 1)
                    + int(own_low[1]) * (2 * bits[2] - 1))
    upper = np.zeros(64, dtype=np.int64)
    for v in range(64):
        high = [(v >> (5 - delay)) & 1 for delay in range(3)]
        low = [(v >> (2 - delay)) & 1 for delay in range(3)]
        upper[v] = (64 * (2 * high[0] - 1) + int(own_high[0]) * (2 * high[1] - 1)
                    + int(own_high[1]) * (2 * high[2] - 1)
                    + sum(int(cross[delay]) * (2 * low[delay] - 1) for delay in range(3)))
    return lower, upper


def clip_apriori(llrs, a_max):
    return np.clip(np.asarray(llrs, dtype=np.int64), -a_max, a_max)


def _index_tables():
    """Table indices of every (s', m) for both trellises."""
    one = np.zeros((16, 2), dtype=np.int64)
    lower = np.zeros((16, 4), dtype=np.int64)
    upper = np.zeros((16, 4), dtype=np.int64)
    for state in range(16):
        bit = [(state >> position) & 1 for position in range(4)]
        for dropped in range(4):
            if dropped < 2:
                one[state, dropped] = (state << 1) | dropped
            m0, m1 = dropped & 1, (dropped >> 1) & 1
            lower[state, dropped] = (bit[1] << 2) | (bit[0] << 1) | m0
            upper[state, dropped] = ((bit[3] << 5) | (bit[2] << 4) | (m1 << 3)
                                     | (bit[1] << 2) | (bit[0] << 1) | m0)
    return one, lower, upper


ONE_INDEX, LOWER_INDEX, UPPER_INDEX = _index_tables()
NEW_BIT_ONE = np.array([(state >> 3) & 1 for state in range(16)])
NEW_BIT_LOW = np.array([(state >> 1) & 1 for state in range(16)])


def apriori_costs(clipped, new_bits):
    """cost(0) = max(-Lc, 0), cost(1) = max(Lc, 0) per (step, state)."""
    clipped = np.asarray(clipped, dtype=np.int64)[:, None]
    return np.where(new_bits[None, :] == 1, np.maximum(clipped, 0), np.maximum(-clipped, 0))


def branch_metrics(pair, residual_low, own_low, weight_low, residual_high=None,
                   own_high=None, cross=None, weight_high=None, apriori=None, erase=None,
                   package=FULL):
    """bm[k, s', m] of a window, (n, 16, 4), from residuals in tap units.

    residual_low is r0 = 2 * sample - iti of the lower trellis track and
    residual_high r1 = 2 * sample of the upper one. apriori (n, tracks) holds
    the raw 8-bit LLRs (zero where none apply) and erase (n,) the erasure flags.
    Returns bm and the clipped a-priori values for the sideband.
    """
    residual_low = np.asarray(residual_low, dtype=np.int64)
    steps = residual_low.size
    erase = np.zeros(steps, bool) if erase is None else np.asarray(erase, bool)
    bm = np.zeros((steps, 16, 4), dtype=np.int64)
    tracks = 2 if pair else 1
    a_max = package.A_MAX_2T if pair else package.A_MAX_1T
    apriori = np.zeros((steps, tracks)) if apriori is None else np.asarray(apriori).reshape(steps, -1)
    clipped = clip_apriori(apriori[:, :tracks], a_max)

    if not pair:
        table = one_track_ideal(own_low)
        term = channel_term(residual_low, table, weight_low, package.C_MAX_1T)
        term = np.where(erase[:, None], 0, term)
        bm[:, :, :2] = term[:, ONE_INDEX] + apriori_costs(clipped[:, 0], NEW_BIT_ONE)[:, :, None]
    else:
        lower, upper = two_track_ideals(own_low, own_high, cross)
        term_low = channel_term(residual_low, lower, weight_low, package.C_MAX_2T)
        term_high = channel_term(residual_high, upper, weight_high, package.C_MAX_2T)
        term = np.minimum(term_high[:, UPPER_INDEX] + term_low[:, LOWER_INDEX], package.C_MAX_2T)
        term = np.where(erase[:, None, None], 0, term)
        bm[:] = (term + apriori_costs(clipped[:, 0], NEW_BIT_LOW)[:, :, None]
                 + apriori_costs(clipped[:, 1], NEW_BIT_ONE)[:, :, None])
    side = np.zeros((steps, 2), dtype=np.int64)
    side[:, :tracks] = clipped
    return bm, side


def lane_window(desc, cfg, store, package=FULL):
    """Engine steps and sideband of one window of a BMU lane.

    desc: dict with pass, sub, track_low, iti, apriori, first_step, core_first,
    core_last, last_step. cfg: dict with data_len, var_sync[3], var_end[3],
    own[3][4], iti[3][3] (signed), and aborted/end_step. store: dict of arrays
    indexed by internal step: sample (3, steps), erase, kbit, kerr, dec,
    apr (3, steps). Returns (steps, sides): steps as (pair, start, core, last,
    bm (16, 4)) and sides as (erase, apr0, apr1), one for every step.
    """
    pair = desc["sub"] != 0
    low = desc["track_low"]
    first, last = desc["first_step"], desc["last_step"]
    steps = np.arange(first, last + 1)
    variances = cfg["var_sync"] if desc["pass"] == 0 else cfg["var_end"]

    # Causal ITI of the track below the lower trellis track
    history = np.arange(first - 2, last + 1)
    if desc["iti"] == 1:
        bits, errors = store["kbit"][history], store["kerr"][history]
    elif desc["iti"] == 2:
        bits, errors = store["dec"][history], np.zeros(history.size, bool)
    else:
        bits, errors = np.zeros(history.size, np.int64), np.ones(history.size, bool)
    iti_sum = iti(bits, errors, cfg["iti"][low])
    residual_low = 2 * store["sample"][low][steps] - iti_sum
    residual_high = 2 * store["sample"][low + 1][steps] if pair else None

    # Erasure, including steps past the end of an aborted sector
    erase = store["erase"][steps].astype(bool)
    past_end = np.zeros(steps.size, bool)
    if cfg.get("aborted"):
        past_end = steps >= cfg["end_step"]
        erase = erase | past_end

    # A-priori LLRs on data steps only
    tracks = 2 if pair else 1
    apriori = np.zeros((steps.size, tracks), dtype=np.int64)
    if desc["apriori"]:
        data = ((steps >= package.STEP_BIAS) & (steps < package.STEP_BIAS + cfg["data_len"])
                & ~past_end)
        for bit in range(tracks):
            apriori[:, bit] = np.where(data, store["apr"][low + bit][steps], 0)

    if pair:
        bm, side = branch_metrics(True, residual_low, cfg["own"][low][:2],
                                  weight(variances[low]), residual_high,
                                  cfg["own"][low + 1][:2], cfg["iti"][low + 1],
                                  weight(variances[low + 1]), apriori, erase, package)
    else:
        bm, side = branch_metrics(False, residual_low, cfg["own"][low], weight(variances[low]),
                                  apriori=apriori, erase=erase, package=package)

    core = (steps >= desc["core_first"]) & (steps <= desc["core_last"])
    out_steps = [(int(pair), int(step == first), int(core[index]), int(step == last), bm[index])
                 for index, step in enumerate(steps)]
    sides = [(int(erase[index]), int(side[index, 0]), int(side[index, 1]))
             for index in range(steps.size)]
    return out_steps, sides
