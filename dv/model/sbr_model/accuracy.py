"""Fixed-point detection against the floating-point Max-Log-MAP detector on the
same trellis, target and cascade, for the accuracy target."""

import numpy as np

from . import maxlog, top
from .params import FULL


def float_pass(mode, samples, own, iti, sigma, neighbor):
    """A-posteriori LLRs (tracks, n) of a whole sector, unquantized and unwindowed.

    samples (3, n) and every tap are in levels, neighbor holds K's bits and
    sigma the noise deviation of each track. Three tracks run the lower pair
    first and feed its T0 decisions to the upper pair, as the hardware does.
    """
    weights = 1.0 / (2.0 * np.asarray(sigma, float) ** 2)
    levels = 2.0 * np.asarray(neighbor, float) - 1.0

    def iti_of(taps, bits_levels):
        out = np.zeros(bits_levels.size)
        for delay in range(3):
            out[delay:] += taps[delay] * bits_levels[:bits_levels.size - delay]
        return out

    t0 = samples[0] - iti_of(iti[0], levels)
    if mode == 1:
        posterior, _ = maxlog.detect(t0, 1, own[0], weights=weights[0])
        return posterior.T
    pair = np.stack([t0, samples[1]], axis=1)
    lower, _ = maxlog.detect(pair, 2, [own[0][:2], own[1][:2]], iti[1], weights[:2])
    if mode == 2:
        return lower.T
    decided = np.where(lower[:, 0] < 0, 1.0, -1.0)
    upper_pair = np.stack([samples[1] - iti_of(iti[1], decided), samples[2]], axis=1)
    upper, _ = maxlog.detect(upper_pair, 2, [own[1][:2], own[2][:2]], iti[2], weights[1:])
    return np.stack([lower[:, 0], upper[:, 0], upper[:, 1]])


def compare(mode, snr_sigma, data_len=4608, seed=1, own=None, iti=None, package=FULL):
    """Bit error rates of the fixed-point pass and the float detector.

    The equalized samples are the target's ideal values plus white noise of
    deviation snr_sigma (in levels), so the comparison isolates the detector.
    Returns (fixed BER, float BER), over every detected track.
    """
    rng = np.random.default_rng(seed)
    if own is None:
        own = np.array([[0.63, 0.12, 0.0, 0.0]] * 3) if mode > 1 else np.array(
            [[0.63, 0.12, -0.05, 0.02]] * 3)
    if iti is None:
        iti = np.array([[0.38, 0.30, 0.06], [0.49, 0.35, 0.02], [0.6, 0.4, 0.03]])
    steps = package.STEP_BIAS + data_len + 64
    bits = rng.integers(0, 2, (4, steps))
    levels = 2.0 * bits - 1.0
    own_fixed = np.rint(np.asarray(own) * 64).astype(np.int64)
    iti_fixed = np.rint(np.asarray(iti) * 64).astype(np.int64)

    ideal = np.zeros((3, steps))
    for track in range(mode):
        row = levels[track + 1]
        ideal[track] = row.copy()
        for delay in range(1, 5):
            ideal[track, delay:] += own_fixed[track, delay - 1] / 64 * row[:-delay]
        for delay in range(3):
            below = levels[track]
            ideal[track, delay:] += iti_fixed[track, delay] / 64 * below[:steps - delay]
    noisy = ideal + snr_sigma * rng.standard_normal(ideal.shape)

    # Fixed point: EQ samples, variance in 2^-16 of a squared level
    samples = np.clip(np.rint(noisy * 32), -256, 255).astype(np.int64)
    variance = int(min(snr_sigma ** 2 * 65536, 65535))
    cfg = {"data_len": data_len, "var_sync": [variance] * 3, "var_end": [variance] * 3,
           "own": own_fixed, "iti": iti_fixed}
    store = {"sample": samples, "erase": np.zeros(steps, bool), "kbit": bits[0],
             "kerr": np.zeros(steps, bool), "dec": bits[1], "apr": np.zeros((3, steps))}
    packets = top.detect_pass(mode, cfg, store, package=package)
    data = slice(package.STEP_BIAS, package.STEP_BIAS + data_len)
    fixed_errors = 0
    for track in range(mode):
        _, _, decisions = top.track_llrs(packets, track, data_len)
        fixed_errors += np.count_nonzero(decisions != bits[track + 1, data])

    posterior = float_pass(mode, noisy, own_fixed / 64, iti_fixed / 64, [snr_sigma] * 3, bits[0])
    float_errors = 0
    for track in range(mode):
        float_errors += np.count_nonzero((posterior[track, data] < 0) != bits[track + 1, data])
    total = mode * data_len
    return fixed_errors / total, float_errors / total
