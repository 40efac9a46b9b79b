"""Sector-level model on sectors from its own media model: every mode, global
iterations, aborts and the a-priori stream."""

import numpy as np
import pytest

from sbr_model import apriori, llr, records, sector, top, windows
from sbr_model.params import FULL

DATA_LEN = 2400


def first_pass(media):
    return top.detect_sector(media.mode, media.cfg, media.store)[0]


def iterate(media, values):
    passes = top.detect_sector(media.mode, media.cfg, media.store,
                               lambda iteration, done: values, iterations=1)
    assert [(p.kind, p.iteration) for p in passes] == [(top.PASS_FIRST, 0), (top.PASS_ITER, 1)]
    return passes


@pytest.fixture(scope="module")
def clean_pair():
    return sector.media_sector(2, DATA_LEN, snr_db=None, seed=11)


@pytest.mark.parametrize("mode", [1, 2, 3])
def test_model_noiseless_media_sector(mode, clean_pair):
    """Noiseless sectors through the study's channel and the zone design are
    decoded without error, and every a-posteriori LLR has the written bit's sign."""
    media = clean_pair if mode == 2 else sector.media_sector(mode, DATA_LEN, None, seed=10 + mode)
    result = first_pass(media)
    for track in range(mode):
        _, posterior, decisions = top.track_llrs(result.packets, track, DATA_LEN)
        truth = media.data(track)
        errors = np.count_nonzero(decisions != truth)
        assert errors == 0, f"T{track}: {errors} errors"
        assert np.all((posterior < 0) == (truth == 1))


def test_model_two_track_packet_order(clean_pair):
    """One packet per window and track, T0 before T1, windows in step order."""
    packets = first_pass(clean_pair).packets
    tiles = windows.tile(2, DATA_LEN)
    assert [(p.window.index, p.track) for p in packets] == [
        (window.index, track) for window in tiles for track in (0, 1)]
    for packet in packets:
        assert len(packet.llrs) == packet.window.core_last - packet.window.core_first + 1


@pytest.mark.parametrize("mode", [2, 3])
def test_model_iteration_zero_apriori_repeats_first_pass(mode, clean_pair):
    """With every a-priori LLR zero, and the same variance at sync and at the
    end, an iteration repeats the first pass, in three-track mode with the
    same T0 decisions for the upper pair."""
    media = clean_pair if mode == 2 else sector.media_sector(3, DATA_LEN, 20.0, seed=13)
    passes = iterate(media, np.zeros_like(media.store["apr"]))
    assert len(passes[0].packets) == len(passes[1].packets)
    for first, again in zip(passes[0].packets, passes[1].packets):
        assert np.array_equal(first.llrs, again.llrs)
    assert passes[0].quality == passes[1].quality


def check_extrinsic(values, extrinsic, posterior, track):
    """The extrinsic value leaves out exactly the clipped a-priori."""
    data = slice(FULL.STEP_BIAS, FULL.STEP_BIAS + DATA_LEN)
    clipped = np.clip(values[track, data], -FULL.A_MAX_2T, FULL.A_MAX_2T)
    assert np.array_equal(extrinsic, llr.scale(posterior - clipped, 8))


def test_model_iteration_extrinsic_sign(clean_pair):
    """On a clean sector with a decoder that agrees, every decision is right
    and every extrinsic LLR has the sign of the written bit."""
    values = sector.decoder_apriori(clean_pair, 40)
    passes = iterate(clean_pair, values)
    for track in range(2):
        truth = clean_pair.data(track)
        extrinsic, posterior, decisions = top.track_llrs(passes[1].packets, track, DATA_LEN)
        assert np.array_equal(decisions, truth)
        wrong = np.count_nonzero((extrinsic < 0) != (truth == 1)) + np.count_nonzero(extrinsic == 0)
        assert wrong == 0, f"T{track}: {wrong} extrinsic LLRs against the written bit"
        check_extrinsic(values, extrinsic, posterior, track)


