"""A two-track sector with an iteration followed by two three-track sectors,
which together need more engine contexts than the block has."""

import pytest

from test_top_onetrack import BLOCK_STATUS, CTRL, ERR_COUNT, PREPARED, nbr_addr, \
    tb_run
from test_top_retry import compare
from test_top_threetrack import track_packets
from test_top_throughput import busy_contexts
from tb_run import (APB_CYCLES, COMMAND_WRITES, FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE, Format,
                    Script, prepare_gap_bits, sequence_gap_bits)

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = range(3)
ZONES = (0, 1, 2)
PASS_FIRST, PASS_ITER = 0, 1
DATA_LEN = 36864
STATUS_LEVEL = 0xF << 8
SYNC_FAIL = 1 << 16
ABORT_BITS = 0xF << 17
ABORT_OVERFLOW = 1 << 19
OVERFLOW_COUNT = ERR_COUNT[3]
CONTEXTS = 20
FIRST_WRITTEN_STEP = 32

# Decoder at the contract's bounds: the first a-priori beat 7,000 cycles after
# the last first-pass beat, then 8 LLRs a cycle (a two-track beat every second
# cycle). An overflow is then down to the context limit, never the decoder.
APR_DELAY = 7000
APR_PERIOD = 2
APR_MAGNITUDE = 20
TWO_TRACK_MASK = 0b011

long_run = pytest.mark.long


def context_limit_script(sectors, seed=81):
    """Every sector laid first, then the commands pushed, so that each K is in
    memory before its fetch. sectors holds (tag, mode, iterations)."""
    fmt = Format()
    s = Script().set("seed", seed).set("snr", 99).set("apb_gap", 1)
    s.set("max_cycles", 200000).set("apr_period", APR_PERIOD)
    tb_run.media_format(s, fmt, DATA_LEN)
    for mode in sorted({mode for _, mode, _ in sectors}):
        tb_run.program_zone(s, ZONES[mode], tb_run.zone_words(mode, fmt))

    for index, (tag, _, _) in enumerate(sectors):
        if index == 0:
            gap = prepare_gap_bits(DATA_LEN) + 4 * APB_CYCLES * COMMAND_WRITES * (len(sectors) - 1)
        else:
            gap = sequence_gap_bits(DATA_LEN, DATA_LEN, fmt)
        s.set("nbr_addr", f"{nbr_addr(tag):x}").set("data_len", DATA_LEN).set("gap", gap)
        s.set("preamble", FIRST_SECTOR_PREAMBLE if index == 0 else MIN_PREAMBLE)
        s.add("sector")
    s.set("nbr_addr", -1)

    for index, (tag, mode, iterations) in enumerate(sectors):
        tb_run.push_command(s, tag, DATA_LEN, mode=mode, zone=ZONES[mode], iterations=iterations,
                            nbr_addr=nbr_addr(tag))
        if iterations:
            s.add("apr_answer", index, tag, 0, TWO_TRACK_MASK, APR_DELAY, 0, APR_MAGNITUDE)
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    return s


def saturated_cycles(spans, first, last):
    """Cycles between two cycles in which every context is busy."""
    changes = {}
    for start, end in spans:
        changes[start] = changes.get(start, 0) + 1
        changes[end] = changes.get(end, 0) - 1
    busy, previous, full = 0, first, 0
    for cycle in sorted(changes):
        if busy == CONTEXTS:
            full += max(0, min(cycle, last) - max(previous, first))
        busy += changes[cycle]
        previous = cycle
    return full


@long_run
@pytest.mark.xfail(
    reason="known issue: no overflow; the second three-track sector completes without "
    "abort and EV_OVERFLOW stays 0, because the first passes take the contexts they need "
    "and the iteration runs in those left, with the a-priori stream slowed to match", strict=True)
def test_top_context_limit_overflow():
    # The two-track sector's iteration and the three-track first passes after
    # it need about 27 contexts. The block must report an overflow on the
    # second three-track sector, leave the samples already buffered alone and
    # finish the earlier sectors, the iteration included, bit-exact.
    two, first_three, second_three = 0x31, 0x32, 0x33
    sectors = [(two, TWO_TRACKS, 1), (first_three, THREE_TRACKS, 0),
               (second_three, THREE_TRACKS, 0)]
    s = context_limit_script(sectors)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, 4 << 8, reads=40000)
    tb_run.read_status(s, 4)
    s.read(OVERFLOW_COUNT)
    records = tb_run.run(s, "context_limit_overflow", timeout=7200,
                         plusargs=("trace_engines",))

    spans = busy_contexts(records)
    media = records.media()
    end = media[(2, 1)]["data_start"] + DATA_LEN
    end_cycle = next(c for c, p in tb_run.positions(records) if p >= end)
    start = media[(1, 1)]["data_start"]
    start_cycle = next(c for c, p in tb_run.positions(records) if p >= start)
    print(f"all {CONTEXTS} contexts busy in {saturated_cycles(spans, start_cycle, end_cycle)} of "
          f"{end_cycle - start_cycle} cycles of the three-track sectors")

    status = {((r[0] & 0xFF), (r[0] >> 10) & 3): r for r in tb_run.status_records(records)}
    assert sorted(status) == [(two, PASS_FIRST), (two, PASS_ITER), (first_three, PASS_FIRST),
                              (second_three, PASS_FIRST)], f"records {sorted(status)}"
    for key in ((two, PASS_FIRST), (two, PASS_ITER), (first_three, PASS_FIRST)):
        assert not status[key][0] & (SYNC_FAIL | ABORT_BITS), \
            f"{key[0]:02x} pass {key[1]}: status {status[key][0]:08x}"
    for track in range(2):
        tb_run.check_packets(records.llr(), two, 0, track, DATA_LEN)
        tb_run.check_packets(records.llr(), two, 0, track, DATA_LEN, PASS_ITER, 1)
    for track in range(3):
        track_packets(records.llr(), first_three, 0, track, DATA_LEN)

    # The model keeps no segments, so the overflowed sector is left out
    compare(records, tags={two, first_three})

    overflowed = status[(second_three, PASS_FIRST)]
    assert overflowed[0] & ABORT_OVERFLOW, f"status {overflowed[0]:08x}"
    assert FIRST_WRITTEN_STEP <= overflowed[1] & 0xFFFF < tb_run.STEP_BIAS + DATA_LEN + 32, \
        f"end_step {overflowed[1]:08x}"
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 1
