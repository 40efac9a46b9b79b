"""Constrained-random runs of mixed back-to-back sectors against the model."""

import random
from collections import defaultdict
from dataclasses import dataclass, field

import pytest

from test_top_onetrack import nbr_addr, tb_run
from test_top_twotrack import applied_apriori, check_signs, model_decisions
from tb_run import FIRST_SECTOR_PREAMBLE, MIN_PREAMBLE, Format, Script
from tb_regs import (ABORT_BITS, APR_DISCARD, BLOCK_STATUS, CTRL, HOLD, IRQ_STATUS, NBR_ENABLE,
                     OVERFLOW_COUNT, PREPARED, READER_FAILED, RETRY, RETRY_PENDING,
                     RETRY_REJECT_COUNT, STATUS_AVAILABLE, SYNC_FAIL)

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = range(3)
PASS_FIRST, PASS_ITER, PASS_RETRY = range(3)
COMMANDED, THREE, SCALE, APRIORI = range(4)
APR_WRITTEN, APR_WRONG, APR_ZERO, APR_RANDOM = range(4)

FULL_SECTOR = 36864
GAIN_ONE = 8
# Below this scale a-posteriori LLRs of magnitude 1 round to zero
SCALE_KEEPS_SIGN = 4
STATUS_DEPTH = 8
NUM_SLOTS = 4
# Two ADC words of low read gate at the least between back-to-back sectors
GATE_LOW_WORDS = 2
TREADY_ALLOWANCE = tb_run.tready_allowance(gate_low_bits=4 * GATE_LOW_WORDS)
MAX_HOLDS = 4
# Inside the contract's 7,000 cycles with room for the script's view of the
# last first-pass beat
APR_DELAY_MAX = 1500
RUN_TIMEOUT = 3600

# Noiseless three-track T1 errors are a known issue (first pass weighs T2 by
# its variance at sync). T2's reader also sees the undetected track above it,
# so T2 is judged on bit-exactness with the model alone.
THREE_TRACK_SIGN_TRACKS = (0, 1)


@dataclass
class Policy:
    retries: int
    keep: int
    actions: tuple
    scale: int


@dataclass
class Retry:
    """A retry pass as the policy runs it, and the fields written to RETRY,
    which only a commanded retry uses."""
    mode: int
    scale: int
    apriori: bool
    written: tuple
    values: int = APR_WRITTEN
    magnitude: int = 0


@dataclass
class Sector:
    index: int
    tag: int
    length: int
    mode: int
    scale: int
    iterations: int = 0
    answers: list = field(default_factory=list)
    retries: list = field(default_factory=list)
    release: bool = False
    holds: list = field(default_factory=list)

    def beats(self, mode=None):
        return ((self.mode if mode is None else mode) + 1) * self.length // 16

    def passes(self):
        kinds = [(PASS_FIRST, 0)] + [(PASS_ITER, n + 1) for n in range(self.iterations)]
        return kinds + [(PASS_RETRY, n + 1) for n in range(len(self.retries))]

    def pass_tracks(self):
        """Track count of every pass in the order the passes leave."""
        return ((self.mode + 1,) * (1 + self.iterations)
                + tuple(retry.mode + 1 for retry in self.retries))


@dataclass
class Plan:
    groups: list
    policies: dict
    k_late: bool
    axi_ready: int
    axi_latency: tuple
    apr_gap: int

    def sectors(self):
        return [sector for group in self.groups for sector in group]


# Draws

SHORT_LENGTHS = (64, 128, 256, 512, 528, 1008)
LONG_LENGTHS = SHORT_LENGTHS + (2048, 4096, 8192)
# A-priori values: the written bits, the wrong sign (saturated or at the lanes'
# clip), zero and random
ANSWERS = ((APR_WRITTEN, 20), (APR_WRITTEN, 60), (APR_WRONG, 127), (APR_WRONG, 50),
           (APR_ZERO, 0), (APR_RANDOM, 60), (APR_RANDOM, 127))


