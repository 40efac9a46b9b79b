"""Sustained two-track throughput with one global iteration a sector."""

import gc
import os
import random
import shutil
import subprocess
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor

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
POLL_SECONDS = 30

# Minimum sector format of the decoder contract
FORMAT = Format(postamble_len=32)

# Decoder stand-in at the contract's bounds: the first a-priori beat 7,000
# cycles after the last first-pass beat, one two-track beat every second cycle
# (8 LLRs a cycle), and TREADY low late in every first pass for the longest
# stretch a sector allows, fewer cycles than the non-data time (one low ADC
# word between sectors) less 16.
APR_DELAY = 7000
APR_PERIOD = 2
LLR_HOLD = (FORMAT.preamble_len + FORMAT.sync_len + FORMAT.postamble_len) // 4 + 1 - 16 - 1
TRACK_COUNT = 2

# The random decoder answers anywhere up to the bound, sends beats at random
# but never behind 8 LLRs a cycle, and spends up to the same TREADY budget in
# up to four stretches after random beats of each first pass.
RANDOM_APR_GAP = 40
RANDOM_APR_DEADLINE = 2
RANDOM_HOLDS = 4
# The random stand-in skips RANDOM_APR_GAP % of the cycles before an answer's
# first beat as well, so that beat may follow its offer by a few cycles. A run
# of 16 skips comes about once in two million answers. The slack counts skips
# only, and a final-packet hold of the a-priori port comes on top of it.
RANDOM_FIRST_BEAT_SLACK = 16


def tag(index):
    return index & 0xFF


def sector_holds(s, index, decoder, rng):
    """Register the TREADY holds of one sector and return them."""
    if decoder == "bounds":
        beat = tb_run.late_first_pass_beat(DATA_LEN, TRACK_COUNT)
        return [tb_run.hold_llr(s, tag(index), beat, LLR_HOLD, DATA_LEN, TRACK_COUNT)]

    # Split a random budget over beats that have another beat of their window behind them
    budget = rng.randint(0, LLR_HOLD)
    lengths = []
    while budget and len(lengths) < RANDOM_HOLDS:
        length = budget if len(lengths) == RANDOM_HOLDS - 1 else rng.randint(1, budget)
        lengths.append(length)
        budget -= length
    candidates = [beat for beat in range(1, beats(DATA_LEN) + 1)
                  if tb_run.inside_window(beat, DATA_LEN, TRACK_COUNT)]
    places = sorted(rng.sample(candidates, len(lengths)))
    return [tb_run.hold_llr(s, tag(index), beat, length, DATA_LEN, TRACK_COUNT)
            for beat, length in zip(places, lengths)]


def throughput_script(sectors, decoder="bounds", seed=500):
    """The script of a run, the TREADY holds it places and the delay of each
    sector's a-priori answer after its first pass."""
    s = Script().set("seed", seed).set("snr", 99).set("apb_gap", 1)
    tb_run.media_format(s, FORMAT, DATA_LEN)
    tb_run.program_zone(s, ZONES[TWO_TRACKS], tb_run.zone_words(TWO_TRACKS, FORMAT))
    s.set("max_cycles", 12000 * sectors + 200000)

    # Decoder stand-in
    rng = random.Random(seed)
    hold_rng = random.Random(seed + 1)
    if decoder == "bounds":
        s.set("apr_period", APR_PERIOD)
    else:
        s.set("apr_period", 1).set("apr_gap", RANDOM_APR_GAP)
        s.set("apr_deadline", RANDOM_APR_DEADLINE)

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
    holds = sector_holds(s, 0, decoder, hold_rng)

    # Firmware registers each sector's answer before its first pass ends, keeps
    # the command queue topped up and drains the status queue. A pop that
    # waits would hold up the pushes, so records are popped one sector behind
    # what must be there: once sector i's first pass is out, the iteration of
    # sector i - 3 has long completed. The stand-in scans every registered
    # hold at each beat, so each sector's holds are registered one sector
    # ahead rather than all at the start.
    popped = 0
    delays = []
    for index in range(sectors):
        delay = APR_DELAY if decoder == "bounds" else rng.randint(0, APR_DELAY)
        delays.append(delay)
        s.add("apr_answer", index, tag(index), 0, TRACKS, delay, 0, APR_MAGNITUDE)
        if index + 1 < sectors:
            holds += sector_holds(s, index + 1, decoder, hold_rng)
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
    return s, holds, delays


