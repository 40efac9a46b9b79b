"""Sector gaps that tb_run.lay_sectors sets, placed as the testbench media places them."""

import math
import sys

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
from tb_run import (APB_CYCLES, BEAT_BITS, BEAT_CYCLES, COMMAND_WRITES,  # noqa: E402
                    FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE, ZONE_LOAD_CYCLES, Format, Script)

FULL_SECTOR = 36864
# start_sector lays a sector after the AFE's position plus 8 bits
LAY_OFFSET = 8.0
# response() reads up to 2 x SINC_HALF bits past the AFE, so the track
# usually ends a little ahead of it
TRACK_AHEAD = 40


class Media:
    """Placement rule of tb_media.add_sector in tb_pkg.sv."""

    def __init__(self, track_end):
        self.track_end = track_end
        self.sectors = []

    def add_sector(self, now_bits, gap, preamble, sync_len, data_len, postamble):
        start = math.ceil(now_bits) + gap
        if self.track_end < start:
            self.track_end = start
        else:
            self.track_end += gap
        first = self.track_end
        self.track_end += preamble + sync_len + data_len + postamble
        self.sectors.append((first, self.track_end))


def place(script, position, fmt=Format()):
    """Run a script's set and sector lines through the media at one AFE
    position. Returns (first bit, end bit) of every sector laid."""
    media = Media(int(position) + TRACK_AHEAD)
    settings = {}
    for line in script.lines:
        words = line.split()
        if words[0] == "set":
            settings[words[1]] = int(words[2], 0) if words[1] != "nbr_addr" else words[2]
        elif words[0] == "sector":
            media.add_sector(position + LAY_OFFSET, settings["gap"], settings["preamble"],
                             fmt.sync_len, settings["data_len"], fmt.postamble_len)
    return media.sectors


def rise_spacing(data_len):
    """Least distance between the read gate rises of two queued sectors: a zone
    load and the later sector's K fetch at the memory's default latency."""
    return 4 * (ZONE_LOAD_CYCLES + -(-data_len // BEAT_BITS) * BEAT_CYCLES)


def check_layout(lengths, position=1234.25, fmt=Format(), first_preamble=FIRST_SECTOR_PREAMBLE,
                 push_writes=COMMAND_WRITES):
    s = Script()
    gaps = tb_run.lay_sectors(s, [(length, 0x1000 * n) for n, length in enumerate(lengths)],
                              fmt, first_preamble, push_writes)
    placed = place(s, position, fmt)
    assert len(placed) == len(lengths)

    # First sector at the prepare gap and the later pushes past the AFE
    lead = placed[0][0] - (math.ceil(position + LAY_OFFSET))
    pushes = 4 * APB_CYCLES * push_writes * (len(lengths) - 1)
    assert lead == tb_run.prepare_gap_bits(lengths[0]) + pushes == gaps[0]

    # Later sectors at their sequence gaps, with the rises far enough apart
    for index in range(1, len(lengths)):
        gap = placed[index][0] - placed[index - 1][1]
        assert gap == gaps[index], f"sector {index}: {gap} bits of gap, {gaps[index]} set"
        assert gap >= 8, f"sector {index}: read gate does not fall before it"
        rises = placed[index][0] - placed[index - 1][0]
        assert rises >= rise_spacing(lengths[index]), \
            f"sector {index}: rises {rises} bits apart, {rise_spacing(lengths[index])} needed"
    return placed


# Long sectors after short ones are the case that starved, the others are the
# patterns of the top-level tests
LENGTHS = [
    [64, 64, FULL_SECTOR],
    [64, 16, 128, 48, 256, 8192],
    [512, FULL_SECTOR, 64, FULL_SECTOR],
    [64, 16, 128, 48, 256],
    [256, 64, 512, 1008],
    [256, 528, 64, 1008],
    [FULL_SECTOR, 528, 4096, 1008],
    [4096, 512, 2048, 1008],
    [FULL_SECTOR] * 3,
    [4032] * 3,
    [1008],
]


@pytest.mark.parametrize("lengths", LENGTHS, ids=lambda lengths: "-".join(map(str, lengths)))
def test_layout_gaps(lengths):
    check_layout(lengths)


def test_layout_later_group():
    # A group after the first one starts with the shortest preamble
    check_layout([128, 8192, 64], position=98765.5, first_preamble=MIN_PREAMBLE)


def test_layout_minimum_format():
    check_layout([64, 2048, FULL_SECTOR], fmt=Format(postamble_len=32))


def plain_script(lengths):
    """Each gap set as it is, without lay_sectors."""
    s = Script()
    for index, length in enumerate(lengths):
        if index == 0:
            pushes = 4 * APB_CYCLES * COMMAND_WRITES * (len(lengths) - 1)
            gap = tb_run.prepare_gap_bits(length) + pushes
        else:
            gap = tb_run.sequence_gap_bits(lengths[index - 1], length)
        s.set("data_len", length).set("gap", gap)
        s.set("preamble", FIRST_SECTOR_PREAMBLE if index == 0 else MIN_PREAMBLE)
        s.add("sector")
    return s


def test_layout_unchanged_where_gaps_fit():
    # Where each sequence gap fits in what was laid before it, the media puts
    # the sectors where the plain gaps would, so the media of the tests that
    # never hit the trap is the same as before
    lengths = [256, 64, 512, 1008]
    s = Script()
    tb_run.lay_sectors(s, [(length, 0) for length in lengths])
    assert place(s, 500.0) == place(plain_script(lengths), 500.0)


def test_plain_sequence_gap_starves_long_sector():
    # The media counts a gap longer than the track ahead from the AFE, so a
    # plain sequence gap puts a 4 KB sector after short ones too early
    placed = place(plain_script([64, 64, FULL_SECTOR]), 0.0)
    assert placed[2][0] - placed[1][0] < rise_spacing(FULL_SECTOR)