def draw_policy(rng, mode):
    # A-priori retries are drawn for one and two tracks only, as for iterations
    actions = [COMMANDED, THREE, SCALE] + ([APRIORI] if mode != THREE_TRACKS else [])
    return Policy(retries=rng.randint(1, 3), keep=rng.randint(0, 1),
                  actions=tuple(rng.choice(actions) for _ in range(3)),
                  scale=rng.choice([3, 5, 8, 12]))


def draw_retries(rng, sector, policy):
    retries = []
    for number in range(policy.retries):
        action = policy.actions[number]
        mode = rng.choice([ONE_TRACK, TWO_TRACKS, THREE_TRACKS])
        written = (mode, rng.choice([4, 8, 10]), mode != THREE_TRACKS and rng.random() < 0.5)
        if action == COMMANDED:
            retry = Retry(*written, written)
        elif action == THREE:
            retry = Retry(THREE_TRACKS, sector.scale, False, written)
        elif action == SCALE:
            retry = Retry(sector.mode, policy.scale, False, written)
        else:
            retry = Retry(sector.mode, sector.scale, True, written)
        if retry.apriori:
            retry.values, retry.magnitude = rng.choice(ANSWERS)
        retries.append(retry)
    return retries


def draw_holds(rng, sector):
    """Up to four TREADY holds after random beats of the sector's passes, as
    (beat, cycles). Each beat has another beat of its window behind it, and the
    holds share a budget of at most the contract's allowance."""
    tracks = sector.pass_tracks()
    total = sum(tracks) * sector.length // 16
    candidates = [beat for beat in range(1, total + 1)
                  if tb_run.inside_window(beat, sector.length, tracks)]

    # A 64-bit one-track sector has only three beats to hold after
    most = min(MAX_HOLDS, len(candidates))
    budget = rng.randint(1, TREADY_ALLOWANCE)
    lengths = []
    while budget and len(lengths) < most:
        length = budget if len(lengths) == most - 1 else rng.randint(1, budget)
        lengths.append(length)
        budget -= length
    return list(zip(sorted(rng.sample(candidates, len(lengths))), lengths))


# An answer takes two cycles a beat at the contract's rate and waits behind the
# answers queued before it. Later sectors of a group iterate only while that
# backlog leaves their own first beat inside 7,000 cycles.
ANSWER_BACKLOG = 4000


def draw_plan(seed, long_run):
    """Groups of up to four back-to-back sectors. Within a group the passes
    before any retry fit the status queue, at most one sector is held, and at
    most one 4 KB sector takes the buffer."""
    rng = random.Random(seed)
    k_late = rng.random() < 0.3
    policies = {mode: draw_policy(rng, mode) for mode in (ONE_TRACK, TWO_TRACKS, THREE_TRACKS)}
    lengths = LONG_LENGTHS if long_run else SHORT_LENGTHS
    groups, index = [], 0
    for _ in range(rng.randint(2, 3) if long_run else 1):
        count = rng.randint(2, NUM_SLOTS) if long_run else rng.randint(2, 3)
        group, full_taken, held, backlog = [], False, False, 0
        extra_passes = STATUS_DEPTH - count
        for _ in range(count):
            mode = rng.choice([ONE_TRACK, TWO_TRACKS, THREE_TRACKS])
            length = rng.choice(lengths)
            if long_run and not full_taken and not k_late and rng.random() < 0.25:
                length, full_taken = FULL_SECTOR, True
            sector = Sector(index, 0x10 + index, length, mode, rng.choice([8, 8, 8, 5, 12]))
            if mode != THREE_TRACKS and backlog <= ANSWER_BACKLOG:
                most = 2 if length <= 4096 else 1
                sector.iterations = min(rng.choice([0, 1, 1, 2]), most, extra_passes)
                extra_passes -= sector.iterations
                sector.answers = [(*rng.choice(ANSWERS), rng.randint(16, APR_DELAY_MAX))
                                  for _ in range(sector.iterations)]
                backlog += sum(delay + 2 * sector.beats() for _, _, delay in sector.answers)
            if not held and length < FULL_SECTOR and rng.random() < 0.5:
                held = True
                policy = policies[mode]
                sector.retries = draw_retries(rng, sector, policy)
                sector.release = bool(policy.keep)
            group.append(sector)
            index += 1
        groups.append(group)
    latency = (rng.randint(60, 90), 120) if k_late else (4, rng.choice([4, 5, 6]))
    plan = Plan(groups, policies, k_late, rng.choice([60, 80, 100]), latency,
                rng.choice([0, 20, 40]))
    for sector in plan.sectors():
        sector.holds = draw_holds(rng, sector)
    return plan


