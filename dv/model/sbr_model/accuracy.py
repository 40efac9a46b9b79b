"""Fixed-point detection against the floating-point Max-Log-MAP detector on the
same trellis, target and cascade, for the accuracy target.

compare() isolates the detector on ideal target values plus white noise. The
channel functions run both on the study's read sensitivity matrix with AWGN
(SNR = 20 log10(Vp / sigma)) and the zone design of equations 6 to 8 at the
operating SNR. The fixed-point path rounds the readers to 7-bit ADC codes
with the media peak at ADC_PEAK codes, scales them by the settled AGC gain
into front-end samples, and runs the equalizer FIR and the bit-exact
detection model. The float path runs the unquantized FIR and targets on the
unrounded reader values into maxlog, window by window as the engines do.

Left out on purpose: timing recovery and the interpolator (sampling is
ideal, fractional delay zero), the DC loop, AGC adaptation (the gain is
fixed where the loop settles), LMS (the seeds stay), the equalizer's slicer
and its variance estimate (the variance is measured against the written
bits), sync and the sample buffer, defects and erasures, a-priori input and
global iterations. K is known without errors.
"""

from dataclasses import dataclass

import numpy as np

from . import design, maxlog, media, sector, top, windows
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


# Real channel

ADC_PEAK = 40.0         # ADC codes of the media peak, as in the testbench
AGC_TARGET = 160        # mean |v| in front-end LSBs, the testbench zone value
GAIN_FRAC = 12
FE_LEVEL = 32
FE_MIN, FE_MAX = -512, 511
EQ_MIN, EQ_MAX = -256, 255
EQ_LEVEL = 32
TARGET_BER = 1e-3
GAP_LIMIT_DB = 0.3
MIN_ERRORS = 100
SWEEP_SPAN_DB = 6.0
SWEEP_START_DB = {1: 22.5, 2: 23.0, 3: 24.5}


@dataclass
class ChannelZone:
    mode: int
    snr_db: float
    designs: list       # design.TrackDesign of every detected track
    gain: int           # AGC gain, GAIN_FRAC fraction bits
    own: np.ndarray     # quantized targets and FIR, as quantize_zone gives them
    iti: np.ndarray
    fir: np.ndarray
    lead: int
    adc: bool           # False feeds the front end unrounded reader values


def channel_zone(mode, snr_db, package=FULL, seed=99, adc=True):
    """Zone design at the operating SNR, and the gain the AGC settles at."""
    taps = package.FIR_TAPS
    lead = taps // 2 + 1
    designs = design.design_zone(mode, snr_db=snr_db, fir_taps=taps, lead=lead)

    # The AGC settles where mean |v| = AGC_TARGET on noisy random data
    rng = np.random.default_rng(seed)
    bits = media.random_bits(rng, media.TRACK_ROWS, 20000)
    readers = media.read_samples(bits, sigma=media.sigma_for_snr(snr_db), rng=rng)
    mean_code = np.mean(np.abs(adc_codes(readers[:, 2:-2])))
    gain = int(np.rint(AGC_TARGET * (1 << GAIN_FRAC) / (FE_LEVEL * mean_code)))

    fe_scale = ADC_PEAK / media.peak() * gain / (1 << GAIN_FRAC)
    own, iti, fir = design.quantize_zone(designs, fe_scale=fe_scale, package=package)
    return ChannelZone(mode, snr_db, designs, gain, own, iti, fir, lead, adc)


def adc_codes(readers):
    codes = np.rint(np.asarray(readers) * ADC_PEAK / media.peak())
    return np.clip(codes, -64, 63).astype(np.int64)


def front_end(codes, gain):
    """Front-end samples at a fixed gain, no DC offset and a zero fractional delay."""
    scaled = (FE_LEVEL * codes * gain + (1 << (GAIN_FRAC - 1))) >> GAIN_FRAC
    return np.clip(np.clip(scaled, -2048, 2047), FE_MIN, FE_MAX)


