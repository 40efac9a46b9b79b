"""Two-track sectors with an iteration followed by three-track sectors, which
together need more engine contexts than the block has."""

import pytest

from test_top_onetrack import nbr_addr, tb_run
from test_top_retry import compare
from test_top_threetrack import track_packets
from test_top_latency import LATENCY_LIMIT
from test_top_occupancy import data_cycles
from test_top_throughput import busy_contexts
from tb_run import Format, Script
from tb_regs import (ABORT_BITS, BLOCK_STATUS, CTRL, OVERFLOW_COUNT, PREPARED, STATUS_LEVEL,
                     SYNC_FAIL)

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = range(3)
ZONES = (0, 1, 2)
PASS_FIRST, PASS_ITER = 0, 1
DATA_LEN = 36864
CONTEXTS = 20

# Decoder at the contract's bounds: the first a-priori beat 7,000 cycles after
# the last first-pass beat, then 8 LLRs a cycle (a two-track beat every second
# cycle). A slower a-priori stream is then the block's own doing.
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

    tb_run.lay_sectors(s, [(DATA_LEN, nbr_addr(tag)) for tag, _, _ in sectors], fmt)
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


def run_limit(sectors, name):
    """Run the sectors to their last record. Every sector must complete every
    pass without overflow or abort, with the three-track first passes within
    the latency target and every pass bit-exact with the model. Returns the
    records."""
    count = len(sectors) + sum(iterations for _, _, iterations in sectors)
    s = context_limit_script(sectors)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, count << 8, reads=60000)
    tb_run.read_status(s, count)
    s.read(OVERFLOW_COUNT)
    records = tb_run.run(s, name, timeout=7200, plusargs=("trace_engines",))

    status = {((r[0] & 0xFF), (r[0] >> 10) & 3): r for r in tb_run.status_records(records)}
    expected = [(tag, PASS_FIRST) for tag, _, _ in sectors]
    expected += [(tag, PASS_ITER) for tag, _, iterations in sectors if iterations]
    assert sorted(status) == sorted(expected), f"records {sorted(status)}"
    for key, record in status.items():
        assert not record[0] & (SYNC_FAIL | ABORT_BITS), \
            f"{key[0]:02x} pass {key[1]}: status {record[0]:08x}"
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 0, "EV_OVERFLOW counted"

    beats = records.llr()
    for index, (tag, mode, iterations) in enumerate(sectors):
        if mode == THREE_TRACKS:
            for track in range(3):
                track_packets(beats, tag, 0, track, DATA_LEN)
            _, last_sample = data_cycles(records, index, DATA_LEN)
            latency = max(b.cycle for b in beats if b.tag == tag) - last_sample
            print(f"sector {tag:02x}: three-track latency {latency} cycles")
            assert latency <= LATENCY_LIMIT
            continue
        for track in range(2):
            tb_run.check_packets(beats, tag, 0, track, DATA_LEN)
            if iterations:
                tb_run.check_packets(beats, tag, 0, track, DATA_LEN, PASS_ITER, 1)

    first, _ = data_cycles(records, 1, DATA_LEN)
    _, last = data_cycles(records, len(sectors) - 1, DATA_LEN)
    print(f"all {CONTEXTS} contexts busy in "
          f"{saturated_cycles(busy_contexts(records), first, last)} of {last - first} cycles "
          f"from sector 1's data to the end of the last sector")
    compare(records)
    return records


def apriori_behind(records, tag):
    """Check that the iteration took its a-priori data more slowly than the
    decoder offered it, at 8 LLRs a cycle, so that the case is one in which
    the contexts run short. The cycles of the a-priori TREADY holds after
    final LLR packets are left out, because those hold the stream back
    whatever the contexts do."""
    cycles = [int(r[0]) for r in tb_run.trace(records.folder, "apr.txt") if int(r[1]) == tag]
    held = {beat + offset for beat in tb_run.final_beat_cycles(records.folder)
            for offset in range(1, tb_run.APR_FINAL_HOLD + 1)
            if cycles[0] <= beat + offset <= cycles[-1]}
    taken = cycles[-1] - cycles[0] + 1
    offered = 2 * DATA_LEN // 8
    print(f"sector {tag:02x}: a-priori taken in {taken} cycles, {len(held)} of them in "
          f"final-packet holds, offered in {offered}")
    assert taken - len(held) > offered * 3 // 2, "the iteration kept pace with the decoder"


@long_run
def test_top_context_limit_iteration_behind():
    # The two-track sector's iteration and the three-track first passes after
    # it need about 27 contexts. The first passes keep pace with the media and
    # the iteration runs behind them, with the a-priori stream held back.
    two, first_three, second_three = 0x31, 0x32, 0x33
    records = run_limit([(two, TWO_TRACKS, 1), (first_three, THREE_TRACKS, 0),
                         (second_three, THREE_TRACKS, 0)], "context_limit_behind")
    apriori_behind(records, two)


@long_run
def test_top_context_limit_two_iterations_behind():
    # Both two-track sectors still wait for their iterations, which keep 38
    # of the 40 segments, when the three-track sector starts. The older
    # iteration runs behind the three-track first pass and frees its segments
    # fast enough for the three-track sector, which releases its own behind
    # its first pass.
    first_two, second_two, three = 0x41, 0x42, 0x43
    records = run_limit([(first_two, TWO_TRACKS, 1), (second_two, TWO_TRACKS, 1),
                         (three, THREE_TRACKS, 0)], "context_limit_two_iterations")
    apriori_behind(records, first_two)