# Script

def zone_with_policy(mode, policy):
    words = tb_run.zone_words(mode)
    words[8] |= policy.retries << 24 | policy.keep << 26
    words[9] |= sum(action << (16 + 2 * n) for n, action in enumerate(policy.actions))
    words[9] |= policy.scale << 24
    return words


def pop_records(s, count):
    for _ in range(count):
        s.poll(IRQ_STATUS, STATUS_AVAILABLE, STATUS_AVAILABLE, reads=30000)
        tb_run.read_status(s, 1)


def push_group(s, group):
    for sector in group:
        address = nbr_addr(sector.tag)
        zone = sector.mode
        word0 = (sector.tag | zone << 8 | sector.mode << 12 | sector.iterations << 16
                 | sector.scale << 24 | NBR_ENABLE | (HOLD if sector.retries else 0))
        s.write_expect(0x0040, word0)
        s.write_expect(0x0044, sector.length)
        s.write_expect(0x0048, address & 0xFFFFFFFF)
        s.write_expect(0x004C, address >> 32)
        s.write_expect(0x0050, 1)
    s.write_expect(CTRL, 0x1)
    s.poll(BLOCK_STATUS, PREPARED, PREPARED)


def track_mask(mode):
    return (1 << (mode + 1)) - 1


def run_retries(s, sector, limit):
    sent = sector.beats() * (1 + sector.iterations)
    for number, retry in enumerate(sector.retries, start=1):
        mode, scale, apriori = retry.written
        s.write_expect(RETRY, sector.tag | mode << 8 | scale << 12 | int(apriori) << 17)
        s.poll(BLOCK_STATUS, RETRY_PENDING, 0)
        if retry.apriori:
            s.add("apr", sector.index, sector.tag, 0, track_mask(retry.mode), 16, retry.values,
                  retry.magnitude, number)
        sent += sector.beats(retry.mode)
        s.add("wait_llr", sent, limit, sector.tag)
        pop_records(s, 1)
    if sector.release:
        s.write_expect(RETRY, sector.tag | 1 << 16)
        s.poll(BLOCK_STATUS, RETRY_PENDING, 0)


