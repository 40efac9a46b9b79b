"""LLR unit at the reduced size: retirement order, packets, TUSER, the a-priori ring and drain.

Expected values come from an independent implementation of doc/llr.rst.
"""

import random

import pytest

from conftest import run_sim, verilator_build
from test_llr_lane import bit_llrs, output_llr, random_step

SOURCES = [
    "rtl/sbr_pkg.sv",
    "rtl/sbr_llr_pkg.sv",
    "rtl/sbr_fifo.sv",
    "rtl/sbr_ram_1r1w.sv",
    "rtl/sbr_llr_lane.sv",
    "rtl/sbr_llr_retire.sv",
    "rtl/sbr_llr_apr.sv",
    "rtl/sbr_llr.sv",
    "dv/formal/sbr_llr_retire_check.sv",
    "dv/formal/sbr_llr_retire_bind.sv",
    "dv/units/llr/sbr_llr_tb.sv",
]

STEP_BIAS = 64
WIN_WARM = 32
WORD = 16
RING_WORDS = 64
NUM_CONTEXTS = 2
MODE_ONE, MODE_TWO, MODE_THREE = range(3)
SUB_SINGLE, SUB_PAIR, SUB_LOWER, SUB_UPPER = range(4)
PASS_FIRST, PASS_ITER = 0, 1
SIDE_LAG = 9


@pytest.fixture(scope="module")
def unit_binary():
    return verilator_build("lanes/llr_unit", SOURCES, "sbr_llr_tb", defines=("SBR_SMALL",))


class Sector:
    def __init__(self, slot, tag, epoch, mode, data_len, scale, aborted=False, end_step=0,
                 apr_pending=False):
        self.slot, self.tag, self.epoch, self.mode = slot, tag, epoch, mode
        self.data_len, self.scale = data_len, scale
        self.aborted, self.end_step, self.apr_pending = aborted, end_step, apr_pending

    def command(self, iterations_done=0):
        return "cfg %d 1 %d %d %d %d %d %d %d %d %d" % (
            self.slot, self.tag, self.epoch, self.mode, self.data_len, self.scale,
            int(self.aborted), self.end_step, int(self.apr_pending), iterations_done)


class Window:
    def __init__(self, rng, lane, ctx, sector, pass_, sub, core_first, core_last, rslot, last,
                 apriori=False):
        self.lane, self.ctx, self.sector, self.pass_, self.sub = lane, ctx, sector, pass_, sub
        self.core_first, self.core_last, self.rslot, self.last = core_first, core_last, rslot, last
        self.apriori = apriori
        self.pair = sub != SUB_SINGLE
        self.track_low = 1 if sub == SUB_UPPER else 0
        self.out_tracks = {SUB_SINGLE: 1, SUB_PAIR: 3, SUB_LOWER: 1, SUB_UPPER: 6}[sub]
        self.steps = [random_step(rng, self.pair) for _ in range(core_last - core_first + 1)]

    def issue(self):
        return "issue %d %d %d %d 0 %d %d %d %d %d %d %d %d" % (
            self.lane, self.ctx, self.sector.slot, self.pass_, self.sub, self.track_low,
            self.out_tracks, int(self.apriori), self.core_first, self.core_last, self.rslot,
            int(self.last))

    def beats(self):
        """Expected LLR beats: (tag, epoch, track, pass, iter, step, first, abort, final, last, llrs)."""
        sec = self.sector
        ended = sec.aborted and sec.end_step <= self.core_last + 1
        final = self.last or ended
        abort = sec.aborted and final
        llrs = [[], []]
        for symbol, rel, erase, apriori in self.steps:
            posterior = bit_llrs(rel, symbol, self.pair)
            for bit, value in enumerate(posterior):
                llrs[bit].append(output_llr(value, apriori[bit], sec.scale, erase))
        out = []
        words = len(self.steps) // WORD
        for bit in (0, 1):
            track = self.track_low + bit
            if bit == 1 and not self.pair or not (self.out_tracks >> track) & 1:
                continue
            for word in range(words):
                out.append((sec.tag, sec.epoch, track, self.pass_, 0,
                            self.core_first - STEP_BIAS + WORD * word, int(word == 0), int(abort),
                            int(final), int(word == words - 1),
                            llrs[bit][WORD * word:WORD * (word + 1)]))
        return out

    def quality(self):
        count = 0
        for symbol, rel, erase, _ in self.steps:
            for bit, value in enumerate(bit_llrs(rel, symbol, self.pair)):
                if (self.out_tracks >> (self.track_low + bit)) & 1 and not erase and abs(value) < 8:
                    count += 1
        return count


