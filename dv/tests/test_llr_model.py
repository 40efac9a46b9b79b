"""Reference model against the worked examples of the documents and the study."""

import numpy as np
import pytest

from sbr_model import bmu, design, llr, maxlog, sova, trellis, windows
from sbr_model.params import FULL, SMALL


def test_study_two_track_example():
    # Symbols 00, 01, 10, 11 at 1.0, 0, 0.8, 0.6 at 40 LSBs a unit
    rel = np.array([40, 0, 32, 24])
    posterior = llr.bit_llrs(rel, symbol=0b01, pair=True)
    assert posterior.tolist() == [-32, 24]
    assert posterior[1] / 40 == pytest.approx(0.6)
    assert posterior[0] / 40 == pytest.approx(-0.8)


def test_study_example_float_model():
    # The same symbol LLRs through the Max-Log-MAP bit extraction
    total = np.full((1, 16, 4), np.inf)
    for state in range(16):
        total[0, state, 0] = [1.0, 0.0, 0.8, 0.6][trellis.decided_symbol(state, 2)]
    posterior = maxlog.bit_llrs(total, 2)[0]
    assert posterior == pytest.approx([-0.8, 0.6])


def test_tie_takes_sign_of_decision():
    rel = np.array([[0, 0, 127, 127], [0, 0, 127, 127], [0, 0, 7, 9], [9, 7, 0, 0]])
    symbol = np.array([0, 1, 0, 3])
    posterior = llr.bit_llrs(rel, symbol, pair=[False, False, True, True])
    assert posterior.tolist() == [[1, 0], [-1, 0], [1, 7], [-1, -7]]


def test_extrinsic_scaling_examples():
    assert llr.scale(24 - (-48), 8) == 72
    assert llr.scale(24 - (-48), 5) == 45
    assert llr.scale(-72, 5) == -45
    assert llr.scale(-177, 15) == -127
    assert llr.scale(4, 1) == 1 and llr.scale(3, 1) == 0
    out = llr.llr([[40, 0, 32, 24]] * 2, [1, 1], True, [[-48, 0], [-48, 0]], [False, True], 8)
    assert out.tolist() == [[16, 24], [0, 0]]


def test_sova_worked_example():
    engine = sova.SovaEngine(1)
    engine.pm[0, [10, 11, 14, 15]] = [2040, 5, 2047, 100]
    for state, rel in zip([10, 11, 14, 15],
                          [[0, 40, 127, 5], [12, 0, 60, 127], [127, 2, 0, 9], [30, 30, 0, 127]]):
        engine.rel[0, state, 0] = rel
    engine.sym[0, 10, 0] = 0
    bm = np.zeros((1, 16, 4), dtype=np.int64)
    bm[0, 5] = [20, 10, 30, 200]
    engine.step(bm, [True], [False])
    assert engine.pm[0, 5] == 12
    assert engine.rel[0, 5, 0].tolist() == [0, 3, 17, 127]
    assert engine.rel[0, 5, 1].tolist() == [0, 3, 17, 5]
    assert engine.sym[0, 5, 1] == 0


def test_trellis_example_and_closure():
    assert trellis.predecessor(0b1010, 0, 1) == 0b0100
    assert trellis.predecessor(0b1010, 1, 1) == 0b0101
    assert [trellis.predecessor(5, m, 2) for m in range(4)] == [10, 11, 14, 15]
    for tracks in (1, 2):
        for state in range(16):
            for dropped in range(trellis.branches(tracks)):
                origin = trellis.predecessor(state, dropped, tracks)
                assert trellis.next_state(origin, trellis.decided_symbol(state, tracks),
                                          tracks) == state


def test_apriori_clip_example():
    # L = -90 in a two-track window: cost 48 on branches whose new T0 bit is 0
    bm, side = bmu.branch_metrics(True, np.zeros(1), [0, 0], 0, np.zeros(1), [0, 0],
                                  [0, 0, 0], 0, apriori=[[-90, 0]])
    assert side[0].tolist() == [-48, 0]
    for state in range(16):
        assert (bm[0, state] == (48 if (state >> 1) & 1 == 0 else 0)).all()


