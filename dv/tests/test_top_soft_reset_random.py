"""Datapath soft resets at drawn moments among random back-to-back sectors."""

import random
from bisect import bisect_left, bisect_right
from collections import Counter, defaultdict
from dataclasses import dataclass, field

import pytest

import test_top_random as mixed
from test_top_onetrack import nbr_addr, tb_run
from sbr_model import records as model_records
from tb_run import FIRST_SECTOR_PREAMBLE, Format, Script
from tb_regs import (ABORT_BITS, APR_DISCARD, BLOCK_STATUS, CMD_DROPPED, CMD_PUSH, CMD_WORD, CTRL,
                     CTRL_ENABLE, CTRL_SOFT_RESET, HOLD, IRQ_CLEAR, IRQ_SOFT_RESET_DONE,
                     IRQ_STATUS, NBR_ENABLE, PREPARED, READER_FAILED, RETRY, RETRY_PENDING,
                     STATUS_AVAILABLE, STATUS_LEVEL, STATUS_POP, STATUS_WORD, SYNC_FAIL)

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = range(3)
PASS_FIRST, PASS_ITER, PASS_RETRY = range(3)

SOFT_RESET = CTRL_ENABLE | CTRL_SOFT_RESET
BUSY = 1
EPOCH_SHIFT = 2
EPOCHS = 4
STATUS_DEPTH = 8
LLR_FIFO_DEPTH = 4
# A counter read may miss beats this close before it
COUNT_SLACK = 3
# Cycles either side of a soft-reset write in which a pass end, RETRY or
# STATUS_POP counts as its neighbor in the summary
NEAR = 12

LENGTHS = (64, 128, 256, 512, 528, 1008)
ANSWER_DELAYS = (0, 1, 1, 2, 3, 5, 8, 16, 40)
# Idle cycles between the soft-reset write and the transfer after it. With
# nothing to drain the clear comes three cycles after the write, so 0, 1 and
# 2 idle cycles put the transfer's first access in the cycle before the
# clear, in the clear cycle and in the cycle after it.
AFTER_IDLE = (0, 0, 1, 1, 1, 2, 2, 3, 5, 8)
WAIT_LIMIT = 40000
POLL_READS = 2000
RUN_TIMEOUT = 3600
DUMMY_LENGTH = 256

MOMENTS = ("start", "mid_pass", "pass_end", "apriori", "retry", "pop", "push", "full")


@dataclass
class Sector(mixed.Sector):
    nbr: bool = True
    epoch: int = 0

    def commanded(self):
        return 1 + self.iterations

    def pass_mode(self, pass_, iteration):
        return self.retries[iteration - 1].mode if pass_ == PASS_RETRY else self.mode


@dataclass
class Dummy:
    """A command pushed next to a soft reset with no sector laid for it."""
    tag: int
    mode: int
    length: int = DUMMY_LENGTH
    epoch: int = 0
    iterations: int = 0
    scale: int = 8
    nbr: bool = False
    retries: list = field(default_factory=list)

    def passes(self):
        return [(PASS_FIRST, 0)]

    def pass_mode(self, pass_, iteration):
        return self.mode


@dataclass
class Episode:
    number: int
    group: list
    ready: tuple
    holds: bool
    latency: tuple
    axi_ready: int
    apr_gap: int
    moment: str = None
    detail: dict = field(default_factory=dict)
    late_answer: bool = False


@dataclass
class Plan:
    policies: dict
    episodes: list

    def last(self):
        return self.episodes[-1]


# Draws

def draw_sector(rng, tag, room):
    mode = rng.choice([ONE_TRACK, TWO_TRACKS, THREE_TRACKS])
    sector = Sector(0, tag, rng.choice(LENGTHS), mode, rng.choice([8, 8, 8, 5, 12]))
    sector.iterations = min(rng.choice([0, 1, 1, 2]), room)
    sector.answers = [(*rng.choice(mixed.ANSWERS), rng.choice(ANSWER_DELAYS))
                      for _ in range(sector.iterations)]
    sector.nbr = rng.random() < 0.7
    return sector


def draw_group(rng, tags, policies, held):
    """One to three sectors whose commanded passes fit the status queue, one
    of them held when asked."""
    count = rng.randint(1, 3)
    group, room = [], STATUS_DEPTH - count
    for _ in range(count):
        sector = draw_sector(rng, next(tags), room)
        room -= sector.iterations
        group.append(sector)
    if held:
        sector = rng.choice(group)
        policy = policies[sector.mode]
        sector.retries = mixed.draw_retries(rng, sector, policy)
        sector.release = bool(policy.keep)
    return group


def draw_full_group(rng, tags):
    """Three sectors of three passes each, one more record than the status
    queue holds."""
    group = []
    for _ in range(3):
        sector = draw_sector(rng, next(tags), 2)
        sector.length = rng.choice(LENGTHS[:4])
        sector.iterations = 2
        sector.answers = [(*rng.choice(mixed.ANSWERS), rng.choice(ANSWER_DELAYS))
                          for _ in range(2)]
        group.append(sector)
    return group


