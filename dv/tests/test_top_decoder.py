"""The decoder contract end to end: the stand-in at, just past and far past its
bounds, the margins past them, a random decoder inside them, backpressure and a
soft reset during an iteration, and a-priori beats that no pass waits for."""

from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from contextlib import contextmanager

import pytest

from test_top_onetrack import nbr_addr
from test_top_twotrack import (PASS_FIRST, PASS_ITER, RUN_TIMEOUT, TWO_TRACKS, ZONES,
                               back_to_back, beats, check_signs, check_status, check_with_model,
                               model_decisions, sector, setup, tb_run)
from tb_run import FIRST_SECTOR_PREAMBLE, Format
from tb_regs import (ABORT_BITS, ABORT_OVERFLOW, APR_DISCARD, BLOCK_STATUS, CTRL, IRQ_STATUS,
                     OVERFLOW_COUNT, PREPARED, STATUS_AVAILABLE)

APR_WRITTEN, APR_WRONG, APR_ZERO, APR_RANDOM = range(4)
BOTH_TRACKS = 0x3
TRACK_COUNT = TWO_TRACKS + 1

# Contract bounds. The script sees a sector's last first-pass beat a cycle or
# two after it leaves, so the stand-in waits a few cycles less than 7,000.
APR_BOUND = 7000
APR_AT_BOUND = 6995
# One two-track beat every second cycle is 8 LLRs a cycle
APR_PERIOD_AT_BOUND = 2
# Two ADC words of low read gate between the tests' back-to-back sectors
GATE_LOW_WORDS = 2

FULL_SECTOR = 36864
FULL_SECTORS = 3
# Beyond the bounds: a-priori 5,000 cycles late, at half the rate, or TREADY
# held low for 3,000 cycles just before the first sector's last first-pass
# beats. Each leaves the first sector's segments in the buffer long past the
# point where the third sector needs them (sample buffer document, buffer
# size and the decoder contract), so the third sector must overflow. A hold
# earlier in the sector does not do it, because the retirement slots catch up
# before the sector ends.
PAST_BOUNDS = {
    "late": dict(delay=APR_BOUND + 5000, period=APR_PERIOD_AT_BOUND, hold=0),
    "slow": dict(delay=APR_AT_BOUND, period=2 * APR_PERIOD_AT_BOUND, hold=0),
    "tready": dict(delay=APR_AT_BOUND, period=APR_PERIOD_AT_BOUND, hold=3000),
}
OVERFLOWING = 2

ALLOWANCE = tb_run.tready_allowance(gate_low_bits=4 * GATE_LOW_WORDS)
MARGIN_SEARCH_HIGH = 1536
HOLD_SEARCH_HIGH = 3000
MARGIN_RESOLUTION = 1
APRIORI_LATE = 450
SEGMENT_STEPS = 2048
# Overflow flag in the sequencer's end record, after cycle, slot and end step
END_OVERFLOW = 6

long_run = pytest.mark.long


def tag_of(index):
    return 0x10 + index


# Where each sector's TREADY hold starts: after which of its own beats (first
# pass and iteration counted together) and the pass that beat belongs to
HOLD_PLACES = {
    "first_pass_end": (tb_run.late_first_pass_beat(FULL_SECTOR, TRACK_COUNT), PASS_FIRST),
    "iteration_middle": (beats(FULL_SECTOR) + beats(FULL_SECTOR) // 2, PASS_ITER),
}


def lay_full_sectors(s, count):
    """Lay count 4 KB sectors back to back, push their commands and start. The
    script goes on at once, so the decoder can answer each sector as its first
    pass leaves."""
    tb_run.lay_sectors(s, [(FULL_SECTOR, nbr_addr(tag_of(index))) for index in range(count)])
    for index in range(count):
        tb_run.push_command(s, tag_of(index), FULL_SECTOR, mode=TWO_TRACKS,
                            zone=ZONES[TWO_TRACKS], iterations=1,
                            nbr_addr=nbr_addr(tag_of(index)))
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)


def pop_records(s, count):
    """Pop count status records as they come. A record that never comes fails
    the poll, so a hang shows as a failed run."""
    for _ in range(count):
        s.poll(IRQ_STATUS, STATUS_AVAILABLE, STATUS_AVAILABLE, reads=20000)
        tb_run.read_status(s, 1)


def passes_of(status):
    return sorted((r[0] & 0xFF, (r[0] >> 10) & 3) for r in status)


def check_pass_packets(records, tag, data_len, pass_, iteration):
    for track in range(2):
        tb_run.check_packets(records.llr(), tag, 0, track, data_len, pass_, iteration)


