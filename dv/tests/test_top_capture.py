"""Diagnostic capture at the top level, against the testbench's own recording."""

import pytest

from test_top_onetrack import compare_with_model, lay_sector, long_run, tb_run
from tb_run import Format, Script
from tb_regs import (BLOCK_STATUS, CAPTURE, CAPTURE_ADDR_HI, CAPTURE_ADDR_LO, CAPTURE_BEATS,
                     CAPTURE_CFG, CAPTURE_STATUS, CAPTURE_WRITTEN, CTRL, CTRL_CAPTURE_ENABLE,
                     CTRL_ENABLE, NBR_ENABLE, STATUS_LEVEL)

SOFT_RESET = 0x2

BUSY, DONE, OVERRUN, ABORTED, VALID = (1 << bit for bit in range(5))
SOURCE_ADC, SOURCE_FE, SOURCE_EQ = 0, 1, 2
FE_LATENCY = 7
EQ_LATENCY = 14
FE_BITS = 10
BEAT_BYTES = 16
BURST_BEATS = 16
OUTSTANDING = 4
FIFO_BEATS = 64
CAPTURE_ID = 1
AXI_SIZE_16 = 4
AXI_INCR = 1
AXI_CACHE_RESET = 0x3
AXI_PROT_RESET = 0x0
STEP_BIAS = 64

# Capture fields of the status record, which the register block adds
CAPTURE_DONE = 1 << 22
CAPTURE_ERROR = 1 << 23
CAPTURE_OVERRUN = 1 << 27
CAPTURE_ERRORS_SHIFT = 16
CAPTURE_FIELDS = (CAPTURE_DONE | CAPTURE_ERROR | CAPTURE_OVERRUN, 0, 0, 0, 0,
                  0xFF << CAPTURE_ERRORS_SHIFT)
# The model leaves the capture fields at zero, and the tests check them from
# the write channels
WITHOUT_CAPTURE = tuple(~mask & 0xFFFFFFFF for mask in CAPTURE_FIELDS)

# Windows are placed in a region of their own, away from the neighbor sectors
CAPTURE_BASE = 0x9_0000_0000
DATA_LEN = 1008


def setup(modes=(0,), seed=7, snr=99):
    """Hardware reset and zone m programmed for mode m, for each mode used."""
    s = Script().set("seed", seed).set("snr", snr).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), DATA_LEN)
    for mode in modes:
        tb_run.program_zone(s, mode, tb_run.zone_words(mode))
    return s


def program_capture(s, address, beats, source, track=0, start=0):
    s.write_expect(CAPTURE_ADDR_LO, address & 0xFFFFFFFF)
    s.write_expect(CAPTURE_ADDR_HI, address >> 32)
    s.write_expect(CAPTURE_BEATS, beats)
    s.write_expect(CAPTURE_CFG, source | track << 4 | (start & 0xFFFF) << 16)


def captured_sector(s, tag, mode=0, first=True):
    lay_sector(s, tag, DATA_LEN, first=first, mode=mode, zone=mode, flags=NBR_ENABLE | CAPTURE,
               ctrl=CTRL_ENABLE | CTRL_CAPTURE_ENABLE)


def finish(s, beats, limit=40000):
    """Wait for the LLRs, read and pop the record as soon as it is queued,
    then wait for the capture and read its registers."""
    s.add("wait_gate", 40000)
    s.add("wait_llr", beats, limit)
    s.poll(BLOCK_STATUS, STATUS_LEVEL, 1 << 8)
    tb_run.read_status(s, 1)
    s.poll(CAPTURE_STATUS, DONE, DONE, reads=4000)
    s.read(CAPTURE_STATUS)
    s.read(CAPTURE_WRITTEN)


# Expected bytes, from the recorded ports and the sequencer's steps

def table(records, name):
    return [[int(value) for value in row] for row in tb_run.trace(records.folder, name)]


def sync_pulses(records):
    """(cycle, step) of every sync pulse. The front-end word of cycle c then
    carries step + 4 (c - cycle) in lane 0, before and after the pulse alike."""
    return [(row[0], row[11]) for row in table(records, "seq.txt") if row[7]]


