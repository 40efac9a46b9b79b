"""Fixed-point detection against the floating-point Max-Log-MAP on the study's channel."""

import pytest

from sbr_model import accuracy

# One sector a mode, near BER 2e-3. A loss of 0.3 dB is an error ratio of
# about 1.35 on the one- and two-track curves (a factor 2.8 a dB there) and
# 1.17 on the flatter three-track curve (1.7 a dB).
SHORT_SNR_DB = {1: 22.0, 2: 22.5, 3: 24.0}
SHORT_ERROR_RATIO = {1: 1.35, 2: 1.35, 3: 1.17}


@pytest.mark.parametrize("mode", [1, 2, 3])
def test_fixed_point_close_to_float_one_sector(mode):
    zone = accuracy.channel_zone(mode, SHORT_SNR_DB[mode])
    fixed, floating, bits = accuracy.channel_errors(zone, data_len=32768, seed=11)
    print(f"mode {mode} at {SHORT_SNR_DB[mode]} dB: {bits} bits, errors fixed {fixed} "
          f"float {floating}")
    assert floating >= accuracy.MIN_ERRORS
    assert fixed <= SHORT_ERROR_RATIO[mode] * floating


@pytest.mark.long
def test_gap_at_ber_1e3_every_mode():
    results = [accuracy.sweep_mode(mode, accuracy.SWEEP_START_DB[mode], log=print)
               for mode in (1, 2, 3)]
    for line in accuracy.table(results):
        print(line)
    for result in results:
        assert result.bracket_errors >= accuracy.MIN_ERRORS, result.mode
        assert result.gap_db is not None, result.mode
        assert result.gap_db <= accuracy.GAP_LIMIT_DB, result.mode


# SNR of each mode where make accuracy puts the fixed-point BER at 1e-3
# (23.31 and 23.61 dB). Three tracks at the top level are in
# test_top_threetrack.py.
RTL_SNR_DB = {1: 23.5, 2: 23.5}
RTL_SECTORS = 3
RTL_SECTOR_BITS = 1008


@pytest.mark.long
@pytest.mark.parametrize("mode", [1, 2], ids=["onetrack", "twotrack"])
def test_top_rtl_at_accuracy_snr(mode):
    """The accuracy run's channel (the study's read sensitivity, AWGN at the
    same SNR definition, the same ADC scale and a zone designed at that SNR)
    fed to the full block on a few sectors. Every LLR beat, AFE code and
    status word must equal the fixed-point model's, and every LLR must carry
    its hard decision's sign. The noise draws are the testbench's own, not
    the sweep's, and the block adds timing recovery and adaptation that the
    sweep leaves out."""
    from test_top_onetrack import model_llrs
    from test_top_twotrack import check_with_model, sector, tb_run

    snr = RTL_SNR_DB[mode]
    tracks_mode = mode - 1
    s = tb_run.Script().set("seed", 700 + mode).set("snr", snr).set("gap", 400)
    s.set("apb_gap", 1)
    tb_run.media_format(s, tb_run.Format(), RTL_SECTOR_BITS)
    tb_run.program_zone(s, tracks_mode, tb_run.zone_words(tracks_mode, snr_db=snr))
    for index in range(RTL_SECTORS):
        sector(s, 0xE0 + index, RTL_SECTOR_BITS, mode=tracks_mode, first=index == 0)
    s.idle(3000)
    tb_run.read_status(s, RTL_SECTORS)
    records = tb_run.run(s, f"accuracy_rtl_{mode}t", timeout=1800)

    synced = [r for r in tb_run.status_records(records) if not r[0] & (1 << 16)]
    assert synced, "no sector found its mark"
    result = check_with_model(records)

    # Bit errors against the written bits, exactly the model's own on the same samples
    llrs = {}
    for beat in sorted(records.llr(), key=lambda beat: beat.step):
        llrs.setdefault((beat.tag, beat.track), []).extend(beat.llrs)
    media = records.media()
    errors = 0
    for (tag, track), values in sorted(llrs.items()):
        written = media[(tag - 0xE0, track + 1)]["bits"]
        found = tb_run.bit_errors(values, written)
        expected = tb_run.bit_errors(model_llrs(result, tag, track), written)
        assert found == expected, (f"tag {tag:#x} T{track}: bit errors at {found[:8]}, "
                                   f"the model's at {expected[:8]}")
        errors += len(found)
    bits = sum(len(values) for values in llrs.values())
    print(f"mode {mode} at {snr} dB: {len(synced)} of {RTL_SECTORS} sectors synced, every "
          f"beat equal to the model, {errors} bit errors in {bits} bits")
