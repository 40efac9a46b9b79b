"""Sustained two-track throughput with one global iteration a sector."""

import pytest

from test_top_onetrack import BLOCK_STATUS, CTRL, ERR_COUNT, PREPARED, nbr_addr, needs_units
from test_top_twotrack import TWO_TRACKS, ZONES, beats, setup, tb_run
from tb_run import (APB_CYCLES, COMMAND_WRITES, FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE,
                    prepare_gap_bits, sequence_gap_bits)

SECTORS = 200
DATA_LEN = 36864
COMMAND_QUEUE = 8
CONTEXTS = 20
OCCUPANCY_TARGET = 0.85
IRQ_STATUS = 0x0020
STATUS_AVAILABLE = 1 << 0
ABORT_OVERFLOW = 1 << 19
OVERFLOW_COUNT = ERR_COUNT[3]

# Decoder stand-in at the contract's bounds. The script sees a sector's last
# first-pass beat a cycle or two after it leaves, so the a-priori delay is set
# a few cycles inside 7,000. One two-track beat every second cycle is 8 LLRs a
# cycle. TREADY may be low for fewer than (160 + 16 + 64) / 4 + 2 - 16 = 46
# cycles a sector at the tests' format, so it is held low for 45.
APR_DELAY = 6995
APR_PERIOD = 2
LLR_HOLD = 45
READY_HOLD = 3
if tb_run.stub_mode():
    pytest.skip("end-to-end tests need the whole datapath", allow_module_level=True)


def tag(index):
    return index & 0xFF


def throughput_script(sectors):
    s = setup(data_len=DATA_LEN, snr=99, seed=500)
    s.set("max_cycles", 12000 * sectors + 200000)
    s.set("apr_period", APR_PERIOD)

    # Every sector is laid first, so each K is in memory before its fetch
    queued = min(COMMAND_QUEUE, sectors)
    for index in range(sectors):
        if index == 0:
            gap = prepare_gap_bits(DATA_LEN) + 4 * APB_CYCLES * COMMAND_WRITES * (queued - 1)
        else:
            gap = sequence_gap_bits(DATA_LEN, DATA_LEN)
        s.set("nbr_addr", f"{nbr_addr(tag(index)):x}").set("data_len", DATA_LEN).set("gap", gap)
        s.set("preamble", FIRST_SECTOR_PREAMBLE if index == 0 else MIN_PREAMBLE)
        s.add("sector")
    s.set("nbr_addr", -1)

    def push(index):
        tb_run.push_command(s, tag(index), DATA_LEN, mode=TWO_TRACKS, zone=ZONES[TWO_TRACKS],
                            iterations=1, nbr_addr=nbr_addr(tag(index)))

    def pop_record():
        s.poll(IRQ_STATUS, STATUS_AVAILABLE, STATUS_AVAILABLE, reads=1000)
        tb_run.read_status(s, 1)

    for index in range(queued):
        push(index)
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)

    # Firmware answers each sector once its first pass is out, keeps the
    # command queue topped up and drains the status queue. A pop that waits
    # would hold up the next answer, so records are popped one sector behind
    # what must be there: once sector i's first pass is out, the iteration of
    # sector i - 3 has long completed.
    popped = 0
    for index in range(sectors):
        s.add("wait_llr", beats(DATA_LEN), 40000, tag(index))
        s.add("apr", index, tag(index), 0, 3, APR_DELAY, 0, 20)
        s.add("llr_ready", READY_HOLD, LLR_HOLD, 0)
        if index + COMMAND_QUEUE < sectors:
            push(index + COMMAND_QUEUE)
        while popped < index + 1 + max(0, index - 2):
            pop_record()
            popped += 1
    s.add("wait_llr", 2 * beats(DATA_LEN) * sectors, 60000)
    while popped < 2 * sectors:
        pop_record()
        popped += 1
    s.read(OVERFLOW_COUNT)
    return s


def busy_contexts(records):
    """(issue, done) cycles of every window an engine context ran."""
    issued, spans = {}, []
    for row in tb_run._rows(records.folder / "engine.txt"):
        cycle, kind, lane, context = int(row[0]), row[1], int(row[2]), int(row[3])
        if kind == "I":
            assert (lane, context) not in issued, f"context {lane}.{context} issued while busy"
            issued[(lane, context)] = cycle
        else:
            spans.append((issued.pop((lane, context)), cycle))
    assert not issued, f"contexts still busy at the end: {sorted(issued)}"
    return spans


def occupancy(spans, first=None, last=None):
    """Busy context-cycles over all contexts between two cycles, by default
    from the first window issue to the last context done."""
    first = min(start for start, _ in spans) if first is None else first
    last = max(end for _, end in spans) if last is None else last
    busy = sum(max(0, min(end, last) - max(start, first)) for start, end in spans)
    return busy / (CONTEXTS * (last - first))


def check_throughput(records, sectors):
    status = tb_run.status_records(records)
    assert len(status) == 2 * sectors
    assert not [r for r in status if r[0] & ABORT_OVERFLOW], "overflow in a status record"
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 0, "EV_OVERFLOW counted"
    passes = sorted((r[0] & 0xFF, (r[0] >> 10) & 0x3) for r in status)
    assert passes == sorted((tag(i), p) for i in range(sectors) for p in (0, 1))
    return occupancy(busy_contexts(records))


@pytest.mark.long
@needs_units
def test_top_throughput_twotrack_iteration():
    records = tb_run.run(throughput_script(SECTORS), f"throughput_{SECTORS}",
                         timeout=8 * 3600, plusargs=("trace_engines",), trace=False)
    figure = check_throughput(records, SECTORS)
    print(f"throughput {SECTORS} sectors: engine occupancy {100 * figure:.1f} %")
    assert figure >= OCCUPANCY_TARGET
