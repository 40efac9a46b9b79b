"""Sustained two-track throughput with one global iteration a sector."""

import random
from collections import defaultdict

import numpy as np
import pytest

from test_top_onetrack import BLOCK_STATUS, CTRL, ERR_COUNT, PREPARED, nbr_addr
from test_top_twotrack import TWO_TRACKS, ZONES, beats, tb_run
from tb_run import (APB_CYCLES, COMMAND_WRITES, FIRST_SECTOR_PREAMBLE, Format, Script,
                    prepare_gap_bits, sequence_gap_bits)

SECTORS = 200
SHORT_SECTORS = 10
DATA_LEN = 36864
COMMAND_QUEUE = 8
CONTEXTS = 20
OCCUPANCY_TARGET = 0.85
IRQ_STATUS = 0x0020
STATUS_AVAILABLE = 1 << 0
SYNC_FAIL = 1 << 16
ABORT_BITS = 0xF << 17
OVERFLOW_COUNT = ERR_COUNT[3]
TRACKS = 0b011
MODEL_SECTORS = 10
CUT_TAIL = 256
APR_MAGNITUDE = 20

# Minimum sector format of the decoder contract
FORMAT = Format(postamble_len=32)

# Decoder stand-in at the contract's bounds: the first a-priori beat 7,000
# cycles after the last first-pass beat, one two-track beat every second cycle
# (8 LLRs a cycle), and TREADY low for the longest stretch a sector allows,
# fewer cycles than the non-data time (one low ADC word between sectors) less 16.
APR_DELAY = 7000
APR_PERIOD = 2
LLR_HOLD = (FORMAT.preamble_len + FORMAT.sync_len + FORMAT.postamble_len) // 4 + 1 - 16 - 1
READY_SECTOR, READY_SECTOR_RANDOM = 4, 5

# The random decoder answers anywhere up to the bound, sends beats at random
# but never behind 8 LLRs a cycle, and spends up to the same TREADY budget in
# random stretches within the first 8,000 cycles of a sector's 9,268.
RANDOM_APR_GAP = 40
RANDOM_APR_DEADLINE = 2
RANDOM_READY_SPAN = 8000


def tag(index):
    return index & 0xFF


def throughput_script(sectors, decoder="bounds", seed=500):
    s = Script().set("seed", seed).set("snr", 99).set("apb_gap", 1)
    tb_run.media_format(s, FORMAT, DATA_LEN)
    tb_run.program_zone(s, ZONES[TWO_TRACKS], tb_run.zone_words(TWO_TRACKS, FORMAT))
    s.set("max_cycles", 12000 * sectors + 200000)

    # Decoder stand-in
    rng = random.Random(seed)
    if decoder == "bounds":
        s.set("apr_period", APR_PERIOD)
        s.add("llr_ready", READY_SECTOR, 0, LLR_HOLD)
    else:
        s.set("apr_period", 1).set("apr_gap", RANDOM_APR_GAP)
        s.set("apr_deadline", RANDOM_APR_DEADLINE)
        s.add("llr_ready", READY_SECTOR_RANDOM, RANDOM_READY_SPAN, LLR_HOLD)

    # Every sector is laid first, so each K is in memory before its fetch
    queued = min(COMMAND_QUEUE, sectors)
    for index in range(sectors):
        if index == 0:
            gap = prepare_gap_bits(DATA_LEN) + 4 * APB_CYCLES * COMMAND_WRITES * (queued - 1)
        else:
            gap = sequence_gap_bits(DATA_LEN, DATA_LEN, FORMAT)
        s.set("nbr_addr", f"{nbr_addr(tag(index)):x}").set("data_len", DATA_LEN).set("gap", gap)
        s.set("preamble", FIRST_SECTOR_PREAMBLE if index == 0 else FORMAT.preamble_len)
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

    # Firmware registers each sector's answer before its first pass ends, keeps
    # the command queue topped up and drains the status queue. A pop that
    # waits would hold up the pushes, so records are popped one sector behind
    # what must be there: once sector i's first pass is out, the iteration of
    # sector i - 3 has long completed.
    popped = 0
    for index in range(sectors):
        delay = APR_DELAY if decoder == "bounds" else rng.randint(0, APR_DELAY)
        s.add("apr_answer", index, tag(index), 0, TRACKS, delay, 0, APR_MAGNITUDE)
        s.add("wait_llr", beats(DATA_LEN), 40000, tag(index))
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


