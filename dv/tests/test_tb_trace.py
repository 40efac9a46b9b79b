"""Trace readers of the top-level tests against records taken before reset is released."""

import sys

import pytest

from conftest import ROOT

sys.path.insert(0, str(ROOT / "dv" / "tb"))
import tb_run  # noqa: E402
from sbr_model import records as model_records  # noqa: E402
from tb_run import Script  # noqa: E402
from test_top_capture import armed_cycle  # noqa: E402
from test_top_decoder import overflow_cycles  # noqa: E402

# The testbench's opening reset: i_rst_n is recorded low in cycles 0 to 8
RELEASE = 9
LAST_CYCLE = 2000
TAG, STRAY_TAG = 0x21, 0x5C
START_CYCLE, END_CYCLE = 400, 1700
BEAT_CYCLE = 900
APR_CYCLE = 1200
AR_CYCLE, R_CYCLE = 300, 306
CLEAR_CYCLE = 1800

# Records of what the block did, each with its cycle in the CYCLE_FIELD column
EVENT_TRACES = ("llr.txt", "llr_wait.txt", "apr.txt", "apr_wait.txt", "apb.txt", "axi_ar.txt",
                "axi_r.txt", "axi_aw.txt", "axi_w.txt", "axi_b.txt", "sector.txt", "write.txt",
                "clear.txt")
IDLE_SEEDS = range(1, 9)


def write(folder, name, header, lines):
    with open(folder / name, "w") as handle:
        handle.write(f"# {header}\n")
        for line in lines:
            handle.write(line + "\n")


def llr_line(cycle, tag, last=0):
    return f"{cycle} {tag} 0 0 0 0 64 1 0 1 {last} {0x7F:032x}"


def end_line(cycle, overflow):
    return f"E {cycle} 0 1072 0 0 0 {overflow} 0 4 4 4 2 2 2 0 0 0 0 0 0"


def recording(folder, resets=((0, RELEASE - 1),)):
    """A made-up run of one sector whose cycle-0 record of every trace looks
    like an event, as random initial state can make it: a handshake on every
    port, a start and an overflowed end of another tag, a clear."""
    adc = []
    for cycle in range(LAST_CYCLE):
        low = any(first <= cycle <= last for first, last in resets)
        adc.append(f"{cycle} {0 if low else 1} 0 0" + " 0" * 12)
    write(folder, "adc.txt", "cycle rst_n read_gate servo_gate s0..s11", adc)
    write(folder, "afe.txt", "cycle phase freq",
          [f"{cycle} {17 if cycle == 0 else 0} {-40 if cycle == 0 else 0}"
           for cycle in range(LAST_CYCLE)])
    write(folder, "sector.txt", "S cycle slot tag epoch ..., E cycle slot end_step ...",
          [f"S 0 3 {STRAY_TAG} 2 1 9 9 9 5 5", end_line(0, 1),
           f"S {START_CYCLE} 0 {TAG} 0 1 4 4 4 0 0", end_line(END_CYCLE, 0)])
    write(folder, "llr.txt", "cycle tag epoch track pass iteration step first abort final "
          "tlast data", [llr_line(0, STRAY_TAG, 1), llr_line(BEAT_CYCLE, TAG, 1)])
    write(folder, "llr_wait.txt", "first last tag pass", [f"0 0 {STRAY_TAG} 0"])
    write(folder, "apr.txt", "cycle tag epoch track step tlast data retry",
          [f"0 {STRAY_TAG} 1 0 0 1 {0:032x} 0", f"{APR_CYCLE} {TAG} 0 0 0 1 {0:032x} 0"])
    write(folder, "apb.txt", "cycle W/R addr data strb slverr",
          ["0 W 0050 00000001 f 0", "20 W 0000 00000001 f 0"])
    write(folder, "axi_ar.txt", "cycle id addr len size burst",
          ["0 1 0000000000001000 3 4 1", f"{AR_CYCLE} 1 0000000000002000 0 4 1"])
    write(folder, "axi_r.txt", "cycle id data resp last",
          [f"0 1 {0:032x} 0 1", f"{R_CYCLE} 1 {0:032x} 0 1"])
    write(folder, "clear.txt", "cycle", ["0", str(CLEAR_CYCLE)])
    write(folder, "write.txt", "cycle slot step erase z0..z11",
          ["0 3 64 0" + " 0" * 12, f"{START_CYCLE + 1} 0 64 0" + " 0" * 12])
    return tb_run.Records(folder, "")


def every_row(records, name):
    """A trace read whole, as the readers took it before they left out the
    cycles ahead of the release."""
    return list(tb_run._rows(records.folder / name))


def test_release_from_the_reset_trace(tmp_path):
    records = recording(tmp_path)
    assert tb_run.release_cycle(records.folder) == RELEASE

    # A later reset leaves the first release where it was
    (tmp_path / "again").mkdir()
    again = recording(tmp_path / "again", resets=((0, RELEASE - 1), (1000, 1004)))
    assert tb_run.release_cycle(again.folder) == RELEASE


