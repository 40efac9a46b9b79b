"""Engine contexts and latency of back-to-back three-track sectors."""

import pytest

from test_top_onetrack import compare_with_model, nbr_addr, tb_run
from test_top_latency import LATENCY_LIMIT, last_data_sample
from test_top_threetrack import THREE_TRACKS, ZONES, check_status, track_packets
from test_top_throughput import busy_contexts, occupancy
from tb_run import Format, Script
from tb_regs import BLOCK_STATUS, CTRL, OVERFLOW_COUNT, PREPARED

CONTEXTS = 20
SECTORS = 3

# The lower and the upper windows need 9.07 contexts each at the media rate,
# and the BMU's table set-up adds about 1.6 %. A steady three-track stream
# must therefore leave at least one context free on average.
BUSY_LIMIT = CONTEXTS - 1

long_run = pytest.mark.long


def stream_script(tags, data_len, seed):
    fmt = Format()
    s = Script().set("seed", seed).set("snr", 99).set("apb_gap", 1).set("max_cycles", 300000)
    tb_run.media_format(s, fmt, data_len)
    tb_run.program_zone(s, ZONES[THREE_TRACKS], tb_run.zone_words(THREE_TRACKS, fmt))

    tb_run.lay_sectors(s, [(data_len, nbr_addr(tag)) for tag in tags], fmt)
    for tag in tags:
        tb_run.push_command(s, tag, data_len, mode=THREE_TRACKS, zone=ZONES[THREE_TRACKS],
                            nbr_addr=nbr_addr(tag))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.add("wait_llr", len(tags) * 3 * data_len // 16, 200000)
    s.idle(200)
    tb_run.read_status(s, len(tags))
    s.read(OVERFLOW_COUNT)
    return s


def data_cycles(records, index, data_len):
    """Cycles of the ADC words that carry a sector's first and last data bits."""
    media = records.media()[(index, 1)]
    first = next(c for c, p in tb_run.positions(records) if p + 3.5 >= media["data_start"])
    return first, last_data_sample(records, media["data_start"] + data_len - 1)


@pytest.mark.parametrize("data_len", [4032, pytest.param(36864, marks=long_run)])
def test_top_occupancy_threetrack(data_len):
    # Upper windows lie 48 steps behind the lower ones, so each needs only
    # lower windows w and w + 1 and never holds its context waiting for
    # decisions. Every sector must meet the latency target, nothing may
    # overflow, and on full sectors the middle one sets the steady-state load.
    tags = [0xC0 + index for index in range(SECTORS)]
    s = stream_script(tags, data_len, seed=90)
    records = tb_run.run(s, f"occupancy_threetrack_{data_len}", timeout=7200,
                         plusargs=("trace_engines",))

    status = tb_run.status_records(records)
    assert [r[0] & 0xFF for r in status] == tags
    for record, tag in zip(status, tags):
        check_status(record, tag, data_len, noiseless=True)
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 0, "EV_OVERFLOW counted"
    for tag in tags:
        for track in range(3):
            track_packets(records.llr(), tag, 0, track, data_len)

    latencies = []
    for index, tag in enumerate(tags):
        _, last_sample = data_cycles(records, index, data_len)
        last_beat = max(b.cycle for b in records.llr() if b.tag == tag and b.pass_ == 0)
        latencies.append(last_beat - last_sample)
    spans = busy_contexts(records)
    first, last = data_cycles(records, SECTORS // 2, data_len)
    busy = CONTEXTS * occupancy(spans, first, last)
    print(f"three-track {data_len} bits: latency {latencies} cycles (limit {LATENCY_LIMIT}), "
          f"{busy:.2f} of {CONTEXTS} contexts busy over sector {SECTORS // 2}'s data")

    assert max(latencies) <= LATENCY_LIMIT
    if data_len == 36864:
        assert busy <= BUSY_LIMIT
    compare_with_model(records)
