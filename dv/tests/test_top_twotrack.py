"""Two-track joint detection end to end, first passes only."""

from contextlib import contextmanager

import numpy as np
import pytest

from test_top_onetrack import back_to_back, compare_with_model, tb_run
from test_top_onetrack import sector as one_sector
from tb_run import Format, Script
from tb_regs import ABORT_BITS, READER_FAILED, SYNC_FAIL, SYNC_MISS

ONE_TRACK, TWO_TRACKS = 0, 1
# Zone z is designed for mode z, so a command names the zone of its mode
ZONES = (ONE_TRACK, TWO_TRACKS)
PASS_FIRST, PASS_ITER = 0, 1

long_run = pytest.mark.long
# Seconds of simulation allowed a run. The full-size top runs a few hundred
# cycles a second on a loaded machine.
RUN_TIMEOUT = 1800


def setup(data_len=512, snr=99, seed=7, modes=(TWO_TRACKS,)):
    """Hardware reset and the zones of the modes used, zone m for mode m. A
    zone takes 160 APB writes, so a test programs only what it needs."""
    s = Script().set("seed", seed).set("snr", snr).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), data_len)
    for mode in modes:
        tb_run.program_zone(s, ZONES[mode], tb_run.zone_words(mode))
    return s


def sector(s, tag, data_len, mode=TWO_TRACKS, iterations=0, first=False):
    """Lay a sector, push its command and wait for the read gate to pass."""
    one_sector(s, tag, data_len, first=first, mode=mode, iterations=iterations)


def beats(data_len, mode=TWO_TRACKS):
    return (mode + 1) * data_len // 16


def finish(s, count, records, limit=30000):
    s.add("wait_llr", count, limit)
    s.idle(200)
    tb_run.read_status(s, records)


def check_tracks(records, index, tag, data_len, mode=TWO_TRACKS, pass_=PASS_FIRST,
                 iteration=0):
    """Packets of every detected track, and the sign of every LLR of every beat
    equal to the written bit. Media track t + 1 is T(t)."""
    media = records.media()
    for track in range(mode + 1):
        llrs = tb_run.check_packets(records.llr(), tag, 0, track, data_len, pass_, iteration)
        errors = tb_run.bit_errors(llrs, media[(index, track + 1)]["bits"])
        assert not errors, (f"sector {index} T{track} pass {pass_}: {len(errors)} bit errors, "
                            f"first at {errors[:8]}")