def front_end_samples(zone, readers):
    if zone.adc:
        return front_end(adc_codes(readers), zone.gain)

    # Without the ADC the reader value is rounded once, at the front-end output
    scaled = np.rint(np.asarray(readers) * ADC_PEAK / media.peak() * FE_LEVEL * zone.gain
                     / (1 << GAIN_FRAC))
    return np.clip(scaled, FE_MIN, FE_MAX).astype(np.int64)


def fixed_fir(fe, fir):
    """z[n] = sat_EQ((S + 256) >> 9) over the causal taps of every reader."""
    length = fe.shape[1]
    total = np.zeros(length, dtype=np.int64)
    for reader in range(fe.shape[0]):
        total += np.convolve(fe[reader], fir[reader])[:length]
    return np.clip((total + 256) >> 9, EQ_MIN, EQ_MAX)


def _target(levels, row, own, iti):
    """Noiseless target output of a band row, taps in levels."""
    out = levels[row].astype(float)
    for delay, tap in enumerate(own, start=1):
        out[delay:] += tap * levels[row, :-delay]
    for delay, tap in enumerate(iti):
        out[delay:] += tap * levels[row - 1, :levels.shape[1] - delay]
    return out


def _variance(error):
    return float(np.mean(np.asarray(error, float) ** 2))


def fixed_detect(zone, bits, readers, data_len, package=FULL):
    """Decisions (mode, data_len) of the bit-exact detection model."""
    mode = zone.mode
    steps = bits.shape[1]
    levels = 2 * bits - 1
    data = slice(package.STEP_BIAS, package.STEP_BIAS + data_len)
    fe = front_end_samples(zone, readers)

    samples = np.zeros((3, steps), dtype=np.int64)
    variance = [1, 1, 1]
    for track in range(mode):
        z = fixed_fir(fe, zone.fir[track])
        samples[track, :steps - zone.lead] = z[zone.lead:]

        # Settled variance estimate against the quantized target
        target = _target(levels, media.K_ROW + 1 + track, zone.own[track] / 64,
                         zone.iti[track] / 64)
        error = samples[track, data] / EQ_LEVEL - target[data]
        variance[track] = int(np.clip(np.rint(_variance(error) * 65536), 1, 65535))

    # T0's edge bits are known to the decision store
    t0 = bits[media.K_ROW + 1]
    decisions = np.zeros(steps, dtype=np.int64)
    decisions[30:package.STEP_BIAS] = t0[30:package.STEP_BIAS]
    tail = slice(package.STEP_BIAS + data_len, package.STEP_BIAS + data_len + package.EDGE_STEPS)
    decisions[tail] = t0[tail]

    cfg = {"data_len": data_len, "var_sync": variance, "var_end": variance, "own": zone.own,
           "iti": zone.iti, "aborted": False,
           "end_step": package.STEP_BIAS + data_len + package.EDGE_STEPS}
    store = {"sample": samples, "erase": np.zeros(steps, bool), "kbit": bits[media.K_ROW],
             "kerr": np.zeros(steps, bool), "dec": decisions,
             "apr": np.zeros((3, steps), dtype=np.int64)}
    packets = top.detect_pass(mode, cfg, store, package=package)
    return np.array([top.track_llrs(packets, track, data_len)[2] for track in range(mode)])


def _iti_of(taps, levels):
    out = np.zeros(levels.size)
    for delay, tap in enumerate(taps):
        out[delay:] += tap * levels[:levels.size - delay]
    return out


