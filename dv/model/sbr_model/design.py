"""Firmware design of zone targets and equalizer seeds.

Joint constrained-MMSE design of a 2-D GPR target and a 3-reader FIR, as in
equations 6 to 8 of the shingled-recording study, for i.i.d. +-1 bits through
the media model with AWGN. Statistics are exact (no simulation): with y = H x
+ n and a target vector a = S x, R = H H^T + sigma^2 I, T = H S^T and A = I.
"""

import itertools
from dataclasses import dataclass

import numpy as np
from scipy import linalg

from . import media
from .frontend import pair
from .params import FULL

# Rows of the band model (see media.py)
K_ROW = media.K_ROW


@dataclass
class TrackDesign:
    row: int            # band row of the equalized track
    below: int          # band row of its ITI source, None for no ITI taps
    own: np.ndarray     # along-track taps h1.. (the unit tap is implied)
    iti: np.ndarray     # ITI taps c0, c1, c2 from the track below
    fir: np.ndarray     # (readers, taps); tap n weighs y[k + lead - n]
    lead: int
    mse: float
    misfit: float       # the part of mse left without noise


def _spans(fir_taps, lead, own_taps):
    """Relative bit times touched by the FIR and the target."""
    newest = lead + 1
    oldest = min(lead - (fir_taps - 1) - 1, -(own_taps - 1))
    return np.arange(oldest, newest + 1)


def design_track(row, below, own_taps, iti_taps=3, fir_taps=7, lead=None,
                 sigma=0.5, h=media.STUDY_H, centers=(1, 2, 3), reader_mask=(1, 1, 1)):
    """Design one track's target and FIR. lead=None picks the lowest-MSE lead."""
    if lead is None:
        best = None
        for candidate in range(fir_taps):
            trial = design_track(row, below, own_taps, iti_taps, fir_taps, candidate,
                                 sigma, h, centers, reader_mask)
            if best is None or trial.mse < best.mse:
                best = trial
        return best

    times = _spans(fir_taps, lead, own_taps)
    rows = media.TRACK_ROWS
    column = {(track, time): index for index, (track, time) in
              enumerate((track, time) for track in range(rows) for time in times)}

    # Reader model rows: one per (reader, FIR tap)
    readers = [reader for reader in range(len(centers)) if reader_mask[reader]]
    hy = np.zeros((len(readers) * fir_taps, len(column)))
    for position, reader in enumerate(readers):
        for tap in range(fir_taps):
            sample_time = lead - tap
            for cross in range(3):
                track = centers[reader] + cross - 1
                if not 0 <= track < rows:
                    continue
                for down in range(3):
                    time = sample_time + 1 - down
                    hy[position * fir_taps + tap, column[(track, time)]] += h[cross, down]

    # Target grid: own track delays 0..own_taps-1, then the track below
    grid = [(row, delay) for delay in range(own_taps)]
    if below is not None:
        grid += [(below, delay) for delay in range(own_taps)]
    select = np.zeros((len(grid), len(column)))
    for index, (track, delay) in enumerate(grid):
        select[index, column[(track, -delay)]] = 1.0

    # Constraints: unit diagonal tap, ITI taps past iti_taps forced to zero
    fixed = [(0, 1.0)]
    if below is not None:
        fixed += [(own_taps + delay, 0.0) for delay in range(iti_taps, own_taps)]
    e_matrix = np.zeros((len(grid), len(fixed)))
    c_vector = np.zeros(len(fixed))
    for index, (entry, value) in enumerate(fixed):
        e_matrix[entry, index] = 1.0
        c_vector[index] = value

    # Equations 6 to 8
    r_matrix = hy @ hy.T + sigma ** 2 * np.eye(hy.shape[0])
    t_matrix = hy @ select.T
    a_matrix = select @ select.T
    schur = a_matrix - t_matrix.T @ linalg.solve(r_matrix, t_matrix, assume_a="pos")
    schur_inv_e = linalg.solve(schur, e_matrix, assume_a="sym")
    lam = linalg.solve(e_matrix.T @ schur_inv_e, c_vector)
    g = schur_inv_e @ lam
    f = linalg.solve(r_matrix, t_matrix @ g, assume_a="pos")
    mse = float(f @ r_matrix @ f - 2 * f @ t_matrix @ g + g @ a_matrix @ g)
    misfit = mse - sigma ** 2 * float(f @ f)

    fir = np.zeros((len(centers), fir_taps))
    for position, reader in enumerate(readers):
        fir[reader] = f[position * fir_taps:(position + 1) * fir_taps]
    own = g[1:own_taps]
    iti = g[own_taps:own_taps + iti_taps] if below is not None else np.zeros(iti_taps)
    return TrackDesign(row, below, own, iti, fir, lead, mse, misfit)