@contextmanager
def model_decisions():
    """Collects the model's hard decision and erase flag of every LLR beat while
    the model runs. top.run keeps its passes to itself, so we wrap the function
    that turns them into beats."""
    model = tb_run.model_top()
    original = model.llr_beats
    found = {}

    def keep(passes, command, epoch, aborted, package):
        for sector_pass in passes:
            for packet in sector_pass.packets:
                first_step = packet.window.core_first - package.STEP_BIAS
                for number in range(len(packet.llrs) // package.WORD_STEPS):
                    span = slice(package.WORD_STEPS * number, package.WORD_STEPS * (number + 1))
                    key = (command.tag, epoch, packet.track, sector_pass.kind,
                           sector_pass.iteration, first_step + package.WORD_STEPS * number)
                    found[key] = (packet.decisions[span], packet.erase[span])
        return original(passes, command, epoch, aborted, package)

    model.llr_beats = keep
    try:
        yield found
    finally:
        model.llr_beats = original


def applied_apriori(records, beats):
    """A-priori LLRs the lanes add in each iteration pass, clipped to A_MAX, by
    (tag, epoch, iteration), read from the recorded stream in the model's order."""
    from sbr_model import apriori
    package = tb_run._package()
    stream = apriori.Stream(list(tb_run.trace(records.folder, "apr.txt")))
    shape = {}
    for beat in beats:
        if beat.pass_ == PASS_FIRST:
            data_len, tracks = shape.get((beat.tag, beat.epoch), (0, 0))
            shape[(beat.tag, beat.epoch)] = (max(data_len, beat.step + 16),
                                             max(tracks, beat.track + 1))
    applied = {}
    for tag, epoch, iteration in sorted({(b.tag, b.epoch, b.iteration) for b in beats
                                         if b.pass_ == PASS_ITER}):
        data_len, tracks = shape[(tag, epoch)]
        taken = stream.take(tag, epoch, tracks, data_len,
                            package.STEP_BIAS + data_len + 2 * package.EDGE_STEPS, package)
        assert taken is not None, f"iteration {iteration} of tag {tag:#x} without its a-priori"
        limit = package.A_MAX_1T if tracks == 1 else package.A_MAX_2T
        applied[(tag, epoch, iteration)] = np.clip(taken[0], -limit, limit)
    return applied


def check_signs(records, decisions, keep=lambda beat: True):
    """Every bit LLR of every kept beat carries the sign of its hard decision.

    The lanes make every a-posteriori LLR nonzero with the decision's sign, and
    send the extrinsic E = L - Lc at a gain of one (every test here runs at
    llr_scale 8). So a first-pass LLR must be nonzero with the decision's sign,
    and an iteration LLR with the clipped a-priori added back must be too. A
    saturated output already has the right sign, because |Lc| is at most
    A_MAX, far below 127. Erased steps must be zero.
    """
    package = tb_run._package()
    beats = [beat for beat in records.llr() if keep(beat)]
    applied = applied_apriori(records, beats)
    checked = 0
    for beat in beats:
        key = (beat.tag, beat.epoch, beat.track, beat.pass_, beat.iteration, beat.step)
        assert beat.pass_ in (PASS_FIRST, PASS_ITER), f"beat {key}: retry passes not covered"
        assert key in decisions, f"beat {key} has no model decisions"
        decided, erased = decisions[key]
        for index, value in enumerate(beat.llrs):
            if erased[index]:
                assert value == 0, f"beat {key} LLR {index}: {value} on an erased step"
                continue
            posterior = value
            if beat.pass_ == PASS_ITER and abs(value) < package.LLR_MAX:
                step = package.STEP_BIAS + beat.step + index
                posterior += int(applied[(beat.tag, beat.epoch, beat.iteration)][beat.track,
                                                                                  step])
            assert posterior != 0 and (posterior < 0) == bool(decided[index]), \
                (f"beat {key} LLR {index}: {value} (a-posteriori {posterior}) against "
                 f"decision {decided[index]}")
        checked += 1
    assert checked, "no beat to check"
    return checked


def check_with_model(records, epoch=None):
    """Every LLR beat, AFE code and status word against the model, then the
    sign of every LLR against the model's hard decision. Returns the model's
    result."""
    with model_decisions() as decisions:
        result = compare_with_model(records, epoch)
    check_signs(records, decisions, lambda beat: epoch is None or beat.epoch == epoch)
    return result


def check_status(record, tag, data_len, pass_=PASS_FIRST, iteration=0, noiseless=False,
                 epoch=0):
    """Fields of a clean sector's record. On a noiseless sector every detected
    track also finds the mark at the same lane, so sync_miss is clear."""
    word0 = record[0]
    assert word0 & 0xFF == tag, f"status {word0:08x}"
    assert (word0 >> 8) & 0x3 == epoch, f"epoch in {word0:08x}"
    assert ((word0 >> 10) & 0x3, (word0 >> 12) & 0x3) == (pass_, iteration), \
        f"pass and iteration in {word0:08x}"
    assert not word0 & (SYNC_FAIL | ABORT_BITS | READER_FAILED), f"error bits in {word0:08x}"
    if noiseless:
        assert not word0 & SYNC_MISS, f"sync_miss in {word0:08x}"
    assert record[1] & 0xFFFF == tb_run.STEP_BIAS + data_len + 32


@long_run
def test_top_engine_assertions_in_build():
    """The build the top-level tests run carries every engine's survivor and
    metric-spread assertions, each followed by a stop, so a run in which one
    fires fails."""
    binary = tb_run.build()
    engines = tb_run._package().NUM_ENGINES
    wanted = {f"tb_top.u_dut.g_engine[{engine}].u_engine.u_acs.{label}"
              for engine in range(engines) for label in ("a_survivor_min", "a_metric_spread")}
    found = set()
    for path in sorted((binary.parent / "obj").glob("*.cpp")):
        code = path.read_text(errors="replace")
        for name in wanted - found:
            position = code.find(f'"{name}"')
            if position >= 0:
                assert "VL_STOP_MT" in code[position:position + 400], f"{name} does not stop"
                found.add(name)
    assert found == wanted, f"not in the build: {sorted(wanted - found)}"


@long_run
def test_top_twotrack_noiseless():
    s = setup(data_len=1008)
    sector(s, 0x12, 1008, first=True)
    finish(s, beats(1008), 1)
    records = tb_run.run(s, "twotrack_noiseless", timeout=RUN_TIMEOUT)
    check_tracks(records, 0, 0x12, 1008)
    check_status(tb_run.status_records(records)[0], 0x12, 1008, noiseless=True)
    check_with_model(records)


@long_run
def test_top_twotrack_4k_noiseless():
    # A whole 4 KB sector, long enough for the timing loop's frequency code to
    # settle or drift
    s = setup(data_len=36864)
    sector(s, 0x13, 36864, first=True)
    finish(s, beats(36864), 1)
    records = tb_run.run(s, "twotrack_4k_noiseless", timeout=RUN_TIMEOUT)
    check_tracks(records, 0, 0x13, 36864)
    check_status(tb_run.status_records(records)[0], 0x13, 36864, noiseless=True)
    check_with_model(records)


@pytest.mark.parametrize("snr", [18, pytest.param(24, marks=long_run)])
def test_top_twotrack_noisy_bitexact(snr):
    s = setup(data_len=512, snr=snr, seed=200 + snr)
    sector(s, 0x20 + snr, 512, first=True)
    sector(s, 0x40 + snr, 512)
    finish(s, 2 * beats(512), 2)
    records = tb_run.run(s, f"twotrack_snr{snr}", timeout=RUN_TIMEOUT)
    assert [r[0] & 0xFF for r in tb_run.status_records(records)] == [0x20 + snr, 0x40 + snr]
    check_with_model(records)


@long_run
def test_top_twotrack_back_to_back():
    # One sector for each of the four slots. A fifth one this close behind
    # would wait for the first slot to free, and its read gate would find no
    # prepared command.
    lengths = [256, 64, 512, 1008]
    sectors = [(0x90 + index, length, TWO_TRACKS, 0) for index, length in enumerate(lengths)]
    s = setup(data_len=lengths[0], snr=99, seed=41)
    back_to_back(s, sectors)
    finish(s, sum(beats(length) for length in lengths), len(lengths))
    records = tb_run.run(s, "twotrack_back_to_back", timeout=RUN_TIMEOUT)
    status = tb_run.status_records(records)
    assert len(status) == len(lengths)
    for index, (tag, length, _, _) in enumerate(sectors):
        check_status(status[index], tag, length, noiseless=True)
        check_tracks(records, index, tag, length)
    check_with_model(records)


@long_run
def test_top_twotrack_mode_change():
    # The zone, the target and the window kind change between sectors that
    # follow each other with the buffer still holding the previous one. The
    # two-track sector's a-priori comes only after the last sector's first
    # pass, so its iteration runs after the mode has changed back.
    modes = [ONE_TRACK, TWO_TRACKS, ONE_TRACK]
    sectors = [(0xA0 + index, 512, mode, int(mode == TWO_TRACKS))
               for index, mode in enumerate(modes)]
    iterating = sectors[1][0]
    s = setup(data_len=512, snr=99, seed=43, modes=(ONE_TRACK, TWO_TRACKS))
    back_to_back(s, sectors)
    first_passes = sum(beats(512, mode) for mode in modes)
    s.add("wait_llr", first_passes, 30000)
    s.add("apr", 1, iterating, 0, 3, 16, 0, 20)
    finish(s, first_passes + beats(512), len(modes) + 1)
    records = tb_run.run(s, "twotrack_mode_change", timeout=RUN_TIMEOUT)

    status = tb_run.status_records(records)
    assert len(status) == len(modes) + 1
    assert ((status[-1][0] & 0xFF, (status[-1][0] >> 10) & 3) == (iterating, PASS_ITER))
    for index, (tag, length, mode, _) in enumerate(sectors):
        check_status(status[index], tag, length, noiseless=True)
        check_tracks(records, index, tag, length, mode)
    check_status(status[-1], iterating, 512, PASS_ITER, 1, noiseless=True)
    check_tracks(records, 1, iterating, 512, TWO_TRACKS, PASS_ITER, 1)
    assert not [b for b in records.llr() if b.track == 1 and b.tag != iterating], \
        "T1 LLRs from a one-track sector"
    tb_run.check_buffer_shared(records, [tag for tag, *_ in sectors])
    last_one_track = max(b.cycle for b in records.llr() if b.tag == sectors[2][0])
    assert min(b.cycle for b in records.llr() if b.pass_ == PASS_ITER) > last_one_track
    check_with_model(records)