def test_scale_table():
    # Worked values of the scale section in doc/bmu.rst
    assert bmu.ROOT_TABLE[0] == 5748 and bmu.ROOT_TABLE[-1] == 2902
    assert bmu.ROOT_TABLE[46 - 32] == 4805 and bmu.scale(6000) == 300
    assert bmu.scale(0) == bmu.scale(2048) == 510 and bmu.scale(65535) == 91
    for index in range(32, 128):
        assert bmu.ROOT_TABLE[index - 32] == int(2 ** 15 / np.sqrt(index + 0.5) + 0.5)

    # d = 40 stands for 40.5, and the table is odd about -1/2
    assert bmu.square_half(np.array([40, -41])).tolist() == [25, 25]
    table = bmu.scaled_table([64, 9, -5], 300)
    assert all(table[index] == -1 - table[index ^ 7] for index in range(8))

    # Four metric units a nat: c close to 32 e^2 / V
    variance = 6554
    error = 128
    low, _ = bmu.channel_terms_two([64 + error], [0, 0], bmu.scale(variance), [0], [0, 0],
                                   [0, 0, 0], bmu.scale(variance))
    assert low[0, 7] == pytest.approx(32 * error ** 2 / variance, rel=0.03)


def test_window_tiling():
    passes = windows.tile(1, FULL.MAX_DATA_STEPS)
    assert len(passes) == 77
    assert [w.core_last - w.core_first + 1 for w in passes[-2:]] == [480, 384]
    assert all(w.steps == w.core_last - w.core_first + 65 for w in passes)
    three = windows.tile(3, FULL.MAX_DATA_STEPS)
    upper = [w for w in three if w.sub == windows.SUB_UPPER]
    sizes = [w.core_last - w.core_first + 1 for w in upper]
    assert sizes[0] == 528 and set(sizes[1:-1]) == {480} and sizes[-1] == 336
    assert upper[3].first_step - FULL.STEP_BIAS == 480 * 3 + 16
    assert upper[3].last_step - FULL.STEP_BIAS == 480 * 3 + 559
    assert all(w.first_step % 16 == 0 and (w.last_step + 1) % 16 == 0 for w in three)
    assert len(windows.tile(2, 192, SMALL)) == 2


def test_design_constraints():
    for mode in (1, 2, 3):
        tracks = design.design_zone(mode, snr_db=18)
        assert len(tracks) == mode
        for track in tracks:
            assert track.own.size == (4 if mode == 1 else 2)
            assert np.all(np.abs(track.own) < 2) and np.all(np.abs(track.iti) < 2)
        own, iti, fir = design.quantize_zone(tracks)
        assert own.min() >= -128 and own.max() <= 127
        assert fir.min() >= -2048 and fir.max() <= 2047
    clean = design.design_zone(2, snr_db=30)[0].mse
    noisy = design.design_zone(2, snr_db=15)[0].mse
    assert clean < noisy


def test_float_detector_noiseless():
    rng = np.random.default_rng(7)
    bits = rng.integers(0, 2, (2, 404))
    levels = 2.0 * bits - 1
    own = [[0.6, 0.12], [0.58, 0.07]]
    cross = [0.5, 0.35, 0.02]
    low = levels[0, 4:] + own[0][0] * levels[0, 3:-1] + own[0][1] * levels[0, 2:-2]
    high = (levels[1, 4:] + own[1][0] * levels[1, 3:-1] + own[1][1] * levels[1, 2:-2]
            + cross[0] * levels[0, 4:] + cross[1] * levels[0, 3:-1] + cross[2] * levels[0, 2:-2])
    posterior, _ = maxlog.detect(np.stack([low, high], 1), 2, own, cross)
    assert np.array_equal((posterior < 0).astype(int).T, bits[:, 4:])


