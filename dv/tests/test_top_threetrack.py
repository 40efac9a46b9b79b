"""Three-track FDTS/DF end to end: K known below T0, T0 detected alone, T1 and
T2 detected as a pair on T0's final decisions."""

import pytest

from test_top_onetrack import back_to_back, compare_with_model, model_llrs, tb_run
from test_top_onetrack import sector as one_sector
from tb_run import Format, Script, sequence_gap_bits
from tb_regs import (ABORT_BITS, NBR_ERROR_COUNT, NBR_IN_TIME, READER_FAILED, SYNC_FAIL,
                     SYNC_MISS)

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = 0, 1, 2
# Zone m is designed for mode m
ZONES = (0, 1, 2)
PASS_FIRST = 0
RUN_TIMEOUT = 1800
# Three-track operating point of the accuracy run (BER 1e-3 at 26.07 dB)
ACCURACY_SNR = 26
# Soft mark search threshold, 0.55 of the noiseless peak of 1,511 that the
# three-track zone's T0 taps (88, 59, 12) give on the 0xA3B5 mark
SOFT_THRESHOLD = 830
# T2's reader also sees the track above T2, which is neither detected nor
# known, so even a noiseless sector is not on a matching target there. T2 is
# judged on bit-exactness with the model, the tracks below on their bits.
NOISELESS_CLEAN_TRACKS = (0, 1)

long_run = pytest.mark.long


def setup(data_len=512, snr=99, seed=7, modes=(THREE_TRACKS,), fmt=Format(), design_snr=20.0,
          sync_threshold=0):
    s = Script().set("seed", seed).set("snr", snr).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, fmt, data_len)
    for mode in modes:
        words = tb_run.zone_words(mode, fmt, snr_db=design_snr)
        words[0] |= sync_threshold << 16
        tb_run.program_zone(s, ZONES[mode], words)
    return s


def sector(s, tag, data_len, mode=THREE_TRACKS, first=False, wait=True):
    """Lay a sector, push its command and wait until it is prepared, then for
    the read gate to pass."""
    one_sector(s, tag, data_len, wait=wait, first=first, mode=mode)


def beats(data_len, mode=THREE_TRACKS):
    return (mode + 1) * data_len // 16


def finish(s, count, records, limit=30000):
    s.add("wait_llr", count, limit)
    s.idle(200)
    tb_run.read_status(s, records)


def track_packets(beats_, tag, epoch, track, data_len, pass_=PASS_FIRST, mode=THREE_TRACKS):
    """LLRs of one track and pass in step order, after checking the packets
    against the tiling of the track's window kind."""
    return tb_run.check_packets(beats_, tag, epoch, track, data_len, pass_,
                                windows=tb_run.track_windows(data_len, mode, track))


def track_errors(records, index, tag, data_len, mode=THREE_TRACKS, epoch=0):
    """Bit errors of every detected track against the written bits. Media
    track t + 1 is T(t)."""
    media = records.media()
    errors = {}
    for track in range(mode + 1):
        llrs = track_packets(records.llr(), tag, epoch, track, data_len, mode=mode)
        errors[track] = tb_run.bit_errors(llrs, media[(index, track + 1)]["bits"])
    return errors


def check_tracks(records, index, tag, data_len, mode=THREE_TRACKS):
    for track, errors in track_errors(records, index, tag, data_len, mode).items():
        if mode == THREE_TRACKS and track not in NOISELESS_CLEAN_TRACKS:
            continue
        assert not errors, (f"sector {index} T{track}: {len(errors)} bit errors, "
                            f"first at {errors[:8]}")


def check_status(record, tag, data_len, noiseless=False):
    word0 = record[0]
    assert word0 & 0xFF == tag, f"status {word0:08x}"
    assert not word0 & (SYNC_FAIL | ABORT_BITS | READER_FAILED), f"error bits in {word0:08x}"
    if noiseless:
        assert not word0 & SYNC_MISS, f"sync_miss in {word0:08x}"
    assert record[1] & 0xFFFF == tb_run.STEP_BIAS + data_len + 32


def test_top_threetrack_noiseless():
    s = setup(data_len=1008)
    sector(s, 0x14, 1008, first=True)
    finish(s, beats(1008), 1)
    records = tb_run.run(s, "threetrack_noiseless", timeout=RUN_TIMEOUT)
    check_tracks(records, 0, 0x14, 1008)
    check_status(tb_run.status_records(records)[0], 0x14, 1008, noiseless=True)
    compare_with_model(records)


@long_run
@pytest.mark.parametrize("snr", [18, 24])
def test_top_threetrack_noisy_bitexact(snr):
    s = setup(data_len=512, snr=snr, seed=600 + snr)
    sector(s, 0x20 + snr, 512, first=True)
    sector(s, 0x40 + snr, 512)
    s.idle(4000)
    tb_run.read_status(s, 2)
    records = tb_run.run(s, f"threetrack_snr{snr}", timeout=RUN_TIMEOUT)
    assert [r[0] & 0xFF for r in tb_run.status_records(records)] == [0x20 + snr, 0x40 + snr]
    compare_with_model(records)


