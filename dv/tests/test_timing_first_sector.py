"""Closed-loop runs of the model on a first sector after reset."""

import numpy as np
import pytest

from test_sync import CLOSED_SEEDS, closed_loop_marks
from test_timing import FREQ_LSB, closed_loop_sector

FIRST_SECTOR_PREAMBLE = 256
# The first sector starts with the phase the loop held before, here about
# 0.4 bit either side of the bit centres
PHASES = {"early": 16.6, "late": 16.4}
PPM = -300
# Largest phase error in bits of a sector that keeps lock, and the largest
# distance in codes of its mean frequency code at the end from the offset's code
# (10 % of the code of 300 ppm)
LOCKED = 0.25
FREQ_TOLERANCE = 8
# The estimate is loaded when the data start, a few cycles after the mark
AFTER_MARK = 16
# Marks the model finds at the right step with a 224-bit preamble, at 22 and 24 dB
MODEL_FOUND_SHORT_PREAMBLE = 16


@pytest.mark.long
@pytest.mark.parametrize("phase", list(PHASES))
@pytest.mark.parametrize("snr", [22, 24])
@pytest.mark.parametrize("preamble", [224, FIRST_SECTOR_PREAMBLE])
def test_first_sector_preamble(preamble, snr, phase):
    """A first sector at -300 ppm on the hard mark search, one for each closed-loop
    seed. At the first sector's minimum preamble every one must find the mark at
    the right step."""
    offsets = [closed_loop_marks(seed, snr, 0, 1, preambles=(preamble,), ppm=PPM,
                                 first_sample=PHASES[phase])[0] for seed in CLOSED_SEEDS]
    found = sum(1 for offset in offsets if offset == 0)
    missed = sum(1 for offset in offsets if offset is None)
    print(f"first sector, {preamble}-bit preamble, {snr} dB, phase {phase}: {found} of "
          f"{len(offsets)} marks at the right step, {missed} not found, offsets "
          f"{sorted(offset for offset in offsets if offset)}")
    # 224 bits are below the minimum, so there the bound is the model's own count on these seeds
    wanted = len(offsets) if preamble == FIRST_SECTOR_PREAMBLE else MODEL_FOUND_SHORT_PREAMBLE
    assert found >= wanted, f"{found} of {len(offsets)} marks at the right step, wanted {wanted}"


def without_k_params():
    for mode, seed in ((0, 1), (0, 2), (1, 1), (2, 4)):
        for ppm in (300, -300):
            yield pytest.param(mode, seed, ppm, id=f"m{mode}-s{seed}-{ppm:+d}")
    # Smaller offsets, where the preamble's estimate is furthest off in relative terms
    for ppm in (150, -150, 100, -100, 50, -50):
        yield pytest.param(0, 1, ppm, id=f"m0-s1-{ppm:+d}")


@pytest.mark.long
@pytest.mark.parametrize("mode,seed,ppm", list(without_k_params()))
def test_first_sector_without_k_at_offset(mode, seed, ppm):
    """A first sector of 8,192 bits read without K at an offset keeps lock: the
    preamble's frequency estimate leaves the data words only a residual to take up."""
    error, freq = closed_loop_sector(mode, 8192, seed, with_k=False, ppm=ppm)
    wanted = -ppm * 1e-6 / FREQ_LSB
    mean = freq[-512:].mean()
    print(f"first sector without K, mode {mode} seed {seed} {ppm:+d} ppm: phase error within "
          f"{np.abs(error).max():.3f} bit, frequency code {freq[0]} at the mark and "
          f"{freq[AFTER_MARK]} {AFTER_MARK} cycles later, {freq.min()} "
          f"to {freq.max()}, mean of the last 512 cycles {mean:.1f} (offset's code "
          f"{wanted:.1f})")
    assert np.abs(error).max() < LOCKED, f"phase error reached {np.abs(error).max():.2f} bit"
    assert abs(mean - wanted) <= FREQ_TOLERANCE