def build_script(plan, seed):
    """The script of a plan and the TREADY holds it places."""
    s = Script().set("seed", seed).set("snr", 99).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), plan.groups[0][0].length)
    for mode, policy in plan.policies.items():
        tb_run.program_zone(s, mode, zone_with_policy(mode, policy))
    s.set("axi_ready", plan.axi_ready)
    s.set("axi_lat_min", plan.axi_latency[0]).set("axi_lat_max", plan.axi_latency[1])
    s.set("apr_period", 1).set("apr_deadline", 2).set("apr_gap", plan.apr_gap)
    holds = [tb_run.hold_llr(s, sector.tag, beat, cycles, sector.length, sector.pass_tracks())
             for sector in plan.sectors() for beat, cycles in sector.holds]

    limit = 60000 + 2 * sum(sector.length for sector in plan.sectors())
    for number, group in enumerate(plan.groups):
        tb_run.lay_sectors(s, [(sector.length, nbr_addr(sector.tag)) for sector in group],
                           first_preamble=FIRST_SECTOR_PREAMBLE if number == 0 else MIN_PREAMBLE)
        push_group(s, group)
        for sector in group:
            if sector.iterations:
                values, magnitude, delay = sector.answers[0]
                s.add("apr_answer", sector.index, sector.tag, 0, track_mask(sector.mode), delay,
                      values, magnitude)
        for sector in group:
            for iteration in range(1, sector.iterations):
                values, magnitude, delay = sector.answers[iteration]
                s.add("wait_llr", (iteration + 1) * sector.beats(), limit, sector.tag)
                s.add("apr", sector.index, sector.tag, 0, track_mask(sector.mode), delay, values,
                      magnitude)
        for sector in group:
            s.add("wait_llr", (1 + sector.iterations) * sector.beats(), limit, sector.tag)
        pop_records(s, sum(1 + sector.iterations for sector in group))
        for sector in group:
            if sector.retries:
                run_retries(s, sector, limit)
    s.idle(200)
    s.read(OVERFLOW_COUNT).read(APR_DISCARD).read(RETRY_REJECT_COUNT).read(IRQ_STATUS)
    return s, holds


# Checks

def pass_llrs(beats, tag, track, length, mode, pass_, iteration):
    """LLRs of one track and pass in step order, after checking its packets
    against the window tiling of the track's window kind."""
    return tb_run.check_packets(beats, tag, 0, track, length, pass_, iteration,
                                windows=tb_run.track_windows(length, mode, track))


def sign_errors(llrs, bits, allow_zero):
    """Steps whose LLR disagrees with the written bit. A zero counts unless the
    pass's scale can round a nonzero LLR to zero."""
    return [step for step, (llr, bit) in enumerate(zip(llrs, bits))
            if (llr == 0 and not allow_zero) or (llr != 0 and (llr < 0) != (bit == 1))]


def checked_tracks(mode):
    return THREE_TRACK_SIGN_TRACKS if mode == THREE_TRACKS else range(mode + 1)


def check_written_signs(records, plan):
    """Every pass that should decode the written bits does: first passes, retry
    passes without a-priori input in the command's own mode (its zone's
    target), and iterations fed the written bits at a gain of one, judged
    a-posteriori (extrinsic plus the clipped a-priori)."""
    beats = records.llr()
    media = records.media()
    failures = []
    iterated = any(b.pass_ == PASS_ITER for b in beats)
    applied = applied_apriori(records, beats) if iterated else {}
    package = tb_run._package()
    for sector in plan.sectors():
        judged = [(PASS_FIRST, 0, sector.mode, sector.scale, None)]
        for number, (values, _, _) in enumerate(sector.answers, start=1):
            if values == APR_WRITTEN and sector.scale == GAIN_ONE:
                judged.append((PASS_ITER, number, sector.mode, sector.scale, number))
        for number, retry in enumerate(sector.retries, start=1):
            if not retry.apriori and retry.mode == sector.mode:
                judged.append((PASS_RETRY, number, retry.mode, retry.scale, None))
        for pass_, number, mode, scale, iteration in judged:
            for track in range(mode + 1):
                llrs = pass_llrs(beats, sector.tag, track, sector.length, mode, pass_, number)
                if track not in checked_tracks(mode):
                    continue
                if iteration is not None:
                    prior = applied[(sector.tag, 0, iteration)][track]
                    llrs = [llr if abs(llr) >= package.LLR_MAX
                            else llr + int(prior[package.STEP_BIAS + step])
                            for step, llr in enumerate(llrs)]
                bits = media[(sector.index, track + 1)]["bits"]
                errors = sign_errors(llrs, bits, scale < SCALE_KEEPS_SIGN)
                if errors:
                    failures.append(f"tag {sector.tag:#x} mode {mode} pass {pass_}.{number} "
                                    f"T{track}: {len(errors)} bit errors, first at {errors[:6]}")
    assert not failures, "\n".join(failures)