class Timeline:
    def __init__(self):
        self.cycles = {}

    def add(self, cycle, command):
        self.cycles.setdefault(cycle, []).append(command)

    def run_window(self, rng, window, start, feed=None):
        """Issue at start, then sideband and engine steps of the window's context from feed."""
        self.add(start, window.issue())
        side_next = out_next = 0
        cycle = start + 2 if feed is None else feed
        steps = window.steps
        # the BMU sends the warm-up steps too, and they are not queued
        filler = [(0, [0, 0, 0, 0], 0, [0, 0])] * WIN_WARM
        sides = filler + steps + filler
        while out_next < len(steps) or side_next < len(sides):
            core_sent = side_next - WIN_WARM
            if cycle % 2 == window.ctx and side_next < len(sides) and rng.random() < 0.9:
                _, _, erase, apriori = sides[side_next]
                self.add(cycle, "side %d %d %d %d %d" % (window.lane, window.ctx, erase, *apriori))
                side_next += 1
            elif (cycle % 2 != window.ctx and out_next < min(core_sent, len(steps))
                  and rng.random() < 0.9
                  and (core_sent - out_next > SIDE_LAG or core_sent >= len(steps))):
                symbol, rel, _, _ = steps[out_next]
                self.add(cycle, "eng %d %d %d %d %d %d %d %d" % (
                    window.lane, window.ctx, int(out_next == len(steps) - 1), symbol, *rel))
                out_next += 1
            cycle += 1
        return cycle

    def text(self, tail):
        lines = []
        for cycle in range(max(self.cycles) + 1):
            lines += self.cycles.get(cycle, [])
            lines.append("tick 1")
        lines += tail
        return "\n".join(lines) + "\n"


def simulate(binary, tmp_path, text, seed, ready):
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stim.write_text(text)
    run_sim(binary, [f"stim={stim}", f"out={out}", f"seed={seed}", f"ready={ready}"], timeout=120,
            seed=seed)
    events = []
    for line in out.read_text().splitlines():
        parts = line.split()
        events.append((parts[0], [int(v) for v in parts[1:]]))
    return events


def llr_beats(events):
    return [(v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11:])
            for kind, v in events if kind == "llr"]


@pytest.mark.parametrize("seed,ready", [(41, 70), (42, 100)])
def test_retirement_order_and_packets(unit_binary, tmp_path, seed, ready):
    rng = random.Random(seed)
    pair = Sector(1, 7, 2, MODE_TWO, 192, rng.randrange(1, 16))
    single = Sector(2, 9, 2, MODE_ONE, 64, 8)
    aborted = Sector(3, 11, 1, MODE_TWO, 192, 8, aborted=True, end_step=150)
    w0 = Window(rng, 0, 0, pair, PASS_FIRST, SUB_PAIR, 64, 159, 2, False)
    w1 = Window(rng, 1, 0, pair, PASS_FIRST, SUB_PAIR, 160, 255, 4, True)
    w2 = Window(rng, 0, 1, single, PASS_FIRST, SUB_SINGLE, 64, 127, 0, True)
    w3 = Window(rng, 1, 1, aborted, PASS_FIRST, SUB_PAIR, 64, 159, 5, False)
    timeline = Timeline()
    for sector in (pair, single, aborted):
        timeline.add(0, sector.command())
    # w0 is issued first but finishes last, so everything after it must wait
    # and then leave back to back.
    timeline.run_window(rng, w0, 9, feed=600)
    timeline.run_window(rng, w1, 10)
    timeline.run_window(rng, w2, 11)
    timeline.run_window(rng, w3, 12)
    events = simulate(unit_binary, tmp_path, timeline.text([]), seed, ready)

    order = [w0, w1, w2, w3]
    expected = [beat for window in order for beat in window.beats()]
    got = llr_beats(events)
    assert len(got) == len(expected)
    for index, (have, want) in enumerate(zip(got, expected)):
        assert have == want, f"beat {index}:\n{have}\n{want}"
    sent = [v for kind, v in events if kind == "sent"]
    assert sent == [[w.rslot, w.quality()] for w in order]
    assert [v[0] for kind, v in events if kind == "free"] == [w.rslot for w in order]
    done = sorted(tuple(v[:2]) for kind, v in events if kind == "done")
    assert done == sorted((w.lane, w.ctx) for w in order)
    if ready == 100:
        cycles = [v[0] for kind, v in events if kind == "llr"]
        assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), "idle cycle between beats"


def apr_beat(tag, epoch, track, step, last, llrs):
    return "apr %d %d %d %d %d %s" % (tag, epoch, track, step, int(last), " ".join(map(str, llrs)))