def check_overflowed_packets(records, tag, end_step):
    """An overflowed sector's first pass: the windows whose core starts below the
    end step, in order, the last one of each track with abort and final set."""
    windows = [w for w in tb_run.core_windows(FULL_SECTOR)
               if w[0] + tb_run.STEP_BIAS < end_step]
    assert windows, f"end step {end_step} leaves no window"
    groups, left_open = tb_run.packets(records.llr())
    for track in range(2):
        key = (tag, 0, track, PASS_FIRST, 0)
        assert key not in left_open, f"packet of {key} without TLAST"
        got = groups.get(key, [])
        assert len(got) == len(windows), f"{len(got)} packets of T{track}, {len(windows)} windows"
        for index, (packet, (first, last)) in enumerate(zip(got, windows)):
            assert [b.step for b in packet] == list(range(first, last + 1, 16))
            closing = index == len(windows) - 1
            assert all(b.abort == closing and b.final == closing for b in packet), \
                f"abort and final flags of T{track} window {index}"


def compare_tags(records, result, tags):
    """LLR beats and status records of some sectors against the model. Records
    are compared as a set, because the model only estimates when an iteration
    pass completes and so may queue a long sector's records in another order
    than the block."""
    got, want = defaultdict(list), defaultdict(list)
    for b in records.llr():
        if b.tag in tags:
            got[(b.tag, b.epoch, b.track, b.pass_, b.iteration)].append(
                (b.tag, b.epoch, b.track, b.pass_, b.iteration, b.step, b.first, b.abort,
                 b.final, b.last, list(b.llrs)))
    for beat in result.llr:
        if beat[0] in tags:
            want[tuple(beat[:5])].append(tuple(beat[:10]) + (list(beat[10]),))
    assert got.keys() == want.keys()
    for key in want:
        assert len(got[key]) == len(want[key]), \
            f"{key}: {len(got[key])} beats, model {len(want[key])}"
        for index, (g, w) in enumerate(zip(got[key], want[key])):
            assert g == w, f"{key} beat {index}: block {g}, model {w}"
    block = sorted(r for r in tb_run.status_records(records) if r[0] & 0xFF in tags)
    model = sorted(tuple(r) for r in result.status if r[0] & 0xFF in tags)
    assert block == model


# Three 4 KB two-track sectors with one iteration each, back to back, are the
# case the 7,000-cycle bound is derived for


@long_run
def test_top_decoder_at_bounds():
    """The decoder answers every sector 7,000 cycles after its last first-pass
    LLR, at 8 LLRs a cycle, and holds TREADY low for the whole allowance once a
    sector, late in its first pass with a beat waiting. Nothing overflows,
    every pass completes and every beat is the model's. Signs are checked
    against the model's decisions, not the written bits, because the answers
    carry random a-priori that the iteration need not overrule. The written
    bits of a 4 KB two-track sector are checked in
    test_top_twotrack_4k_noiseless."""
    hold_beat, pass_ = HOLD_PLACES["first_pass_end"]
    tags = [tag_of(i) for i in range(FULL_SECTORS)]
    s = setup(data_len=FULL_SECTOR, snr=99, seed=600)
    s.set("max_cycles", 200000).set("apr_period", APR_PERIOD_AT_BOUND)
    lay_full_sectors(s, FULL_SECTORS)
    for tag in tags:
        tb_run.hold_llr(s, tag, hold_beat, ALLOWANCE, FULL_SECTOR, TRACK_COUNT)
    for index, tag in enumerate(tags):
        s.add("wait_llr", beats(FULL_SECTOR), 40000, tag)
        s.add("apr", index, tag, 0, BOTH_TRACKS, APR_AT_BOUND, APR_RANDOM, 60)
    s.add("wait_llr", 2 * FULL_SECTORS * beats(FULL_SECTOR), 60000)
    s.idle(200)
    tb_run.read_status(s, 2 * FULL_SECTORS)
    s.read(OVERFLOW_COUNT).read(APR_DISCARD)
    records = tb_run.run(s, "decoder_at_bounds", timeout=3 * RUN_TIMEOUT)

    assert gate_low_runs(records) == [GATE_LOW_WORDS] * (FULL_SECTORS - 1)
    check_holds(records, tags, hold_beat, ALLOWANCE, pass_)
    status = tb_run.status_records(records)
    assert passes_of(status) == sorted((tag_of(i), p) for i in range(FULL_SECTORS)
                                       for p in (PASS_FIRST, PASS_ITER))
    assert not [r for r in status if r[0] & ABORT_BITS], "abort bit in a status record"
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 0, "EV_OVERFLOW counted"
    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == 0, "a-priori beat discarded"
    for index in range(FULL_SECTORS):
        check_pass_packets(records, tag_of(index), FULL_SECTOR, PASS_FIRST, 0)
        check_pass_packets(records, tag_of(index), FULL_SECTOR, PASS_ITER, 1)
    check_full_model(records, {tag_of(i) for i in range(FULL_SECTORS)})


