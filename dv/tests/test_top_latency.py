"""Latency target: the last first-pass LLR of a 4 KB sector leaves within 2,000
cycles of the sector's last sample."""

import sys

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
from tb_run import FIRST_SECTOR_PREAMBLE, Format, Script, prepare_gap_bits  # noqa: E402
from test_top_onetrack import check_status, compare_with_model  # noqa: E402

DATA_LEN = 36864
LATENCY_LIMIT = 2000
NBR_ADDR = 0x40_0000
TAG = 0x4B


def last_data_sample(records, last_bit):
    """Cycle in which the block samples the ADC word that carries the given
    bit. Lane 3 lies three sample spacings after lane 0, and a bit is carried
    by the sample within half a bit of it."""
    return next(c for c, p in tb_run.positions(records) if p + 3.5 >= last_bit)


def last_gated_sample(records):
    """Last cycle with read gate high, which ends the postamble."""
    return max(row[0] for row in records.adc() if row[1] and row[2])


@pytest.mark.long
def test_top_latency_4k_one_track():
    fmt = Format()
    s = Script().set("seed", 5).set("snr", 20).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, fmt, DATA_LEN)
    tb_run.program_zone(s, 0, tb_run.zone_words(0, fmt))

    # The sector is laid before its command so that K is in memory when the
    # block fetches it, far enough ahead for the zone load and the fetch
    s.set("nbr_addr", f"{NBR_ADDR:x}").set("gap", prepare_gap_bits(DATA_LEN))
    s.set("preamble", FIRST_SECTOR_PREAMBLE)
    s.add("sector")
    tb_run.push_command(s, TAG, DATA_LEN, nbr_addr=NBR_ADDR)
    s.write_expect(0x0000, 0x1)
    s.poll(0x0018, 1 << 12, 1 << 12)
    s.add("wait_gate", 60000)
    s.add("wait_llr", DATA_LEN // 16, 20000, TAG)
    s.idle(200)
    tb_run.read_status(s, 1)
    s.set("max_cycles", 200000)
    records = tb_run.run(s, "latency_4k", timeout=1200)

    # Measured from the word that carries the last data bit, which is 16
    # cycles ahead of the last postamble word, so the figure errs long
    media = records.media()[(0, 1)]
    last_sample = last_data_sample(records, media["data_start"] + DATA_LEN - 1)
    first_pass = [b for b in records.llr() if b.tag == TAG and b.pass_ == 0]
    assert len(first_pass) == DATA_LEN // 16
    latency = max(b.cycle for b in first_pass) - last_sample
    after_gate = max(b.cycle for b in first_pass) - last_gated_sample(records)
    print(f"latency {latency} cycles after the last data sample, {after_gate} after read gate's "
          f"last word (limit {LATENCY_LIMIT})")

    # Checks that do not change the figure
    tb_run.check_packets(records.llr(), TAG, 0, 0, DATA_LEN)
    check_status(tb_run.status_records(records)[0], TAG, DATA_LEN)
    assert latency <= LATENCY_LIMIT
    compare_with_model(records)