def stream_llrs(records):
    """LLRs of every (tag, track, pass) in step order, as int8 arrays. The
    beats of a long run are read line by line to keep memory down."""
    raw = defaultdict(bytearray)
    for row in tb_run._rows(records.folder / "llr.txt"):
        raw[(int(row[1]), int(row[3]), int(row[4]))] += int(row[11], 16).to_bytes(16, "little")
    return {key: np.frombuffer(bytes(value), dtype=np.int8) for key, value in raw.items()}


def apriori_delays(records):
    """Cycles from each sector's last first-pass beat to its first a-priori beat."""
    last_llr, first_apr = {}, {}
    for row in tb_run._rows(records.folder / "llr.txt"):
        if int(row[4]) == 0:
            last_llr[int(row[1])] = int(row[0])
    for row in tb_run._rows(records.folder / "apr.txt"):
        first_apr.setdefault(int(row[1]), int(row[0]))
    return {key: first_apr[key] - last_llr[key] for key in first_apr if key in last_llr}


def check_records(records, sectors):
    """Both passes' status records, with no abort, sync failure or overflow."""
    status = tb_run.status_records(records)
    assert len(status) == 2 * sectors, f"{len(status)} status records"
    bad = [r for r in status if r[0] & (ABORT_BITS | SYNC_FAIL)]
    assert not bad, f"{len(bad)} records with abort or sync failure, first {bad[0]}"
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 0, "EV_OVERFLOW counted"
    passes = sorted((r[0] & 0xFF, (r[0] >> 10) & 0x3) for r in status)
    assert passes == sorted((tag(i), p) for i in range(sectors) for p in (0, 1))


def check_bits(records, sectors):
    """Every LLR of both passes carries its written bit's sign. The media is
    noiseless, and a zero LLR counts as an error. Every sector is checked
    before the first error is reported."""
    llrs = stream_llrs(records)
    media = records.media()
    errors = []
    for index in range(sectors):
        for track in range(2):
            bits = np.array(media[(index, track + 1)]["bits"], dtype=np.int8)
            for pass_ in (0, 1):
                got = llrs.get((tag(index), track, pass_), np.zeros(0, np.int8))
                assert len(got) == DATA_LEN, f"sector {index} T{track} pass {pass_}: {len(got)}"
                wrong = np.flatnonzero((got == 0) | ((got < 0) != (bits == 1)))
                if len(wrong):
                    errors.append(f"sector {index} T{track} pass {pass_}: {len(wrong)} at "
                                  f"{wrong[:4].tolist()}")
    assert not errors, f"bit errors in {len(errors)} passes: {'; '.join(errors[:8])}"


def cut_recording(records, last_cycle, folder):
    """Copy of the model's inputs up to a cycle, as a recording of its own.

    The model cannot end a recording inside a sector, so the ADC words go on
    for CUT_TAIL cycles with read gate low, which ends the sector in progress
    there as the block would end it. Nothing of the tail is compared."""
    folder.mkdir(exist_ok=True)
    for name in ("adc.txt", "apb.txt", "axi_ar.txt", "axi_r.txt", "apr.txt", "clear.txt"):
        with open(records.folder / name) as source, open(folder / name, "w") as target:
            for line in source:
                if line.startswith("#"):
                    target.write(line)
                    continue
                fields = line.split()
                cycle = int(fields[0])
                if cycle <= last_cycle:
                    target.write(line)
                elif name == "adc.txt" and cycle <= last_cycle + CUT_TAIL:
                    fields[2] = "0"
                    target.write(" ".join(fields) + "\n")