@long_run
@pytest.mark.parametrize("bound", list(PAST_BOUNDS))
def test_top_decoder_past_bound(bound):
    """Past a bound the third sector overflows. It is aborted with its overflow
    bit, sends the windows it has and runs no iteration, and its a-priori beats
    are discarded. The first two sectors finish both passes as the model has
    them, and the block does not hang."""
    knobs = PAST_BOUNDS[bound]
    s = setup(data_len=FULL_SECTOR, snr=99, seed=610)
    s.set("max_cycles", 300000).set("apr_period", knobs["period"])
    lay_full_sectors(s, FULL_SECTORS)
    holds = []
    if knobs["hold"]:
        holds.append(tb_run.hold_llr(s, tag_of(0), HOLD_PLACES["first_pass_end"][0],
                                     knobs["hold"], FULL_SECTOR, TRACK_COUNT))
    for index in range(FULL_SECTORS - 1):
        s.add("wait_llr", beats(FULL_SECTOR), 60000, tag_of(index))
        s.add("apr", index, tag_of(index), 0, BOTH_TRACKS, knobs["delay"], APR_RANDOM, 60)
    s.add("wait_gate", 60000)
    s.add("apr", OVERFLOWING, tag_of(OVERFLOWING), 0, BOTH_TRACKS, 16, APR_RANDOM, 60)
    pop_records(s, 2 * FULL_SECTORS - 1)
    s.idle(2 * beats(FULL_SECTOR) * knobs["period"] + 500)
    s.read(OVERFLOW_COUNT).read(APR_DISCARD).read(IRQ_STATUS)
    records = tb_run.run(s, f"decoder_past_{bound}", timeout=4 * RUN_TIMEOUT)

    if holds:
        tb_run.check_llr_holds(records, holds)
    status = tb_run.status_records(records)
    passes = sorted((tag_of(i), p) for i in range(FULL_SECTORS - 1)
                    for p in (PASS_FIRST, PASS_ITER)) + [(tag_of(OVERFLOWING), PASS_FIRST)]
    assert passes_of(status) == sorted(passes)
    overflowed = [r for r in status if r[0] & ABORT_OVERFLOW]
    assert [r[0] & 0xFF for r in overflowed] == [tag_of(OVERFLOWING)]
    assert not [r for r in status if r[0] & ABORT_BITS and r not in overflowed]
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 1
    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == beats(FULL_SECTOR)
    assert not records.reads(IRQ_STATUS)[-1].data & STATUS_AVAILABLE, "records left over"
    assert not [b for b in records.llr()
                if b.tag == tag_of(OVERFLOWING) and b.pass_ != PASS_FIRST]

    end_step = overflowed[0][1] & 0xFFFF
    check_overflowed_packets(records, tag_of(OVERFLOWING), end_step)
    for index in range(FULL_SECTORS - 1):
        check_pass_packets(records, tag_of(index), FULL_SECTOR, PASS_FIRST, 0)
        check_pass_packets(records, tag_of(index), FULL_SECTOR, PASS_ITER, 1)
    # The model does not see the overflow, so the third sector is left out
    tags = {tag_of(i) for i in range(FULL_SECTORS - 1)}
    with model_decisions() as decisions:
        result = tb_run.model_top().run(records.folder)
    compare_tags(records, result, tags)
    check_signs(records, decisions, lambda beat: beat.tag in tags)


# The same three sectors with the decoder exactly at the bounds. Each sector's
# TREADY hold starts right after one of its own beats, and each answer is timed
# from the sector's last first-pass beat, so both land on the cycle the test
# names in every run.


def gate_low_runs(records):
    """Lengths of the low read-gate stretches between sectors, in ADC words."""
    gate = [row[2] for row in records.adc()]
    first = gate.index(1)
    last = len(gate) - 1 - gate[::-1].index(1)
    runs, length = [], 0
    for value in gate[first:last + 1]:
        if value:
            if length:
                runs.append(length)
            length = 0
        else:
            length += 1
    return runs


def check_holds(records, tags, hold_beat, hold, pass_):
    """Every sector's hold started right after its own beat number hold_beat,
    a beat of the given pass. No beat was taken while TREADY was low, a beat
    waited on it through every cycle of the hold (llr_wait.txt), and one went
    in the first cycle TREADY was high again."""
    holds = [tb_run.LlrHold(tag, hold_beat, hold) for tag in tags]
    tb_run.check_llr_holds(records, holds)
    for held, start, _, waited in tb_run.hold_outcomes(records.folder, holds):
        assert waited == hold, \
            f"tag {held.tag:#x}: a beat waited in {waited} of {hold} cycles from {start}"
    llr = records.llr()
    for tag in tags:
        held = [b for b in llr if b.tag == tag][hold_beat - 1]
        assert held.pass_ == pass_, f"tag {tag:#x}: hold after a beat of pass {held.pass_}"
        rise = held.cycle + 1 + hold
        after = next(b for b in llr if b.cycle >= rise)
        assert after.cycle == rise, f"tag {tag:#x}: no beat waiting when TREADY rose at {rise}"