def test_model_iteration_extrinsic_against_wrong_apriori(clean_pair):
    """Every 37th data bit carries a saturated a-priori LLR of the wrong sign
    (-127 against the written bit, clipped to A_MAX). Its extrinsic LLR must
    still follow the channel, with at least a quarter of A_MAX in magnitude."""
    spacing = 37
    values = -sector.decoder_apriori(clean_pair, 127)
    marked = np.zeros(values.shape[1], bool)
    marked[FULL.STEP_BIAS::spacing] = True
    values = np.where(marked, values, 0)
    passes = iterate(clean_pair, values)
    marked = marked[FULL.STEP_BIAS:FULL.STEP_BIAS + DATA_LEN]
    for track in range(2):
        truth = clean_pair.data(track)[marked]
        extrinsic, posterior, _ = top.track_llrs(passes[1].packets, track, DATA_LEN)
        wrong = np.count_nonzero((extrinsic[marked] < 0) != (truth == 1))
        assert wrong == 0, f"T{track}: {wrong} marked extrinsic LLRs follow the a-priori"
        assert np.abs(extrinsic[marked]).min() >= FULL.A_MAX_2T // 4
        check_extrinsic(values, extrinsic, posterior, track)


def test_model_iteration_lowers_errors():
    """A decoder that is right with a modest confidence removes most errors."""
    media = sector.media_sector(2, DATA_LEN, snr_db=17.0, seed=12)
    passes = iterate(media, sector.decoder_apriori(media, 16))
    errors = []
    for sector_pass in passes:
        errors.append(sum(
            np.count_nonzero(top.track_llrs(sector_pass.packets, track, DATA_LEN)[2]
                             != media.data(track)) for track in range(2)))
    assert errors[0] > 20, "the first pass should see errors at this SNR"
    assert errors[1] < errors[0] // 4, f"errors before and after the iteration: {errors}"


def test_model_aborted_sector_windows(clean_pair):
    """After an abort only windows whose core starts below end_step run, steps
    from end_step on are erased, the last packet of each track carries the
    abort and final flags, and no iteration runs."""
    end_step = FULL.STEP_BIAS + 1000
    cfg = dict(clean_pair.cfg, aborted=True, end_step=end_step)
    passes = top.detect_sector(2, cfg, clean_pair.store, lambda i, d: None, iterations=2)
    assert len(passes) == 1
    packets = passes[0].packets
    assert sorted({p.window.index for p in packets}) == [0, 1, 2]
    for packet in packets:
        steps = np.arange(packet.window.core_first, packet.window.core_last + 1)
        assert np.all(packet.llrs[steps >= end_step] == 0)
        assert np.all(packet.erase == (steps >= end_step))

    class Command:
        tag = 0x5A
    beats = top.llr_beats(passes, Command, 1, True, FULL)
    for track in range(2):
        mine = [b for b in beats if b[2] == track]
        flagged = [b for b in mine if b[7]]
        assert flagged and all(b[8] for b in flagged)
        assert {b[5] for b in flagged} == {s for s in range(960, 1440, 16)}


def beat_row(cycle, tag, epoch, track, step, tlast, values):
    data = sum((int(v) & 0xFF) << (8 * i) for i, v in enumerate(values))
    return [str(cycle), str(tag), str(epoch), str(track), str(step), str(tlast), f"{data:032x}"]


