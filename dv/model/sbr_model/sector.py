"""Model-only sectors: band bits through the media model and the zone's
equalizer design, straight into the detector's stores."""

from dataclasses import dataclass

import numpy as np

from . import design, media
from .params import FULL

EQ_LEVEL = 32
EQ_MIN, EQ_MAX = -256, 255


@dataclass
class MediaSector:
    mode: int
    bits: np.ndarray          # (rows, steps): K, T0, T1, .. by internal step
    cfg: dict
    store: dict

    def data(self, track, package=FULL):
        """Written data bits of a detected track."""
        first = package.STEP_BIAS
        return self.bits[media.K_ROW + 1 + track, first:first + self.cfg["data_len"]]


def equalize(readers, fir, lead):
    """z[k] = sum over readers r and taps n of fir[r][n] y[r][k + lead - n]."""
    readers = np.asarray(readers, float)
    length = readers.shape[1]
    out = np.zeros(length)
    for reader in range(readers.shape[0]):
        for tap in range(fir.shape[1]):
            shift = lead - tap
            source = np.arange(length) + shift
            valid = (source >= 0) & (source < length)
            out[valid] += fir[reader, tap] * readers[reader, source[valid]]
    return out


def media_sector(mode, data_len, snr_db=None, seed=1, design_snr_db=20.0, package=FULL):
    """A sector of `mode` tracks read through the study's channel.

    Every internal step carries a random bit on every band row, so the edge
    bits of K and T0 are simply the written ones. snr_db None is noiseless.
    The equalizers are the zone design in floating point. The samples are
    rounded to the equalizer's output format, and the variance handed to the
    BMU is the measured error power against the quantized target.
    """
    rng = np.random.default_rng(seed)
    steps = package.STEP_BIAS + data_len + 256
    bits = media.random_bits(rng, media.TRACK_ROWS, steps).astype(np.int64)
    sigma = 0.0 if snr_db is None else media.sigma_for_snr(snr_db)
    readers = media.read_samples(bits, sigma=sigma, rng=rng)

    # One lead for every track, as the tests' zones use, because the FIR has the
    # same alignment on every track
    designs = design.design_zone(mode, snr_db=design_snr_db, fir_taps=package.FIR_TAPS,
                                 lead=package.FIR_TAPS // 2 + 1)
    own, iti, _ = design.quantize_zone(designs, package=package)
    levels = 2 * bits - 1
    samples = np.zeros((3, steps), dtype=np.int64)
    variance = [1, 1, 1]
    data = slice(package.STEP_BIAS, package.STEP_BIAS + data_len)
    for track, track_design in enumerate(designs):
        values = equalize(readers, track_design.fir, track_design.lead)
        samples[track] = np.clip(np.rint(values * EQ_LEVEL), EQ_MIN, EQ_MAX)

        # Target output in levels, own taps on the track and ITI taps on the one below
        row = media.K_ROW + 1 + track
        target = levels[row].astype(float)
        for delay in range(1, own.shape[1] + 1):
            target[delay:] += own[track, delay - 1] / 64 * levels[row, :-delay]
        for delay in range(iti.shape[1]):
            shifted = levels[row - 1] if delay == 0 else np.r_[np.zeros(delay),
                                                                levels[row - 1, :-delay]]
            target += iti[track, delay] / 64 * shifted
        error = samples[track, data] / EQ_LEVEL - target[data]
        variance[track] = int(np.clip(np.rint(np.mean(error ** 2) * 65536), 1, 65535))

    # The decision store starts with T0's known edge bits only
    t0 = bits[media.K_ROW + 1]
    decisions = np.zeros(steps, dtype=np.int64)
    decisions[30:package.STEP_BIAS] = t0[30:package.STEP_BIAS]
    tail = slice(package.STEP_BIAS + data_len, package.STEP_BIAS + data_len + package.EDGE_STEPS)
    decisions[tail] = t0[tail]

    cfg = {"data_len": data_len, "var_sync": variance, "var_end": variance, "own": own,
           "iti": iti, "aborted": False,
           "end_step": package.STEP_BIAS + data_len + package.EDGE_STEPS}
    store = {"sample": samples, "erase": np.zeros(steps, bool), "kbit": bits[media.K_ROW],
             "kerr": np.zeros(steps, bool), "dec": decisions,
             "apr": np.zeros((3, steps), dtype=np.int64)}
    return MediaSector(mode, bits, cfg, store)


def decoder_apriori(sector, magnitude, package=FULL):
    """A-priori LLRs of a decoder that knows the written bits: +magnitude for
    a 0 and -magnitude for a 1 on every data step of the detected tracks.
    A negative magnitude gives a decoder that is confidently wrong."""
    steps = sector.bits.shape[1]
    values = np.zeros((3, steps), dtype=np.int64)
    data = slice(package.STEP_BIAS, package.STEP_BIAS + sector.cfg["data_len"])
    for track in range(sector.mode):
        row = media.K_ROW + 1 + track
        values[track, data] = np.where(sector.bits[row, data] == 0, magnitude, -magnitude)
    return values