def busy_contexts(records, problems=None):
    """(issue, done) cycles of every window an engine context ran. Faults go
    to problems, or fail at once when no list is given."""
    found = [] if problems is None else problems
    issued, spans = {}, []
    for row in tb_run.trace(records.folder, "engine.txt"):
        cycle, kind, lane, context = int(row[0]), row[1], int(row[2]), int(row[3])
        if kind == "I":
            if (lane, context) in issued:
                found.append(f"context {lane}.{context} issued while busy in cycle {cycle}")
            issued[(lane, context)] = cycle
        elif (lane, context) in issued:
            spans.append((issued.pop((lane, context)), cycle))
        else:
            found.append(f"context {lane}.{context} done in cycle {cycle} without an issue")
    if issued:
        found.append(f"contexts still busy at the end: {sorted(issued)}")
    if problems is None:
        assert not found, "; ".join(found)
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
    for row in tb_run.trace(records.folder, "llr.txt"):
        raw[(int(row[1]), int(row[3]), int(row[4]))] += int(row[11], 16).to_bytes(16, "little")
    return {key: np.frombuffer(bytes(value), dtype=np.int8) for key, value in raw.items()}


def apriori_cycles(records):
    """Cycles of each tag's last first-pass beat and of its first and last
    a-priori beats."""
    last_llr, first_apr, last_apr = {}, {}, {}
    for row in tb_run.trace(records.folder, "llr.txt"):
        if int(row[4]) == 0:
            last_llr[int(row[1])] = int(row[0])
    for row in tb_run.trace(records.folder, "apr.txt"):
        first_apr.setdefault(int(row[1]), int(row[0]))
        last_apr[int(row[1])] = int(row[0])
    return last_llr, first_apr, last_apr


def apriori_delays(records):
    """Cycles from each sector's last first-pass beat to its first a-priori beat."""
    last_llr, first_apr, _ = apriori_cycles(records)
    return {key: first_apr[key] - last_llr[key] for key in first_apr if key in last_llr}


def first_pass_latencies(records):
    """Cycles from the ADC word that carries each sector's last data bit to its
    last first-pass LLR beat, as the latency test measures them."""
    last_bit = {int(row[0]): int(row[3]) + DATA_LEN - 1
                for row in tb_run._rows(records.folder / "media.txt") if int(row[1]) == 1}
    pending = sorted(last_bit.items(), key=lambda item: item[1])
    sampled = {}
    for cycle, position in tb_run.positions(records):
        while pending and position + 3.5 >= pending[0][1]:
            sampled[pending.pop(0)[0]] = cycle
        if not pending:
            break
    last_llr = {}
    for row in tb_run.trace(records.folder, "llr.txt"):
        if int(row[4]) == 0:
            last_llr[int(row[1])] = int(row[0])
    return {index: last_llr[tag(index)] - cycle for index, cycle in sampled.items()
            if tag(index) in last_llr}


def check_apriori(records, sectors, decoder, offers):
    """Each answer's first beat is offered its delay in offers after the
    sector's last first-pass beat, but never before the cycle after it, or
    later where the answer ahead of it is still being sent. The block may
    hold a beat back while its a-priori ring is full, which the interface
    expects only when an iteration meets three-track first passes, and in the
    APR_FINAL_HOLD cycles after every LLR beat with TLAST and final_packet
    set. In these two-track runs every first beat must be taken in the first
    cycle from its offer outside those holds, at the bounds exactly so and
    from the random stand-in after at most its own skips."""
    last_llr, first_apr, _ = apriori_cycles(records)
    delays = apriori_delays(records)
    problems = []
    if len(delays) != sectors:
        problems.append(f"a-priori for {len(delays)} of {sectors} sectors")
    if not delays:
        return problems, "no a-priori beat"
    period = APR_PERIOD if decoder == "bounds" else 1
    slack = 0 if decoder == "bounds" else RANDOM_FIRST_BEAT_SLACK

    # The stand-in queues an answer at the earliest on the edge that takes the
    # last first-pass beat, so a delay under one cycle still offers a cycle later
    releases = {tag(index): last_llr[tag(index)] + max(offers[index], 1)
                for index in range(sectors) if tag(index) in last_llr}
    beats = ((int(row[0]), int(row[1])) for row in tb_run.trace(records.folder, "apr.txt"))
    offered = tb_run.first_beat_offers(beats, releases, period)
    final_beats = tb_run.final_beat_cycles(records.folder)

    late, early, held = [], [], 0
    for index in range(sectors):
        key = tag(index)
        if key not in first_apr or key not in last_llr:
            break
        if key not in offered:
            problems.append(f"tag {key}: offer unknown, an answer without a release came first")
            break
        earliest = tb_run.apriori_ready(offered[key], final_beats)
        latest = tb_run.apriori_ready(offered[key] + slack, final_beats)
        held += earliest != offered[key]
        if first_apr[key] > latest:
            late.append((key, first_apr[key] - offered[key]))
        elif first_apr[key] < earliest:
            early.append((key, first_apr[key] - offered[key]))
    summary = (f"{min(delays.values())} to {max(delays.values())} cycles after the first pass, "
               f"{held} offers in a final-packet hold, {len(late)} sectors taken late")
    if late:
        problems.append(f"{len(late)} answers taken late, (tag, cycles after the offer) "
                        f"{late[:10]}")
    if early:
        problems.append(f"{len(early)} answers taken too early, (tag, cycles after the offer) "
                        f"{early[:10]}")
    return problems, summary