def check_records(records, plan):
    status = tb_run.status_records(records)
    want = sorted((sector.tag, pass_, number) for sector in plan.sectors()
                  for pass_, number in sector.passes())
    got = sorted((r[0] & 0xFF, (r[0] >> 10) & 3, (r[0] >> 12) & 3) for r in status)
    assert got == want, f"passes: block {got}, plan {want}"
    lengths = {sector.tag: sector.length for sector in plan.sectors()}
    for record in status:
        word0 = record[0]
        assert not word0 & (SYNC_FAIL | ABORT_BITS | READER_FAILED), f"status {word0:08x}"
        assert record[1] & 0xFFFF == tb_run.STEP_BIAS + lengths[word0 & 0xFF] + 32, \
            f"end_step in {record[1]:08x}"
    for address, what in ((OVERFLOW_COUNT, "overflows"), (APR_DISCARD, "a-priori discards"),
                          (RETRY_REJECT_COUNT, "retry rejects")):
        assert records.reads(address)[-1].data & 0xFFFF == 0, f"{what} counted"
    assert not records.reads(IRQ_STATUS)[-1].data & STATUS_AVAILABLE, "records left over"


def compare_ports(records, result):
    """Every LLR beat, AFE code and status record against the model. Records
    of one sector must be in pass order, and the order between sectors is
    free, as the status queue's specification allows."""
    got, want = defaultdict(list), defaultdict(list)
    for b in records.llr():
        got[(b.tag, b.epoch, b.track, b.pass_, b.iteration)].append(
            (b.step, b.first, b.abort, b.final, b.last, list(b.llrs)))
    for beat in result.llr:
        want[tuple(beat[:5])].append(tuple(beat[5:10]) + (list(beat[10]),))
    assert sorted(got) == sorted(want), f"passes: block {sorted(got)}, model {sorted(want)}"
    for key in want:
        assert len(got[key]) == len(want[key]), f"{key}: {len(got[key])} beats"
        for index, (g, w) in enumerate(zip(got[key], want[key])):
            assert g == w, f"{key} beat {index}: block {g}, model {w}"
    afe = {c: (p, f) for c, p, f in records.afe(tb_run.FIRST_COMPARED_CYCLE)}
    for cycle, phase, freq in result.afe:
        if cycle >= tb_run.FIRST_COMPARED_CYCLE:
            assert afe[cycle] == (phase, freq), f"AFE codes in cycle {cycle}"
    block = [tuple(r) for r in tb_run.status_records(records)]
    model = [tuple(r) for r in result.status]
    assert tb_run.model_top().same_records(block, model), \
        f"status records: block {block}, model {model}"


def run_seed(seed, long_run):
    plan = draw_plan(seed, long_run)
    script, holds = build_script(plan, seed)
    records = tb_run.run(script, f"random_{seed}", timeout=RUN_TIMEOUT, seed=seed)
    check_records(records, plan)
    with model_decisions() as decisions:
        result = tb_run.model_top().run(records.folder)
    try:
        compare_ports(records, result)
    except AssertionError as error:
        raise AssertionError(f"{error}\n{tb_run.describe_differences(records)}") from None

    # The sign rule against the model's decisions assumes a gain of one
    gain_one = {sector.tag for sector in plan.sectors() if sector.scale == GAIN_ONE}
    if gain_one:
        check_signs(records, decisions, lambda b: b.pass_ != PASS_RETRY and b.tag in gain_one)
    check_written_signs(records, plan)
    print(tb_run.check_llr_holds(records, holds))


SHORT_SEEDS = (1, 2)

LONG_SEEDS = (11, 12, 13, 14, 15, 16, 17, 20)


@pytest.mark.parametrize("seed", SHORT_SEEDS)
def test_top_random_short(seed):
    run_seed(seed, long_run=False)


@pytest.mark.long
@pytest.mark.parametrize("seed", LONG_SEEDS)
def test_top_random_long(seed):
    run_seed(seed, long_run=True)