def test_no_release_is_an_error(tmp_path):
    with pytest.raises(ValueError, match="i_rst_n"):
        list(tb_run.trace(tmp_path, "llr.txt"))
    recording(tmp_path, resets=((0, LAST_CYCLE),))
    with pytest.raises(ValueError, match="i_rst_n"):
        tb_run.release_cycle(tmp_path)
    assert tb_run.release_cycle(tmp_path, missing_ok=True) is None


def test_capture_armed_cycle(tmp_path):
    records = recording(tmp_path)
    old = next(int(row[1]) for row in every_row(records, "sector.txt") if row[0] == "S")
    assert old == 0
    assert armed_cycle(records) == START_CYCLE


def test_decoder_overflow_cycles(tmp_path):
    records = recording(tmp_path)
    old = {int(row[1]) - 1 for row in every_row(records, "sector.txt")
           if row[0] == "E" and int(row[7])}
    assert old == {-1}
    assert overflow_cycles(records) == set()


def test_start_cycles(tmp_path):
    records = recording(tmp_path)
    old = {int(row[3]): int(row[1]) for row in every_row(records, "sector.txt") if row[0] == "S"}
    assert old == {STRAY_TAG: 0, TAG: START_CYCLE}
    assert tb_run.start_cycles(records) == {TAG: START_CYCLE}


def test_llr_beats_and_packets(tmp_path):
    records = recording(tmp_path)
    assert [int(row[1]) for row in every_row(records, "llr.txt")] == [STRAY_TAG, TAG]
    assert [(beat.cycle, beat.tag) for beat in records.llr()] == [(BEAT_CYCLE, TAG)]
    groups, left_open = tb_run.packets(records.llr())
    assert list(groups) == [(TAG, 0, 0, 0, 0)] and not left_open
    assert tb_run.llr_waits(records.folder) == []


def test_port_records(tmp_path):
    records = recording(tmp_path)
    assert [access.cycle for access in records.apb()] == [20]
    assert [cycle for cycle, _, _ in records.afe()] == list(range(RELEASE, LAST_CYCLE))
    assert [int(row[0]) for row in tb_run.trace(records.folder, "apr.txt")] == [APR_CYCLE]
    assert [int(row[0]) for row in tb_run.trace(records.folder, "write.txt")] == \
        [START_CYCLE + 1]


def test_model_inputs(tmp_path):
    """The model takes the register writes, K's fetch, the a-priori beats and
    the clears from the release on, and the ADC record whole."""
    recording(tmp_path)
    loaded = model_records.load(tmp_path)
    assert [int(row[0]) for row in loaded.apb] == [20]
    assert [int(row[0]) for row in loaded.axi_ar] == [AR_CYCLE]
    assert [int(row[0]) for row in loaded.axi_r] == [R_CYCLE]
    assert [int(row[0]) for row in loaded.apr] == [APR_CYCLE]
    assert loaded.clear == [CLEAR_CYCLE]
    assert len(loaded.adc) == LAST_CYCLE and loaded.adc[0][0] == 0


def test_model_comparisons_keep_the_reset_cycles(tmp_path):
    """The unit-boundary comparisons start at cycle 1, where reset has acted
    and the model has the reset values."""
    records = recording(tmp_path)
    cycles = [cycle for cycle, _, _ in records.afe(tb_run.FIRST_COMPARED_CYCLE)]
    assert cycles == list(range(1, LAST_CYCLE))
    rows = tb_run.trace(records.folder, "sector.txt", tb_run.FIRST_COMPARED_CYCLE)
    assert [int(row[1]) for row in rows] == [START_CYCLE, END_CYCLE]


def test_records_in_a_later_reset_are_kept(tmp_path):
    """Only the opening reset follows random state. A beat recorded in the
    first cycle of a later reset was sent before it and is read."""
    recording(tmp_path, resets=((0, RELEASE - 1), (BEAT_CYCLE, BEAT_CYCLE + 4)))
    records = tb_run.Records(tmp_path, "")
    assert [beat.cycle for beat in records.llr()] == [BEAT_CYCLE]


def test_top_idle_run_from_random_state():
    """The block idles after the opening reset, so a reader must find no
    event. We take the first seed whose cycle-0 record holds one on some
    trace, so the case is met on a real recording."""
    for seed in IDLE_SEEDS:
        records = tb_run.run(Script().idle(200), "trace_idle", seed=seed)
        stray = {}
        for name in EVENT_TRACES:
            column = model_records.CYCLE_FIELD.get(name, 0)
            rows = [row for row in every_row(records, name) if int(row[column]) == 0]
            if rows:
                stray[name] = rows
        if stray:
            break
    assert stray, f"no event in the cycle-0 record of seeds {IDLE_SEEDS[0]} to {IDLE_SEEDS[-1]}"

    assert tb_run.release_cycle(records.folder) == RELEASE
    for name in EVENT_TRACES:
        assert list(tb_run.trace(records.folder, name)) == [], \
            f"seed {seed}: {name} read with cycle-0 records {stray.get(name)}"
    assert tb_run.start_cycles(records) == {}
    assert overflow_cycles(records) == set()
    with pytest.raises(StopIteration):
        armed_cycle(records)