def word_bytes(source, track, row):
    if source == SOURCE_ADC:
        return bytes(value & 0xFF for value in row[4:16])
    if source == SOURCE_FE:
        packed = sum((value & ((1 << FE_BITS) - 1)) << (FE_BITS * index)
                     for index, value in enumerate(row[2:14]))
        return packed.to_bytes(15, "little")
    return b"".join((value & 0xFFFF).to_bytes(2, "little") for value in row[3 + 4 * track:
                                                                          7 + 4 * track])


def expected_bytes(records, source, track, start, length, sector=0):
    """The byte stream of a window: the word holding step 64 + start and every
    word after it, packed as the capture packs them."""
    pulse_cycle, pulse_step = sync_pulses(records)[sector]
    target = STEP_BIAS + start
    fe_cycle = pulse_cycle + (target - pulse_step) // 4
    name, first = {SOURCE_ADC: ("adc.txt", fe_cycle - FE_LATENCY),
                   SOURCE_FE: ("fe.txt", fe_cycle),
                   SOURCE_EQ: ("eq.txt", fe_cycle + EQ_LATENCY)}[source]
    stream = bytearray()
    for row in table(records, name):
        if row[0] >= first:
            stream += word_bytes(source, track, row)
        if len(stream) >= length:
            break
    assert len(stream) >= length, f"recording ends {length - len(stream)} bytes short"
    return bytes(stream[:length])


# The write channels as the memory saw them

def write_bursts(records):
    """Bursts in AW order with their W beats and B response."""
    aw = list(tb_run.trace(records.folder, "axi_aw.txt"))
    w = list(tb_run.trace(records.folder, "axi_w.txt"))
    b = list(tb_run.trace(records.folder, "axi_b.txt"))
    bursts = []
    beats = iter(w)
    for index, row in enumerate(aw):
        # Older recordings end at the burst type, without AWCACHE, AWPROT and
        # the cycle AWVALID rose
        extra = [int(value) for value in row[6:9]] if len(row) > 8 else [None, None, int(row[0])]
        burst = {"cycle": int(row[0]), "id": int(row[1]), "addr": int(row[2], 16),
                 "len": int(row[3]), "size": int(row[4]), "burst": int(row[5]),
                 "cache": extra[0], "prot": extra[1], "valid_from": extra[2],
                 "beats": [], "b_cycle": None, "resp": None}
        for _ in range(burst["len"] + 1):
            beat = next(beats, None)
            if beat is None:
                break
            burst["beats"].append((int(beat[0]), int(beat[1], 16), int(beat[2], 16),
                                   int(beat[3])))
        if index < len(b):
            burst["b_cycle"], burst["resp"] = int(b[index][0]), int(b[index][2])
        bursts.append(burst)
    return bursts


def check_bursts(bursts, address, beats, whole=True):
    """Attributes, the 4 KB rule and the outstanding limit. A whole window has
    exactly its planned bursts. A window cut short has a prefix of them, whose
    last one may be shorter."""
    plan = tb_run.planned_bursts(address, beats, BURST_BEATS)
    got = [(burst["addr"], burst["len"]) for burst in bursts]
    if whole:
        assert got == plan, f"bursts {got}, planned {plan}"
    else:
        assert len(got) <= len(plan)
        assert got[:-1] == plan[:len(got) - 1], f"bursts {got}, planned {plan}"
        if got:
            last_addr, last_len = got[-1]
            assert last_addr == plan[len(got) - 1][0] and last_len <= plan[len(got) - 1][1]
    for burst in bursts:
        assert (burst["id"], burst["size"], burst["burst"]) == (CAPTURE_ID, AXI_SIZE_16, AXI_INCR)
        if burst["cache"] is not None:
            assert (burst["cache"], burst["prot"]) == (AXI_CACHE_RESET, AXI_PROT_RESET)
        assert len(burst["beats"]) == burst["len"] + 1, f"burst at {burst['addr']:x} incomplete"
        assert [beat[3] for beat in burst["beats"]] == [0] * burst["len"] + [1]
        assert burst["b_cycle"] is not None, f"no response for the burst at {burst['addr']:x}"

    # A burst is in flight from the cycle AWVALID rises to its B handshake. A
    # response ends one burst before another can start in the same cycle.
    events = sorted([(burst["valid_from"], 1) for burst in bursts]
                    + [(burst["b_cycle"], -1) for burst in bursts])
    in_flight = most = 0
    for _, change in events:
        in_flight += change
        most = max(most, in_flight)
    assert most <= OUTSTANDING, f"{most} bursts in flight"
    return most


