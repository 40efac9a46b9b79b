"""Branch-metric lane arithmetic: ITI removal, scaled tables and distances, a-priori."""

import math

import numpy as np

from .params import FULL

# Kept above the share of the equalizer's misfit that clean preamble words miss
SCALE_FLOOR = 2048
SQUARE_MAX = 255
PRODUCT_SHIFT = 9
SQUARE_SHIFT = 6


def level(bits):
    return 2 * np.asarray(bits, dtype=np.int64) - 1


def root_entry(index):
    """R(j) = floor(2^15 / sqrt(j + 1/2) + 1/2) in integers.

    R(j) is the largest t with (2t - 1)^2 (2j + 1) <= 2^33.
    """
    odd = math.isqrt((1 << 33) // (2 * index + 1))
    return (odd + 1) // 2


ROOT_TABLE = np.array([root_entry(index) for index in range(32, 128)], dtype=np.int64)


def scale(variance):
    """10-bit scale S of a track, close to 256 sqrt(8192 / V)."""
    value = max(int(variance), SCALE_FLOOR)
    lead = value.bit_length() - 1
    half = lead // 2
    index = value >> (2 * half - 5)
    root = int(ROOT_TABLE[index - 32])
    return (root + (1 << (half - 3))) >> (half - 2)


def scaled_table(taps, scale_value):
    """T(i) over i = {i2, i1, i0}: floor(U(i) S / 512) for i2 = 1, -1 - T(i ^ 7) for i2 = 0."""
    table = np.zeros(8, dtype=np.int64)
    for index in range(4, 8):
        total = (int(taps[0]) + int(taps[1]) * (2 * ((index >> 1) & 1) - 1)
                 + int(taps[2]) * (2 * (index & 1) - 1))
        table[index] = (total * int(scale_value)) >> PRODUCT_SHIFT
        table[index ^ 7] = -1 - table[index]
    return table


def square_half(difference):
    """Channel term of e = d + 1/2: min(floor(m (m + 1) / 64), 255), m = d or -1 - d."""
    magnitude = np.where(difference >= 0, difference, -1 - difference)
    return np.minimum((magnitude * (magnitude + 1)) >> SQUARE_SHIFT, SQUARE_MAX)


def square_whole(difference):
    """Channel term of a whole e: min(floor(e^2 / 64), 255)."""
    magnitude = np.abs(difference)
    return np.minimum((magnitude * magnitude) >> SQUARE_SHIFT, SQUARE_MAX)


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


def channel_terms_one(residual, own, scale_value):
    """c_A(v) over v = {a[k], .., a[k-4]}, (n, 32), from r0 in tap units."""
    scaled = (np.asarray(residual, dtype=np.int64) * int(scale_value)) >> PRODUCT_SHIFT
    high = scaled_table([64, own[0], own[1]], scale_value)
    low = scaled_table([0, own[2], own[3]], scale_value)
    index = np.arange(32)
    offset = high[index >> 2] + low[4 | (index & 3)] + 1
    return square_half(scaled[:, None] - offset[None, :])


def channel_terms_two(residual_low, own_low, scale_low, residual_high, own_high, cross,
                      scale_high):
    """c_B(u), (n, 8), and c_A(v), (n, 64), of a two-track window."""
    scaled_low = (np.asarray(residual_low, dtype=np.int64) * int(scale_low)) >> PRODUCT_SHIFT
    scaled_high = (np.asarray(residual_high, dtype=np.int64) * int(scale_high)) >> PRODUCT_SHIFT
    lower = scaled_table([64, own_low[0], own_low[1]], scale_low)
    high = scaled_table([64, own_high[0], own_high[1]], scale_high)
    low = scaled_table(cross, scale_high)
    index = np.arange(64)
    offset = high[index >> 3] + low[index & 7] + 1
    return (square_whole(scaled_low[:, None] - lower[None, :]),
            square_half(scaled_high[:, None] - offset[None, :]))


def branch_metrics(pair, residual_low, own_low, scale_low, residual_high=None,
                   own_high=None, cross=None, scale_high=None, apriori=None, erase=None,
                   package=FULL):
    """bm[k, s', m] of a window, (n, 16, 4), from residuals in tap units.

    residual_low is r0 = 2 * sample - iti of the lower trellis track and
    residual_high r1 = 2 * sample of the upper one, and the scales are the
    tracks' S. apriori (n, tracks) holds the raw 8-bit LLRs (zero where none
    apply) and erase (n,) the erasure flags. Returns bm and the clipped
    a-priori values for the sideband.
    """
    residual_low = np.asarray(residual_low, dtype=np.int64)
    steps = residual_low.size
    erase = np.zeros(steps, bool) if erase is None else np.asarray(erase, bool)
    bm = np.zeros((steps, 16, 4), dtype=np.int64)
    tracks = 2 if pair else 1
    a_max = package.A_MAX_2T if pair else package.A_MAX_1T
    if apriori is None:
        apriori = np.zeros((steps, tracks))
    apriori = np.asarray(apriori).reshape(steps, -1)
    clipped = clip_apriori(apriori[:, :tracks], a_max)

    if not pair:
        term = np.minimum(channel_terms_one(residual_low, own_low, scale_low), package.C_MAX_1T)
        term = np.where(erase[:, None], 0, term)
        bm[:, :, :2] = term[:, ONE_INDEX] + apriori_costs(clipped[:, 0], NEW_BIT_ONE)[:, :, None]
    else:
        term_low, term_high = channel_terms_two(residual_low, own_low, scale_low, residual_high,
                                                own_high, cross, scale_high)
        term = np.minimum(term_high[:, UPPER_INDEX] + term_low[:, LOWER_INDEX], package.C_MAX_2T)
        term = np.where(erase[:, None, None], 0, term)
        bm[:] = (term + apriori_costs(clipped[:, 0], NEW_BIT_LOW)[:, :, None]
                 + apriori_costs(clipped[:, 1], NEW_BIT_ONE)[:, :, None])
    side = np.zeros((steps, 2), dtype=np.int64)
    side[:, :tracks] = clipped
    return bm, side


def lane_metrics(desc, cfg, store, package=FULL):
    """Branch metrics (n, 16, 4) and sideband (n, 3) of steps first_step to last_step.

    A step's metrics depend on the step and on the window's pass, sub, track_low,
    iti and apriori fields only, so one call can serve every window of a kind.
    The sideband columns are erase, apr0 and apr1.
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
                                  scale(variances[low]), residual_high,
                                  cfg["own"][low + 1][:2], cfg["iti"][low + 1],
                                  scale(variances[low + 1]), apriori, erase, package)
    else:
        bm, side = branch_metrics(False, residual_low, cfg["own"][low], scale(variances[low]),
                                  apriori=apriori, erase=erase, package=package)
    return bm, np.column_stack([erase.astype(np.int64), side])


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
    first, last = desc["first_step"], desc["last_step"]
    steps = np.arange(first, last + 1)
    bm, side = lane_metrics(desc, cfg, store, package)
    core = (steps >= desc["core_first"]) & (steps <= desc["core_last"])
    out_steps = [(int(pair), int(step == first), int(core[index]), int(step == last), bm[index])
                 for index, step in enumerate(steps)]
    return out_steps, [tuple(int(value) for value in row) for row in side]