@pytest.mark.parametrize("mode", [1, 2, 3])
def test_sector_noiseless_every_mode(mode):
    """Noiseless samples on a matching target are detected without error, and
    every a-posteriori LLR has the sign of its decision."""
    from sbr_model import top
    rng = np.random.default_rng(mode)
    data_len = 1008
    steps = FULL.STEP_BIAS + data_len + 64
    bits = rng.integers(0, 2, (4, steps))
    levels = 2 * bits - 1
    own = np.array([[40, 8, -3, 2], [37, 4, 0, 0], [30, 2, 0, 0]])
    if mode > 1:
        own[0, 2:] = 0
    iti = np.array([[24, 19, 4], [32, 22, 2], [36, 20, -3]])
    samples = np.zeros((3, steps), dtype=np.int64)
    for track in range(mode):
        ideal = 64 * levels[track + 1]
        for delay in range(1, 5):
            ideal = ideal + own[track, delay - 1] * np.roll(levels[track + 1], delay)
        for delay in range(3):
            ideal = ideal + iti[track, delay] * np.roll(levels[track], delay)
        samples[track] = np.clip(np.rint(ideal / 2), -256, 255)
    cfg = {"data_len": data_len, "var_sync": [2000] * 3, "var_end": [2000] * 3,
           "own": own, "iti": iti}
    store = {"sample": samples, "erase": np.zeros(steps, bool), "kbit": bits[0],
             "kerr": np.zeros(steps, bool), "dec": bits[1], "apr": np.zeros((3, steps))}
    packets = top.detect_pass(mode, cfg, store)
    for track in range(mode):
        _, posterior, decisions = top.track_llrs(packets, track, data_len)
        truth = bits[track + 1, FULL.STEP_BIAS:FULL.STEP_BIAS + data_len]
        assert np.array_equal(decisions, truth)
        assert np.all((posterior < 0) == (decisions == 1))


@pytest.mark.parametrize("mode", [1, 2, 3])
def test_fixed_point_tracks_float_detector(mode):
    """At a BER near 1e-2 the fixed-point pass loses almost nothing to the
    unquantized Max-Log-MAP detector (a smoke check, not the 0.3 dB target)."""
    from sbr_model import accuracy
    fixed, floating = accuracy.compare(mode, 0.45, data_len=2400, seed=mode)
    assert floating > 1e-3
    assert fixed <= 1.25 * floating + 2 / (mode * 2400)


def test_packed_struct_codec():
    fields = {"valid": 1, "ctx": 1, "last": 0, "symbol": 2, "rel": [0, 5, 127, 64]}
    value = FULL.pack("eng_out_t", fields)
    assert FULL.widths["eng_out_t"] == 1 + 1 + 1 + 2 + 4 * 7
    assert value >> 32 == 1 and (value >> 28) & 3 == 2 and value & 127 == 0
    assert FULL.unpack("eng_out_t", value) == fields
    assert FULL.LLR_USER_W == 35 and FULL.APR_USER_W == 30

    # A-priori TUSER fields at the interface document's bits. Fields added above
    # the tag leave these where they are.
    user = FULL.pack("apr_user_t", {"tag": 0xA5, "epoch": 2, "track": 1, "step": 0x1230})
    assert user & (1 << 28) - 1 == 0xA5 << 20 | 2 << 18 | 1 << 16 | 0x1230


def test_media_generator():
    from sbr_model import media
    rng = np.random.default_rng(9)
    bits = media.random_bits(rng, media.TRACK_ROWS, 400)
    exact = media.read_samples(bits)
    assert np.abs(exact).max() <= media.peak() + 1e-9
    # At whole bit times the continuous pulse only adds its tails at +-2 and beyond
    sampled = media.sampled_readers(bits, np.arange(400.0))
    assert np.abs(sampled - exact)[:, 4:-4].max() < 0.12
    codes = media.adc(exact, media.peak())
    assert codes.max() <= 63 and codes.min() >= -64
    assert media.sigma_for_snr(20.0) == pytest.approx(media.peak() / 10.0)
