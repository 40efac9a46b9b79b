"""TREADY hold placement and the check that a beat waited during each hold."""

import sys

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
from tb_run import LlrHold, Script  # noqa: E402

FULL_SECTOR = 36864
ONE_TRACK, TWO_TRACKS, THREE_TRACKS = 1, 2, 3
TAG = 0x12
OTHER_TAG = 0x13


def recording(folder, beats, waits):
    """llr.txt and llr_wait.txt of a made-up run, with reset released in
    cycle 1. beats holds (cycle, tag)."""
    with open(folder / "adc.txt", "w") as handle:
        handle.write("# cycle rst_n read_gate servo_gate s0..s11\n")
        for cycle in range(2):
            handle.write(f"{cycle} {cycle} 0 0" + " 0" * 12 + "\n")
    with open(folder / "llr.txt", "w") as handle:
        handle.write("# cycle tag epoch track pass iteration step first abort final tlast data\n")
        for cycle, tag in beats:
            handle.write(f"{cycle} {tag} 0 0 0 0 0 0 0 0 0 {0:032x}\n")
    with open(folder / "llr_wait.txt", "w") as handle:
        handle.write("# first last tag pass\n")
        for first, last, tag in waits:
            handle.write(f"{first} {last} {tag} 0\n")
    return folder


def test_window_ends():
    ends = tb_run.window_end_beats(FULL_SECTOR, TWO_TRACKS)
    assert len(ends) == len(tb_run.core_windows(FULL_SECTOR))
    assert max(ends) == TWO_TRACKS * FULL_SECTOR // 16
    assert 2 * tb_run.WIN_CORE // 16 in ends


def test_three_track_window_ends():
    # 4 KB: lower window 0 holds 30 T0 beats, the last upper window 2 x 21
    total = THREE_TRACKS * FULL_SECTOR // 16
    inside = [beat for beat in range(1, total + 1)
              if tb_run.inside_window(beat, FULL_SECTOR, THREE_TRACKS)]
    assert inside == list(range(1, 30)) + list(range(total - 41, total))

    # 64 bits: one lower and one upper window, 4 beats a packet
    assert [beat for beat in range(1, 13) if tb_run.inside_window(beat, 64, THREE_TRACKS)] == \
        [1, 2, 3, 5, 6, 7, 8, 9, 10, 11]


def test_mixed_passes():
    # A two-track first pass, a one-track retry and a three-track one
    tracks = (TWO_TRACKS, ONE_TRACK, THREE_TRACKS)
    first = TWO_TRACKS * 512 // 16
    assert tb_run.inside_window(first - 1, 512, tracks)
    assert not tb_run.inside_window(first, 512, tracks)
    assert tb_run.inside_window(first + 29, 512, tracks)
    assert not tb_run.inside_window(first + 30, 512, tracks)
    retry = first + 512 // 16
    assert tb_run.inside_window(retry + 29, 512, tracks)
    assert not tb_run.inside_window(retry + 30, 512, tracks)
    assert not tb_run.inside_window(retry + THREE_TRACKS * 512 // 16, 512, tracks)
    assert not tb_run.inside_window(retry + THREE_TRACKS * 512 // 16 + 1, 512, tracks)


def test_hold_placement():
    s = Script()
    beat = tb_run.late_first_pass_beat(FULL_SECTOR, TWO_TRACKS)
    hold = tb_run.hold_llr(s, TAG, beat, 45, FULL_SECTOR, TWO_TRACKS)
    assert hold == LlrHold(TAG, beat, 45)
    assert s.lines == [f"llr_hold {TAG} {beat} 45"]

    # The last beat of a window, in the first pass and in the next one
    for closing in (2 * tb_run.WIN_CORE // 16,
                    TWO_TRACKS * FULL_SECTOR // 16 + 2 * tb_run.WIN_CORE // 16):
        with pytest.raises(AssertionError, match="closes a window"):
            tb_run.hold_llr(s, TAG, closing, 45, FULL_SECTOR, TWO_TRACKS)
    assert len(s.lines) == 1


def test_beat_waiting(tmp_path):
    # Hold of 4 cycles after the second beat, the third beat waits through it
    beats = [(10, TAG), (11, TAG), (16, TAG), (17, OTHER_TAG)]
    folder = recording(tmp_path, beats, [(12, 15, TAG)])
    problems, summary = tb_run.hold_problems(folder, [LlrHold(TAG, 2, 4)])
    assert not problems
    assert summary == "1 holds, a beat waiting in 4 to 4 of their cycles"


def test_beat_waiting_late_in_hold(tmp_path):
    # TVALID rises in the last cycle of the hold, which still counts
    folder = recording(tmp_path, [(10, TAG), (16, TAG)], [(15, 15, TAG)])
    problems, _ = tb_run.hold_problems(folder, [LlrHold(TAG, 1, 5)])
    assert not problems


def test_no_beat_waiting(tmp_path):
    # Nothing waits in cycles 11 to 14, the beat at 15 waits only after the hold
    folder = recording(tmp_path, [(10, TAG), (16, TAG)], [(15, 15, TAG), (3, 10, OTHER_TAG)])
    problems, _ = tb_run.hold_problems(folder, [LlrHold(TAG, 1, 4)])
    assert problems == [f"tag {TAG:#x} hold after beat 1: no beat waiting in its 4 cycles "
                        "from cycle 11"]


def test_beat_taken_during_hold(tmp_path):
    folder = recording(tmp_path, [(10, TAG), (12, OTHER_TAG)], [(11, 11, OTHER_TAG)])
    problems, _ = tb_run.hold_problems(folder, [LlrHold(TAG, 1, 4)])
    assert problems == [f"tag {TAG:#x} hold after beat 1: 1 beats taken in its 4 cycles "
                        "from cycle 11"]


def test_beat_never_came(tmp_path):
    folder = recording(tmp_path, [(10, TAG)], [])
    problems, _ = tb_run.hold_problems(folder, [LlrHold(TAG, 2, 4)])
    assert problems == [f"tag {TAG:#x} hold after beat 2: the beat never came"]


def test_no_hold(tmp_path):
    folder = recording(tmp_path, [(10, TAG)], [])
    problems, _ = tb_run.hold_problems(folder, [])
    assert problems == ["no hold to check"]
