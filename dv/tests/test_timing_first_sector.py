"""Closed-loop runs of the model on a first sector after reset."""

import numpy as np
import pytest

from test_sync import CLOSED_SEEDS, closed_loop_marks
from test_timing import closed_loop_sector

FIRST_SECTOR_PREAMBLE = 256
# The first sector starts with the phase the loop held before, here about
# 0.4 bit either side of the bit centres
PHASES = {"early": 16.6, "late": 16.4}
PPM = -300
# Phase error in bits at which the loop has slipped a bit
SLIPPED = 0.45


@pytest.mark.long
@pytest.mark.parametrize("phase", list(PHASES))
@pytest.mark.parametrize("snr", [22, 24])
@pytest.mark.parametrize("preamble", [224, FIRST_SECTOR_PREAMBLE])
def test_first_sector_preamble(preamble, snr, phase):
    """A first sector at -300 ppm on the hard mark search, one for each closed-loop
    seed. Prints how many find the mark at the right step. At the first sector's
    minimum preamble every one must."""
    offsets = [closed_loop_marks(seed, snr, 0, 1, preambles=(preamble,), ppm=PPM,
                                 first_sample=PHASES[phase])[0] for seed in CLOSED_SEEDS]
    found = sum(1 for offset in offsets if offset == 0)
    missed = sum(1 for offset in offsets if offset is None)
    print(f"first sector, {preamble}-bit preamble, {snr} dB, phase {phase}: {found} of "
          f"{len(offsets)} marks at the right step, {missed} not found, offsets "
          f"{sorted(offset for offset in offsets if offset)}")
    if preamble == FIRST_SECTOR_PREAMBLE:
        assert found == len(offsets)


@pytest.mark.long
@pytest.mark.parametrize("ppm", [300, -300])
@pytest.mark.parametrize("seed", [1, 2])
def test_first_sector_without_k_at_offset(ppm, seed):
    """A first one-track sector of 8,192 bits read without K at an offset slips.
    The timing document relies on this to keep such sectors away from the
    frequency acquisition, so the test fails once the loop holds them and the
    document must change."""
    error, freq = closed_loop_sector(0, 8192, seed, with_k=False, ppm=ppm)
    print(f"first sector without K, {ppm:+d} ppm seed {seed}: phase error within "
          f"{np.abs(error).max():.3f} bit, frequency code {freq.min()} to {freq.max()}, "
          f"mean of the last 512 cycles {freq[-512:].mean():.1f}")
    assert np.abs(error).max() >= SLIPPED