def check_memory(bursts, address, expected, written):
    """The first `written` beats of the window hold the expected bytes, and no
    other beat was written with a strobe."""
    strobed = {}
    for burst in bursts:
        for number, (cycle, data, strb, _) in enumerate(burst["beats"]):
            beat_addr = burst["addr"] + BEAT_BYTES * number
            if strb:
                assert strb == 0xFFFF, f"WSTRB {strb:04x} at {beat_addr:x}, cycle {cycle}"
                strobed[beat_addr] = data
    wanted = {address + BEAT_BYTES * k: int.from_bytes(expected[BEAT_BYTES * k:
                                                                BEAT_BYTES * (k + 1)], "little")
              for k in range(written)}
    assert sorted(strobed) == sorted(wanted), "beats written outside the window's first " \
        f"{written}: {sorted(set(strobed) ^ set(wanted))[:4]}"
    for k in range(written):
        beat_addr = address + BEAT_BYTES * k
        assert strobed[beat_addr] == wanted[beat_addr], (
            f"beat {k}: memory {strobed[beat_addr]:032x}, recording {wanted[beat_addr]:032x}")


def register_pairs(records):
    """(CAPTURE_STATUS, CAPTURE_WRITTEN) for every read of CAPTURE_WRITTEN,
    with the status read just before it."""
    pairs, status = [], None
    for access in records.reads():
        if access.addr == CAPTURE_STATUS:
            status = access.data
        elif access.addr == CAPTURE_WRITTEN:
            pairs.append((status, access.data))
    return pairs


def register_reads(records):
    return register_pairs(records)[-1]


def check_capture_status(value, tag, epoch=0, overrun=False, aborted=False, errors=0):
    wanted = (DONE | VALID | (OVERRUN if overrun else 0) | (ABORTED if aborted else 0)
              | errors << 8 | tag << 16 | epoch << 24)
    assert value == wanted, f"CAPTURE_STATUS {value:08x}, expected {wanted:08x}"


def check_record_fields(records, record, bursts, overrun=False, errors=0):
    """Capture fields of the sector's record. The record is queued after the
    pass's last LLR beat has left, and the capture is done only after its last
    response, so the order of the two decides capture_done where it is clear."""
    last_llr = max(beat.cycle for beat in records.llr())
    last_response = max((burst["b_cycle"] for burst in bursts), default=0)
    read = next(access.cycle for access in records.reads() if access.addr == 0x0080)
    if last_response + 4 < last_llr:
        done = True
    elif last_response > read:
        done = False
    else:
        pytest.fail(f"capture ended at cycle {last_response}, too close to the record "
                    f"(last LLR {last_llr}) to tell capture_done")
    word0, word5 = record[0], record[5]
    assert bool(word0 & CAPTURE_DONE) == done, f"capture_done in {word0:08x}"
    if done:
        assert bool(word0 & CAPTURE_OVERRUN) == overrun, f"capture_overrun in {word0:08x}"
        assert bool(word0 & CAPTURE_ERROR) == bool(errors), f"capture_error in {word0:08x}"
        assert (word5 >> CAPTURE_ERRORS_SHIFT) & 0xFF == min(errors, 255)


SOURCES = {
    # source, track, mode, start, beats, address
    "adc": (SOURCE_ADC, 0, 0, -72, 40, CAPTURE_BASE + 0x100),
    "fe": (SOURCE_FE, 0, 0, -100, 40, CAPTURE_BASE + 0x1000),
    "eq0": (SOURCE_EQ, 0, 0, -156, 40, CAPTURE_BASE + 0x2000),
    "eq1": (SOURCE_EQ, 1, 1, 0, 24, CAPTURE_BASE + 0x3000),
    "eq2": (SOURCE_EQ, 2, 2, 300, 24, CAPTURE_BASE + 0x4000),
}