# Sectors of the soft search runs that must sync. The 160-bit preamble must hold
# at 18 dB. At 14 dB it is a known miss, so there the floor is the model's count.
SOFT_SYNCED = {14: 2, 18: 2}


@long_run
@pytest.mark.parametrize("snr", [14, 18])
def test_top_threetrack_soft_sync(snr):
    # The soft mark search at the SNRs where the hard one loses marks. Block and
    # model must find the same marks and agree on every beat.
    s = setup(data_len=512, snr=snr, seed=620 + snr, sync_threshold=SOFT_THRESHOLD)
    sector(s, 0x60 + snr, 512, first=True)
    sector(s, 0x70 + snr, 512)
    s.idle(4000)
    tb_run.read_status(s, 2)
    records = tb_run.run(s, f"threetrack_soft_snr{snr}", timeout=RUN_TIMEOUT)
    result = compare_with_model(records)
    synced = [r for r in tb_run.status_records(records) if not r[0] & SYNC_FAIL]
    model_synced = [r for r in result.status if not r[0] & SYNC_FAIL]
    print(f"three-track soft search at {snr} dB: {len(synced)} of 2 sectors synced, "
          f"model {len(model_synced)}")
    assert len(synced) == len(model_synced)
    assert len(synced) >= SOFT_SYNCED[snr], f"{len(synced)} of 2 sectors synced"


@long_run
def test_top_threetrack_back_to_back():
    # One sector for each of the four slots, lengths across the upper tiling's
    # first core of 528 steps
    lengths = [256, 528, 64, 1008]
    sectors = [(0x90 + index, length, THREE_TRACKS) for index, length in enumerate(lengths)]
    s = setup(data_len=lengths[0], seed=51)
    back_to_back(s, sectors)
    finish(s, sum(beats(length) for length in lengths), len(lengths))
    records = tb_run.run(s, "threetrack_back_to_back", timeout=RUN_TIMEOUT)
    status = tb_run.status_records(records)
    assert len(status) == len(lengths)
    for index, (tag, length, _) in enumerate(sectors):
        check_status(status[index], tag, length, noiseless=True)
        check_tracks(records, index, tag, length)
    compare_with_model(records)


@long_run
def test_top_threetrack_llr_backpressure():
    # Back-to-back sectors, TREADY held low for the contract's allowance once a
    # sector's upper windows are in flight. The watchdog is the check that the
    # cascade never deadlocks, and the values must equal an unstalled run.
    fmt = Format()
    lengths = [1008, 1008, 1008]
    sectors = [(0xB0 + index, length, THREE_TRACKS) for index, length in enumerate(lengths)]
    hold = tb_run.tready_allowance(fmt, sequence_gap_bits(1008, 1008))
    runs, holds = {}, []
    for name in ("free", "hold"):
        s = setup(data_len=1008, snr=24, seed=52)
        s.set("max_cycles", 60000)

        # Three beats of lower window 0 are out, most of the sector remains
        if name == "hold":
            holds = [tb_run.hold_llr(s, tag, 3, hold, length, THREE_TRACKS + 1)
                     for tag, length, _ in sectors]
        back_to_back(s, sectors)
        finish(s, sum(beats(length) for length in lengths), len(lengths), limit=60000)
        # One initial state for both runs, so that only TREADY differs
        runs[name] = tb_run.run(s, f"threetrack_ready_{name}", timeout=RUN_TIMEOUT,
                                seed="threetrack_ready")

    # A beat waited through every hold
    print(tb_run.check_llr_holds(runs["hold"], holds))
    for held, start, _, waited in tb_run.hold_outcomes(runs["hold"].folder, holds):
        assert waited == hold, \
            f"tag {held.tag:#x}: a beat waited in {waited} of {hold} cycles from {start}"
    cycles = [b.cycle for b in runs["hold"].llr()]
    assert max(b - a for a, b in zip(cycles, cycles[1:])) >= hold
    reference = sorted((b.tag, b.track, b.step, b.llrs) for b in runs["free"].llr())
    got = sorted((b.tag, b.track, b.step, b.llrs) for b in runs["hold"].llr())
    assert got == reference
    assert tb_run.status_records(runs["hold"]) == tb_run.status_records(runs["free"])
    for records in runs.values():
        for index, (tag, length, _) in enumerate(sectors):
            for track in range(3):
                track_packets(records.llr(), tag, 0, track, length)
        compare_with_model(records)