def float_detect(zone, bits, readers, data_len, package=FULL):
    """Decisions (mode, data_len) of maxlog on the same windows and cascade.

    Every window starts and ends on equal state metrics, as the engines do,
    and in three-track mode the upper windows cancel T0's ITI with the lower
    windows' T0 decisions and T0's known edge bits.
    """
    mode = zone.mode
    steps = bits.shape[1]
    levels = 2.0 * bits - 1.0
    data = slice(package.STEP_BIAS, package.STEP_BIAS + data_len)

    samples = np.zeros((3, steps))
    weights = np.ones(3)
    for track, track_design in enumerate(zone.designs):
        samples[track] = sector.equalize(readers, track_design.fir, track_design.lead)
        target = _target(levels, media.K_ROW + 1 + track, track_design.own, track_design.iti)
        weights[track] = 1.0 / (2.0 * _variance(samples[track, data] - target[data]))

    own = [track_design.own for track_design in zone.designs]
    iti = [track_design.iti for track_design in zone.designs]
    t0 = samples[0] - _iti_of(iti[0], levels[media.K_ROW])
    tiles = windows.tile(mode, data_len, package)
    out = np.zeros((3, steps), dtype=np.int64)

    t0_decided = np.zeros(steps, dtype=np.int64)
    t0_bits = bits[media.K_ROW + 1]
    t0_decided[30:package.STEP_BIAS] = t0_bits[30:package.STEP_BIAS]
    tail = slice(package.STEP_BIAS + data_len, package.STEP_BIAS + data_len + package.EDGE_STEPS)
    t0_decided[tail] = t0_bits[tail]

    upper_t1 = None
    for window in tiles:
        span = slice(window.first_step, window.last_step + 1)
        core = slice(window.core_first - window.first_step,
                     window.core_last - window.first_step + 1)
        cores = slice(window.core_first, window.core_last + 1)
        if window.sub == windows.SUB_SINGLE:
            posterior, _ = maxlog.detect(t0[span], 1, own[0], weights=weights[0])
        elif window.sub == windows.SUB_UPPER:
            if upper_t1 is None:
                upper_t1 = samples[1] - _iti_of(iti[1], 2.0 * t0_decided - 1.0)
            pair = np.stack([upper_t1[span], samples[2, span]], axis=1)
            posterior, _ = maxlog.detect(pair, 2, [own[1], own[2]], iti[2], weights[1:])
        else:
            pair = np.stack([t0[span], samples[1, span]], axis=1)
            posterior, _ = maxlog.detect(pair, 2, [own[0], own[1]], iti[1], weights[:2])
        decided = (posterior[core] < 0).astype(np.int64)
        if window.sub == windows.SUB_LOWER:
            t0_decided[cores] = decided[:, 0]
        for bit, track in enumerate(range(window.track_low, window.track_low + decided.shape[1])):
            if track in window.out_tracks:
                out[track, cores] = decided[:, bit]
    return out[:mode, data]


def channel_errors(zone, data_len=32768, seed=1, package=FULL):
    """Bit errors of both paths on one sector, summed over the detected tracks."""
    rng = np.random.default_rng(seed)
    steps = package.STEP_BIAS + data_len + 256
    bits = media.random_bits(rng, media.TRACK_ROWS, steps).astype(np.int64)
    readers = media.read_samples(bits, sigma=media.sigma_for_snr(zone.snr_db), rng=rng)
    written = bits[media.K_ROW + 1:media.K_ROW + 1 + zone.mode,
                   package.STEP_BIAS:package.STEP_BIAS + data_len]
    fixed = fixed_detect(zone, bits, readers, data_len, package)
    floating = float_detect(zone, bits, readers, data_len, package)
    return (int(np.count_nonzero(fixed != written)), int(np.count_nonzero(floating != written)),
            written.size)


@dataclass
class Point:
    snr_db: float
    bits: int
    fixed_errors: int
    float_errors: int

    @property
    def fixed_ber(self):
        return self.fixed_errors / self.bits

    @property
    def float_ber(self):
        return self.float_errors / self.bits


