"""An asperity on one reader over the sync mark, with the mark still found."""

import pytest

from test_top_defect import (FLAG_LIMIT_BITS, asperity, check_llrs_zero_on_span,
                             check_status_counts, flag_latencies, model_path, model_writes,
                             onset, setup)
from test_top_onetrack import compare_with_model, tb_run
from test_top_threetrack import sector
from tb_regs import SYNC_FAIL

SYNC_MISS_SHIFT = 24
ASPERITY_AT = -12
ASPERITY_LEN = 32

long_run = pytest.mark.long


@long_run
def test_top_defect_asperity_on_mark_one_reader():
    # Reader 0 saturates over the mark's last 12 bits and the first 20 data
    # bits. The other tracks still find the mark, so the sector syncs with T0
    # in sync_miss, and the span reaches into the data, where the LLRs of
    # every track must be zero.
    tag = 0x54
    s = setup(seed=65)
    asperity(s, at=ASPERITY_AT, length=ASPERITY_LEN, readers=0b001)
    sector(s, tag, 1008, first=True)
    s.idle(3000)
    tb_run.read_status(s, 1)
    records = tb_run.run(s, "defect_mark_one_reader", timeout=1800)
    compare_with_model(records)

    status = tb_run.status_records(records)[0]
    assert not status[0] & SYNC_FAIL, f"status {status[0]:08x}"
    assert (status[0] >> SYNC_MISS_SHIFT) & 1, f"T0 not in sync_miss, status {status[0]:08x}"
    latency = flag_latencies(records, [onset(records, 0, ASPERITY_AT)])[0]
    assert latency is not None and latency <= FLAG_LIMIT_BITS, f"flagged {latency} bits late"
    path = model_path(records)
    erased = check_llrs_zero_on_span(records, 0, tag, 1008, writes=model_writes(path))
    assert 0 in erased
    check_status_counts(records, status, 0, path)