def check_records(records, sectors):
    """Both passes' status records, with no abort, sync failure or overflow."""
    status = tb_run.status_records(records)
    problems = []
    if len(status) != 2 * sectors:
        problems.append(f"{len(status)} status records for {2 * sectors}")
    aborted = [r for r in status if r[0] & ABORT_BITS]
    failed_sync = [r for r in status if r[0] & SYNC_FAIL]
    for what, bad in (("abort", aborted), ("sync failure", failed_sync)):
        if bad:
            problems.append(f"{len(bad)} records with {what}, tags "
                            f"{sorted({r[0] & 0xFF for r in bad})[:10]}, first {bad[0]}")
    overflow = records.reads(OVERFLOW_COUNT)
    if not overflow:
        problems.append("EV_OVERFLOW count not read")
    elif overflow[-1].data & 0xFFFF:
        problems.append(f"EV_OVERFLOW counted {overflow[-1].data & 0xFFFF} times")
    passes = sorted((r[0] & 0xFF, (r[0] >> 10) & 0x3) for r in status)
    wanted = sorted((tag(i), p) for i in range(sectors) for p in (0, 1))
    if passes != wanted:
        missing = sorted(set(wanted) - set(passes))
        extra = sorted(set(passes) - set(wanted))
        problems.append(f"passes of the records: missing {missing[:10]}, unexpected {extra[:10]}")
    summary = (f"{len(status)} records, {len(aborted)} aborted, {len(failed_sync)} sync failures, "
               f"EV_OVERFLOW {overflow[-1].data & 0xFFFF if overflow else 'not read'}")
    return problems, summary


def check_bits(records, sectors):
    """Every LLR of both passes carries its written bit's sign. The media is
    noiseless, and a zero LLR counts as an error. Every pass with an error is
    printed, by sector and track."""
    llrs = stream_llrs(records)
    media = records.media()
    problems, lines = [], []
    totals = defaultdict(int)
    for index in range(sectors):
        for track in range(2):
            bits = np.array(media[(index, track + 1)]["bits"], dtype=np.int8)
            for pass_ in (0, 1):
                got = llrs.get((tag(index), track, pass_), np.zeros(0, np.int8))
                if len(got) != DATA_LEN:
                    problems.append(f"sector {index} T{track} pass {pass_}: {len(got)} LLRs")
                    continue
                wrong = np.flatnonzero((got == 0) | ((got < 0) != (bits == 1)))
                if len(wrong):
                    totals[(track, pass_)] += len(wrong)
                    lines.append(f"sector {index} T{track} pass {pass_}: {len(wrong)} at "
                                 f"{wrong[:8].tolist()}")
    for line in lines:
        print(f"bit errors {line}")
    if lines:
        problems.append(f"bit errors in {len(lines)} passes: {'; '.join(lines[:8])}")
    summary = ", ".join(f"T{track} pass {pass_} {totals[(track, pass_)]}"
                        for track in range(2) for pass_ in (0, 1))
    return problems, f"bit errors {summary}, {len(lines)} passes with an error"


