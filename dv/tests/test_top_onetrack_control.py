"""One-track mode under flow control, errors and resets: backpressure, neighbor
timing, sync failure, an empty command queue, resets in mid-traffic."""

import pytest

from test_top_onetrack import (BLOCK_STATUS, CTRL, ERR_COUNT, NBR_ADDR, NBR_IN_TIME,  # noqa: F401
                               PREPARED, SYNC_FAIL, check_sector, check_status,
                               compare_with_model, finish_sectors, known_issue, long_run,
                               nbr_addr, needs_model, needs_units, sector, setup, tb_run)
from tb_run import (APB_CYCLES, FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE, Format, Script,  # noqa: F401
                    prepare_gap_bits, sequence_gap_bits)


@known_issue
@long_run
@needs_units
def test_top_onetrack_llr_backpressure():
    runs = {}
    for name, ready in (("free", ("llr_ready", 0, 0, 0)), ("random", ("llr_ready", 1, 30, 0)),
                        ("periodic", ("llr_ready", 2, 3, 17))):
        s = setup(data_len=1008, snr=18, seed=21)
        s.add(*ready)
        sector(s, 0x51, 1008, first=True)
        finish_sectors(s, 1008 // 16, 1, limit=200000)
        runs[name] = tb_run.run(s, f"onetrack_ready_{name}")

    # Stalls change timing and never values
    reference = [(b.step, b.llrs) for b in runs["free"].llr()]
    for name in ("random", "periodic"):
        tb_run.check_packets(runs[name].llr(), 0x51, 0, 0, 1008)
        assert [(b.step, b.llrs) for b in runs[name].llr()] == reference, name
    if tb_run.model_top() is not None:
        for records in runs.values():
            compare_with_model(records)


@known_issue
@long_run
@needs_units
@pytest.mark.parametrize("latency, in_time", [(4, True), (2500, False)])
def test_top_onetrack_neighbor_timing(latency, in_time):
    s = setup(data_len=512, snr=99, seed=33)
    s.set("axi_lat_min", latency).set("axi_lat_max", latency + 3)
    sector(s, 0x61, 512, first=True)
    finish_sectors(s, 512 // 16, 1, limit=200000)
    records = tb_run.run(s, f"onetrack_nbr_{latency}")
    check_sector(records, 0, 0x61, 512)
    status = tb_run.status_records(records)[0]
    check_status(status, 0x61, 512)
    assert bool(status[0] & NBR_IN_TIME) == in_time

    # The fetch read K's data bits from the address in the command
    ar = list(tb_run._rows(records.folder / "axi_ar.txt"))
    assert ar and int(ar[0][2], 16) == nbr_addr(0x61)
    if tb_run.model_top() is not None:
        compare_with_model(records)


@known_issue
@long_run
@needs_units
def test_top_onetrack_sync_fail():
    s = setup(data_len=256)

    # The media's mark is not the zone's, so the search window runs out
    s.set("sync_pattern", "5c4a")
    sector(s, 0x71, 256, first=True)
    s.idle(400)
    s.set("sync_pattern", "a3b5")
    sector(s, 0x72, 256)
    finish_sectors(s, 256 // 16, 2)
    s.expect(ERR_COUNT[1], 1)
    records = tb_run.run(s, "onetrack_sync_fail")
    assert not [b for b in records.llr() if b.tag == 0x71], "LLRs from a sync-fail sector"
    status = tb_run.status_records(records)
    check_status(status[0], 0x71, 256, sync_fail=True)
    check_status(status[1], 0x72, 256)
    check_sector(records, 1, 0x72, 256)


@known_issue
@long_run
@needs_units
def test_top_onetrack_empty_command_queue():
    s = setup(data_len=256)
    s.write_expect(CTRL, 0x1)
    s.set("nbr_addr", -1)
    s.add("sector")
    s.add("wait_gate", 40000)
    s.idle(100)
    s.expect(ERR_COUNT[0], 1)
    s.expect(BLOCK_STATUS, 0, 0xF << 8)
    sector(s, 0x81, 256, first=True)
    finish_sectors(s, 256 // 16, 1)
    records = tb_run.run(s, "onetrack_cmd_empty")
    assert all(b.tag == 0x81 for b in records.llr())
    check_sector(records, 1, 0x81, 256)


@known_issue
@long_run
@needs_units
def test_top_onetrack_hw_reset_mid_traffic():
    s = setup(data_len=1008)
    s.add("llr_ready", 2, 1, 3)
    sector(s, 0x91, 1008, first=True)
    s.add("wait_llr", 8, 40000)
    s.reset(5)

    # First cycle after reset, then a clean sector with the zone still loaded
    s.expect(BLOCK_STATUS, 0)
    s.expect(CTRL, 0)
    s.add("llr_ready", 0, 0, 0)
    sector(s, 0x92, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1, limit=80000, tag=0x92)
    records = tb_run.run(s, "onetrack_hw_reset")
    after = [b for b in records.llr() if b.tag == 0x92]
    tb_run.check_packets(after, 0x92, 0, 0, 1008)
    check_sector_beats(records, after, 1, 1008)


@known_issue
@long_run
@needs_units
def test_top_onetrack_soft_reset_mid_traffic():
    s = setup(data_len=1008)
    s.add("llr_ready", 2, 1, 3)
    sector(s, 0xA1, 1008, first=True)
    s.add("wait_llr", 8, 40000)
    s.write_expect(CTRL, 0x3)
    s.add("wait_soft_reset", 40000)

    # First cycle after the soft reset: new epoch, queues empty
    s.expect(BLOCK_STATUS, 1 << 2)
    s.add("llr_ready", 0, 0, 0)
    sector(s, 0xA2, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1, limit=80000, tag=0xA2)
    records = tb_run.run(s, "onetrack_soft_reset")

    beats = records.llr()
    before = [b for b in beats if b.tag == 0xA1]
    assert before and before[-1].last == 1, "the interrupted packet was not closed"
    assert before[-1].abort == 1 or before[-1].final == 1
    after = [b for b in beats if b.tag == 0xA2]
    assert all(b.epoch == 1 for b in after)
    tb_run.check_packets(after, 0xA2, 1, 0, 1008)
    check_sector_beats(records, after, 1, 1008)
    status = tb_run.status_records(records)
    assert status and status[0][0] & 0xFF == 0xA2 and (status[0][0] >> 8) & 3 == 1
    if tb_run.model_top() is not None:
        compare_with_model(records, epoch=1)


def check_sector_beats(records, beats, index, data_len):
    llrs = [x for b in sorted(beats, key=lambda b: b.step) for x in b.llrs]
    bits = records.media()[(index, 1)]["bits"]
    errors = tb_run.bit_errors(llrs[:data_len], bits)
    assert not errors, f"sector {index}: {len(errors)} bit errors"


@known_issue
@long_run
@needs_units
def test_top_onetrack_random_initial_state():
    s = setup(data_len=512, snr=99, seed=44)
    sector(s, 0xB1, 512, first=True)
    finish_sectors(s, 512 // 16, 1)
    records = tb_run.run(s, "onetrack_rand_init",
                         plusargs=["verilator+rand+reset+2", "verilator+seed+12345"])
    check_sector(records, 0, 0xB1, 512)


@known_issue
@long_run
@needs_units
def test_top_onetrack_soft_reset_fetch_outstanding():
    # Slow memory so that K's fetch is still open when the soft reset starts,
    # and an a-priori packet arriving during the drain
    s = setup(data_len=1008, seed=45)
    s.set("axi_lat_min", 150).set("axi_lat_max", 200)
    sector(s, 0xC1, 1008, first=True)
    s.add("apr", 0, 0xC1, 0, 1, 0, 0, 20)
    s.set("apr_gap", 50)
    s.write_expect(CTRL, 0x3)
    s.add("wait_soft_reset", 40000)
    s.expect(BLOCK_STATUS, 1 << 2)

    # The next sector must see only its own K
    s.set("axi_lat_min", 4).set("axi_lat_max", 8).set("apr_gap", 0)
    sector(s, 0xC2, 1008, first=True)
    finish_sectors(s, 1008 // 16, 1, limit=80000, tag=0xC2)
    s.idle(2000)
    records = tb_run.run(s, "onetrack_soft_reset_fetch")

    # Every burst's data was taken, none was left hanging
    ar = list(tb_run._rows(records.folder / "axi_ar.txt"))
    r = list(tb_run._rows(records.folder / "axi_r.txt"))
    assert len(r) == sum(int(row[3]) + 1 for row in ar)
    assert len(list(tb_run._rows(records.folder / "apr.txt"))) == 1008 // 16

    after = [b for b in records.llr() if b.tag == 0xC2]
    assert all(b.epoch == 1 for b in after)
    tb_run.check_packets(after, 0xC2, 1, 0, 1008)
    check_sector_beats(records, after, 1, 1008)
    status = tb_run.status_records(records)
    assert status[0][0] & NBR_IN_TIME


@known_issue
@long_run
@needs_units
def test_top_onetrack_neighbor_error_response():
    s = setup(data_len=512, snr=99, seed=46)
    s.add("axi_error", 1)
    sector(s, 0xD1, 512, first=True)
    finish_sectors(s, 512 // 16, 1)
    s.expect(ERR_COUNT[4], 1)
    records = tb_run.run(s, "onetrack_nbr_error")

    # One 128-bit beat of K carries 128 data bits, none of which may add ITI
    status = tb_run.status_records(records)[0]
    check_status(status, 0xD1, 512)
    assert status[3] & 0xFFFF == 128
    r = list(tb_run._rows(records.folder / "axi_r.txt"))
    assert int(r[1][3]) == 2
    tb_run.check_packets(records.llr(), 0xD1, 0, 0, 512)
    if tb_run.model_top() is not None:
        compare_with_model(records)