def test_model_apriori_stream_order():
    """Beats are placed by data word and track, a beat out of order is dropped,
    and a pass whose beats never all arrive does not run."""
    rng = np.random.default_rng(3)
    data_len, tracks = 64, 2
    values = rng.integers(-128, 128, (tracks, data_len))
    rows = []
    for word in range(data_len // 16):
        for track in range(tracks):
            if word == 1 and track == 0:
                rows.append(beat_row(90, 7, 1, 1, 16, 0, np.full(16, 5)))
            last = int(word == data_len // 16 - 1 and track == tracks - 1)
            rows.append(beat_row(100 + 2 * word + track, 7, 1, track, 16 * word, last,
                                 values[track, 16 * word:16 * word + 16]))
    rows.append(beat_row(200, 7, 2, 0, 0, 0, np.ones(16)))
    stream = apriori.Stream(rows)
    steps = FULL.STEP_BIAS + data_len + 256
    taken, cycle = stream.take(7, 1, tracks, data_len, steps)
    assert cycle == 100 + 2 * 3 + 1
    data = slice(FULL.STEP_BIAS, FULL.STEP_BIAS + data_len)
    assert np.array_equal(taken[:tracks, data], values)
    assert not taken[:, :FULL.STEP_BIAS].any() and not taken[:, data.stop:].any()
    assert stream.take(7, 2, tracks, data_len, steps) is None
    assert stream.take(7, 1, tracks, data_len, steps) is None


def test_model_apriori_ring_emptied():
    """Beats taken up to a reset or clear before the sector started are gone
    with the ring, even with the sector's tag and epoch."""
    data_len, tracks = 32, 1
    rows = [beat_row(100 + word, 7, 0, 0, 16 * word, int(word == 1), np.full(16, 3))
            for word in range(2)]
    rows += [beat_row(300 + word, 7, 0, 0, 16 * word, int(word == 1), np.full(16, -4))
             for word in range(2)]
    steps = FULL.STEP_BIAS + data_len + 256
    taken, cycle = apriori.Stream(rows).take(7, 0, tracks, data_len, steps, since=200)
    assert cycle == 301 and (taken[0, FULL.STEP_BIAS:FULL.STEP_BIAS + data_len] == -4).all()
    assert apriori.Stream(rows[:2]).take(7, 0, tracks, data_len, steps, since=200) is None


def test_model_apriori_drain_and_end():
    """A beat taken in a soft reset's drain reaches no sector, and a sector
    ended by a clear takes no beat after it, which is left for a later one."""
    data_len, tracks = 32, 1
    rows = [beat_row(100 + word, 7, 0, 0, 16 * word, int(word == 1), np.full(16, 3))
            for word in range(2)]
    rows += [beat_row(300 + word, 7, 0, 0, 16 * word, int(word == 1), np.full(16, -4))
             for word in range(2)]
    steps = FULL.STEP_BIAS + data_len + 256
    drain = np.zeros(400, dtype=np.int64)
    drain[101:110] = 1
    stream = apriori.Stream(rows, drain)
    assert stream.take(7, 0, tracks, data_len, steps, until=200) is None
    taken, cycle = stream.take(7, 0, tracks, data_len, steps, since=200)
    assert cycle == 301 and (taken[0, FULL.STEP_BIAS:FULL.STEP_BIAS + data_len] == -4).all()
    taken, cycle = apriori.Stream(rows).take(7, 0, tracks, data_len, steps, until=200)
    assert cycle == 101 and (taken[0, FULL.STEP_BIAS:FULL.STEP_BIAS + data_len] == 3).all()


def test_model_registers_at_hardware_reset():
    """A hardware reset returns CTRL and the staging words to 0 and keeps the
    zone table, and a clear keeps them all."""
    from sbr_model import records

    apb = [["100", "W", "00002000", "000000a0", "f", "0"],
           ["110", "W", "00000044", "00000100", "f", "0"],
           ["120", "W", "00000000", "00000001", "f", "0"],
           ["300", "W", "00000040", "00000055", "f", "0"],
           ["310", "W", "00000050", "00000001", "f", "0"]]
    # The cleared data_len makes the push after the reset out of range
    commands, ctrl, _ = records.decode_apb(apb, resets=list(range(200, 205)))
    assert ctrl == [(120, 1), (200, 0)] and commands == []
    rewritten = apb[:4] + [["305", "W", "00000044", "00000020", "f", "0"]] + apb[4:]
    commands, ctrl, _ = records.decode_apb(rewritten, resets=list(range(200, 205)))
    (command,) = commands
    assert (command.tag, command.data_len, command.zone["preamble_len"]) == (0x55, 0x20, 0xA0)
    commands, ctrl, _ = records.decode_apb(apb)
    assert ctrl == [(120, 1)] and commands[0].data_len == 0x100


def test_model_retry_pass(clean_pair):
    """A retry pass uses the end variances and no a-priori input, so it equals
    an iteration with zero a-priori, and only accepted RETRY writes count."""
    cfg = dict(clean_pair.cfg, var_end=[3 * v for v in clean_pair.cfg["var_sync"]])
    retry = top.retry_pass(2, cfg, clean_pair.store, 8, True, FULL)
    passes = top.detect_sector(2, cfg, clean_pair.store,
                               lambda iteration, done: np.zeros_like(clean_pair.store["apr"]),
                               iterations=1)
    assert retry.kind == top.PASS_RETRY
    assert len(retry.packets) == len(passes[0].packets) == len(passes[1].packets)
    assert any(not np.array_equal(a.llrs, b.llrs)
               for a, b in zip(retry.packets, passes[0].packets))
    for a, b in zip(retry.packets, passes[1].packets):
        assert np.array_equal(a.llrs, b.llrs)

    apb = [["100", "W", "00000060", "00015a61", "f", "0"],
           ["120", "W", "00000060", "00000162", "f", "1"],
           ["130", "R", "00000060", "00000000", "0", "0"]]
    (only,) = top.retry_writes(apb)
    assert (only.cycle, only.tag, only.mode, only.llr_scale, only.release_hold) == (
        100, 0x61, 2, 5, 1)


def test_model_command_range():
    """The model refuses the pushes and retries that the register block must
    refuse, whatever PSLVERR the recording shows, and keeps IRQ_STATUS bits
    10 and 11 as the block must."""
    def write(cycle, addr, data, slverr=0):
        return [str(cycle), "W", f"{addr:08x}", f"{data:08x}", "f", str(slverr)]

    def push(cycle, tag, data_len, mode=0, nbr=None, slverr=0):
        word0 = tag | mode << 12 | (1 << 21 if nbr is not None else 0)
        address = nbr or 0
        return [write(cycle, 0x40, word0), write(cycle + 3, 0x44, data_len),
                write(cycle + 6, 0x48, address & 0xFFFFFFFF), write(cycle + 9, 0x4C, address >> 32),
                write(cycle + 12, 0x50, 1, slverr)]

    def irq_read(cycle):
        return [str(cycle), "R", "00000020", "00000000", "0", "0"]

    apb = (push(100, 0x01, 256) + push(200, 0x02, 0) + push(300, 0x03, 8)
           + push(400, 0x04, 36880) + push(500, 0x05, 0xFF81, slverr=1)
           + push(600, 0x06, 256, mode=3) + push(700, 0x07, 256, nbr=0x1008)
           + push(800, 0x08, 36864, mode=2, nbr=0xFF_FFFF_F000)
           + [irq_read(900), write(910, 0x28, 0x400), irq_read(920)]
           + push(1000, 0x09, 16) + [write(1100, 0x60, 0x0312, 1), irq_read(1110),
                                     write(1120, 0x60, 0x0211)]
           + push(1200, 0x0A, 0) + [irq_read(1300), irq_read(1400)])
    commands, _, _ = records.decode_apb(apb)
    assert [c.tag for c in commands] == [0x01, 0x08, 0x09]
    refusals, reads = records.range_checks(apb)
    assert [(r.cycle, r.register, r.reason, r.slverr) for r in refusals] == [
        (212, "CMD_PUSH", "data_len 0", 0), (312, "CMD_PUSH", "data_len 8", 0),
        (412, "CMD_PUSH", "data_len 36880", 0), (512, "CMD_PUSH", "data_len 65409", 1),
        (612, "CMD_PUSH", "mode 3", 0), (712, "CMD_PUSH", "nbr_addr 0x1008", 0),
        (1100, "RETRY", "mode 3", 1), (1212, "CMD_PUSH", "data_len 0", 0)]
    assert reads == [(900, 0x400), (920, 0), (1110, 0x800), (1300, 0xC00), (1400, 0xC00)]
    assert [(r.cycle, r.mode) for r in top.retry_writes(apb)] == [(1120, 2)]

    # A hardware reset clears the staging words and the bits
    _, reads = records.range_checks(apb, resets=[1205])
    assert reads[-2:] == [(1300, 0x400), (1400, 0x400)]
    commands, _, _ = records.decode_apb(push(100, 0x01, 256) + [write(200, 0x40, 0x02),
                                                                  write(212, 0x50, 1)],
                                        resets=[150])
    assert [c.tag for c in commands] == [0x01]


def test_model_status_emptied_by_clear():
    """A datapath clear empties the status queue, so a record queued before it
    and not yet popped is never read. Records popped before it, and records
    still queued at the end of the run, are read in queue order."""
    status = [(100, ("a",)), (150, ("b",)), (400, ("c",)), (700, ("d",))]
    apb = [["120", "W", "00000098", "00000001", "f", "0"],
           ["160", "R", "00000080", "00000000", "0", "0"],
           ["170", "W", "00000098", "00000001", "f", "1"],
           ["500", "W", "00000098", "00000001", "f", "0"]]
    assert top.records_read(status, apb, [300, 301]) == [("a",), ("c",), ("d",)]
    assert top.records_read(status, apb, []) == [("a",), ("b",), ("c",), ("d",)]


def test_model_status_order_between_sectors():
    """Records of different sectors may come in either order, while one
    sector's records keep their pass order and every record must be there."""
    first = [(0x011, 1), (0x411, 2)]
    second = [(0x012, 3)]
    model = first + second
    assert top.same_records(second + first, model)
    assert top.same_records([first[0]] + second + [first[1]], model)
    assert not top.same_records(second + first[::-1], model)
    assert not top.same_records(first, model)
    assert not top.same_records(first + [(0x012, 4)], model)

    # A run cut short holds the start of each sector's records
    assert top.same_records(second + first[:1], model, partial=True)
    assert not top.same_records(first[1:], model, partial=True)


def test_model_neighbor_complete_in_cut_recording():
    """A slot's K stays complete until the next fetch on that slot starts. In
    a recording cut before that fetch's first R beat, its first AR marks the
    start, and with no AR either the bit stays set, whenever the command was
    pushed."""
    from sbr_model import records, sample_path

    commands = [records.Command(10 * index, index, 0, 0, 0, 0, 1, 0, 8, 128,
                                0x1000 * (index + 1)) for index in range(5)]
    fetches = {index: {"complete": 100 + 100 * index, "first_beat": 90 + 100 * index}
               for index in range(4)}
    fetches[4] = {"complete": None, "first_beat": None}
    total = 2000

    # Command 4, on command 0's slot, was pushed at cycle 40 and has no beat
    mask = sample_path._nbr_complete(total, commands, fetches)
    assert mask[99] & 1 == 0 and mask[100] & 1 and mask[total - 1] & 1

    requests = [[str(5 + 100 * index), "0", f"{0x1000 * (index + 1):x}", "0", "4", "1"]
                for index in range(4)] + [["1500", "0", "5000", "0", "4", "1"]]
    starts = sample_path.fetch_starts(commands, requests)
    assert starts == {0: 5, 1: 105, 2: 205, 3: 305, 4: 1500}
    mask = sample_path._nbr_complete(total, commands, fetches, starts)
    assert mask[1499] & 1 and not mask[1500] & 1