def draw_moment(rng, group, kind):
    detail = {"drain_pops": rng.choice([0, 0, 0, 1, 2, 4]), "again": rng.random() < 0.15}
    if kind == "start":
        detail["idle"] = rng.randint(0, 600)
        detail["gate"] = rng.random() < 0.4
        if detail["gate"]:
            detail["idle"] = rng.randint(0, 40)
    elif kind == "mid_pass":
        sector = rng.choice(group)
        detail["sector"] = sector
        detail["pass"] = rng.randint(0, sector.iterations)
        detail["beat"] = rng.randint(1, sector.beats() - 1)
        detail["hold"] = rng.choice([0, rng.randint(4, 30)])
    elif kind == "pass_end":
        waiting = [sector for sector in group if sector.iterations]
        sector = rng.choice(waiting if waiting and rng.random() < 0.75 else group)
        detail["sector"] = sector
        detail["pass"] = (rng.randint(0, sector.iterations - 1) if sector.iterations
                          and rng.random() < 0.8 else sector.iterations)
        detail["idle"] = rng.randint(0, 8)

        # Most answers then start after the write, which comes about three
        # cycles after the pass plus the idle cycles
        if detail["pass"] < sector.iterations and rng.random() < 0.7:
            values, magnitude, _ = sector.answers[detail["pass"]]
            delay = detail["idle"] + 3 + rng.choice([1, 2, 4, 8, 16])
            sector.answers[detail["pass"]] = (values, magnitude, delay)
    elif kind == "apriori":
        sector = rng.choice([sector for sector in group if sector.iterations])
        detail["sector"] = sector
        detail["pass"] = rng.randint(0, sector.iterations - 1)
        detail["idle"] = rng.randint(0, 2 * sector.beats())
    elif kind == "retry":
        sector = next(sector for sector in group if sector.retries)
        detail["sector"] = sector
        detail["retry"] = rng.randint(1, len(sector.retries))
        detail["way"] = rng.choice(["write", "write", "pass", "answer"])
        detail["idle"] = rng.randint(0, 8)
        detail["gap"] = rng.randint(0, 1)
        detail["beat"] = rng.randint(1, sector.beats(sector.retries[detail["retry"] - 1].mode)
                                     - 1)
        detail["delay"] = rng.randint(1, 8)
    elif kind == "pop":
        total = sum(sector.commanded() for sector in group)
        detail["popped"] = rng.randint(0, total - 1)
        detail["way"] = rng.choice(["after", "after", "before"])
        detail["idle"] = rng.choice(AFTER_IDLE)
        detail["gap"] = rng.randint(0, 1)
        detail["train"] = rng.randint(0, total - detail["popped"] + 1)
    elif kind == "push":
        detail["way"] = rng.choice(["before", "after"])
        detail["idle"] = rng.choice(AFTER_IDLE)
        detail["gap"] = rng.randint(0, 1)
        detail["busy"] = rng.random() < 0.5
        sector = rng.choice(group)
        detail["sector"] = sector
        detail["beat"] = rng.randint(1, sector.beats() - 1)
    elif kind == "full":
        detail["idle"] = rng.randint(0, 100)
    return kind, detail


def draw_episode(rng, number, tags, policies, kind=None):
    held = kind == "retry" or rng.random() < 0.3
    if kind == "full":
        group = draw_full_group(rng, tags)
    else:
        group = draw_group(rng, tags, policies, held)
    if kind in ("apriori", "pass_end") and not any(sector.iterations for sector in group):
        sector = rng.choice(group)
        sector.iterations = 1
        sector.answers = [(*rng.choice(mixed.ANSWERS), rng.choice(ANSWER_DELAYS))]
    pick = rng.random()
    holds = False
    if pick < 0.4:
        ready = (0, 0, 0)
    elif pick < 0.7:
        ready = (1, rng.choice([90, 95, 98]), 0)
    else:
        ready, holds = (0, 0, 0), True
    slow = rng.random() < 0.2
    latency = (rng.randint(60, 90), 120) if slow else (4, rng.choice([4, 5, 6]))
    episode = Episode(number, group, ready, holds, latency, rng.choice([60, 80, 100]),
                      rng.choice([0, 20, 40]))
    for sector in group:
        sector.holds = mixed.draw_holds(rng, sector) if holds else []
    if kind:
        episode.moment, episode.detail = draw_moment(rng, group, kind)
        episode.late_answer = rng.random() < 0.4
        if episode.moment == "push":
            episode.detail["dummy"] = Dummy(next(tags), rng.choice([ONE_TRACK, TWO_TRACKS]))
    return episode


def draw_plan(seed, episodes):
    rng = random.Random(seed)
    policies = {mode: mixed.draw_policy(rng, mode) for mode in (ONE_TRACK, TWO_TRACKS,
                                                               THREE_TRACKS)}
    tags = iter(range(0x10, 0x100))
    # Every kind in each round, the moments next to a-priori data twice
    kinds = []
    while len(kinds) < episodes:
        round_kinds = list(MOMENTS) + ["pass_end", "apriori"]
        kinds += rng.sample(round_kinds, len(round_kinds))
    drawn = [draw_episode(rng, number, tags, policies, kind)
             for number, kind in enumerate(kinds[:episodes])]
    drawn.append(draw_episode(rng, episodes, tags, policies))
    return Plan(policies, drawn)


# Script

@dataclass
class Reset:
    """One soft-reset write of the script and what it was meant to hit."""
    episode: Episode
    label: str
    waited: bool          # wait_soft_reset right after the write
    lines: tuple          # script lines of the moment, the write among them
    epoch: int            # epoch after it


