"""Head and media model for unit-level stimulus: 2-D ISI of the study's read
sensitivity matrix, AWGN, fractional sampling phase and frequency offset."""

import numpy as np

# Read sensitivity of the shingled-recording study (section II-C), rows
# cross-track (track below, own, above) and columns down-track.
STUDY_H = np.array([[0.1621, 0.4026, 0.1621],
                    [0.4026, 1.0000, 0.4026],
                    [0.1621, 0.4026, 0.1621]])

# Track rows of a band: K is row 0, T0 row 1, T1 row 2, T2 row 3, T3 row 4.
K_ROW = 0
TRACK_ROWS = 5


def peak(h=STUDY_H):
    """Peak readback level of one reader for +-1 bits."""
    return float(np.abs(h).sum())


def sigma_for_snr(snr_db, h=STUDY_H):
    """AWGN deviation for SNR = 20 log10(Vp / sigma)."""
    return peak(h) / 10.0 ** (snr_db / 20.0)


def random_bits(rng, tracks, length):
    return rng.integers(0, 2, size=(tracks, length), dtype=np.int8)


def read_samples(bits, centers=(1, 2, 3), h=STUDY_H, sigma=0.0, rng=None):
    """Bit-rate samples of each reader: y[r][k] = sum h[dj][dk] a[c+dj-1][k+1-dk].

    bits is (rows, n) in {0, 1}. The first and last sample of a row see the
    missing neighbour bit as zero level, so callers pad a bit each side.
    """
    levels = 2.0 * np.asarray(bits, float) - 1.0
    rows, length = levels.shape
    padded = np.zeros((rows + 2, length + 2))
    padded[1:-1, 1:-1] = levels
    out = np.zeros((len(centers), length))
    for reader, center in enumerate(centers):
        for cross in range(3):
            row = padded[center + cross]
            for down in range(3):
                # Column 0 is the bit one step later, column 2 one step earlier
                out[reader] += h[cross, down] * row[2 - down:2 - down + length]
    if sigma:
        out += sigma * (rng or np.random.default_rng()).standard_normal(out.shape)
    return out


def pulse(t, h=STUDY_H):
    """Continuous down-track pulse through the matrix's centre column samples.

    A Gaussian with p(0) = 1 and p(+-1) = h[1][0]; it adds about 0.026 at +-2,
    which the matrix leaves out, so use read_samples where the study's exact
    channel matters.
    """
    spread = 1.0 / (2.0 * np.log(1.0 / h[1, 0]))
    return np.exp(-np.asarray(t, float) ** 2 / (2.0 * spread))


def sampled_readers(bits, sample_times, centers=(1, 2, 3), h=STUDY_H, sigma=0.0, rng=None):
    """Reader samples at arbitrary times in bit periods (bit k is centred at t = k).

    Used for timing stimulus: pass t = k + phase + k * ppm * 1e-6.
    """
    levels = 2.0 * np.asarray(bits, float) - 1.0
    rows, length = levels.shape
    times = np.asarray(sample_times, float)
    cross_profile = h[:, 1] / h[1, 1]
    out = np.zeros((len(centers), times.size))
    nearest = np.rint(times).astype(np.int64)
    for offset in range(-4, 5):
        index = nearest + offset
        valid = (index >= 0) & (index < length)
        weight = pulse(times - index, h)
        for reader, center in enumerate(centers):
            for cross in range(3):
                row = center + cross - 1
                if 0 <= row < rows:
                    column = np.where(valid, levels[row, np.clip(index, 0, length - 1)], 0.0)
                    out[reader] += cross_profile[cross] * weight * column
    if sigma:
        out += sigma * (rng or np.random.default_rng()).standard_normal(out.shape)
    return out


def adc(samples, full_scale, width=7):
    """Quantize to a two's-complement ADC code, clipping at the rails."""
    top = (1 << (width - 1)) - 1
    codes = np.rint(np.asarray(samples) / full_scale * top)
    return np.clip(codes, -top - 1, top).astype(np.int64)