# The model's inputs, and what the block's side of a comparison reads
MODEL_PORTS = ("adc.txt", "apb.txt", "axi_ar.txt", "axi_r.txt", "apr.txt", "clear.txt")
BLOCK_PORTS = ("llr.txt", "afe.txt")
# The testbench flushes every record file at each multiple of this many
# cycles (FLUSH_CYCLES of tb_pkg)
FLUSH_CYCLES = 16384


def cut_recording(folder, last_cycle, target):
    """Copy of the model's inputs and the compared outputs up to a cycle, as a
    recording of its own.

    The model cannot end a recording inside a sector, so the ADC words go on
    for CUT_TAIL cycles with read gate low, which ends the sector in progress
    there as the block would end it. Nothing of the tail is compared. A line
    without its newline is still being written and is left out."""
    target.mkdir(exist_ok=True)
    for name in MODEL_PORTS + BLOCK_PORTS:
        with open(folder / name) as source, open(target / name, "w") as copy:
            for line in source:
                if not line.endswith("\n"):
                    break
                if line.startswith("#"):
                    copy.write(line)
                    continue
                fields = line.split()
                cycle = int(fields[0])
                if cycle <= last_cycle:
                    copy.write(line)
                elif name == "adc.txt" and cycle <= last_cycle + CUT_TAIL:
                    fields[2] = "0"
                    copy.write(" ".join(fields) + "\n")


def same_cut(first, second):
    """Whether two cuts hold the same records. The header lines are left out,
    because a file that is still empty in the testbench's buffer lacks its
    header in a copy made while the run goes."""
    def lines(path):
        with open(path) as handle:
            return [line for line in handle if not line.startswith("#")]
    return all(lines(first / name) == lines(second / name) for name in MODEL_PORTS + BLOCK_PORTS)