def measure_point(mode, snr_db, min_errors=MIN_ERRORS, max_bits=2_000_000, data_len=32768,
                  seed=1, package=FULL, adc=True):
    """Sectors at one SNR until both paths have min_errors errors or max_bits are read."""
    zone = channel_zone(mode, snr_db, package, adc=adc)
    point = Point(snr_db, 0, 0, 0)
    sector_index = 0
    while point.bits < max_bits and min(point.fixed_errors, point.float_errors) < min_errors:
        fixed, floating, bits = channel_errors(zone, data_len, seed + sector_index, package)
        point.bits += bits
        point.fixed_errors += fixed
        point.float_errors += floating
        sector_index += 1
    return point


def crossing(points, ber, target=TARGET_BER):
    """SNR at which ber(point) first falls below target, log BER linear in SNR dB.

    Returns (snr, lower point, upper point), or None without a bracket.
    """
    ordered = sorted(points, key=lambda point: point.snr_db)
    for low, high in zip(ordered, ordered[1:]):
        if ber(low) >= target > ber(high):
            if ber(high) == 0:
                return None
            slope = (np.log10(ber(high)) - np.log10(ber(low))) / (high.snr_db - low.snr_db)
            return low.snr_db + (np.log10(target) - np.log10(ber(low))) / slope, low, high
    return None


@dataclass
class ModeResult:
    mode: int
    points: list
    fixed_snr: float
    float_snr: float
    bracket_errors: int     # fewest errors at a bracketing point of either curve
    min_errors: int

    @property
    def gap_db(self):
        if self.fixed_snr is None or self.float_snr is None:
            return None
        return self.fixed_snr - self.float_snr

    @property
    def passed(self):
        return (self.gap_db is not None and self.gap_db <= GAP_LIMIT_DB
                and self.bracket_errors >= self.min_errors)


def sweep_mode(mode, start_db=23.0, step_db=0.5, min_errors=MIN_ERRORS, max_bits=2_000_000,
               data_len=32768, seed=1, package=FULL, adc=True, log=None):
    """Both curves of a mode around BER 1e-3 and the SNR of each at 1e-3.

    The sweep steps down from start_db until both BERs are at or above the
    target, then up until both are below it, at most SWEEP_SPAN_DB either way.
    """
    points = []

    def run(snr_db):
        point = measure_point(mode, snr_db, min_errors, max_bits, data_len, seed, package, adc)
        points.append(point)
        if log:
            log(f"mode {mode} {snr_db:5.2f} dB: {point.bits} bits, errors fixed "
                f"{point.fixed_errors} float {point.float_errors}")
        return point

    point = run(start_db)
    while (min(point.fixed_ber, point.float_ber) < TARGET_BER
           and point.snr_db > start_db - SWEEP_SPAN_DB):
        point = run(point.snr_db - step_db)
    point = max(points, key=lambda item: item.snr_db)
    while (max(point.fixed_ber, point.float_ber) >= TARGET_BER
           and point.snr_db < start_db + SWEEP_SPAN_DB):
        point = run(point.snr_db + step_db)

    fixed = crossing(points, lambda item: item.fixed_ber)
    floating = crossing(points, lambda item: item.float_ber)
    counts = []
    if fixed:
        counts += [fixed[1].fixed_errors, fixed[2].fixed_errors]
    if floating:
        counts += [floating[1].float_errors, floating[2].float_errors]
    return ModeResult(mode, sorted(points, key=lambda item: item.snr_db),
                      fixed[0] if fixed else None, floating[0] if floating else None,
                      min(counts) if counts else 0, min_errors)


def table(results):
    """Lines of the summary table, one per mode."""
    def figure(value):
        return "     -" if value is None else f"{value:6.2f}"

    lines = ["mode  fixed dB  float dB  gap dB  errors  limit dB  result"]
    for result in results:
        verdict = "pass" if result.passed else "FAIL"
        lines.append(f"{result.mode:4d}  {figure(result.fixed_snr):>8}  "
                     f"{figure(result.float_snr):>8}  {figure(result.gap_db):>6}  "
                     f"{result.bracket_errors:6d}  {GAP_LIMIT_DB:8.1f}  {verdict}")
    return lines
