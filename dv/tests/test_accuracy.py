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
