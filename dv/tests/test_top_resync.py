"""Retry of a held sector whose mark was found after a preamble re-acquisition."""

import pytest

from test_top_onetrack import lay_sector, long_run, tb_run
from test_top_retry import PASS_FIRST, PASS_RETRY, compare, passes, retry, wait_record
from tb_run import Format, Script
from tb_regs import ABORT_BITS, HOLD, NBR_ENABLE, SYNC_FAIL

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = range(3)
SYNC_RETRY_LIMIT_SHIFT = 28
RETRY_SCALE = 12

# The zone's search window is preamble_len + sync_window = 176 bits from the
# first detection, and the media preamble is 384 bits. The first window closes
# well before the mark, and the detection that follows the re-acquisition
# still lies in the preamble, so exactly one re-acquisition finds the mark.
ZONE_FORMAT = Format(sync_window=16)
MEDIA_PREAMBLE = 384


def resync_script(mode, data_len, seed):
    words = tb_run.zone_words(mode, ZONE_FORMAT)
    words[0] |= 1 << SYNC_RETRY_LIMIT_SHIFT
    s = Script().set("seed", seed).set("snr", 99).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, ZONE_FORMAT, data_len)
    tb_run.program_zone(s, mode, words)
    return s


def pass_llrs(records, tag, track, data_len, pass_, iteration):
    return tb_run.check_packets(records.llr(), tag, 0, track, data_len, pass_, iteration)


@pytest.mark.parametrize("mode", [ONE_TRACK, pytest.param(TWO_TRACKS, marks=long_run)],
                         ids=["onetrack", "twotrack"])
def test_top_resync_retry(mode):
    # The sector is held after its first pass and retried as commanded at
    # another LLR scale. The retry reads the samples written after the second
    # detection, so both passes must match the model and decode the written
    # bits.
    tag, data_len = 0x5C + mode, 1008
    beats = (mode + 1) * data_len // 16
    s = resync_script(mode, data_len, seed=71 + mode)
    lay_sector(s, tag, data_len, first=True, mode=mode, zone=mode,
               flags=NBR_ENABLE | HOLD, preamble=MEDIA_PREAMBLE)
    s.add("wait_gate", 60000)
    wait_record(s, beats, tag)
    retry(s, tag, mode=mode, llr_scale=RETRY_SCALE)
    wait_record(s, 2 * beats, tag)
    records = tb_run.run(s, f"resync_retry_{mode + 1}t", timeout=1800)

    status = tb_run.status_records(records)
    assert passes(records, tag) == [(PASS_FIRST, 0), (PASS_RETRY, 1)]
    for record in status:
        assert not record[0] & (SYNC_FAIL | ABORT_BITS), f"status {record[0]:08x}"
        assert record[2] >> 24 == 1, f"sync_retries in {record[2]:08x}"
        assert record[1] & 0xFFFF == tb_run.STEP_BIAS + data_len + 32

    media = records.media()
    for track in range(mode + 1):
        for pass_, iteration in ((PASS_FIRST, 0), (PASS_RETRY, 1)):
            llrs = pass_llrs(records, tag, track, data_len, pass_, iteration)
            errors = tb_run.bit_errors(llrs, media[(0, track + 1)]["bits"])
            assert not errors, \
                f"T{track} pass {pass_}: {len(errors)} bit errors, first at {errors[:8]}"

    compare(records)