def bounds_script(seed, count, apr_delays, hold=0, hold_beat=0):
    """count 4 KB sectors back to back, each answered apr_delays[index] cycles
    after its last first-pass beat at 8 LLRs a cycle, with TREADY low for hold
    cycles after each sector's own beat number hold_beat."""
    s = setup(data_len=FULL_SECTOR, snr=99, seed=seed)
    s.set("max_cycles", 100000 * count).set("apr_period", APR_PERIOD_AT_BOUND)
    lay_full_sectors(s, count)
    for index in range(count):
        if hold:
            tb_run.hold_llr(s, tag_of(index), hold_beat, hold, FULL_SECTOR, TRACK_COUNT)
        s.add("apr_answer", index, tag_of(index), 0, BOTH_TRACKS, apr_delays[index],
              APR_RANDOM, 60)
    return s


def check_clean(records, tags):
    """Both passes of every tag complete, no abort, nothing overflowed or
    discarded, and the packets follow the window tiling."""
    status = tb_run.status_records(records)
    assert passes_of(status) == sorted((tag, p) for tag in tags for p in (PASS_FIRST, PASS_ITER))
    assert not [r for r in status if r[0] & ABORT_BITS], "abort bit in a status record"
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 0, "EV_OVERFLOW counted"
    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == 0, "a-priori beat discarded"
    for tag in tags:
        check_pass_packets(records, tag, FULL_SECTOR, PASS_FIRST, 0)
        check_pass_packets(records, tag, FULL_SECTOR, PASS_ITER, 1)


def check_apriori_delays(records, tags, delays):
    """The first a-priori beat of each tag is offered exactly its delay after
    the tag's last first-pass beat, or later where the answer ahead of it is
    still being sent (tb_run.first_beat_offers). It is taken in the cycle
    offered, or, when that cycle lies in the a-priori TREADY hold after an LLR
    beat with TLAST and final_packet set, in the first cycle after the hold."""
    llr = records.llr()
    releases = {tag: max(b.cycle for b in llr if b.tag == tag and b.pass_ == PASS_FIRST) + delay
                for tag, delay in zip(tags, delays)}
    apr = [(int(row[0]), int(row[1])) for row in tb_run.trace(records.folder, "apr.txt")]
    offers = tb_run.first_beat_offers(apr, releases, APR_PERIOD_AT_BOUND)
    final_beats = [b.cycle for b in llr if b.last and b.final]
    for tag in tags:
        assert tag in offers, f"tag {tag:#x}: no a-priori beat, or an unknown answer ahead of it"
        first = next(cycle for cycle, apr_tag in apr if apr_tag == tag)
        due = tb_run.apriori_ready(offers[tag], final_beats)
        assert first == due, \
            f"tag {tag:#x}: a-priori offered in {offers[tag]}, due in {due}, taken in {first}"


def check_full_model(records, tags):
    with model_decisions() as decisions:
        result = tb_run.model_top().run(records.folder)
    compare_tags(records, result, tags)
    afe = {c: (p, f) for c, p, f in records.afe(tb_run.FIRST_COMPARED_CYCLE)}
    for cycle, phase, freq in result.afe:
        if cycle >= tb_run.FIRST_COMPARED_CYCLE:
            assert afe[cycle] == (phase, freq), f"AFE codes in cycle {cycle}"
    check_signs(records, decisions)


@long_run
@pytest.mark.parametrize("place", list(HOLD_PLACES))
def test_top_decoder_whole_allowance(place):
    """TREADY low for exactly the whole allowance once a sector, late in its
    first pass or in the middle of its iteration, with every answer exactly at
    the a-priori bound. Nothing overflows and every beat is the model's."""
    hold_beat, pass_ = HOLD_PLACES[place]
    s = bounds_script(660, FULL_SECTORS, [APR_BOUND] * FULL_SECTORS, ALLOWANCE, hold_beat)
    s.add("wait_llr", 2 * FULL_SECTORS * beats(FULL_SECTOR), 200000)
    s.idle(200)
    tb_run.read_status(s, 2 * FULL_SECTORS)
    s.read(OVERFLOW_COUNT).read(APR_DISCARD)
    records = tb_run.run(s, f"decoder_allowance_{place}", timeout=3 * RUN_TIMEOUT)

    tags = [tag_of(i) for i in range(FULL_SECTORS)]
    assert gate_low_runs(records) == [GATE_LOW_WORDS] * (FULL_SECTORS - 1)
    check_holds(records, tags, hold_beat, ALLOWANCE, pass_)
    check_apriori_delays(records, tags, [APR_BOUND] * FULL_SECTORS)
    check_clean(records, tags)
    check_full_model(records, set(tags))


# Just past the bounds. The search runs stop once the third sector has left the
# read gate, because it can overflow only while it writes the buffer.