def compared_sectors(sectors):
    """Groups of sectors compared with the model, each on its own cut of the
    recording: the first ones and, in a long run, one in the middle."""
    groups = [list(range(min(MODEL_SECTORS, sectors)))]
    if sectors > 2 * MODEL_SECTORS:
        groups.append([sectors // 2])
    return groups


def group_name(group):
    return f"model, sectors {group[0]} to {group[-1]}"


def last_beat(folder, tags):
    """Cycle of the last LLR beat of the tags, and their beat count."""
    last, count = None, 0
    for row in tb_run.trace(folder, "llr.txt"):
        if int(row[1]) in tags:
            last, count = int(row[0]), count + 1
    return last, count


def compare_cut(cut, tags):
    """Every LLR beat of both passes of the tags, and every AFE code and
    status record of the cut, against the model run on the cut. The model
    keeps the beats of the tags only, to save memory."""
    block = tb_run.Records(cut, "")
    got = defaultdict(list)
    last_cycle = 0
    for row in tb_run.trace(cut, "llr.txt"):
        if int(row[1]) in tags:
            beat = [int(x) for x in row[:11]] + [int(row[11], 16)]
            got[tuple(beat[1:6])].append(tuple(beat[1:]))
            last_cycle = beat[0]
    model = tb_run.model_top()
    result = model.run(cut, beat_tags=tags)

    want = defaultdict(list)
    for beat in result.llr:
        data = sum((value & 0xFF) << (8 * i) for i, value in enumerate(beat[10]))
        want[tuple(beat[:5])].append(tuple(beat[:10]) + (data,))
    problems = []
    passes = {(key[0], key[3]) for key in want}
    if passes != {(value, p) for value in tags for p in (0, 1)}:
        problems.append(f"passes of the model's cut recording: {sorted(passes)}")
    if got.keys() != want.keys():
        problems.append(f"passes: block {sorted(got)}, model {sorted(want)}")
    beats = 0
    for key in sorted(want.keys() & got.keys()):
        differ = [index for index, (g, w) in enumerate(zip(got[key], want[key])) if g != w]
        beats += min(len(got[key]), len(want[key]))
        if differ:
            index = differ[0]
            problems.append(f"{key}: {len(differ)} beats differ, first beat {index} block "
                            f"{got[key][index]}, model {want[key][index]}")
        if len(got[key]) != len(want[key]):
            problems.append(f"{key}: block {len(got[key])} beats, model {len(want[key])}")

    reads = [r for r in block.reads() if 0x0080 <= r.addr <= 0x0094]
    got_status = [tuple(r.data for r in reads[i:i + 6]) for i in range(0, len(reads) - 5, 6)]
    if not model.same_records(got_status, result.status, partial=True):
        expected = defaultdict(list)
        for words in result.status:
            expected[model.sector_key(words)].append(tuple(words))
        seen = defaultdict(list)
        for words in got_status:
            seen[model.sector_key(words)].append(words)
        differ = [key for key, value in seen.items() if expected.get(key, [])[:len(value)] != value]
        key = differ[0]
        problems.append(f"status records of {len(differ)} sectors differ, first tag {key & 0xFF} "
                        f"block {seen[key]}, model {expected.get(key, [])[:len(seen[key])]}")
    afe = {cycle: (phase, freq) for cycle, phase, freq in block.afe(tb_run.FIRST_COMPARED_CYCLE)}
    wrong_afe = [cycle for cycle, phase, freq in result.afe
                 if tb_run.FIRST_COMPARED_CYCLE <= cycle <= last_cycle
                 and afe.get(cycle) != (phase, freq)]
    if wrong_afe:
        problems.append(f"AFE codes differ in {len(wrong_afe)} cycles, first {wrong_afe[0]}")
    return problems, f"{beats} beats, {len(got_status)} status records"


class Growing:
    """Complete lines a running simulation has added to a file since the last call."""

    def __init__(self, path):
        self.path, self.offset, self.rest = path, 0, b""

    def lines(self):
        if not self.path.exists():
            return []
        with open(self.path, "rb") as handle:
            handle.seek(self.offset)
            data = handle.read()
        self.offset += len(data)
        *complete, self.rest = (self.rest + data).split(b"\n")
        return [line.decode() for line in complete if line and not line.startswith(b"#")]


def last_written_cycle(path):
    """Cycle of the last complete line of a file, or -1."""
    if not path.exists():
        return -1
    with open(path, "rb") as handle:
        handle.seek(0, 2)
        handle.seek(max(0, handle.tell() - 4096))
        complete = handle.read().split(b"\n")[:-1]
    rows = [line for line in complete[1:] if line and not line.startswith(b"#")]
    return int(rows[-1].split()[0]) if rows else -1


def compare_while_running(folder, groups, simulation, per_sector):
    """Model comparisons of the groups whose beats are all out, made while the
    simulation goes on. The model takes about an hour on the middle sector's
    cut, so it is started as soon as the recording passes that sector.
    Returns {group index: (cut, last cycle, problems, whether it ran)}."""
    llr = Growing(folder / "llr.txt")
    tags = [{tag(index) for index in group} for group in groups]
    counts = [0] * len(groups)
    last = [None] * len(groups)
    done = {}
    release = None
    while not simulation.done() and len(done) < len(groups):
        # Beats are counted only once the ADC record shows the release of reset
        if release is None:
            release = tb_run.release_cycle(folder, missing_ok=True)
        for line in llr.lines() if release is not None else []:
            fields = line.split()
            if int(fields[0]) < release:
                continue
            beat_tag = int(fields[1])
            for number, group_tags in enumerate(tags):
                if beat_tag in group_tags:
                    counts[number] += 1
                    last[number] = int(fields[0])
        for number, group in enumerate(groups):
            if number in done or counts[number] != per_sector * len(group):
                continue
            # Once the ADC record is past a flush, every file holds the lines up to it
            flushed = -(-(last[number] + CUT_TAIL) // FLUSH_CYCLES) * FLUSH_CYCLES
            if last_written_cycle(folder / "adc.txt") <= flushed:
                continue
            cut = folder / f"model_cut_{group[0]}"
            cut_recording(folder, last[number], cut)
            outcome = run_check(f"{group_name(group)} while running",
                                lambda: compare_cut(cut, tags[number]))
            ran = not any(NOT_RUN in problem for problem in outcome)
            done[number] = (cut, last[number], outcome, ran)
            gc.collect()
        time.sleep(POLL_SECONDS)
    return done


def recheck_group(folder, group, early):
    """A comparison made while the run went stands only if the finished
    recording gives the same cut, else the cut is made and compared again."""
    tags = {tag(index) for index in group}
    last_cycle, _ = last_beat(folder, tags)
    if last_cycle is None:
        return ["no LLR beat of the sectors"], "not compared"
    final = folder / f"model_cut_{group[0]}_final"
    cut_recording(folder, last_cycle, final)
    try:
        if (early is not None and early[3] and early[1] == last_cycle
                and same_cut(early[0], final)):
            return early[2], "same cut as the comparison made while running"
        return compare_cut(final, tags)
    finally:
        shutil.rmtree(final)


NOT_RUN = "did not run"


def run_check(name, check):
    """Runs one check and prints its outcome. Returns the problems, where an
    exception of the check counts as one, because a check that cannot run
    fails."""
    try:
        problems, summary = check()
    except Exception as error:  # noqa: BLE001
        problems, summary = [f"{NOT_RUN}: {error!r}"], "not run"
    print(f"{name}: {'passed' if not problems else 'failed'}, {summary}", flush=True)
    for problem in problems:
        print(f"{name}: {problem}", flush=True)
    return [f"{name}: {problem}" for problem in problems]


def run_throughput(sectors, decoder, name, target=True):
    """One run, every check of it made and printed before the failures are
    raised together. A short run fills and drains the engines in a large part
    of its time, so its occupancy is not held to the target."""
    folder = tb_run.RUNS / name
    script, holds, offers = throughput_script(sectors, decoder)
    groups = compared_sectors(sectors)
    failures = []

    if os.environ.get("SBR_TB_RECORDED") == "1":
        return check_throughput(tb_run.Records(folder, ""), sectors, decoder, holds, offers,
                                groups, {}, [], target)
    # The simulation goes on in a thread while the model compares the groups
    # whose sectors are out. Stale files would pass for this run's.
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("*.txt"):
        old.unlink()
    with ThreadPoolExecutor(max_workers=1) as pool:
        simulation = pool.submit(tb_run.run, script, name, timeout=8 * 3600,
                                 plusargs=("trace_engines",), trace=False)
        try:
            early = compare_while_running(folder, groups, simulation, 2 * beats(DATA_LEN))
        except Exception as error:  # noqa: BLE001
            print(f"comparisons while running: stopped, {error!r}", flush=True)
            early = {}
        try:
            records = simulation.result()
        except (AssertionError, RuntimeError, subprocess.TimeoutExpired) as error:
            failures.append(f"simulation: {str(error)[-2000:]}")
            print(f"simulation: failed, {str(error)[-2000:]}", flush=True)
            records = tb_run.Records(folder, "")
    return check_throughput(records, sectors, decoder, holds, offers, groups, early, failures,
                            target)


def check_throughput(records, sectors, decoder, holds, offers, groups, early, failures, target):
    folder = records.folder

    def check_occupancy():
        problems = []
        figure = occupancy(busy_contexts(records, problems))
        print(f"throughput {sectors} sectors, decoder {decoder}: engine occupancy "
              f"{100 * figure:.1f} %", flush=True)
        if target and figure < OCCUPANCY_TARGET:
            problems.append(f"{100 * figure:.1f} % under the target")
        return problems, f"{100 * figure:.1f} %"

    failures += run_check("occupancy", check_occupancy)
    try:
        latencies = first_pass_latencies(records)
        print(f"first pass: last LLR {min(latencies.values())} to {max(latencies.values())} "
              f"cycles after the last data sample", flush=True)
    except (OSError, ValueError, KeyError) as error:
        print(f"first pass: latency not measured, {error!r}", flush=True)
    failures += run_check("a-priori", lambda: check_apriori(records, sectors, decoder, offers))
    failures += run_check("records", lambda: check_records(records, sectors))
    failures += run_check("TREADY holds", lambda: tb_run.hold_problems(folder, holds))
    failures += run_check("bits", lambda: check_bits(records, sectors))

    for number, group in enumerate(groups):
        failures += run_check(f"{group_name(group)} on the finished recording",
                              lambda: recheck_group(folder, group, early.get(number)))

    assert not failures, "; ".join(failures)
    return records


@pytest.mark.long
def test_top_throughput_short():
    run_throughput(SHORT_SECTORS, "bounds", f"throughput_{SHORT_SECTORS}", target=False)


@pytest.mark.long
def test_top_throughput_short_random():
    run_throughput(SHORT_SECTORS, "random", f"throughput_{SHORT_SECTORS}_random", target=False)


@pytest.mark.long
def test_top_throughput_twotrack_iteration():
    run_throughput(SECTORS, "bounds", f"throughput_{SECTORS}")


@pytest.mark.long
def test_top_throughput_random_decoder():
    run_throughput(SECTORS, "random", f"throughput_{SECTORS}_random")