@long_run
def test_top_threetrack_neighbor_error_response():
    s = setup(data_len=512, seed=53)
    s.add("axi_error", 2)
    sector(s, 0xD2, 512, first=True)
    finish(s, beats(512), 1)
    s.expect(NBR_ERROR_COUNT, 1)
    records = tb_run.run(s, "threetrack_nbr_error", timeout=RUN_TIMEOUT)

    # The third beat of K came back with SLVERR, so its 128 bits add no ITI
    status = tb_run.status_records(records)[0]
    check_status(status, 0xD2, 512)
    assert status[3] & 0xFFFF == 128
    r = list(tb_run.trace(records.folder, "axi_r.txt"))
    assert [int(row[3]) for row in r] == [0, 0, 2, 0]
    for track in range(3):
        track_packets(records.llr(), 0xD2, 0, track, 512)
    compare_with_model(records)


@long_run
def test_top_threetrack_neighbor_late():
    # K's beats come long after the sector has passed. The lower windows must
    # stall on K rather than detect without it.
    s = setup(data_len=512, seed=54)
    s.set("axi_lat_min", 2500).set("axi_lat_max", 2503)
    sector(s, 0xE1, 512, first=True)
    finish(s, beats(512), 1, limit=200000)
    records = tb_run.run(s, "threetrack_nbr_late", timeout=RUN_TIMEOUT)

    r = list(tb_run.trace(records.folder, "axi_r.txt"))
    assert len(r) == 512 // 128
    media = records.media()[(0, 1)]
    end = media["data_start"] + 512
    end_cycle = next(c for c, p in tb_run.positions(records) if p >= end)
    assert int(r[-1][0]) > end_cycle, "K was not late"

    status = tb_run.status_records(records)[0]
    check_status(status, 0xE1, 512)
    assert not status[0] & NBR_IN_TIME

    # No T0 beat leaves before the R beat that carries K under its last step,
    # and the upper tracks hang on T0's decisions
    for beat in records.llr():
        carrier = (beat.step + 15) // 128
        assert beat.cycle > int(r[carrier][0]), \
            f"T{beat.track} step {beat.step} left before K's beat {carrier}"
    check_tracks(records, 0, 0xE1, 512)
    compare_with_model(records)


@long_run
def test_top_threetrack_mode_change():
    # Into and out of three-track mode with the buffer still holding the
    # sector before, so the window kinds, the zone and the target change
    # between sectors in flight
    modes = [TWO_TRACKS, THREE_TRACKS, ONE_TRACK, THREE_TRACKS]
    sectors = [(0xA8 + index, 512, mode) for index, mode in enumerate(modes)]
    s = setup(data_len=512, seed=55, modes=(ONE_TRACK, TWO_TRACKS, THREE_TRACKS))
    back_to_back(s, sectors)
    finish(s, sum(beats(512, mode) for mode in modes), len(modes))
    records = tb_run.run(s, "threetrack_mode_change", timeout=RUN_TIMEOUT)
    status = tb_run.status_records(records)
    assert len(status) == len(modes)
    for index, (tag, length, mode) in enumerate(sectors):
        check_status(status[index], tag, length, noiseless=True)
        check_tracks(records, index, tag, length, mode)
        assert not [b for b in records.llr() if b.tag == tag and b.track > mode], \
            f"LLRs of an undetected track in sector {index}"
    tb_run.check_buffer_shared(records, [tag for tag, *_ in sectors])
    compare_with_model(records)


@long_run
def test_top_threetrack_accuracy_snr():
    # A few sectors at the accuracy run's three-track operating point, against
    # the fixed-point model bit for bit
    length, count = 1008, 3
    s = setup(data_len=length, snr=ACCURACY_SNR, seed=56, design_snr=ACCURACY_SNR)
    for index in range(count):
        sector(s, 0x70 + index, length, first=index == 0)
    s.idle(4000)
    tb_run.read_status(s, count)
    records = tb_run.run(s, "threetrack_accuracy_snr", timeout=RUN_TIMEOUT)
    result = compare_with_model(records)
    status = tb_run.status_records(records)
    synced = [index for index, r in enumerate(status) if not r[0] & SYNC_FAIL]
    assert synced, "no sector synced"

    # The bit errors must be exactly the model's own on the same samples
    media = records.media()
    totals = [0, 0, 0]
    for index in synced:
        for track, errors in track_errors(records, index, 0x70 + index, length).items():
            written = media[(index, track + 1)]["bits"]
            expected = tb_run.bit_errors(model_llrs(result, 0x70 + index, track), written)
            assert errors == expected, (f"sector {index} T{track}: bit errors at {errors[:8]}, "
                                        f"the model's at {expected[:8]}")
            totals[track] += len(errors)
    bits = len(synced) * length
    print(f"three-track at {ACCURACY_SNR} dB: {len(synced)} sectors, bit errors per track "
          f"{totals}, BER {sum(totals) / (3 * bits):.2e}")