def overflows(name, late=0, hold=0, trace=False):
    """Whether the third sector overflows with the first sector answered late
    cycles past the bound and a TREADY hold of hold cycles late in every first
    pass. Returns the records too."""
    delays = [APR_BOUND + late] + [APR_BOUND] * (FULL_SECTORS - 1)
    s = bounds_script(670, FULL_SECTORS, delays, hold, HOLD_PLACES["first_pass_end"][0])
    s.add("wait_llr", beats(FULL_SECTOR), 60000, tag_of(1))
    s.add("wait_gate", 60000)
    s.idle(200)
    s.read(OVERFLOW_COUNT)
    records = tb_run.run(s, name, timeout=RUN_TIMEOUT, trace=trace)
    return records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF != 0, records


def smallest_overflowing(name, low, high, resolution, **fixed):
    """Smallest value of the one free knob of overflows() in (low, high] at which
    the third sector overflows, to within resolution. No overflow at low and
    an overflow at high are asserted. Two runs go side by side and each round
    cuts the interval in three, which assumes that more lateness or a longer
    hold never undoes an overflow."""
    (knob,) = [key for key in ("late", "hold") if key not in fixed]

    def probe(value):
        return overflows(f"{name}_{value}", **fixed, **{knob: value})[0]

    with ThreadPoolExecutor(2) as pool:
        at_low, at_high = pool.map(probe, (low, high))
        assert not at_low, f"overflow at {knob} {low}"
        assert at_high, f"no overflow at {knob} {high}"
        while high - low > resolution:
            step = max(1, (high - low) // 3)
            points = sorted({low + step, min(high - 1, low + 2 * step)})
            for point, overflowed in zip(points, pool.map(probe, points)):
                if overflowed:
                    high = point
                    break
                low = point
    return high


def write_span(records, tag):
    """Cycles of the first and the last buffer write of a tag's slot."""
    starts = sorted((cycle, started) for started, cycle in tb_run.start_cycles(records).items())
    writes = [(int(r[0]), int(r[1])) for r in tb_run.trace(records.folder, "write.txt")]
    index = [started for _, started in starts].index(tag)
    begin = starts[index][0]
    end = starts[index + 1][0] if index + 1 < len(starts) else float("inf")
    own = [cycle for cycle, _ in writes if begin < cycle < end]
    return own[0], own[-1]


@long_run
def test_top_decoder_apriori_margin():
    """Search for the smallest lateness of the first sector's a-priori answer
    that overflows the third sector and print it with the figures of the
    buffer's derivation (1,552 cycles plus twice the gap between sectors, less
    the last first-pass LLR time T and the retirement latency P)."""
    overflowed, records = overflows("decoder_margin_reference", trace=True)
    assert not overflowed, "overflow with the decoder at the bounds"
    _, last_write = write_span(records, tag_of(0))
    next_write, _ = write_span(records, tag_of(1))
    gap = next_write - last_write - 1
    last_beat = max(b.cycle for b in records.llr()
                    if b.tag == tag_of(0) and b.pass_ == PASS_FIRST)
    first_pass = last_beat - last_write
    smallest = smallest_overflowing("decoder_margin_late", 0, MARGIN_SEARCH_HIGH,
                                    MARGIN_RESOLUTION, hold=0)
    derived = 1552 + 2 * gap - first_pass
    print(f"a-priori margin: overflow from {smallest} cycles past the bound (to within "
          f"{MARGIN_RESOLUTION}), G {gap}, T {first_pass}, 1,552 + 2G - T = {derived}, "
          f"so P about {derived - smallest}")
    assert smallest > 0


@long_run
def test_top_decoder_tready_margin():
    """Search for the shortest TREADY hold late in each first pass that
    overflows the third sector, with every answer at the a-priori bound."""
    smallest = smallest_overflowing("decoder_margin_hold", ALLOWANCE, HOLD_SEARCH_HIGH,
                                    MARGIN_RESOLUTION, late=0)
    print(f"TREADY margin: overflow from a hold of {smallest} cycles (to within "
          f"{MARGIN_RESOLUTION}) against an allowance of {ALLOWANCE}")
    assert smallest > ALLOWANCE


@contextmanager
def model_overflow(cycles):
    """The model keeps no segment count, so we tell it where the buffer
    overflowed. Its sequencer sees the overflow in the cycle before the block's
    end record. The sector table then takes the lower of the recorded end step
    and o_written, which stops at the first step of the word that found no
    free segment, a segment boundary. The model knows only the recorded step,
    so the end step of an overflowed sector is cut back to that boundary."""
    from sbr_model import sample_path, top
    original_cycle = sample_path._Replay._cycle
    original_end_step = top._table_end_step

    def cycle_with_overflow(replay, cycle, *args):
        original_cycle(replay, cycle, *args)
        if cycle in cycles:
            replay.eq_cycles[-1]["buf_overflow"] = 1

    def end_step_with_overflow(end, writes, package):
        step = original_end_step(end, writes, package)
        if end[END_OVERFLOW] and step:
            step = (step - 1) // SEGMENT_STEPS * SEGMENT_STEPS
        return step

    sample_path._Replay._cycle = cycle_with_overflow
    top._table_end_step = end_step_with_overflow
    try:
        yield
    finally:
        sample_path._Replay._cycle = original_cycle
        top._table_end_step = original_end_step


def overflow_cycles(records):
    return {int(r[1]) - 1 for r in tb_run.trace(records.folder, "sector.txt")
            if r[0] == "E" and int(r[7])}


@long_run
def test_top_decoder_apriori_just_late():
    """The first sector's answer comes APRIORI_LATE cycles past the bound, just
    past the measured margin. The third sector overflows: it is aborted with
    its overflow bit alone, sends the windows it has, runs no iteration and
    its a-priori beats are discarded. The sectors ahead of it and the fourth
    behind it finish both passes, and every beat and record of all four,
    the overflowed sector's included, is the model's."""
    count = FULL_SECTORS + 1
    delays = [APR_BOUND + APRIORI_LATE] + [APR_BOUND] * (count - 1)
    s = bounds_script(680, count, delays)
    done = [i for i in range(count) if i != OVERFLOWING]
    for index in done:
        s.add("wait_llr", 2 * beats(FULL_SECTOR), 200000, tag_of(index))
    s.add("apr", OVERFLOWING, tag_of(OVERFLOWING), 0, BOTH_TRACKS, 16, APR_RANDOM, 60)
    s.idle(2 * beats(FULL_SECTOR) * APR_PERIOD_AT_BOUND + 500)
    pop_records(s, 2 * count - 1)
    s.read(OVERFLOW_COUNT).read(APR_DISCARD).read(IRQ_STATUS)
    records = tb_run.run(s, "decoder_apriori_just_late", timeout=4 * RUN_TIMEOUT)

    status = tb_run.status_records(records)
    passes = sorted([(tag_of(i), p) for i in done for p in (PASS_FIRST, PASS_ITER)]
                    + [(tag_of(OVERFLOWING), PASS_FIRST)])
    assert passes_of(status) == passes
    overflowed = [r for r in status if r[0] & ABORT_OVERFLOW]
    assert [r[0] & 0xFF for r in overflowed] == [tag_of(OVERFLOWING)]
    assert overflowed[0][0] & ABORT_BITS == ABORT_OVERFLOW
    assert not [r for r in status if r[0] & ABORT_BITS and r not in overflowed]
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 1
    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == beats(FULL_SECTOR)
    assert not records.reads(IRQ_STATUS)[-1].data & STATUS_AVAILABLE, "records left over"
    assert not [b for b in records.llr()
                if b.tag == tag_of(OVERFLOWING) and b.pass_ != PASS_FIRST]
    check_apriori_delays(records, [tag_of(i) for i in done], [delays[i] for i in done])

    end_step = overflowed[0][1] & 0xFFFF
    assert end_step % SEGMENT_STEPS == 0, f"end step {end_step} inside a segment"
    check_overflowed_packets(records, tag_of(OVERFLOWING), end_step)
    for index in done:
        check_pass_packets(records, tag_of(index), FULL_SECTOR, PASS_FIRST, 0)
        check_pass_packets(records, tag_of(index), FULL_SECTOR, PASS_ITER, 1)
    cycles = overflow_cycles(records)
    assert len(cycles) == 1
    with model_overflow(cycles), model_decisions() as decisions:
        result = tb_run.model_top().run(records.folder)
    compare_tags(records, result, {tag_of(i) for i in range(count)})
    check_signs(records, decisions)


@long_run
def test_top_decoder_tready_just_long():
    """TREADY low one cycle longer than the allowance, late in every first pass.
    The hold delays the last first-pass beat and with it the a-priori answer,
    which the buffer's margin absorbs, so nothing overflows and every beat is
    the model's."""
    hold_beat, pass_ = HOLD_PLACES["first_pass_end"]
    s = bounds_script(690, FULL_SECTORS, [APR_BOUND] * FULL_SECTORS, ALLOWANCE + 1, hold_beat)
    s.add("wait_llr", 2 * FULL_SECTORS * beats(FULL_SECTOR), 200000)
    s.idle(200)
    tb_run.read_status(s, 2 * FULL_SECTORS)
    s.read(OVERFLOW_COUNT).read(APR_DISCARD)
    records = tb_run.run(s, "decoder_tready_just_long", timeout=3 * RUN_TIMEOUT)

    tags = [tag_of(i) for i in range(FULL_SECTORS)]
    check_holds(records, tags, hold_beat, ALLOWANCE + 1, pass_)
    check_clean(records, tags)
    check_full_model(records, set(tags))


# Short sectors: the decoder's behavior rather than the buffer's

# Back to back, a sector takes about its read time of (preamble + sync + data +
# postamble) / 4 cycles, so one hold cycle for every twenty of those keeps
# TREADY low about one cycle in twenty
RANDOM_HOLD_EVERY = 20


def random_holds(s, sectors, rng, fmt=Format()):
    """One-cycle TREADY holds after beats of a sector's passes drawn at random
    among those with another beat of their window behind them."""
    holds = []
    for tag, length, _, iterations in sectors:
        read_cycles = (fmt.preamble_len + fmt.sync_len + length + fmt.postamble_len) // 4
        count = read_cycles // RANDOM_HOLD_EVERY
        assert count < ALLOWANCE, f"tag {tag:#x}: {count} hold cycles"
        candidates = [beat for beat in range(1, (1 + iterations) * beats(length) + 1)
                      if tb_run.inside_window(beat, length, TRACK_COUNT)]
        for beat in sorted(rng.sample(candidates, count)):
            holds.append(tb_run.hold_llr(s, tag, beat, 1, length, TRACK_COUNT))
    return holds


@long_run
@pytest.mark.parametrize("seed", [620, 621])
def test_top_decoder_random_inside(seed):
    """A decoder that stays inside the contract at random: a-priori delays up to
    3,000 cycles, beats held back at random but faster than 8 LLRs a cycle on
    average, TREADY low about one cycle in twenty in one-cycle holds after
    random beats, random a-priori values."""
    import random
    rng = random.Random(seed)
    lengths = [rng.choice([256, 512, 1008]) for _ in range(4)]
    sectors = [(0xB0 + index, length, TWO_TRACKS, 1) for index, length in enumerate(lengths)]
    s = setup(data_len=lengths[0], snr=24, seed=seed)
    s.set("apr_gap", 30)
    holds = random_holds(s, sectors, random.Random(seed + 1))
    back_to_back(s, sectors)
    for index, (tag, length, _, _) in enumerate(sectors):
        s.add("wait_llr", beats(length), 30000, tag)
        s.add("apr", index, tag, 0, BOTH_TRACKS, rng.randint(16, 3000), APR_RANDOM,
              rng.choice([20, 60, 127]))
    s.add("wait_llr", 2 * sum(beats(length) for length in lengths), 60000)
    s.idle(200)
    tb_run.read_status(s, 2 * len(sectors))
    s.read(OVERFLOW_COUNT).read(APR_DISCARD)
    records = tb_run.run(s, f"decoder_random_{seed}", timeout=RUN_TIMEOUT, seed=seed)

    status = tb_run.status_records(records)
    assert passes_of(status) == sorted((tag, p) for tag, _, _, _ in sectors
                                       for p in (PASS_FIRST, PASS_ITER))
    assert records.reads(OVERFLOW_COUNT)[-1].data & 0xFFFF == 0
    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == 0
    for tag, length, _, _ in sectors:
        check_pass_packets(records, tag, length, PASS_ITER, 1)
    print(tb_run.check_llr_holds(records, holds))
    check_with_model(records)


@long_run
def test_top_decoder_llr_backpressure_in_iteration():
    """TREADY low for the sector's whole allowance in the middle of the
    iteration, with a beat of the iteration waiting through the hold. The held
    beats stay steady (the testbench's protocol checks) and the iteration is
    the model's."""
    data_len, tag = 2048, 0xC4
    hold_beat = beats(data_len) + beats(data_len) // 2
    # One sector and nothing behind it, so no low read gate counts
    hold = tb_run.tready_allowance(Format(preamble_len=FIRST_SECTOR_PREAMBLE))
    s = setup(data_len=data_len, snr=24, seed=630)
    s.set("apr_period", APR_PERIOD_AT_BOUND)
    tb_run.hold_llr(s, tag, hold_beat, hold, data_len, TRACK_COUNT)
    sector(s, tag, data_len, iterations=1, first=True)
    s.add("wait_llr", beats(data_len), 30000, tag)
    s.add("apr", 0, tag, 0, BOTH_TRACKS, 16, APR_WRITTEN, 20)
    s.add("wait_llr", 2 * beats(data_len), 30000, tag)
    s.idle(200)
    tb_run.read_status(s, 2)
    records = tb_run.run(s, "decoder_backpressure_iteration", timeout=RUN_TIMEOUT)

    check_holds(records, [tag], hold_beat, hold, PASS_ITER)
    check_pass_packets(records, tag, data_len, PASS_ITER, 1)
    check_status(tb_run.status_records(records)[1], tag, data_len, PASS_ITER, 1)
    check_with_model(records)


@long_run
def test_top_decoder_soft_reset_mid_iteration():
    """A soft reset while an iteration's packets leave and its a-priori beats
    still come in. The open packet is closed, the a-priori packet is taken to
    its TLAST without being counted, beats of the old epoch that come later are
    discarded and counted, and a sector after the reset iterates as the model
    has it."""
    data_len, short_len = 8192, 512
    old, new = 0xD1, 0xD2
    s = setup(data_len=data_len, snr=99, seed=640)
    s.set("apr_period", APR_PERIOD_AT_BOUND)
    sector(s, old, data_len, iterations=1, first=True)
    s.add("wait_llr", beats(data_len), 30000, old)
    s.add("apr", 0, old, 0, BOTH_TRACKS, 16, APR_WRITTEN, 20)
    s.add("wait_llr", beats(data_len) + 16, 30000, old)
    s.write_expect(CTRL, 0x3)
    s.add("wait_soft_reset", 40000)
    s.expect(BLOCK_STATUS, 1 << 2)

    sector(s, new, short_len, iterations=1, first=True)
    s.add("wait_llr", beats(short_len), 30000, new)
    s.add("apr", 0, old, 0, BOTH_TRACKS, 16, APR_WRITTEN, 20)
    s.add("apr", 1, new, 1, BOTH_TRACKS, 16, APR_WRITTEN, 20)
    s.add("wait_llr", 2 * beats(short_len), 30000, new)
    s.idle(200)
    tb_run.read_status(s, 2)
    s.read(APR_DISCARD)
    records = tb_run.run(s, "decoder_soft_reset_iteration", timeout=RUN_TIMEOUT)

    clear = [int(row[0]) for row in tb_run.trace(records.folder, "clear.txt")]
    assert len(clear) == 1
    apr = [(int(row[0]), int(row[1]), int(row[2]), int(row[5]))
           for row in tb_run.trace(records.folder, "apr.txt")]

    # Both streams were busy when the drain started
    drain = next(a.cycle for a in records.apb() if a.write and a.addr == CTRL and a.data == 3)
    before = [b for b in records.llr() if b.tag == old]
    assert [b for b in before if b.pass_ == PASS_ITER and b.cycle <= drain]
    assert [a for a in apr if a[1] == old and a[0] > drain]

    # The iteration's last packet is closed, nothing of it leaves after the clear
    assert all(b.epoch == 0 and b.cycle <= clear[0] for b in before)
    closing = before[-1]
    assert closing.last == 1, "the interrupted packet was not closed"
    if closing.abort:
        assert closing.final == 1 and not any(closing.llrs)
        assert before[-2].last == 0, "closing beat after a complete packet"

    # Every a-priori beat of the old sector was taken, up to TLAST, before the
    # clear, and only the ones sent after the reset were counted
    first_answer = [a for a in apr if a[1] == old and a[0] <= clear[0]]
    assert len(first_answer) == beats(data_len) and first_answer[-1][3] == 1
    late = [a for a in apr if a[1] == old and a[0] > clear[0]]
    assert len(late) == beats(data_len)
    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == len(late)

    after = [b for b in records.llr() if b.tag == new]
    assert all(b.epoch == 1 for b in after)
    for track in range(2):
        tb_run.check_packets(after, new, 1, track, short_len, PASS_ITER, 1)
    status = tb_run.status_records(records)
    assert [(r[0] & 0xFF, (r[0] >> 8) & 3, (r[0] >> 10) & 3) for r in status] == \
        [(new, 1, PASS_FIRST), (new, 1, PASS_ITER)]
    check_with_model(records, epoch=1)


@long_run
def test_top_decoder_apriori_not_waited_for():
    """A-priori beats out of order (T1 alone), for a sector with no iteration,
    of another epoch, and again after the iteration has run. All are dropped
    and counted, and the waiting sector's iteration is as if they never came."""
    data_len = 512
    waiting, other = 0x5C, 0x5D
    sectors = [(waiting, data_len, TWO_TRACKS, 1), (other, data_len, TWO_TRACKS, 0)]
    s = setup(data_len=data_len, snr=24, seed=650)
    back_to_back(s, sectors)
    s.add("wait_llr", 2 * beats(data_len), 30000)
    s.add("apr", 0, waiting, 0, 0x2, 16, APR_WRITTEN, 20)
    s.add("apr", 1, other, 0, BOTH_TRACKS, 16, APR_WRITTEN, 20)
    s.add("apr", 0, waiting, 1, BOTH_TRACKS, 16, APR_WRITTEN, 20)
    s.add("apr", 0, waiting, 0, BOTH_TRACKS, 16, APR_WRITTEN, 20)
    s.add("wait_llr", 3 * beats(data_len), 30000)
    s.add("apr", 0, waiting, 0, BOTH_TRACKS, 16, APR_WRONG, 127)
    s.idle(4 * beats(data_len))
    tb_run.read_status(s, 3)
    s.read(APR_DISCARD)
    records = tb_run.run(s, "decoder_not_waited_for", timeout=RUN_TIMEOUT)

    dropped = beats(data_len) // 2 + 3 * beats(data_len)
    assert records.reads(APR_DISCARD)[-1].data & 0xFFFF == dropped
    check_pass_packets(records, waiting, data_len, PASS_ITER, 1)
    assert not [b for b in records.llr() if b.tag == other and b.pass_ != PASS_FIRST]
    assert not [b for b in records.llr() if b.pass_ == PASS_ITER and b.iteration != 1]
    check_with_model(records)
