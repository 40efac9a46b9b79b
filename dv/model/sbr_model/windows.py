"""Window tiling of a sector pass per mode, in internal (biased) steps."""

from dataclasses import dataclass

from .params import FULL

SUB_SINGLE, SUB_PAIR, SUB_LOWER, SUB_UPPER = 0, 1, 2, 3


@dataclass(frozen=True)
class Window:
    index: int
    sub: int
    track_low: int
    out_tracks: tuple
    first_step: int
    core_first: int
    core_last: int
    last_step: int
    last_window: bool

    @property
    def pair(self):
        return self.sub != SUB_SINGLE

    @property
    def steps(self):
        return self.last_step - self.first_step + 1


def _cores(data_len, first, core):
    """Core ranges in data bits: the first of `first` bits, then `core` each."""
    ranges = []
    start = 0
    length = first
    while start < data_len:
        end = min(start + length, data_len)
        ranges.append((start, end - 1))
        start = end
        length = core
    return ranges


def tile(mode, data_len, package=FULL):
    """Windows of one pass, lower (or only) windows first, then upper windows."""
    bias, warm, core = package.STEP_BIAS, package.WIN_WARM, package.WIN_CORE

    def build(ranges, sub, track_low, out_tracks):
        return [Window(index, sub, track_low, out_tracks, bias + first - warm, bias + first,
                       bias + last, bias + last + warm, index == len(ranges) - 1)
                for index, (first, last) in enumerate(ranges)]

    lower = _cores(data_len, core, core)
    if mode == 1:
        return build(lower, SUB_SINGLE, 0, (0,))
    if mode == 2:
        return build(lower, SUB_PAIR, 0, (0, 1))
    upper = _cores(data_len, core + package.UPPER_OFFSET, core)
    return build(lower, SUB_LOWER, 0, (0,)) + build(upper, SUB_UPPER, 1, (1, 2))
