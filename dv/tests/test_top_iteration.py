"""Global iterations end to end: a-priori LLRs from the decoder stand-in, an
iteration pass over the buffered samples, extrinsic LLRs out."""

import pytest

from test_top_onetrack import tb_run
from test_top_twotrack import (ONE_TRACK, PASS_FIRST, PASS_ITER, RUN_TIMEOUT, TWO_TRACKS,
                               back_to_back, beats, check_status, check_tracks,
                               check_with_model, finish, long_run, sector, setup)
from tb_regs import APR_DISCARD

# A-priori clip per trellis, one track and two tracks
A_MAX = {ONE_TRACK: 50, TWO_TRACKS: 48}
# Decoder stand-in values: the written bits, the wrong sign, random
APR_WRITTEN, APR_WRONG, APR_RANDOM = 0, 1, 3
# The stand-in starts a sector's beats this many cycles after the last LLR beat
# of the pass before, which has then completed
APR_DELAY = 16


def answer(s, index, tag, mode, values, magnitude, epoch=0):
    """Queue a sector's a-priori beats on every detected track."""
    s.add("apr", index, tag, epoch, (1 << (mode + 1)) - 1, APR_DELAY, values, magnitude)


def iteration_llrs(records, tag, iteration):
    """(track, step, LLRs) of every beat of one iteration pass, in order."""
    return [(b.track, b.step, b.llrs) for b in records.llr()
            if b.tag == tag and b.pass_ == PASS_ITER and b.iteration == iteration]


# The one-track sector runs at 22 dB, because at 18 dB T0's sliced bits can
# lose a first sector's mark (a known issue of the mark search), and this test
# needs the sector detected to have an iteration at all
@pytest.mark.parametrize("mode, values, magnitude, snr", [
    pytest.param(ONE_TRACK, APR_WRITTEN, 20, 22, marks=long_run, id="onetrack"),
    pytest.param(TWO_TRACKS, APR_RANDOM, 60, 18, id="twotrack"),
])
def test_top_iteration_bitexact(mode, values, magnitude, snr):
    data_len, tag = 512, 0x60 + mode
    s = setup(data_len=data_len, snr=snr, seed=300 + mode, modes=(mode,))
    sector(s, tag, data_len, mode=mode, iterations=1, first=True)
    s.add("wait_llr", beats(data_len, mode), 30000)
    answer(s, 0, tag, mode, values, magnitude)
    finish(s, 2 * beats(data_len, mode), 2)
    records = tb_run.run(s, f"iteration_{mode + 1}t", timeout=RUN_TIMEOUT)
    for track in range(mode + 1):
        tb_run.check_packets(records.llr(), tag, 0, track, data_len, PASS_ITER, 1)
    status = tb_run.status_records(records)
    assert [((r[0] >> 10) & 3, (r[0] >> 12) & 3) for r in status] == [(PASS_FIRST, 0),
                                                                       (PASS_ITER, 1)]
    check_with_model(records)


@long_run
@pytest.mark.parametrize("mode", [ONE_TRACK, TWO_TRACKS], ids=["onetrack", "twotrack"])
def test_top_iteration_wrong_apriori_clipped(mode):
    """A noiseless sector with three iterations, each answered with the wrong
    sign on every bit: at 127, at A_MAX and at A_MAX - 1. The lane clips to
    A_MAX and the extrinsic leaves out exactly the clipped value, so the first
    two iteration passes must match LLR for LLR, and the third must not."""
    data_len, tag = 512, 0x70 + mode
    magnitudes = [127, A_MAX[mode], A_MAX[mode] - 1]
    s = setup(data_len=data_len, snr=99, seed=310 + mode, modes=(mode,))
    sector(s, tag, data_len, mode=mode, iterations=len(magnitudes), first=True)
    for number, magnitude in enumerate(magnitudes):
        s.add("wait_llr", (number + 1) * beats(data_len, mode), 30000)
        answer(s, 0, tag, mode, APR_WRONG, magnitude)
    finish(s, (len(magnitudes) + 1) * beats(data_len, mode), len(magnitudes) + 1)
    records = tb_run.run(s, f"iteration_wrong_{mode + 1}t", timeout=RUN_TIMEOUT)

    # Passes complete in order
    status = tb_run.status_records(records)
    for number, record in enumerate(status):
        check_status(record, tag, data_len, PASS_ITER if number else PASS_FIRST, number)
    for number in range(1, len(magnitudes) + 1):
        for track in range(mode + 1):
            tb_run.check_packets(records.llr(), tag, 0, track, data_len, PASS_ITER, number)
    saturated, at_clip, below = (iteration_llrs(records, tag, n) for n in (1, 2, 3))
    assert saturated == at_clip, "a-priori of 127 and of A_MAX gave different LLRs"
    assert at_clip != below, "a-priori of A_MAX and of A_MAX - 1 gave the same LLRs"
    check_with_model(records)


@long_run
def test_top_iteration_apriori_not_waited_for():
    """Beats for a sector that runs no iteration, and beats with the right tag
    but another epoch, arrive while the iterating sector waits. All are dropped
    and counted, and the waiting sector's iteration is as if they never came."""
    data_len = 512
    waiting, other = 0x5A, 0x5B
    sectors = [(waiting, data_len, TWO_TRACKS, 1), (other, data_len, TWO_TRACKS, 0)]
    # Both sectors must find their marks, which every sector does from 24 dB up
    s = setup(data_len=data_len, snr=24, seed=320)
    back_to_back(s, sectors)
    s.add("wait_llr", 2 * beats(data_len), 30000)
    answer(s, 1, other, TWO_TRACKS, APR_WRITTEN, 20)
    answer(s, 0, waiting, TWO_TRACKS, APR_WRITTEN, 20, epoch=1)
    answer(s, 0, waiting, TWO_TRACKS, APR_WRITTEN, 20)
    finish(s, 3 * beats(data_len), 3)
    s.read(APR_DISCARD)
    records = tb_run.run(s, "iteration_not_waited_for", timeout=RUN_TIMEOUT)

    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == 2 * beats(data_len)
    for track in range(2):
        tb_run.check_packets(records.llr(), waiting, 0, track, data_len, PASS_ITER, 1)
    assert not [b for b in records.llr() if b.tag == other and b.pass_ != PASS_FIRST]
    check_with_model(records)


@long_run
def test_top_iteration_noiseless_signs():
    """A decoder that agrees with the written bits keeps every decision, so every
    extrinsic LLR of the iteration carries the written bit's sign."""
    data_len, tag = 1008, 0x7C
    s = setup(data_len=data_len, snr=99, seed=330)
    sector(s, tag, data_len, mode=TWO_TRACKS, iterations=1, first=True)
    s.add("wait_llr", beats(data_len), 30000)
    answer(s, 0, tag, TWO_TRACKS, APR_WRITTEN, 40)
    finish(s, 2 * beats(data_len), 2)
    records = tb_run.run(s, "iteration_noiseless", timeout=RUN_TIMEOUT)
    check_tracks(records, 0, tag, data_len, TWO_TRACKS, PASS_ITER, 1)
    check_status(tb_run.status_records(records)[1], tag, data_len, PASS_ITER, 1, noiseless=True)
    check_with_model(records)