def design_zone(mode, snr_db=20.0, fir_taps=7, h=media.STUDY_H, reader_mask=(1, 1, 1),
                lead=None):
    """Targets and FIRs of every detected track of a mode (1, 2 or 3 tracks).

    One track: T0 with 4 along-track taps and K's ITI. Two and three tracks:
    every track with 2 along-track taps and ITI from the track below it.
    A common lead keeps the tracks' equalized outputs aligned step for step.
    """
    sigma = media.sigma_for_snr(snr_db, h)
    own_taps = 5 if mode == 1 else 3
    return [design_track(K_ROW + 1 + track, K_ROW + track, own_taps, fir_taps=fir_taps,
                         lead=lead, sigma=sigma, h=h, reader_mask=reader_mask)
            for track in range(mode)]


def quantize_zone(designs, fe_scale=1.0, package=FULL):
    """Round a zone design to the package formats.

    Target taps go to TAP_W bits with TAP_FRAC fraction bits and FIR
    coefficients to COEF_W bits with COEF_FRAC, each rounded half away from
    zero and saturated. fe_scale is the front-end level of one media unit
    (the AGC target over the media peak), so a coefficient is divided by it to
    keep the equalized output in target units. Returns integer arrays
    own[track][OWN_TAPS], iti[track][ITI_TAPS] and fir[track][reader][taps].
    """
    def fixed(values, width, fraction):
        scaled = np.asarray(values, float) * (1 << fraction)
        rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
        top = (1 << (width - 1)) - 1
        return np.clip(rounded, -top - 1, top).astype(np.int64)

    tracks = package.NUM_TRACKS
    own = np.zeros((tracks, package.OWN_TAPS), dtype=np.int64)
    iti = np.zeros((tracks, package.ITI_TAPS), dtype=np.int64)
    fir = np.zeros((tracks, package.NUM_READERS, designs[0].fir.shape[1]), dtype=np.int64)
    for track, design in enumerate(designs):
        own[track, :design.own.size] = fixed(design.own, package.TAP_W, package.TAP_FRAC)
        iti[track] = fixed(design.iti, package.TAP_W, package.TAP_FRAC)
        fir[track] = fixed(design.fir / fe_scale, package.COEF_W, package.COEF_FRAC)
    return own, iti, fir


def variance_floors(designs, package=FULL):
    """Zone variance floor of each track, the design's misfit without noise.

    The preamble shows a track's noise but hardly any of this misfit, so the
    variance latched at sync is raised to it. The floor counts units of
    2^VAR_FLOOR_SHIFT of the variance, which is in 2^-16 of a squared level.
    """
    floors = np.zeros(package.NUM_TRACKS, dtype=np.int64)
    unit = 2.0 ** (16 - package.VAR_FLOOR_SHIFT)
    top = (1 << package.VAR_FLOOR_W) - 1
    for track, design in enumerate(designs):
        floors[track] = min(int(np.floor(max(design.misfit, 0.0) * unit + 0.5)), top)
    return floors


def preamble_target(agc_target, h=media.STUDY_H):
    """agc_pre_target that gives the data's gain on the 2T preamble.

    The AGC brings mean |v| on data to agc_target, and the amplitude of the
    preamble tone then scales by the same gain. The front end estimates that
    amplitude from two neighbouring samples with pair(), whose mean over the
    sampling phase we take here.
    """
    data = np.mean([abs(float(np.sum(h * np.reshape(levels, (3, 3)))))
                    for levels in itertools.product((-1.0, 1.0), repeat=9)])

    # Every track carries the same 2T pattern, so a reader sees the column sums
    column = h.sum(axis=0)
    pattern = [1, 1, -1, -1]
    tone = [sum(column[down] * pattern[(k + 1 - down) % 4] for down in range(3)) for k in (0, 1)]
    amplitude = float(np.hypot(*tone))

    # pair() in fixed point at a large scale is the continuous estimate
    scale = 1 << 20
    phases = np.linspace(0.0, 2 * np.pi, 4096, endpoint=False)
    pair_mean = np.mean([pair(int(scale * np.cos(phase)), int(scale * np.sin(phase)))
                         for phase in phases]) / scale
    return int(np.floor(agc_target * amplitude * pair_mean / data + 0.5))