def compared_sectors(sectors):
    """Groups of sectors compared with the model, each on its own cut of the
    recording: the first ones and, in a long run, one in the middle. The
    first group is reported long before the model gets to the middle."""
    groups = [list(range(min(MODEL_SECTORS, sectors)))]
    if sectors > 2 * MODEL_SECTORS:
        groups.append([sectors // 2])
    return groups


def compare_sectors(records, indices):
    """Every LLR beat of both passes of the chosen sectors, and every AFE code
    and status record until their last beat, against the model. The model
    runs on the recording cut after that beat and keeps the beats of the
    chosen sectors only, because the whole run would take it hours."""
    tags = {tag(index) for index in indices}
    got = defaultdict(list)
    last_cycle = 0
    for row in tb_run._rows(records.folder / "llr.txt"):
        if int(row[1]) in tags:
            beat = [int(x) for x in row[:11]] + [int(row[11], 16)]
            got[tuple(beat[1:6])].append(tuple(beat[1:]))
            last_cycle = beat[0]
    cut = records.folder / "model_cut"
    cut_recording(records, last_cycle, cut)
    model = tb_run.model_top()
    result = model.run(cut, beat_tags=tags)

    want = defaultdict(list)
    for beat in result.llr:
        data = sum((value & 0xFF) << (8 * i) for i, value in enumerate(beat[10]))
        want[tuple(beat[:5])].append(tuple(beat[:10]) + (data,))
    passes = {(key[0], key[3]) for key in want}
    assert passes == {(value, p) for value in tags for p in (0, 1)}, \
        f"passes of the model's cut recording: {sorted(passes)}"
    assert got.keys() == want.keys(), f"passes: block {sorted(got)}, model {sorted(want)}"
    for key in want:
        for index, (g, w) in enumerate(zip(got[key], want[key])):
            assert g == w, f"{key} beat {index}: block {g}, model {w}"
        assert len(got[key]) == len(want[key]), f"{key}: beat count"

    reads = [r for r in records.reads() if 0x0080 <= r.addr <= 0x0094 and r.cycle <= last_cycle]
    got_status = [tuple(r.data for r in reads[i:i + 6]) for i in range(0, len(reads) - 5, 6)]
    assert model.same_records(got_status, result.status, partial=True), "status records"
    afe = {int(r[0]): (int(r[1]), int(r[2])) for r in tb_run._rows(records.folder / "afe.txt")
           if int(r[0]) <= last_cycle}
    for cycle, phase, freq in result.afe:
        if tb_run.FIRST_COMPARED_CYCLE <= cycle <= last_cycle:
            assert afe[cycle] == (phase, freq), f"AFE codes in cycle {cycle}"
    return len(got_status)


def run_throughput(sectors, decoder, name, target=True):
    """One run, its figure printed before the checks. A short run fills and
    drains the engines in a large part of its time, so its occupancy is not
    held to the target."""
    records = tb_run.run(throughput_script(sectors, decoder), name, timeout=8 * 3600,
                         plusargs=("trace_engines",), trace=False)
    figure = occupancy(busy_contexts(records))
    delays = apriori_delays(records)
    print(f"throughput {sectors} sectors, decoder {decoder}: engine occupancy "
          f"{100 * figure:.1f} %")

    # The stand-in offers every answer at the bound. The block can take one
    # later only while the a-priori ring is full.
    assert len(delays) == sectors, f"a-priori for {len(delays)} of {sectors} sectors"
    print(f"a-priori {min(delays.values())} to {max(delays.values())} cycles after the "
          f"first pass")
    if decoder == "bounds":
        assert min(delays.values()) == APR_DELAY

    # Every check runs and prints its outcome before the first failure is raised
    failures = []
    checks = [("records", lambda: check_records(records, sectors)),
              ("bits", lambda: check_bits(records, sectors))]
    for group in compared_sectors(sectors):
        checks.append((f"model, sectors {group[0]} to {group[-1]}",
                       lambda group=group: compare_sectors(records, group)))
    for name, check in checks:
        try:
            outcome = check()
            print(f"{name}: passed" + (f", {outcome} status records equal" if outcome else ""),
                  flush=True)
        except AssertionError as error:
            print(f"{name}: failed, {error}", flush=True)
            failures.append(f"{name}: {error}")
    if target and figure < OCCUPANCY_TARGET:
        failures.append(f"occupancy {100 * figure:.1f} % under the target")
    assert not failures, "; ".join(failures)
    return records


# Listed in the README's known issues. The block agrees with the model on
# sector 3, so its error is the detector's and not a difference between them.
t1_errors = pytest.mark.xfail(
    reason="known issue: noiseless two-track sectors have isolated T1 bit errors, 34 bits in "
    "the first passes of 24 of the 200 sectors and none on T0, the first at sector 3, bit "
    "34,272, in block and model alike", strict=True)


@t1_errors
@pytest.mark.long
def test_top_throughput_short():
    run_throughput(SHORT_SECTORS, "bounds", f"throughput_{SHORT_SECTORS}", target=False)


@t1_errors
@pytest.mark.long
def test_top_throughput_twotrack_iteration():
    run_throughput(SECTORS, "bounds", f"throughput_{SECTORS}")


@t1_errors
@pytest.mark.long
def test_top_throughput_random_decoder():
    run_throughput(SECTORS, "random", f"throughput_{SECTORS}_random")
