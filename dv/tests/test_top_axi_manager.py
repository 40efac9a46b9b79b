"""Neighbor fetch against the AXI chapter: a slot reused without a fetch, the
outstanding limit lowered while a read burst waits for ARREADY, and an error
beat around the start of a soft reset's drain."""

import pytest

from test_top_onetrack import (check_sector, check_status, compare_with_model, finish_sectors,
                               lay_sector, push_sector_command, setup, tb_run)
from tb_run import BEAT_BITS, FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE
from tb_regs import (AXI_CFG, BLOCK_STATUS, CTRL, CTRL_ENABLE, CTRL_SOFT_RESET, NBR_ERROR_COUNT,
                     NBR_IN_TIME, PREPARED)

BURST_BEATS = 256
AXI_INCR = 1
AXI_SIZE_16 = 4
AXI_OKAY = 0
CACHE, PROT = 0x3, 0x0


def axi_cfg(outstanding):
    return CACHE | PROT << 4 | outstanding << 8


def start_records(records):
    """(cycle, slot, tag) of every sector start."""
    return [(int(r[1]), int(r[2]), int(r[3]))
            for r in tb_run.trace(records.folder, "sector.txt") if r[0] == "S"]


def test_top_axi_slot_reuse_without_fetch():
    # A long sector with K, then a short one without K in the same slot
    s = setup(data_len=480)
    lay_sector(s, 0x21, 480, first=True)
    s.add("wait_gate", 40000)
    finish_sectors(s, 480 // 16, 1, tag=0x21)

    # Pushed once A's record is out, so A has left its slot
    tb_run.lay_sectors(s, [(64, -1)], first_preamble=MIN_PREAMBLE)
    push_sector_command(s, 0x22, 64, flags=0, nbr=0)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.add("wait_gate", 40000)
    finish_sectors(s, 64 // 16, 1, tag=0x22)
    records = tb_run.run(s, "axi_slot_reuse")

    starts = start_records(records)
    assert [(slot, tag) for _, slot, tag in starts] == [(0, 0x21), (0, 0x22)], starts
    ar = tb_run.trace(records.folder, "axi_ar.txt")
    assert len(list(ar)) == 1, "B fetched K"

    status = tb_run.status_records(records)
    assert len(status) == 2
    check_status(status[0], 0x21, 480)
    check_status(status[1], 0x22, 64)
    assert status[0][0] & NBR_IN_TIME
    assert not status[1][0] & NBR_IN_TIME and status[1][3] & 0xFFFF == 0, f"B status {status[1]}"
    check_sector(records, 0, 0x21, 480)
    tb_run.check_packets(records.llr(), 0x22, 0, 0, 64)
    compare_with_model(records)


# A fetch of 258 beats from 16 bytes below a page goes out as bursts of 1,
# 256 and 1 beats
LIMIT_ADDR = 0x8_0010_0FF0
LIMIT_LEN = (BURST_BEATS + 2) * BEAT_BITS
LIMIT_TAG = 0x31
OLD_LIMIT = 6
NEW_LIMIT = 1

# ARREADY is held from before the push until well after the zone load, so
# the first burst waits and its handshake lands exactly where the hold ends.
# An APB transfer with the tests' idle cycle takes 4 cycles and is recorded
# in its third. The push and the CTRL write take 6 transfers.
AR_HOLD = 400
TRANSFER_CYCLES = 4
APB_RECORD_DELAY = 3
PUSH_TRANSFERS = 6
GAP_MARGIN_CYCLES = 100


def read_bursts(records):
    """Every read burst with its AR fields, ARVALID's rise and its R beats."""
    beats = [(int(r[0]), int(r[1]), int(r[3]), int(r[4]))
             for r in tb_run.trace(records.folder, "axi_r.txt")]
    bursts, taken = [], 0
    for row in tb_run.trace(records.folder, "axi_ar.txt"):
        length = int(row[3])
        bursts.append(dict(cycle=int(row[0]), id=int(row[1]), addr=int(row[2], 16), len=length,
                           size=int(row[4]), burst=int(row[5]), cache=int(row[6]),
                           prot=int(row[7]), valid_from=int(row[8]),
                           beats=beats[taken:taken + length + 1]))
        taken += length + 1
    assert taken == len(beats), f"{len(beats)} R beats for {taken} addressed"
    return bursts


def in_flight_at(bursts, index):
    """Bursts in flight at the AR handshake of burst index, itself included.
    A last beat in the same cycle ends its burst first."""
    cycle = bursts[index]["cycle"]
    return 1 + sum(1 for burst in bursts[:index] if burst["beats"][-1][0] > cycle)


@pytest.mark.parametrize("offset", range(-3, 4))
def test_top_axi_outstanding_lowered(offset):
    s = setup(data_len=LIMIT_LEN)
    s.write_expect(AXI_CFG, axi_cfg(OLD_LIMIT))
    gap = tb_run.prepare_gap_bits(LIMIT_LEN) + 4 * (AR_HOLD + GAP_MARGIN_CYCLES)
    s.set("data_len", LIMIT_LEN).set("nbr_addr", f"{LIMIT_ADDR:x}")
    s.set("gap", gap).set("preamble", FIRST_SECTOR_PREAMBLE)
    s.add("sector")
    s.set("nbr_addr", -1)

    # The limit drops to 1 with its write's access phase offset cycles after
    # the first AR handshake
    s.add("axi_ar_hold", AR_HOLD)
    push_sector_command(s, LIMIT_TAG, LIMIT_LEN, nbr=LIMIT_ADDR)
    s.write_expect(CTRL, CTRL_ENABLE)
    s.idle(AR_HOLD + 1 - PUSH_TRANSFERS * TRANSFER_CYCLES - APB_RECORD_DELAY + offset)
    s.write_expect(AXI_CFG, axi_cfg(0))
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)
    s.add("wait_gate", 40000)
    finish_sectors(s, LIMIT_LEN // 16, 1)
    records = tb_run.run(s, f"axi_outstanding_{offset + 3}")

    # The write landed where intended, with the first burst held by ARREADY
    bursts = read_bursts(records)
    writes = [a for a in records.apb() if a.write and a.addr == AXI_CFG]
    assert [a.data for a in writes] == [axi_cfg(OLD_LIMIT), axi_cfg(0)]
    lowered = writes[1].cycle
    first = bursts[0]["cycle"]
    assert lowered - first == offset, f"write in {lowered}, first AR handshake in {first}"
    assert bursts[0]["valid_from"] < first, "the first burst did not wait for ARREADY"

    # Attributes, burst plan and every beat of the fetch
    plan = tb_run.planned_bursts(LIMIT_ADDR, LIMIT_LEN // BEAT_BITS, BURST_BEATS)
    assert [(b["addr"], b["len"]) for b in bursts] == plan
    for burst in bursts:
        assert (burst["id"], burst["size"], burst["burst"], burst["cache"], burst["prot"]) == \
            (0, AXI_SIZE_16, AXI_INCR, CACHE, PROT), f"burst {burst}"
        assert [beat[3] for beat in burst["beats"]] == [0] * burst["len"] + [1]
        assert all(beat[1] == 0 and beat[2] == AXI_OKAY for beat in burst["beats"])
    handshakes = [b["cycle"] for b in bursts]
    assert all(b - a >= 2 for a, b in zip(handshakes, handshakes[1:])), handshakes

    # A burst whose ARVALID rose two cycles or more after the write was
    # decided under the new limit. One that rose in the cycle after it may
    # still carry the old one.
    decided_after = []
    for index, burst in enumerate(bursts):
        limit = NEW_LIMIT if burst["valid_from"] >= lowered + 2 else OLD_LIMIT
        if limit == NEW_LIMIT:
            decided_after.append(index)
        count = in_flight_at(bursts, index)
        assert count <= limit, \
            f"burst {index} (ARVALID from {burst['valid_from']}, handshake {burst['cycle']}): " \
            f"{count} in flight against a limit of {limit}"
    print(f"write in {lowered}, AR handshakes {handshakes}, under the new limit {decided_after}")

    # With ARREADY high after the hold, the third burst cannot rise before the
    # fourth cycle after the first handshake
    if offset <= 2:
        assert len(bursts) - 1 in decided_after

    status = tb_run.status_records(records)
    assert len(status) == 1
    check_status(status[0], LIMIT_TAG, LIMIT_LEN)
    assert status[0][0] & NBR_IN_TIME and status[0][3] & 0xFFFF == 0, f"status {status[0]}"
    check_sector(records, 0, LIMIT_TAG, LIMIT_LEN)
    compare_with_model(records)


# A fetch of 8 beats in one burst, with SLVERR on beat 1, long before the soft
# reset, on beat 4, whose handshake the sweep moves across the soft reset's
# cycle 0, and on beat 5, which comes in the drain. At a fixed latency of 4 the
# first beat's handshake comes 5 cycles after the AR handshake, which the hold
# places 401 cycles after the hold command, and the next ones 6 cycles apart.
ERROR_LEN = 8 * BEAT_BITS
ERROR_ADDR = 0x8_0002_0000
ERROR_TAG = 0x41
ERROR_BEATS = (1, 4, 5)
SWEPT_BEAT = 4
ERROR_LATENCY = 4
ERROR_BEAT_CYCLES = ERROR_LATENCY + 2
SLVERR = 2

# Idle cycles between the CTRL write that starts the block and the soft
# reset's write that should put the swept beat's handshake in the write's
# PREADY cycle. The sweep runs three cycles either side, so it still crosses
# cycle 0 if this estimate is two cycles off.
SWEEP_CENTRE = (AR_HOLD + 1 + ERROR_LATENCY + 1 + SWEPT_BEAT * ERROR_BEAT_CYCLES
                - PUSH_TRANSFERS * TRANSFER_CYCLES - APB_RECORD_DELAY)
SWEEP = range(SWEEP_CENTRE - 3, SWEEP_CENTRE + 4)


def error_beat_run(delay):
    """One run of the sweep: the soft reset's write delay cycles after the
    block is started, then ERR_COUNT4 read once the soft reset is done. No
    sector is laid, so the command waits in its slot until the soft reset."""
    s = setup(data_len=ERROR_LEN)
    s.set("axi_lat_min", ERROR_LATENCY).set("axi_lat_max", ERROR_LATENCY)
    for beat in ERROR_BEATS:
        s.add("axi_error", beat)
    s.add("axi_ar_hold", AR_HOLD)
    push_sector_command(s, ERROR_TAG, ERROR_LEN, nbr=ERROR_ADDR)
    s.write_expect(CTRL, CTRL_ENABLE)
    s.idle(delay)
    s.write_expect(CTRL, CTRL_ENABLE | CTRL_SOFT_RESET)
    s.add("wait_soft_reset", 5000)
    s.read(NBR_ERROR_COUNT)
    return tb_run.run(s, f"axi_error_soft_reset_{delay}")


def error_beat_outcome(records):
    """Cycle of every R beat's handshake counted from the soft reset's cycle 0,
    the beats answered with SLVERR, and ERR_COUNT4 after the soft reset. Cycle
    0 is the PREADY cycle of the CTRL write, which is the cycle its record
    carries."""
    writes = [a for a in records.apb()
              if a.write and a.addr == CTRL and a.data & CTRL_SOFT_RESET]
    assert len(writes) == 1 and writes[0].slverr == 0, f"soft reset writes {writes}"
    start = writes[0].cycle
    clears = [int(row[0]) for row in tb_run.trace(records.folder, "clear.txt")]
    assert len(clears) == 1 and clears[0] > start, \
        f"clears in cycles {clears}, soft reset written in {start}"
    beats = [(int(row[0]) - start, int(row[3]))
             for row in tb_run.trace(records.folder, "axi_r.txt")]
    assert len(beats) == ERROR_LEN // BEAT_BITS, f"{len(beats)} R beats"
    assert beats[-1][0] < clears[0] - start, "the clear came before the last beat"
    cycles = [cycle for cycle, _ in beats]
    errors = [index for index, (_, response) in enumerate(beats) if response == SLVERR]
    assert errors == list(ERROR_BEATS), f"SLVERR on beats {errors}"
    counts = [a.data & 0xFFFF for a in records.reads(NBR_ERROR_COUNT) if a.cycle > clears[0]]
    assert len(counts) == 1, f"ERR_COUNT4 read {len(counts)} times after the clear"
    return cycles, errors, counts[0]


def test_top_axi_error_beat_at_soft_reset():
    """The swept beat's handshake falls in cycle 0 of the soft reset in one
    run, and in cycles -1 and 1 in others. In every run ERR_COUNT4 must count
    exactly the SLVERR beats taken before the drain's first cycle, cycle 1."""
    seen = {}
    problems = []
    for delay in SWEEP:
        cycles, errors, count = error_beat_outcome(error_beat_run(delay))
        seen[cycles[SWEPT_BEAT]] = delay
        error_cycles = [cycles[beat] for beat in errors]
        expected = sum(1 for cycle in error_cycles if cycle < 1)
        line = (f"delay {delay}: SLVERR beats in cycles {error_cycles} of the soft reset, "
                f"ERR_COUNT4 {count}, expected {expected}")
        print(line)
        if count != expected:
            problems.append(line)
    missing = [cycle for cycle in (-1, 0, 1) if cycle not in seen]
    assert not missing, f"no run put the swept beat in cycles {missing}, runs {seen}"
    assert not problems, "\n".join(problems)