def test_apriori_ring(unit_binary, tmp_path):
    rng = random.Random(51)
    data_len = 576
    words = data_len // WORD
    sector = Sector(0, 3, 1, MODE_TWO, data_len, 8, apr_pending=True)
    llrs = {(track, word): [rng.randint(-128, 127) for _ in range(WORD)]
            for track in (0, 1) for word in range(words)}
    timeline = Timeline()
    timeline.add(0, sector.command())
    # a beat for no sector, then the sector in order with one repeated beat
    timeline.add(1, apr_beat(99, 1, 0, 0, True, [1] * WORD))
    for word in range(words):
        for track in (0, 1):
            last = word == words - 1 and track == 1
            timeline.add(1, apr_beat(3, 1, track, WORD * word, last, llrs[(track, word)]))
            if word == 2 and track == 0:
                timeline.add(1, apr_beat(3, 1, 0, WORD * word, False, [5] * WORD))
    # Iteration windows read their range at issue, as a BMU lane would, and
    # free the ring as they finish.
    reads = {}
    start = 200
    for index, core_first in enumerate(range(64, 64 + data_len, 96)):
        window = Window(rng, index % 2, 0, sector, PASS_ITER, SUB_PAIR, core_first,
                        core_first + 95, index % 6, core_first + 96 >= 64 + data_len, apriori=True)
        req = 2 * window.lane + window.ctx
        first_word = max((core_first - WIN_WARM) // WORD, STEP_BIAS // WORD)
        last_word = min((core_first + 95 + WIN_WARM) // WORD, (STEP_BIAS + data_len) // WORD - 1)
        for word in range(first_word, last_word + 1):
            timeline.add(start, "read %d 0 0 %d" % (req, word))
            reads.setdefault(req, []).append((0, word))
        start = timeline.run_window(rng, window, start) + 5
    # the pass completes and the next iteration starts from an empty ring
    timeline.add(start + 20, sector.command(iterations_done=1))
    events = simulate(unit_binary, tmp_path, timeline.text([]), 51, 100)

    assert [kind for kind, _ in events].count("discard") == 2
    assert "stall" in [kind for kind, _ in events], "the ring never filled"
    avail = [v[1] for kind, v in events if kind == "avail" and v[0] == 0]
    assert avail[0] == STEP_BIAS
    assert STEP_BIAS + data_len + 32 in avail
    assert avail[-1] == 0, "availability not cleared for the next iteration"
    assert all(b > a for a, b in zip(avail[:avail.index(STEP_BIAS + data_len + 32) + 1],
                                     avail[1:avail.index(STEP_BIAS + data_len + 32) + 1]))
    for req, items in reads.items():
        got = [v[1:] for kind, v in events if kind == "rdata" and v[0] == req]
        want = [llrs[(track, word - 4)] + llrs[(track + 1, word - 4)] for track, word in items]
        assert got == want, f"requester {req}"


def test_apriori_read_skid(unit_binary, tmp_path):
    """Ready on the read port only says the skid is free. A request for a word
    that is not in the ring yet is taken at once and waits, and a requester
    whose requests are granted at once hands one over every cycle."""
    rng = random.Random(57)
    data_len = 192
    words = data_len // WORD
    sector = Sector(0, 5, 2, MODE_TWO, data_len, 8, apr_pending=True)
    llrs = {(track, word): [rng.randint(-128, 127) for _ in range(WORD)]
            for track in (0, 1) for word in range(words)}
    timeline = Timeline()
    timeline.add(0, sector.command())
    early = [4, 5, 6]
    for word in early:
        timeline.add(1, "read 1 0 0 %d" % word)
    for word in range(words):
        for track in (0, 1):
            timeline.add(60, apr_beat(5, 2, track, WORD * word, word == words - 1 and track == 1,
                                      llrs[(track, word)]))
    late = [4, 5, 6, 7, 8]
    timeline.add(200, "await 0 %d" % (STEP_BIAS + data_len + 32))
    for word in late:
        timeline.add(201, "read 0 0 0 %d" % word)
    events = simulate(unit_binary, tmp_path, timeline.text(["tick 50"]), 57, 100)

    takes = {req: [v[0] for kind, v in events if kind == "take" and v[1] == req] for req in (0, 1)}
    assert len(takes[1]) == len(early) and len(takes[0]) == len(late)
    assert takes[1][0] < 10, "a request for a word not yet in the ring was not taken at once"
    assert takes[1][1] > 60, "a second request was taken while the first waited in the skid"
    assert takes[0][1] == takes[0][0] + 1 and takes[0][2] == takes[0][1] + 1, (
        "requests granted at once were not taken one a cycle")
    for req, items in ((1, early), (0, late)):
        got = [v[1:] for kind, v in events if kind == "rdata" and v[0] == req]
        assert got == [llrs[(0, word - 4)] + llrs[(1, word - 4)] for word in items], (
            f"requester {req}")


def test_apriori_retry_pass(unit_binary, tmp_path):
    """A retry pass takes only the beats that name its retry, and the ring lets
    the held sector's data go when the pass completes."""
    rng = random.Random(53)
    data_len = 192
    words = data_len // WORD
    sector = Sector(2, 12, 0, MODE_TWO, data_len, 8, apr_pending=True)
    timeline = Timeline()
    timeline.add(0, sector.command())
    timeline.add(0, "apr_retry 2 1")
    streams = {}
    for retry in (0, 2, 1):
        streams[retry] = {(track, word): [rng.randint(-128, 127) for _ in range(WORD)]
                          for track in (0, 1) for word in range(words)}
        timeline.add(1, "beat_retry %d" % retry)
        for word in range(words):
            for track in (0, 1):
                last = word == words - 1 and track == 1
                timeline.add(1, apr_beat(12, 0, track, WORD * word, last,
                                         streams[retry][(track, word)]))
    full = STEP_BIAS + data_len + 32
    timeline.add(100, "await 2 %d" % full)
    for word in range(words):
        timeline.add(101, "read 0 2 0 %d" % (word + STEP_BIAS // WORD))
    # the retry pass completes, so its stream no longer holds the ring
    sector.apr_pending = False
    timeline.add(400, sector.command())
    timeline.add(400, "apr_retry 2 0")
    events = simulate(unit_binary, tmp_path, timeline.text(["tick 20"]), 53, 100)

    assert [kind for kind, _ in events].count("discard") == 2 * 2 * words
    avail = [v[1] for kind, v in events if kind == "avail" and v[0] == 2]
    assert full in avail and avail[-1] == 0
    got = [v[1:] for kind, v in events if kind == "rdata" and v[0] == 0]
    assert got == [streams[1][(0, word)] + streams[1][(1, word)] for word in range(words)]
    ring = [v for kind, v in events if kind == "ring"]
    assert ring and ring[-1][1] == ring[-1][2] == 2 * words, "ring still held after the pass"


def test_drain_closes_packet(unit_binary, tmp_path):
    rng = random.Random(61)
    sector = Sector(1, 4, 0, MODE_TWO, 192, 8)
    window = Window(rng, 0, 0, sector, PASS_FIRST, SUB_PAIR, 64, 159, 1, False)
    timeline = Timeline()
    timeline.add(0, sector.command())
    end = timeline.run_window(rng, window, 5)
    # At 30 % TREADY the window's beats leave until a few cycles after its last
    # engine step, so a drain 25 cycles before that step lands in the T1 packet
    timeline.add(end - 25, "drain")
    events = simulate(unit_binary, tmp_path, timeline.text(["tick 50"]), 61, 30)

    got = llr_beats(events)
    expected = window.beats()
    assert "drained" in [kind for kind, _ in events]

    # The drain must land inside a packet, so that its closing beat follows
    # the prefix of the window's beats that got out
    sent = next(count for count in range(len(got) + 1)
                if count == len(got) or got[count] != expected[count])
    assert 0 < sent < len(expected), f"{sent} of {len(expected)} beats before the drain"
    previous = got[sent - 1]
    assert not previous[9], f"the drain came after beat {sent}, which closed its packet"
    assert len(got) == sent + 1, f"{len(got) - sent} beats after the last data beat"
    close = got[sent]
    # Zero LLRs, first clear, abort, final and TLAST set, the step 16 on, the rest copied
    assert close == (*previous[:5], previous[5] + WORD, 0, 1, 1, 1, [0] * WORD), \
        f"closing beat {close[:10]} after {previous[:10]}"


def test_reset_mid_traffic(unit_binary, tmp_path):
    rng = random.Random(71)
    sector = Sector(1, 6, 3, MODE_TWO, 192, 8, apr_pending=True)
    before = Window(rng, 0, 0, sector, PASS_FIRST, SUB_PAIR, 64, 159, 1, False)
    after = Window(rng, 1, 1, sector, PASS_FIRST, SUB_PAIR, 160, 255, 3, True)
    timeline = Timeline()
    timeline.add(0, sector.command())
    for word in range(4):
        for track in (0, 1):
            timeline.add(1, apr_beat(6, 3, track, WORD * word, False, [word] * WORD))
    end = timeline.run_window(rng, before, 5)
    # The reset lands while the first window's packets are leaving.
    timeline.add(end + 10, "reset 6")
    # A window issued in the first cycle after the reset
    timeline.run_window(rng, after, end + 11)
    events = simulate(unit_binary, tmp_path, timeline.text([]), 71, 60)

    kinds = [kind for kind, _ in events]
    assert "handshake_in_reset" not in kinds
    marker = kinds.index("reset")
    assert "llr" in kinds[:marker], "the reset did not land in mid-traffic"
    got = llr_beats(events[marker:])
    assert got == after.beats()
    assert [v for kind, v in events[marker:] if kind == "sent"] == [[after.rslot, after.quality()]]
    # a-priori state is cleared by the reset
    avail_after = [v for kind, v in events[marker:] if kind == "avail"]
    assert all(v[1] == 0 for v in avail_after)


def test_drain_then_clear(unit_binary, tmp_path):
    rng = random.Random(81)
    sector = Sector(2, 8, 1, MODE_ONE, 128, 8)
    first = Window(rng, 0, 1, sector, PASS_FIRST, SUB_SINGLE, 64, 127, 2, False)
    second = Window(rng, 1, 0, sector, PASS_FIRST, SUB_SINGLE, 128, 191, 2, True)
    timeline = Timeline()
    timeline.add(0, sector.command())
    end = timeline.run_window(rng, first, 5)
    timeline.add(end + 15, "drain")
    timeline.add(end + 120, "clear")
    timeline.run_window(rng, second, end + 121)
    events = simulate(unit_binary, tmp_path, timeline.text([]), 81, 40)

    kinds = [kind for kind, _ in events]
    marker = kinds.index("reset")
    assert "drained" in kinds[:marker]
    before = llr_beats(events[:marker])
    assert before, "the drain did not land in mid-traffic"
    assert before[-1][9] == 1, "drain left a packet open"
    assert llr_beats(events[marker:]) == second.beats()


def test_abort_and_final_flags(unit_binary, tmp_path):
    rng = random.Random(91)
    at_edge = Sector(0, 21, 1, MODE_TWO, 192, 8, aborted=True, end_step=160)
    inside = Sector(1, 22, 1, MODE_ONE, 192, 8, aborted=True, end_step=200)
    clean = Sector(2, 23, 1, MODE_TWO, 192, 8)
    windows = [
        Window(rng, 0, 0, at_edge, PASS_FIRST, SUB_PAIR, 64, 159, 0, False),
        Window(rng, 0, 1, inside, PASS_FIRST, SUB_SINGLE, 64, 159, 1, False),
        Window(rng, 1, 0, inside, PASS_FIRST, SUB_SINGLE, 160, 255, 2, False),
        Window(rng, 1, 1, clean, PASS_FIRST, SUB_PAIR, 64, 159, 3, False),
    ]
    timeline = Timeline()
    for sector in (at_edge, inside, clean):
        timeline.add(0, sector.command())
    for index, window in enumerate(windows):
        timeline.run_window(rng, window, 5 + index)
    events = simulate(unit_binary, tmp_path, timeline.text([]), 91, 80)

    got = llr_beats(events)
    assert got == [beat for window in windows for beat in window.beats()]
    flags = [(beat[0], beat[7], beat[8]) for beat in got if beat[6]]
    # (tag, abort, final) of each packet's first beat
    assert flags == [(21, 1, 1), (21, 1, 1), (22, 0, 0), (22, 1, 1), (23, 0, 0), (23, 0, 0)]


def test_retirement_full_size(tmp_path):
    binary = verilator_build("lanes/llr_unit_full", SOURCES, "sbr_llr_tb")
    rng = random.Random(101)
    pair = Sector(3, 30, 0, MODE_TWO, 1024, 12)
    upper = Sector(1, 31, 0, MODE_THREE, 1024, 6)
    windows = [
        Window(rng, 9, 1, pair, PASS_FIRST, SUB_PAIR, 64, 543, 23, False),
        Window(rng, 4, 0, upper, PASS_FIRST, SUB_UPPER, 64, 591, 17, False),
        Window(rng, 7, 1, pair, PASS_ITER, SUB_PAIR, 544, 1023, 20, True),
    ]
    timeline = Timeline()
    for sector in (pair, upper):
        timeline.add(0, sector.command())
    for index, window in enumerate(windows):
        timeline.run_window(rng, window, 5 + index)
    events = simulate(binary, tmp_path, timeline.text([]), 101, 90)

    # Windows leave whole, each queue in issue order. The iteration window may
    # go between the first-pass ones when it is complete first.
    got = llr_beats(events)
    first_pass = [w for w in windows if w.pass_ == PASS_FIRST]
    later = [w for w in windows if w.pass_ != PASS_FIRST]
    position = 0
    order = []
    while position < len(got):
        for queue in (first_pass, later):
            if queue and got[position:position + len(queue[0].beats())] == queue[0].beats():
                order.append(queue.pop(0))
                position += len(order[-1].beats())
                break
        else:
            raise AssertionError(f"beat {position} starts no queued window: {got[position][:10]}")
    assert not first_pass and not later
    assert [v[0] for kind, v in events if kind == "free"] == [w.rslot for w in order]


def three_track_windows(data_len, core):
    """Lower and upper iteration windows of a three-track sector in the scheduler's issue order."""
    end = STEP_BIAS + data_len
    lower = [(SUB_LOWER, first, min(first + core, end) - 1)
             for first in range(STEP_BIAS, end, core)]
    upper = [(SUB_UPPER, STEP_BIAS, min(STEP_BIAS + core + 48, end) - 1)]
    first = STEP_BIAS + core + 48
    while first < end:
        upper.append((SUB_UPPER, first, min(first + core, end) - 1))
        first += core
    # upper window w goes once lower window w + 1 has gone, or every lower one has
    order = []
    for index, window in enumerate(lower):
        order.append(window)
        if index >= 1 and index - 1 < len(upper):
            order.append(upper[index - 1])
    order += upper[len(lower) - 1:]
    return [(sub, first, last, (sub, first, last) in (lower[-1], upper[-1]))
            for sub, first, last in order]


# Per build: lanes, window core, ring words, retirement slots and a sector
# long enough for the ring to wrap in three-track mode
RELEASE_SIZES = {
    "small": (2, 96, RING_WORDS, 6, 576),
    "full": (10, 480, 1024, 24, 6720),
}


@pytest.mark.parametrize("size", sorted(RELEASE_SIZES))
def test_apriori_release_three_tracks(unit_binary, tmp_path, size):
    lanes, core, ring_words, retire_slots, data_len = RELEASE_SIZES[size]
    binary = unit_binary if size == "small" else verilator_build(
        "lanes/llr_unit_full", SOURCES, "sbr_llr_tb")
    rng = random.Random(57)
    words = data_len // WORD
    tracks = 3
    sector = Sector(0, 5, 2, MODE_THREE, data_len, 8, apr_pending=True)
    llrs = {(track, word): [rng.randint(-128, 127) for _ in range(WORD)]
            for track in range(tracks) for word in range(words)}
    timeline = Timeline()
    timeline.add(0, sector.command())
    for word in range(words):
        for track in range(tracks):
            last = word == words - 1 and track == tracks - 1
            timeline.add(1, apr_beat(5, 2, track, WORD * word, last, llrs[(track, word)]))

    def first_word(window):
        return max(0, (window.core_first - WIN_WARM - STEP_BIAS) // WORD)

    def next_first(kind_windows, placed):
        pending = [w for w in kind_windows if w not in placed]
        return tracks * (first_word(pending[0]) if pending else words)

    # Windows are placed in issue order. Each waits for a free context and
    # for ring room, which is planned from the ends of the windows already
    # placed, and then in the harness for the beats it reads.
    windows = []
    for index, (sub, core_first, core_last, last) in enumerate(three_track_windows(data_len, core)):
        windows.append(Window(rng, 0, 0, sector, PASS_ITER, sub, core_first, core_last,
                              index % retire_slots, last, apriori=True))
    contexts = {(lane, ctx): 0 for lane in range(lanes) for ctx in range(NUM_CONTEXTS)}
    placed, start_at, end_at = [], {}, {}
    previous = 100
    for index, window in enumerate(windows):
        need_step = min(window.core_last + 1 + WIN_WARM, STEP_BIAS + data_len)
        need = tracks * -(-(need_step - STEP_BIAS) // WORD)
        (lane, ctx), free = min(contexts.items(), key=lambda item: item[1])
        start = max(previous + 2, free)
        if index >= retire_slots:
            # its retirement slot must have been sent
            start = max(start, end_at[windows[index - retire_slots]] + 100)
        while True:
            running = [w for w in placed if end_at[w] + 40 > start]
            bounds = [tracks * first_word(w) for w in running]
            for sub in (SUB_LOWER, SUB_UPPER):
                bounds.append(next_first([w for w in windows if w.sub == sub], placed))
            if need - min(bounds) <= ring_words:
                break
            start = min(end_at[w] + 40 for w in running)
        window.lane, window.ctx = lane, ctx
        # upper window 0 is held back so that it runs after lower window 1 has ended
        feed = start + 5 * core if window.sub == SUB_UPPER and window.core_first == STEP_BIAS else None
        timeline.cycles.setdefault(start, []).insert(0, "await 0 %d" % need_step)
        req = NUM_CONTEXTS * lane + ctx
        read_from = start + 2 if feed is None else feed
        first_step = window.core_first - WIN_WARM
        for word in range(max(first_step // WORD, STEP_BIAS // WORD),
                          min((window.core_last + WIN_WARM) // WORD,
                              (STEP_BIAS + data_len) // WORD - 1) + 1):
            timeline.add(read_from + 2 * max(0, WORD * word - first_step),
                         "read %d 0 %d %d" % (req, window.track_low, word))
        end_at[window] = timeline.run_window(rng, window, start, feed=feed)
        start_at[window] = start
        contexts[(lane, ctx)] = end_at[window] + 40
        placed.append(window)
        previous = start
    events = simulate(binary, tmp_path, timeline.text(["tick 1000"]), 57, 100)

    # the case under test: lower window 1 ends while upper window 0 still reads the start
    issued = [v for kind, v in events if kind == "issued"]
    assert [(lane, ctx) for _, lane, ctx in issued] == [(w.lane, w.ctx) for w in windows]
    done = [v for kind, v in events if kind == "done"]
    spans = []
    for (cycle, lane, ctx), window in zip(issued, windows):
        finish = min(c for l, x, c in done if (l, x) == (lane, ctx) and c > cycle)
        spans.append((cycle, finish, window))
    lower_1 = next(s for s in spans
                   if s[2].sub == SUB_LOWER and s[2].core_first == STEP_BIAS + core)
    upper_0 = next(s for s in spans if s[2].sub == SUB_UPPER and s[2].core_first == STEP_BIAS)
    assert lower_1[1] < upper_0[1] and upper_0[0] < lower_1[1]
    assert "stall" in [kind for kind, _ in events], "the ring never filled"

    # No ring word is freed while a window that reads it runs
    released, position = [], 0
    for kind, v in events:
        if kind == "ring":
            position += (v[1] - position) % (2 * ring_words)
            released.append((v[0], position))
    for first, finish, window in spans:
        floor = tracks * first_word(window)
        for cycle, position in released:
            assert not (first <= cycle <= finish and position > floor), (
                f"ring freed to {position} at cycle {cycle} while the window of core "
                f"{window.core_first} reading from {floor} ran ({first} to {finish})")
    assert released[-1][1] == tracks * words, "ring not freed to the end of the sector"

    for lane in range(lanes):
        for ctx in range(NUM_CONTEXTS):
            req = NUM_CONTEXTS * lane + ctx
            want = []
            for window in [w for w in windows if (w.lane, w.ctx) == (lane, ctx)]:
                first_step = window.core_first - WIN_WARM
                for word in range(max(first_step // WORD, STEP_BIAS // WORD),
                                  min((window.core_last + WIN_WARM) // WORD,
                                      (STEP_BIAS + data_len) // WORD - 1) + 1):
                    track = window.track_low
                    want.append(llrs[(track, word - 4)] + llrs[(track + 1, word - 4)])
            got = [v[1:] for kind, v in events if kind == "rdata" and v[0] == req]
            assert got == want, f"requester {req}"
    assert llr_beats(events) == [beat for window in windows for beat in window.beats()]


# A-priori answer timed from the last LLR beat of the pass before it, with the
# window core of the reduced build
ANSWER_LEN = 192
ANSWER_CORE = 96
ANSWER_HOLD = 3


def pass_windows(rng, sector, pass_):
    """Windows of a pass in the scheduler's issue order, one context each."""
    end = STEP_BIAS + sector.data_len
    if sector.mode == MODE_THREE:
        spans = three_track_windows(sector.data_len, ANSWER_CORE)
    else:
        sub = SUB_SINGLE if sector.mode == MODE_ONE else SUB_PAIR
        spans = [(sub, first, min(first + ANSWER_CORE, end) - 1, first + ANSWER_CORE >= end)
                 for first in range(STEP_BIAS, end, ANSWER_CORE)]
    return [Window(rng, index // NUM_CONTEXTS, index % NUM_CONTEXTS, sector, pass_, sub, first,
                   last, index, is_last, apriori=pass_ == PASS_ITER)
            for index, (sub, first, last, is_last) in enumerate(spans)]


def answer_phase(rng, sector, pass_, delay, iterations_done):
    """One pass and the timed a-priori answer to it, as stimulus text and the answer's LLRs."""
    tracks = sector.mode + 1
    words = sector.data_len // WORD
    windows = pass_windows(rng, sector, pass_)
    llrs = {(track, word): [rng.randint(-128, 127) for _ in range(WORD)]
            for track in range(tracks) for word in range(words)}
    timeline = Timeline()
    timeline.add(0, "pass_end %d %d 1 %d" % (sector.slot, len(windows), iterations_done))
    timeline.add(0, "answer %d %d" % (tracks, delay))
    for word in range(words):
        for track in range(tracks):
            timeline.add(0, apr_beat(sector.tag, sector.epoch, track, WORD * word,
                                     word == words - 1 and track == tracks - 1,
                                     llrs[(track, word)]))
    for index, window in enumerate(windows):
        timeline.run_window(rng, window, 5 + index)
    return timeline.text(["tick 300"]), llrs


@pytest.mark.parametrize("delay", [1, 2, 3, 4], ids=lambda delay: f"t{delay}")
@pytest.mark.parametrize("mode", [MODE_ONE, MODE_TWO, MODE_THREE], ids=["one", "two", "three"])
@pytest.mark.parametrize("answered", [PASS_FIRST, PASS_ITER], ids=["first", "iteration"])
def test_apriori_right_after_pass(unit_binary, tmp_path, answered, mode, delay):
    """The decoder answers a pass delay cycles after the handshake T of its last
    LLR beat. A sector waits from T + 1, TREADY is low in T + 1 to T + 3, and
    every beat of the answer is taken from T + 4 on with no discard."""
    seed = 300 + 10 * answered + 3 * mode + delay
    rng = random.Random(seed)
    sector = Sector(0, 14, 1, mode, ANSWER_LEN, 8)
    tracks = mode + 1
    words = ANSWER_LEN // WORD
    text = sector.command() + "\n"
    if answered == PASS_ITER:
        # the first pass is answered late, then iteration 1 is answered early
        first_text, _ = answer_phase(rng, sector, PASS_FIRST, 8, 0)
        text += first_text
    last_text, llrs = answer_phase(rng, sector, answered, delay, int(answered == PASS_ITER))
    text += last_text
    reads = ["read 0 %d 0 %d" % (sector.slot, STEP_BIAS // WORD + word) for word in range(words)]
    events = simulate(unit_binary, tmp_path, text + "\n".join(reads + ["tick 100"]) + "\n", seed,
                      100)

    finals = [v[0] for kind, v in events
              if kind == "llr" and v[4] == answered and v[9] == 1 and v[10] == 1]
    assert len(finals) == tracks
    last_beat = max(finals)
    discards = [kind for kind, _ in events].count("discard")
    assert discards == 0, f"{discards} a-priori beats dropped"
    accepts = [v[0] for kind, v in events if kind == "accept"]
    answers = 2 if answered == PASS_ITER else 1
    assert len(accepts) == answers * tracks * words
    answer = [cycle for cycle in accepts if cycle > last_beat]
    assert len(answer) == tracks * words
    assert answer[0] == last_beat + max(delay, ANSWER_HOLD + 1), (
        f"first beat taken at T + {answer[0] - last_beat}")

    changes = [v for kind, v in events if kind == "tready"]

    def tready(cycle):
        return [value for at, value in changes if at <= cycle][-1]

    held = [tready(last_beat + offset) for offset in range(1, ANSWER_HOLD + 2)]
    assert held == [0] * ANSWER_HOLD + [1], f"TREADY in T + 1 to T + {ANSWER_HOLD + 1}: {held}"

    def pair(word):
        return llrs[(0, word)] + (llrs[(1, word)] if tracks > 1 else [0] * WORD)

    got = [v[1:] for kind, v in events if kind == "rdata" and v[0] == 0]
    assert got == [pair(word) for word in range(words)]


@pytest.mark.parametrize("offset", [1, 2], ids=lambda offset: f"w{offset}")
@pytest.mark.parametrize("mode", [MODE_ONE, MODE_TWO, MODE_THREE], ids=["one", "two", "three"])
def test_apriori_right_after_retry(unit_binary, tmp_path, mode, offset):
    """A RETRY write completes in W, the scheduler takes the retry in W + 1 and
    shows the held sector waiting from W + 2. The first beat of the answer is
    presented in W + offset. TREADY is low in W + 1 only, and every beat is
    taken from W + 2 on with no discard."""
    seed = 400 + 3 * mode + offset
    rng = random.Random(seed)
    retry = 2
    sector = Sector(1, 15, 3, mode, ANSWER_LEN, 8)
    tracks = mode + 1
    words = ANSWER_LEN // WORD
    llrs = {(track, word): [rng.randint(-128, 127) for _ in range(WORD)]
            for track in range(tracks) for word in range(words)}
    timeline = Timeline()
    timeline.add(0, sector.command())
    timeline.add(0, "beat_retry %d" % retry)
    timeline.add(10, "retry %d %d %d" % (sector.slot, retry, offset - 1))
    for word in range(words):
        for track in range(tracks):
            timeline.add(10, apr_beat(sector.tag, sector.epoch, track, WORD * word,
                                      word == words - 1 and track == tracks - 1,
                                      llrs[(track, word)]))
    for word in range(words):
        timeline.add(10, "read 0 %d 0 %d" % (sector.slot, STEP_BIAS // WORD + word))
    events = simulate(unit_binary, tmp_path, timeline.text(["tick 200"]), seed, 100)

    # the handshake is in W + 1
    handshakes = [v[0] for kind, v in events if kind == "retry"]
    assert len(handshakes) == 1
    handshake = handshakes[0]
    discards = [kind for kind, _ in events].count("discard")
    assert discards == 0, f"{discards} a-priori beats dropped"
    waits = [v[0] for kind, v in events if kind == "wait"]
    assert waits == ([handshake] if offset == 1 else []), f"handshake {handshake}, waits {waits}"
    accepts = [v[0] for kind, v in events if kind == "accept"]
    assert len(accepts) == tracks * words
    assert accepts[0] == handshake + 1, f"first beat taken at W + {accepts[0] - handshake + 1}"

    changes = [v for kind, v in events if kind == "tready"]

    def tready(cycle):
        return [value for at, value in changes if at <= cycle][-1]

    around = [tready(handshake + shift) for shift in (-1, 0, 1)]
    assert around == [1, 0, 1], f"TREADY in W to W + 2: {around}"

    def pair(word):
        return llrs[(0, word)] + (llrs[(1, word)] if tracks > 1 else [0] * WORD)

    got = [v[1:] for kind, v in events if kind == "rdata" and v[0] == 0]
    assert got == [pair(word) for word in range(words)]


DRAIN_TAG, DRAIN_EPOCH, DRAIN_BEATS = 201, 1, 6


def test_apriori_drain_first_cycle(unit_binary, tmp_path):
    """Six back-to-back a-priori beats that no sector waits for, and a drain
    whose first cycle falls on each beat in turn. The beats taken before the
    drain are dropped and counted, the rest of the packet is taken and dropped
    without a count, and TREADY stays low once the packet has ended. A packet
    whose first beat meets the drain's first cycle is not taken at all."""
    first = 10
    seen, wanted = {}, {}
    for at in range(first - 2, first + DRAIN_BEATS + 3):
        timeline = Timeline()
        timeline.add(first, "answer 0 0")
        for beat in range(DRAIN_BEATS):
            timeline.add(first, apr_beat(DRAIN_TAG, DRAIN_EPOCH, 0, WORD * beat,
                                         beat == DRAIN_BEATS - 1, [beat + 1] * WORD))
        timeline.add(at, "drain")
        events = simulate(unit_binary, tmp_path, timeline.text(["tick 30"]), 61 + at, 100)

        drains = [v[0] for kind, v in events if kind == "drain"]
        assert len(drains) == 1
        drain = drains[0]
        accepts = [v[0] for kind, v in events if kind == "accept"]
        waits = [v[0] for kind, v in events if kind == "wait"]
        presented = sorted(accepts + waits)
        assert presented == list(range(presented[0], presented[0] + len(presented))), (
            "the beats were not presented back to back")
        changes = [v for kind, v in events if kind == "tready"]
        assert changes and changes[0][1] == 1 and changes[0][0] < presented[0] - 1

        def tready(cycle):
            return [value for when, value in changes if when <= cycle][-1]

        # The cycle from which TREADY stays low to the end of the run
        low_from = changes[-1][0] if changes[-1][1] == 0 else None

        # Beats taken before the drain, and whether a beat meets its first cycle
        before = sum(1 for cycle in accepts if cycle < drain)
        met = drain in presented
        have = dict(before=before, met=met, tready=tready(drain) if met else None,
                    accepted=len(accepts), discards=[kind for kind, _ in events].count("discard"),
                    low_from=low_from)
        if met and before == 0:
            want = dict(tready=0, accepted=0, discards=0, low_from=drain)
        elif met:
            tlast = accepts[-1] if len(accepts) == DRAIN_BEATS else None
            want = dict(tready=1, accepted=DRAIN_BEATS, discards=before,
                        low_from=tlast + 1 if tlast is not None else "after TLAST")
        else:
            # The drain comes before the packet or after it, and TREADY is low
            # from its second cycle at the latest
            want = dict(tready=None, accepted=before, discards=before,
                        low_from=low_from if low_from is not None and low_from <= drain + 1
                        else f"by cycle {drain + 1}")
        seen[at] = have
        wanted[at] = dict(before=before, met=met, **want)

    wrong = {at: (seen[at], wanted[at]) for at in seen if seen[at] != wanted[at]}
    assert not wrong, "\n".join(f"drain from stimulus cycle {at}: got {have}, expected {want}"
                                for at, (have, want) in wrong.items())
    met = sorted(case["before"] for case in seen.values() if case["met"])
    assert met == list(range(DRAIN_BEATS)), f"the drain's first cycle met beats {met}"