class Builder:
    def __init__(self, seed, plan):
        self.plan = plan
        self.s = Script().set("seed", seed).set("snr", 99).set("gap", 400).set("apb_gap", 1)
        self.media = 0
        self.epoch = 0
        self.resets = []
        self.mark = 0
        self.dummies = []

    def begin(self):
        self.mark = len(self.s.lines)

    def lay(self, group):
        tb_run.lay_sectors(self.s, [(sector.length, nbr_addr(sector.tag)) for sector in group],
                           first_preamble=FIRST_SECTOR_PREAMBLE)
        for sector in group:
            sector.index = self.media
            sector.epoch = self.epoch
            self.media += 1

    def push(self, sector, expect=True):
        word0 = (sector.tag | sector.mode << 8 | sector.mode << 12 | sector.iterations << 16
                 | sector.scale << 24 | (NBR_ENABLE if sector.nbr else 0)
                 | (HOLD if sector.retries else 0))
        address = nbr_addr(sector.tag) if sector.nbr else 0
        s = self.s
        for register, value in zip(CMD_WORD, (word0, sector.length, address & 0xFFFFFFFF,
                                              address >> 32)):
            s.write_expect(register, value)
        if expect:
            s.write_expect(CMD_PUSH, 1)

    def setup(self, episode):
        s = self.s
        s.add("llr_ready", *episode.ready)
        s.set("axi_lat_min", episode.latency[0]).set("axi_lat_max", episode.latency[1])
        s.set("axi_ready", episode.axi_ready).set("apr_gap", episode.apr_gap)
        self.lay(episode.group)
        for sector in episode.group:
            for beat, cycles in sector.holds:
                tb_run.hold_llr(s, sector.tag, beat, cycles, sector.length,
                                sector.pass_tracks())
            mask = mixed.track_mask(sector.mode)
            for number, (values, magnitude, delay) in enumerate(sector.answers):
                if number == 0:
                    s.add("apr_answer", sector.index, sector.tag, sector.epoch, mask, delay,
                          values, magnitude)
                else:
                    s.add("apr_answer_iteration", sector.index, sector.tag, sector.epoch, mask,
                          number, delay, values, magnitude)
        for sector in episode.group:
            self.push(sector)
        s.write_expect(CTRL, CTRL_ENABLE)
        s.poll(BLOCK_STATUS, PREPARED, PREPARED)

    def commanded_passes(self, group, pop=True):
        for sector in group:
            self.s.add("wait_llr", sector.commanded() * sector.beats(), WAIT_LIMIT, sector.tag)
            if pop:
                mixed.pop_records(self.s, sector.commanded())

    def retry_write(self, sector, number, delay):
        retry = sector.retries[number - 1]
        mode, scale, apriori = retry.written
        if retry.apriori:
            self.s.add("apr_after_write", sector.index, sector.tag, sector.epoch,
                       mixed.track_mask(retry.mode), delay, retry.values, retry.magnitude,
                       number)
        self.s.write_expect(RETRY, sector.tag | mode << 8 | scale << 12 | int(apriori) << 17)

    def retries(self, sector, rng, upto=None):
        """Retry passes of a held sector, each answered when it takes a-priori
        input, and its release if the policy keeps it."""
        sent = sector.commanded() * sector.beats()
        last = len(sector.retries) if upto is None else upto
        for number in range(1, last + 1):
            self.retry_write(sector, number, rng.randint(1, 8))
            self.s.poll(BLOCK_STATUS, RETRY_PENDING, 0)
            sent += sector.beats(sector.retries[number - 1].mode)
            self.s.add("wait_llr", sent, WAIT_LIMIT, sector.tag)
            mixed.pop_records(self.s, 1)
        if upto is None and sector.release:
            self.s.write_expect(RETRY, sector.tag | 1 << 16)
            self.s.poll(BLOCK_STATUS, RETRY_PENDING, 0)
        return sent

    def complete(self, episode, rng):
        self.commanded_passes(episode.group)
        for sector in episode.group:
            if sector.retries:
                self.retries(sector, rng)

    def read_record(self):
        for address in STATUS_WORD:
            self.s.read(address)

    def soft_reset(self, episode, label, wait=True):
        """The write, the wait for its end and the reads that check it. Some
        soft resets pop records back to back while they drain, and then poll
        for the end, because wait_soft_reset must see the drain begin."""
        s = self.s
        pops = episode.detail.get("drain_pops", 0) if wait else 0
        again = episode.detail.get("again") and wait
        if pops or again:
            s.set("apb_gap", 0)
        s.write_expect(CTRL, SOFT_RESET)

        # Back to back, the second write's first access is inside the drain
        # however short the drain is, so it must not start another soft reset
        if again:
            s.write_expect(CTRL, SOFT_RESET)
            label += ", written again right after"
        self.pop_train(pops)
        if pops:
            label += f", then {pops} records popped"
        self.written(episode, label, wait and not pops and not again)

    def pop_train(self, count):
        for _ in range(count):
            self.read_record()
            self.s.write(STATUS_POP, 1)

    def after(self, wait):
        s = self.s
        if wait:
            s.add("wait_soft_reset", WAIT_LIMIT)
        else:
            s.set("apb_gap", 1)
            s.poll(BLOCK_STATUS, BUSY, 0, reads=POLL_READS)
        s.read(BLOCK_STATUS).read(IRQ_STATUS).read(CTRL).read(APR_DISCARD)
        s.write_expect(IRQ_CLEAR, IRQ_SOFT_RESET_DONE)
        s.read(IRQ_STATUS)
        s.set("apb_gap", 1)

    def moment(self, episode, rng):
        kind, detail = episode.moment, episode.detail
        s = self.s
        sector = detail.get("sector")
        self.begin()
        if kind == "start":
            if detail["gate"]:
                s.add("wait_gate", WAIT_LIMIT)
            s.idle(detail["idle"])
            label = (f"{detail['idle']} cycles after the last read gate of the group"
                     if detail["gate"] else
                     f"{detail['idle']} cycles after the group was prepared")
            self.soft_reset(episode, label)
        elif kind == "mid_pass":
            beat = detail["pass"] * sector.beats() + detail["beat"]
            label = f"beat {beat} of tag {sector.tag:#x}, pass {detail['pass']}"

            # TREADY low from the beat on, so a beat waits when the drain starts
            if detail["hold"] and tb_run.inside_window(beat, sector.length,
                                                       sector.pass_tracks()):
                tb_run.hold_llr(s, sector.tag, beat, detail["hold"], sector.length,
                                sector.pass_tracks())
                label += f", TREADY held {detail['hold']} cycles after it"
            s.add("wait_llr", beat, WAIT_LIMIT, sector.tag)
            self.soft_reset(episode, label)
        elif kind == "pass_end":
            beat = (detail["pass"] + 1) * sector.beats()
            s.add("wait_llr", beat, WAIT_LIMIT, sector.tag)
            s.idle(detail["idle"])
            label = (f"{detail['idle']} idle cycles after pass {detail['pass']} of tag "
                     f"{sector.tag:#x} ({sector.iterations} iterations)")
            self.soft_reset(episode, label)
        elif kind == "apriori":
            beat = (detail["pass"] + 1) * sector.beats()
            delay = sector.answers[detail["pass"]][2]
            s.add("wait_llr", beat, WAIT_LIMIT, sector.tag)
            s.idle(max(delay, 1) + tb_run.APR_FINAL_HOLD + detail["idle"])
            label = (f"answer {detail['pass'] + 1} of tag {sector.tag:#x}, delay {delay}, "
                     f"{detail['idle']} cycles in")
            self.soft_reset(episode, label)
        elif kind == "retry":
            self.retry_moment(episode, rng)
        elif kind == "pop":
            self.pop_moment(episode)
        elif kind == "push":
            self.push_moment(episode)
        elif kind == "full":
            s.poll(BLOCK_STATUS, STATUS_LEVEL, STATUS_DEPTH << 8, reads=WAIT_LIMIT // 4)
            s.idle(detail["idle"])
            label = f"{detail['idle']} cycles after the status queue filled"
            self.soft_reset(episode, label)

    def retry_moment(self, episode, rng):
        detail = episode.detail
        sector, number = detail["sector"], detail["retry"]
        self.commanded_passes(episode.group)
        for other in episode.group:
            if other.retries and other is not sector:
                self.retries(other, rng)
        sent = self.retries(sector, rng, upto=number - 1)
        self.begin()
        s = self.s
        retry = sector.retries[number - 1]
        s.set("apb_gap", detail["gap"])
        self.retry_write(sector, number, detail["delay"])
        if detail["way"] == "pass":
            beat = sent + detail["beat"]
            s.set("apb_gap", 1)
            s.add("wait_llr", beat, WAIT_LIMIT, sector.tag)
            label = f"beat {beat} of tag {sector.tag:#x}, in retry {number}"
        elif detail["way"] == "answer" and retry.apriori:
            s.idle(detail["delay"] + detail["idle"])
            label = f"{detail['delay'] + detail['idle']} cycles into retry {number}'s answer"
        else:
            s.idle(detail["idle"])
            label = (f"{detail['idle']} idle cycles after RETRY {number} of tag {sector.tag:#x}"
                     f" (a-priori {int(retry.apriori)})")
        self.soft_reset(episode, label)

    def pop_moment(self, episode):
        detail = episode.detail
        s = self.s
        self.commanded_passes(episode.group, pop=False)
        total = sum(sector.commanded() for sector in episode.group)
        s.poll(BLOCK_STATUS, STATUS_LEVEL, total << 8, reads=WAIT_LIMIT // 4)
        for _ in range(detail["popped"]):
            self.read_record()
            s.write_expect(STATUS_POP, 1)
        self.begin()
        way, gap, idle = detail["way"], detail["gap"], detail["idle"]
        self.read_record()
        if way == "before":
            s.set("apb_gap", gap)
            s.write(STATUS_POP, 1)
            self.soft_reset(episode, f"right after a STATUS_POP, gap {gap}")
            return

        # The head was read before the write, so every pop below follows a read
        # of what it pops
        s.set("apb_gap", 0)
        s.write_expect(CTRL, SOFT_RESET)
        s.idle(idle)
        s.write(STATUS_POP, 1)
        self.pop_train(detail["train"])
        label = f"STATUS_POP {idle} idle cycles after it, then {detail['train']} more"
        self.written(episode, label)

    def written(self, episode, label, wait=False):
        """Bookkeeping of a soft-reset write in the script and the checks after
        its end."""
        lines = tuple(self.s.lines[self.mark:])
        self.epoch = (self.epoch + 1) % EPOCHS
        self.resets.append(Reset(episode, label, wait, lines, self.epoch))
        self.after(wait)

    def push_moment(self, episode):
        detail = episode.detail
        s = self.s
        sector, dummy = detail["sector"], detail["dummy"]
        if detail["busy"]:
            s.add("wait_llr", detail["beat"], WAIT_LIMIT, sector.tag)
        else:
            self.commanded_passes(episode.group)
        self.begin()
        dummy.epoch = self.epoch
        self.dummies.append(dummy)
        self.push(dummy, expect=False)
        gap, idle = detail["gap"], detail["idle"]
        if detail["way"] == "before":
            s.set("apb_gap", gap)
            s.write_expect(CMD_PUSH, 1)
            self.soft_reset(episode, f"right after a CMD_PUSH, gap {gap}", wait=True)
            return

        # A push that lands after the clear queues a command with no sector, so
        # a second soft reset drops it
        s.set("apb_gap", 0)
        s.write_expect(CTRL, SOFT_RESET)
        s.idle(idle)
        s.write(CMD_PUSH, 1)
        self.written(episode, f"CMD_PUSH {idle} idle cycles after it")
        self.begin()
        self.soft_reset(episode, "second soft reset, behind a push that may have been taken")

    def late_answer(self, episode, rng):
        """Beats of a sector from before the soft reset, sent after it."""
        sector = rng.choice(episode.group)
        retry = rng.randint(0, len(sector.retries))
        self.s.add("apr", sector.index, sector.tag, sector.epoch, mixed.track_mask(sector.mode),
                   rng.randint(16, 400), mixed.APR_RANDOM, 60, retry)

    def build(self, seed):
        rng = random.Random(seed + 1000)
        s = self.s
        tb_run.media_format(s, Format(), self.plan.episodes[0].group[0].length)
        for mode, policy in self.plan.policies.items():
            tb_run.program_zone(s, mode, mixed.zone_with_policy(mode, policy))
        s.set("apr_period", 1).set("apr_deadline", 2)
        for episode in self.plan.episodes[:-1]:
            self.setup(episode)
            self.moment(episode, rng)
            if episode.late_answer:
                self.late_answer(episode, rng)
            s.add("wait_gate", WAIT_LIMIT)
        last = self.plan.last()
        self.setup(last)
        self.complete(last, rng)
        s.idle(200)
        s.read(APR_DISCARD).read(CMD_DROPPED).read(IRQ_STATUS).read(BLOCK_STATUS)
        return s


# Records

@dataclass
class Case:
    cycle: int
    what: str
    expected: str
    seen: str


def started_writes(writes, clears):
    """Soft-reset writes that start a soft reset, and those whose first access
    cycle falls in one already in progress, which have no effect."""
    started, ignored = [], []
    for cycle in writes:
        if started:
            clear = clears[len(started) - 1] if len(clears) >= len(started) else None
            if started[-1] < cycle - 1 and (clear is None or cycle - 1 <= clear):
                ignored.append(cycle)
                continue
        started.append(cycle)
    return started, ignored


class Run:
    """The records of a run, cut into soft resets, with the checks' findings."""

    def __init__(self, records, plan, builder, seed):
        self.records = records
        self.plan = plan
        self.builder = builder
        self.seed = seed
        self.apb = records.apb()
        self.llr = records.llr()
        self.apr = [(int(r[0]), int(r[1]), int(r[2]), int(r[5]), int(r[7]))
                    for r in tb_run.trace(records.folder, "apr.txt")]
        self.clears = [int(r[0]) for r in tb_run.trace(records.folder, "clear.txt")]
        self.writes, self.ignored = self._writes()
        self.cases = []
        self.sectors = {sector.tag: sector for episode in plan.episodes
                        for sector in episode.group}
        self.sectors.update({dummy.tag: dummy for dummy in builder.dummies})
        self.live = self._live()

    def _writes(self):
        return started_writes([a.cycle for a in self.apb if a.write and a.addr == CTRL
                               and a.data & CTRL_SOFT_RESET], self.clears)

    def fail(self, cycle, what, expected, seen):
        self.cases.append(Case(cycle, what, expected, seen))

    def drains(self):
        return list(zip(self.writes, self.clears))

    def in_drain(self, cycle):
        """Whether the soft reset is in progress in this cycle."""
        return any(write < cycle <= clear for write, clear in self.drains())

    def interval(self, cycle):
        """Soft resets whose clear lies before the cycle."""
        return bisect_left(self.clears, cycle)

    def _live(self):
        """Tags pushed and taken after each clear, by interval."""
        commands, _, _ = model_records.decode_apb(
            list(tb_run.trace(self.records.folder, "apb.txt")), tb_run._package())
        tags = defaultdict(set)
        for command in commands:
            tags[self.interval(command.cycle)].add(command.tag)
        return tags


def check_resets(run):
    """Every soft reset ends once, with the new epoch, cleared queues and the
    done interrupt."""
    resets = run.builder.resets
    if len(run.writes) != len(resets) or len(run.clears) != len(resets):
        run.fail(run.writes[-1] if run.writes else 0, "soft resets in the run",
                 f"{len(resets)} writes and as many clears",
                 f"{len(run.writes)} writes, clears in cycles {run.clears}")
    for number, (write, clear) in enumerate(run.drains()):
        following = run.writes[number + 1] if number + 1 < len(run.writes) else None
        if not write < clear or (following is not None and clear >= following):
            run.fail(write, f"soft reset {number}", "its clear before the next write",
                     f"written in {write}, clear in {clear}")
    reads = [a for a in run.apb if not a.write]
    for number, (write, clear) in enumerate(run.drains()):
        reset = resets[number]
        after = [a for a in reads if a.cycle - 1 > clear]

        def first(address):
            return next((a for a in after if a.addr == address), None)

        status, irq, ctrl = first(BLOCK_STATUS), first(IRQ_STATUS), first(CTRL)
        if status is None or irq is None or ctrl is None:
            run.fail(clear, f"soft reset {number}", "reads after the clear", "none")
            continue
        want = reset.epoch << EPOCH_SHIFT
        if reset.waited:
            if status.data != want:
                run.fail(status.cycle, f"soft reset {number}: BLOCK_STATUS in the first access "
                         "after the clear", f"{want:#06x} (epoch {reset.epoch}, queues empty)",
                         f"{status.data:#06x}")
        elif status.data & (BUSY | 3 << EPOCH_SHIFT) != want:
            run.fail(status.cycle, f"soft reset {number}: BLOCK_STATUS after the end",
                     f"busy 0, epoch {reset.epoch}", f"{status.data:#06x}")
        if not irq.data & IRQ_SOFT_RESET_DONE:
            run.fail(irq.cycle, f"soft reset {number}: IRQ_STATUS", "bit 9 set",
                     f"{irq.data:#05x}")
        if ctrl.data != CTRL_ENABLE:
            run.fail(ctrl.cycle, f"soft reset {number}: CTRL", "0x1", f"{ctrl.data:#x}")
        cleared = next((a for a in after if a.addr == IRQ_STATUS and a.cycle > irq.cycle), None)
        if cleared is None:
            run.fail(clear, f"soft reset {number}", "a read after IRQ_CLEAR", "none")
        elif cleared.data & IRQ_SOFT_RESET_DONE:
            run.fail(cleared.cycle, f"soft reset {number}: IRQ_STATUS after IRQ_CLEAR",
                     "bit 9 clear", f"{cleared.data:#05x}")


def check_end(run):
    """At the end the block is idle in the last epoch with both queues empty."""
    reads = [a for a in run.apb if not a.write and a.addr in (BLOCK_STATUS, IRQ_STATUS)]
    status = [a for a in reads if a.addr == BLOCK_STATUS][-1:]
    irq = [a for a in reads if a.addr == IRQ_STATUS][-1:]
    want = run.builder.epoch << EPOCH_SHIFT
    if not status or status[0].data != want:
        run.fail(status[0].cycle if status else 0, "BLOCK_STATUS at the end", f"{want:#06x}",
                 f"{status[0].data:#06x}" if status else "no read")
    if not irq or irq[0].data & STATUS_AVAILABLE:
        run.fail(irq[0].cycle if irq else 0, "IRQ_STATUS at the end", "no record left",
                 f"{irq[0].data:#05x}" if irq else "no read")


def check_refusals(run):
    """CMD_PUSH and RETRY end with PSLVERR exactly when their first access cycle
    falls in a soft reset, and CMD_DROPPED counts the refused pushes."""
    refused = 0
    for access in run.apb:
        if not access.write or access.addr not in (CMD_PUSH, RETRY):
            continue
        want = int(run.in_drain(access.cycle - 1))
        if access.addr == CMD_PUSH:
            refused += want
        if access.slverr != want:
            name = "CMD_PUSH" if access.addr == CMD_PUSH else "RETRY"
            run.fail(access.cycle, f"{name} with first access cycle {access.cycle - 1}",
                     f"PSLVERR {want}", f"PSLVERR {access.slverr}")
    dropped = [a for a in run.apb if not a.write and a.addr == CMD_DROPPED]
    if not dropped or dropped[-1].data != refused:
        run.fail(dropped[-1].cycle if dropped else 0, "CMD_DROPPED at the end",
                 str(refused), str(dropped[-1].data) if dropped else "no read")


def window_steps(sector, track, pass_, iteration):
    mode = sector.pass_mode(pass_, iteration)
    return [list(range(first, last + 1, 16))
            for first, last in tb_run.track_windows(sector.length, mode, track)]


def check_llr(run):
    """No beat of an epoch leaves after its clear, the drain sends at most what
    the output FIFO held and one closing beat, and every packet of a cut
    sector is a window's packet or its start closed by that beat."""
    live = run.live
    cycles = [beat.cycle for beat in run.llr]
    groups = defaultdict(list)
    for beat in run.llr:
        interval = run.interval(beat.cycle)
        if beat.tag not in live[interval] or beat.epoch != interval % EPOCHS:
            run.fail(beat.cycle, f"LLR beat of tag {beat.tag:#x} epoch {beat.epoch}",
                     f"a sector pushed after clear {interval - 1} in epoch {interval % EPOCHS}",
                     "a beat of an earlier sector or epoch")
        groups[(beat.tag, beat.epoch, beat.track, beat.pass_, beat.iteration)].append(beat)

    for number, (write, clear) in enumerate(run.drains()):
        first = bisect_right(cycles, write)
        late = run.llr[first:bisect_right(cycles, clear)]
        closing = [b for index, b in enumerate(late, start=first)
                   if index and closes(run.llr[index - 1], b)]

        # One beat may still enter the FIFO in the cycle the drain starts
        if late and (len(late) - len(closing) > LLR_FIFO_DEPTH + 1 or len(closing) > 1):
            run.fail(late[0].cycle, f"soft reset {number}: LLR beats in the drain",
                     f"at most {LLR_FIFO_DEPTH + 1} beats from the output FIFO and one "
                     "closing beat", f"{len(late)} beats, {len(closing)} closing, cycles "
                     f"{late[0].cycle} to {late[-1].cycle}")
        before = bisect_right(cycles, clear)
        if before and not run.llr[before - 1].last:
            run.fail(run.llr[before - 1].cycle, f"soft reset {number}: last beat before the "
                     "clear", "TLAST", str(run.llr[before - 1]))

    final = len(run.clears)
    for key, beats in groups.items():
        sector = run.sectors.get(key[0])
        if sector is None or run.interval(beats[0].cycle) == final:
            continue
        write = run.writes[run.interval(beats[0].cycle)] if run.writes else 0
        check_cut_packets(run, key, beats, sector, write)


def closes(previous, beat):
    """Whether beat is the zero beat that closes the packet of the beat before."""
    return (not previous.last and beat.abort and beat.final and beat.last and not beat.first
            and not any(beat.llrs) and beat.step == previous.step + 16
            and (beat.tag, beat.epoch, beat.track, beat.pass_, beat.iteration)
            == (previous.tag, previous.epoch, previous.track, previous.pass_, previous.iteration))


def check_cut_packets(run, key, beats, sector, write):
    tag, _, track, pass_, iteration = key
    try:
        windows = window_steps(sector, track, pass_, iteration)
    except IndexError:
        run.fail(beats[0].cycle, f"LLR beats {key}", "a pass the plan runs", "an unplanned pass")
        return
    packets, current = [], []
    for beat in beats:
        current.append(beat)
        if beat.last:
            packets.append(current)
            current = []
    if current:
        run.fail(current[-1].cycle, f"packet of {key}", "TLAST before the clear", "left open")
    if len(packets) > len(windows):
        run.fail(packets[-1][0].cycle, f"packets of {key}", f"at most {len(windows)}",
                 str(len(packets)))
    for index, (packet, steps) in enumerate(zip(packets, windows)):
        got = [b.step for b in packet]
        firsts = [b.first for b in packet]
        if got == steps and firsts == [1] + [0] * (len(steps) - 1):
            continue
        end = packet[-1]
        cut = packet[:-1]
        if (cut and [b.step for b in cut] == steps[:len(cut)] and len(cut) < len(steps)
                and closes(cut[-1], end) and end.cycle > write
                and [b.first for b in cut] == [1] + [0] * (len(cut) - 1)):
            continue
        run.fail(packet[0].cycle, f"packet {index} of {key}",
                 f"steps {steps[0]} to {steps[-1]}, or a start of them closed by a zero beat "
                 "with abort and final_packet after the soft reset",
                 f"steps {got[:3]}...{got[-2:]}, first {firsts[:2]}, last beat abort "
                 f"{end.abort} final {end.final} in cycle {end.cycle}")


def check_apriori(run):
    """A-priori beats in the drain finish the packet in progress, and every
    beat after a clear for a sector of an earlier epoch is counted."""
    for number, (write, clear) in enumerate(run.drains()):
        inside = [a for a in run.apr if write < a[0] <= clear]
        if not inside:
            continue
        before = [a for a in run.apr if a[0] <= write]
        open_packet = before and not before[-1][3]
        same = all(a[1:3] + a[4:] == before[-1][1:3] + before[-1][4:] for a in inside)
        ends = [a[3] for a in inside]
        if not (open_packet and same and ends == [0] * (len(ends) - 1) + [1]):
            run.fail(inside[0][0], f"soft reset {number}: a-priori beats in the drain",
                     "the rest of the packet in progress at the write, up to its TLAST",
                     f"{len(inside)} beats of tag/epoch {sorted({a[1:3] for a in inside})} "
                     f"from cycle {inside[0][0]}, TLAST {ends.count(1)} times")

    # A beat for a sector that waits is never counted, nor one taken in a
    # drain, from its first cycle on. Any other beat is counted.
    live = run.live
    must = []
    for cycle, tag, epoch, _, _ in run.apr:
        interval = run.interval(cycle)
        if tag in live[interval] and epoch == interval % EPOCHS:
            continue
        if not run.in_drain(cycle):
            must.append(cycle)
    for access in run.apb:
        if access.write or access.addr != APR_DISCARD:
            continue
        sampled = access.cycle - 1
        least = bisect_right(must, sampled - COUNT_SLACK)
        most = bisect_right(must, sampled)
        count = access.data & 0xFFFF
        if not least <= count <= most:
            run.fail(access.cycle, "ERR_COUNT5 (a-priori discards)",
                     f"{least} to {most}: beats after a clear for a sector of an earlier epoch",
                     str(count))


def status_groups(run):
    """Six-word status reads in order, as (first access cycles, words)."""
    groups, current = [], []
    for access in run.apb:
        if access.write or access.addr not in STATUS_WORD:
            continue
        if access.addr == STATUS_WORD[0]:
            current = []
        current.append(access)
        if len(current) == len(STATUS_WORD):
            groups.append(([a.cycle - 1 for a in current], tuple(a.data for a in current)))
    return groups


def torn(run, cycles):
    return any(cycles[0] <= clear < cycles[-1] for clear in run.clears)


def check_status(run):
    """Each record is read once, and the records of a sector are the first of
    its passes in order, all of them for a sector of the last epoch."""
    seen = Counter()
    by_tag = defaultdict(list)
    for cycles, words in status_groups(run):
        if not words[0] or torn(run, cycles):
            continue
        key = (words[0] & 0xFF, (words[0] >> 8) & 3, (words[0] >> 10) & 3,
               (words[0] >> 12) & 3)
        seen[key] += 1
        if seen[key] == 2:
            run.fail(cycles[0], f"status record {key}", "read once", "read again")
        by_tag[key[0]].append((cycles[0], key))
    final = {sector.tag for sector in run.plan.last().group}
    for tag, entries in by_tag.items():
        sector = run.sectors.get(tag)
        if sector is None:
            run.fail(entries[0][0], f"status record of tag {tag:#x}", "a planned tag", "unknown")
            continue
        got = [key[2:] for _, key in entries]
        want = sector.passes()
        if got != want[:len(got)] or any(key[1] != sector.epoch for _, key in entries):
            run.fail(entries[0][0], f"status records of tag {tag:#x}",
                     f"passes {want} in epoch {sector.epoch}, or their first ones",
                     f"{[key[1:] for _, key in entries]}")
    for tag in final:
        sector = run.sectors[tag]
        got = [key[2:] for _, key in by_tag.get(tag, [])]
        if got != sector.passes():
            run.fail(run.clears[-1] if run.clears else 0, f"status records of tag {tag:#x}, "
                     "a sector after the last soft reset", f"{sector.passes()}", str(got))


# Model

def model_keys(beats, tags):
    grouped = defaultdict(list)
    for beat in beats:
        if beat[0] in tags:
            grouped[tuple(beat[:5])].append(tuple(beat[5:10]) + (list(beat[10]),))
    return grouped


def check_model(run, result):
    """The sectors after the last soft reset against the model: every beat,
    every record and the AFE codes of the whole run. Passes of earlier sectors
    whose records firmware read before their soft reset must be the model's
    too where the model has the sector."""
    records = run.records
    final = {sector.tag for sector in run.plan.last().group}
    got = model_keys([(b.tag, b.epoch, b.track, b.pass_, b.iteration, b.step, b.first, b.abort,
                       b.final, b.last, b.llrs) for b in run.llr], run.sectors)
    cycles = defaultdict(list)
    for b in run.llr:
        cycles[(b.tag, b.epoch, b.track, b.pass_, b.iteration)].append(b.cycle)
    want = model_keys(result.llr, run.sectors)
    planned = {(sector.tag, sector.epoch, track, pass_, iteration)
               for tag in final for sector in [run.sectors[tag]]
               for pass_, iteration in sector.passes()
               for track in range(sector.pass_mode(pass_, iteration) + 1)}
    for what, keys in (("block", {k for k in got if k[0] in final}),
                       ("model", {k for k in want if k[0] in final})):
        if keys != planned:
            run.fail(run.clears[-1] if run.clears else 0, f"passes of the last sectors, {what}",
                     str(sorted(planned)), str(sorted(keys)))

    read_before = set()
    for reads, words in status_groups(run):
        interval = run.interval(reads[-1])
        if words[0] and interval < len(run.writes) and reads[-1] < run.writes[interval]:
            read_before.add((words[0] & 0xFF, (words[0] >> 8) & 3, (words[0] >> 10) & 3,
                             (words[0] >> 12) & 3))
    compared = 0
    for key, beats in got.items():
        earlier = (key[0], key[1], key[3], key[4]) in read_before
        if key[0] not in final and not (earlier and key in want):
            continue
        compared += key[0] not in final
        model = want.get(key, [])
        for index, (g, w) in enumerate(zip(beats, model)):
            if g != w:
                run.fail(cycles[key][index], f"LLR beat {index} of {key}",
                         f"model {w[:5]} {w[5]}", f"block {g[:5]} {g[5]}")
                break
        if len(beats) != len(model):
            run.fail(cycles[key][-1], f"beats of {key}", str(len(model)), str(len(beats)))

    afe = {c: (p, f) for c, p, f in records.afe(tb_run.FIRST_COMPARED_CYCLE)}
    for cycle, phase, freq in result.afe:
        if cycle >= tb_run.FIRST_COMPARED_CYCLE and afe.get(cycle) != (phase, freq):
            run.fail(cycle, "AFE codes", f"model {(phase, freq)}", f"block {afe.get(cycle)}")
            break

    block = [words for _, words in status_groups(run) if words[0] & 0xFF in final]
    model = [tuple(words) for words in result.status if words[0] & 0xFF in final]
    if not tb_run.model_top().same_records(block, model):
        run.fail(run.clears[-1] if run.clears else 0, "status records of the last sectors",
                 "; ".join(" ".join(f"{w:08x}" for w in r) for r in model),
                 "; ".join(" ".join(f"{w:08x}" for w in r) for r in block))
    for words in block:
        if words[0] & (SYNC_FAIL | ABORT_BITS | READER_FAILED):
            run.fail(0, f"status of tag {words[0] & 0xFF:#x}", "no fail or abort bit",
                     f"{words[0]:08x}")
    return compared


# Summary and report

def answer_packets(run):
    """A-priori packets by (tag, epoch, retry), as (first cycle, last cycle,
    closed) in order."""
    packets = defaultdict(list)
    for cycle, tag, epoch, last, retry in run.apr:
        key = (tag, epoch, retry)
        if not packets[key] or packets[key][-1][2]:
            packets[key].append([cycle, cycle, last])
        else:
            packets[key][-1][1:] = [cycle, last]
    return packets


def pass_ends(run):
    """Cycle of the last final-packet beat of every pass, by (tag, epoch, pass,
    iteration)."""
    ends = {}
    for beat in run.llr:
        if beat.final and beat.last and not beat.abort:
            ends[(beat.tag, beat.epoch, beat.pass_, beat.iteration)] = beat.cycle
    return ends


def moments(run):
    """What each soft reset met, taken from the records."""
    gate = {row[0]: row[2] for row in run.records.adc()}
    waits = tb_run.llr_waits(run.records.folder)
    cycles = [beat.cycle for beat in run.llr]
    ends = pass_ends(run)
    answers = answer_packets(run)
    pops = [a.cycle - 1 for a in run.apb if a.write and a.addr == STATUS_POP]
    pushes = [a.cycle - 1 for a in run.apb if a.write and a.addr == CMD_PUSH]
    retries = [a.cycle for a in run.apb if a.write and a.addr == RETRY]
    levels = [(a.cycle, a.data) for a in run.apb if not a.write and a.addr == BLOCK_STATUS]
    found = []
    for number, (write, clear) in enumerate(run.drains()):
        seen = set()
        if clear - write <= 3:
            seen.add("drain of 3 cycles or less")
        elif clear - write > 100:
            seen.add("drain of over 100 cycles")
        if gate.get(write):
            seen.add("read gate high")
        if any(first <= write <= last for first, last, _, _ in waits):
            seen.add("LLR beat held by TREADY")
        index = bisect_right(cycles, write)
        if index and not run.llr[index - 1].last:
            seen.add("LLR packet open")
        if any(closes(run.llr[i - 1], run.llr[i])
               for i in range(max(index, 1), bisect_right(cycles, clear))):
            seen.add("closing beat sent")
        live = {(tag, number % EPOCHS) for tag in run.live[number]}
        for (tag, epoch, pass_, iteration), end in ends.items():
            if 0 <= write - end <= NEAR:
                seen.add("within 12 cycles after a pass end")
            sector = run.sectors.get(tag)
            if ((tag, epoch) not in live or pass_ == PASS_RETRY or end > write
                    or iteration >= sector.iterations):
                continue
            done = [key for key, cycle in ends.items() if key[:2] == (tag, epoch)
                    and key[2] != PASS_RETRY and cycle <= write]
            packets = answers.get((tag, epoch, 0), [])
            if len(done) == iteration + 1 and (len(packets) <= iteration
                                               or packets[iteration][0] > write):
                seen.add("sector waiting for its a-priori data")
        for (tag, epoch, _), packets in answers.items():
            if any(first <= write and (write < last or not closed)
                   for first, last, closed in packets):
                seen.add("a-priori answer in progress" if (tag, epoch) in live
                         else "a-priori beats of an earlier epoch in progress")
        if any(write < a[0] <= clear for a in run.apr):
            seen.add("a-priori beats taken in the drain")
        if any(0 <= write - cycle <= NEAR for cycle in retries):
            seen.add("within 12 cycles after a RETRY write")
        level = [data for cycle, data in levels if cycle < write][-1:]
        if level and level[0] & STATUS_LEVEL == STATUS_DEPTH << 8:
            seen.add("status queue full")
        for cycle in run.ignored:
            if cycle == clear:
                seen.add("second soft-reset write with PREADY in the clear cycle")
            elif write < cycle < clear:
                seen.add("second soft-reset write in the drain")
        for name, firsts in (("STATUS_POP", pops), ("CMD_PUSH", pushes)):
            for cycle in firsts:
                if cycle == clear:
                    seen.add(f"{name} first access in the clear cycle")
                elif cycle == clear + 1:
                    seen.add(f"{name} first access in the cycle after the clear")
                elif write < cycle < clear:
                    seen.add(f"{name} in the drain")
                elif 0 <= write - cycle <= NEAR:
                    seen.add(f"{name} within 12 cycles before")
        found.append((number, write, clear, sorted(seen) or ["nothing above"]))
    return found


def summary(run, found, compared):
    tally = Counter(label for _, _, _, seen in found for label in seen)
    lengths = [clear - write for write, clear in run.drains()]
    late = sum(1 for cycle, tag, epoch, _, _ in run.apr if run.interval(cycle)
               and not run.in_drain(cycle) and tag not in run.live[run.interval(cycle)])
    lines = [f"seed {run.seed}: {len(run.writes)} soft resets, drains of "
             f"{min(lengths, default=0)} to {max(lengths, default=0)} cycles, "
             f"{late} a-priori beats of earlier sectors after a clear, "
             f"{compared} earlier passes compared with the model"]
    lines += [f"  {count:3d} {label}" for label, count in sorted(tally.items())]
    for (number, write, clear, seen), reset in zip(found, run.builder.resets):
        lines.append(f"  reset {number} ({reset.episode.moment}: {reset.label}) write {write} "
                     f"clear {clear}: {', '.join(seen)}")
    return "\n".join(lines)


def report(run, cases, limit=10):
    """Failures as cases: the soft reset before each, its script and records."""
    out = []
    for case in sorted(cases, key=lambda case: case.cycle)[:limit]:
        number = max(bisect_right(run.writes, case.cycle) - 1, 0)
        resets = run.builder.resets
        text = [f"seed {run.seed}, cycle {case.cycle}: {case.what}"]
        if resets and number < len(resets):
            reset = resets[number]
            write = run.writes[number] if number < len(run.writes) else None
            clear = run.clears[number] if number < len(run.clears) else None
            text.append(f"  after soft reset {number} ({reset.episode.moment}: {reset.label}), "
                        f"written in cycle {write}, clear in cycle {clear}")
            text += [f"    {line}" for line in reset.lines[-14:]]
        text.append(f"  expected: {case.expected}")
        text.append(f"  seen: {case.seen}")
        out.append("\n".join(text))
    if len(cases) > limit:
        out.append(f"... and {len(cases) - limit} more")
    return "\n".join(out)


def stopped(seed, builder, error):
    """A run that did not reach TB PASS, with the soft reset before where it
    stopped."""
    text = str(error)
    cycle = None
    for line in text.splitlines():
        if "at cycle" in line:
            cycle = int(line.split("at cycle")[1].split(":")[0].split()[0])
        elif cycle is None and line.startswith("[") and "]" in line:
            # Verilator prints the time, two units a clock cycle
            cycle = int(line[1:line.index("]")]) // 2
    folder = tb_run.RUNS / f"soft_reset_random_{seed}"
    apb, writes, clears = [], [], []
    try:
        apb = list(tb_run.trace(folder, "apb.txt"))
        writes = [int(r[0]) for r in apb
                  if r[1] == "W" and int(r[2], 16) == CTRL and int(r[3], 16) & CTRL_SOFT_RESET]
        clears = [int(r[0]) for r in tb_run.trace(folder, "clear.txt")]
    except (OSError, ValueError):
        pass
    lines = [f"seed {seed}: the run stopped before its end (cycle {cycle})"]
    started, _ = started_writes(writes, clears)
    if started and builder.resets:
        number = min(len(started), len(builder.resets)) - 1
        reset = builder.resets[number]
        clear = clears[number] if number < len(clears) else "none"
        lines.append(f"  last soft reset: {number}, written in cycle {started[number]}, clear "
                     f"in cycle {clear} ({reset.episode.moment}: {reset.label})")
        lines += [f"    {line}" for line in reset.lines[-14:]]
        lines.append("  transfers recorded from the write on (cycle, kind, address, data, "
                     "PSLVERR):")
        lines += [f"    {' '.join(r[:4])} {r[5]}" for r in apb
                  if int(r[0]) >= started[number]][:8]
    lines.append("  expected: TB PASS")
    lines.append("  seen: " + "\n        ".join(text.splitlines()[-12:]))
    return "\n".join(lines)


def run_seed(seed, episodes):
    plan = draw_plan(seed, episodes)
    builder = Builder(seed, plan)
    script = builder.build(seed)
    try:
        records = tb_run.run(script, f"soft_reset_random_{seed}", timeout=RUN_TIMEOUT, seed=seed)
    except (AssertionError, RuntimeError) as error:
        raise AssertionError(stopped(seed, builder, error)) from None

    run = Run(records, plan, builder, seed)
    check_resets(run)
    check_end(run)
    check_refusals(run)
    check_llr(run)
    check_apriori(run)
    check_status(run)
    result = tb_run.model_top().run(records.folder)
    compared = check_model(run, result)
    holds = [tb_run.LlrHold(sector.tag, beat, cycles) for sector in plan.last().group
             for beat, cycles in sector.holds]
    found = moments(run)
    text = summary(run, found, compared)
    (records.folder / "soft_resets.txt").write_text(text + "\n")
    print(text)
    assert not run.cases, report(run, run.cases)
    if holds:
        print(tb_run.check_llr_holds(records, holds))


SHORT_SEEDS = (1, 2, 3)
SHORT_EPISODES = 14
LONG_SEEDS = (11, 12, 13, 14, 15, 16)
LONG_EPISODES = 30


@pytest.mark.parametrize("seed", SHORT_SEEDS)
def test_top_soft_reset_random(seed):
    run_seed(seed, SHORT_EPISODES)


@pytest.mark.long
@pytest.mark.parametrize("seed", LONG_SEEDS)
def test_top_soft_reset_random_long(seed):
    run_seed(seed, LONG_EPISODES)