@pytest.mark.parametrize("name", [pytest.param(name, marks=() if name == "eq0" else long_run)
                                  for name in SOURCES])
def test_top_capture_source(name):
    source, track, mode, start, beats, address = SOURCES[name]
    tag = 0x50 + list(SOURCES).index(name)
    s = setup(modes=(mode,))
    program_capture(s, address, beats, source, track, start)
    captured_sector(s, tag, mode)
    finish(s, (mode + 1) * DATA_LEN // 16)
    records = tb_run.run(s, f"capture_{name}")

    # The front-end and equalizer words come from the block's own wiring, so
    # that recording must first agree with the model unit by unit
    if source != SOURCE_ADC:
        differences = tb_run.unit_differences(records)
        assert not differences, tb_run.describe_differences(records)
    bursts = write_bursts(records)
    check_bursts(bursts, address, beats)
    expected = expected_bytes(records, source, track, start, beats * BEAT_BYTES)
    check_memory(bursts, address, expected, beats)
    status, written = register_reads(records)
    check_capture_status(status, tag)
    assert written == beats
    record = tb_run.status_records(records)[0]
    check_record_fields(records, record, bursts)
    if mode == 0:
        compare_with_model(records, status_mask=WITHOUT_CAPTURE)


@long_run
def test_top_capture_page_crossing():
    # 300 beats from 16 bytes below a 4 KB boundary: one beat, then 16-beat
    # bursts up to the next boundary 256 beats later, then the rest. B
    # responses come back late enough for the bursts to pile up.
    address = CAPTURE_BASE + 0x5FF0
    beats = 300
    s = setup()
    program_capture(s, address, beats, SOURCE_ADC, start=-72)
    captured_sector(s, 0x61)
    finish(s, DATA_LEN // 16)
    records = tb_run.run(s, "capture_page_crossing")

    bursts = write_bursts(records)
    check_bursts(bursts, address, beats)
    assert [burst["len"] + 1 for burst in bursts[:2]] == [1, 16]
    check_memory(bursts, address, expected_bytes(records, SOURCE_ADC, 0, -72,
                                                 beats * BEAT_BYTES), beats)
    status, written = register_reads(records)
    check_capture_status(status, 0x61)
    assert written == beats
    check_record_fields(records, tb_run.status_records(records)[0], bursts)
    compare_with_model(records, status_mask=WITHOUT_CAPTURE)


def hold_writes(s, cycles):
    """AWREADY and WREADY low for `cycles` cycles from the arming of the
    capture. The memory's ready knob also holds ARREADY, which is safe here
    because K is fetched before the mark."""
    s.poll(CAPTURE_STATUS, BUSY, BUSY, reads=1000)
    s.set("axi_ready", 0)
    s.idle(cycles)
    s.set("axi_ready", 100)


def armed_cycle(records):
    return next(int(row[1]) for row in tb_run.trace(records.folder, "sector.txt")
                if row[0] == "S")


@pytest.mark.parametrize("stall, overrun", [pytest.param(60, False, marks=long_run),
                                            pytest.param(600, True, marks=long_run)])
def test_top_capture_backpressure(stall, overrun):
    # ADC words fill the 64-beat FIFO in about 85 cycles
    address = CAPTURE_BASE + 0x7000
    beats = 160
    tag = 0x62 if overrun else 0x63
    s = setup()
    program_capture(s, address, beats, SOURCE_ADC, start=-72)
    captured_sector(s, tag)
    hold_writes(s, stall)
    finish(s, DATA_LEN // 16)
    records = tb_run.run(s, f"capture_stall{stall}")

    bursts = write_bursts(records)
    assert bursts[0]["cycle"] >= armed_cycle(records) + stall, "the stall missed the capture"
    status, written = register_reads(records)

    # The FIFO is full after 64 beats and the first burst's first beat waits
    # in the W register, so 65 are kept
    if overrun:
        assert written == FIFO_BEATS + 1, f"{written} beats written after an overrun"
    else:
        assert written == beats
    check_bursts(bursts, address, beats, whole=not overrun)
    check_memory(bursts, address, expected_bytes(records, SOURCE_ADC, 0, -72,
                                                 written * BEAT_BYTES), written)
    check_capture_status(status, tag, overrun=overrun)
    check_record_fields(records, tb_run.status_records(records)[0], bursts, overrun=overrun)

    # The sample path never waits for the capture
    compare_with_model(records, status_mask=WITHOUT_CAPTURE)


@long_run
def test_top_capture_soft_reset_mid_burst():
    # The memory takes half the beats it is offered, so bursts stay open for
    # a while and the FIFO fills slowly enough to outlast the 100 cycles
    address = CAPTURE_BASE + 0x8000
    beats = 400
    s = setup()
    program_capture(s, address, beats, SOURCE_ADC, start=-72)
    captured_sector(s, 0x64)
    s.poll(CAPTURE_STATUS, BUSY, BUSY, reads=1000)
    s.set("axi_ready", 50)
    s.idle(100)
    s.write_expect(CTRL, CTRL_ENABLE | CTRL_CAPTURE_ENABLE | SOFT_RESET)
    s.add("wait_soft_reset", 20000)
    s.set("axi_ready", 100)
    s.poll(CAPTURE_STATUS, DONE, DONE, reads=100)
    s.read(CAPTURE_STATUS)
    s.read(CAPTURE_WRITTEN)

    # The next capture starts afresh in the new epoch
    second = CAPTURE_BASE + 0x9000
    program_capture(s, second, 24, SOURCE_FE, start=-100)
    captured_sector(s, 0x65)
    finish(s, DATA_LEN // 16)
    records = tb_run.run(s, "capture_soft_reset")

    reset = next(access.cycle for access in records.apb()
                 if access.write and access.addr == CTRL and access.data & SOFT_RESET)
    bursts = write_bursts(records)
    first = [burst for burst in bursts if burst["addr"] < second]
    later = [burst for burst in bursts if burst["addr"] >= second]
    assert any(burst["beats"] and burst["beats"][0][0] <= reset < burst["beats"][-1][0]
               for burst in first), "no burst was open at the soft reset"
    check_bursts(first, address, beats, whole=False)
    assert sum(burst["cycle"] > reset for burst in first) <= 1, "new burst in the drain"

    # Only a beat already presented when the drain began keeps its strobes
    after = [beat for burst in first for beat in burst["beats"] if beat[0] > reset]
    assert all(strb == 0 and data == 0 for _, data, strb, _ in after[1:]), \
        "beats after the soft reset carry data"
    (status, written), (second_status, second_written) = register_pairs(records)
    strobed = sum(1 for burst in first for beat in burst["beats"] if beat[2])
    assert written == strobed < beats
    check_memory(first, address, expected_bytes(records, SOURCE_ADC, 0, -72,
                                                written * BEAT_BYTES), written)
    check_capture_status(status, 0x64, aborted=True)

    # Second capture, in epoch 1
    check_bursts(later, second, 24)
    check_memory(later, second, expected_bytes(records, SOURCE_FE, 0, -100, 24 * BEAT_BYTES,
                                               sector=1), 24)
    check_capture_status(second_status, 0x65, epoch=1)
    assert second_written == 24


@long_run
def test_top_capture_arming():
    # A capture command with capture_enable clear is not captured. The next
    # one is, with a window long enough to be busy through the sector after
    # it, whose capture command is then ignored. A window of no beats ends at
    # once without a write.
    long_window = CAPTURE_BASE + 0xA000
    s = setup()
    program_capture(s, CAPTURE_BASE + 0x9F00, 8, SOURCE_FE, start=0)
    lay_sector(s, 0x66, DATA_LEN, first=True, flags=NBR_ENABLE | CAPTURE, ctrl=CTRL_ENABLE)
    s.add("wait_gate", 40000)
    program_capture(s, long_window, 1500, SOURCE_ADC, start=0)
    captured_sector(s, 0x67, first=False)
    s.add("wait_gate", 40000)

    # The address and length may change under a running capture, but
    # CAPTURE_CFG must not be written
    s.write_expect(CAPTURE_ADDR_LO, (CAPTURE_BASE + 0x9E00) & 0xFFFFFFFF)
    s.write_expect(CAPTURE_BEATS, 8)
    captured_sector(s, 0x68, first=False)
    s.add("wait_gate", 40000)
    s.read(CAPTURE_STATUS)
    s.poll(CAPTURE_STATUS, DONE, DONE, reads=4000)
    s.write_expect(CAPTURE_BEATS, 0)
    captured_sector(s, 0x69, first=False)
    s.add("wait_gate", 40000)
    s.add("wait_llr", 4 * DATA_LEN // 16, 40000)
    s.idle(100)
    s.read(CAPTURE_STATUS)
    s.read(CAPTURE_WRITTEN)
    tb_run.read_status(s, 4)
    records = tb_run.run(s, "capture_arming", timeout=1800)

    bursts = write_bursts(records)
    assert all(long_window <= burst["addr"] < long_window + 1500 * BEAT_BYTES
               for burst in bursts), "a capture other than the long one wrote"
    check_bursts(bursts, long_window, 1500)
    check_memory(bursts, long_window,
                 expected_bytes(records, SOURCE_ADC, 0, 0, 1500 * BEAT_BYTES, sector=1), 1500)

    # Busy with sector 0x67 while sector 0x68 passed, then the empty window
    busy = [a.data for a in records.reads() if a.addr == CAPTURE_STATUS][0]
    assert busy & BUSY and (busy >> 16) & 0xFF == 0x67, f"CAPTURE_STATUS {busy:08x}"
    status, written = register_reads(records)
    check_capture_status(status, 0x69)
    assert written == 0

    # Only the captured sectors' records carry capture fields
    records_by_tag = {r[0] & 0xFF: r for r in tb_run.status_records(records)}
    for tag in (0x66, 0x68):
        assert not records_by_tag[tag][0] & CAPTURE_FIELDS[0], f"{records_by_tag[tag][0]:08x}"
    compare_with_model(records, status_mask=WITHOUT_CAPTURE)


@long_run
def test_top_capture_write_error():
    # The second burst's response is SLVERR. The capture goes on, counts it,
    # and counts that burst's beats as written.
    address = CAPTURE_BASE + 0xB000
    beats = 64
    s = setup()
    s.add("axi_write_error", 1)
    program_capture(s, address, beats, SOURCE_ADC, start=-72)
    captured_sector(s, 0x6A)
    finish(s, DATA_LEN // 16)
    records = tb_run.run(s, "capture_write_error")

    bursts = write_bursts(records)
    check_bursts(bursts, address, beats)
    errors = sum(1 for burst in bursts if burst["resp"])
    assert errors == 1 and bursts[1]["resp"], "the memory did not answer the second burst " \
        "with an error"
    check_memory(bursts, address, expected_bytes(records, SOURCE_ADC, 0, -72,
                                                 beats * BEAT_BYTES), beats)
    status, written = register_reads(records)
    check_capture_status(status, 0x6A, errors=errors)
    assert written == beats
    check_record_fields(records, tb_run.status_records(records)[0], bursts, errors=errors)
    compare_with_model(records, status_mask=WITHOUT_CAPTURE)


@long_run
def test_top_capture_outstanding():
    # Responses come back 80 cycles after each burst, while a burst's beats
    # are packed every 21 cycles, so without the limit about five bursts
    # would be in flight. The capture must stop at four, and the FIFO fills
    # by less than 0.1 beats a cycle, which a 200-beat window never overruns.
    address = CAPTURE_BASE + 0xC000
    beats = 200
    s = setup()
    s.set("axi_b_delay", 80)
    program_capture(s, address, beats, SOURCE_ADC, start=-72)
    captured_sector(s, 0x6B)
    finish(s, DATA_LEN // 16)
    records = tb_run.run(s, "capture_outstanding")

    bursts = write_bursts(records)
    assert check_bursts(bursts, address, beats) == OUTSTANDING
    status, written = register_reads(records)
    check_capture_status(status, 0x6B)
    assert written == beats
    check_memory(bursts, address, expected_bytes(records, SOURCE_ADC, 0, -72,
                                                 beats * BEAT_BYTES), beats)
    compare_with_model(records, status_mask=WITHOUT_CAPTURE)
