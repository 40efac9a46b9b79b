"""LLR conversion lane against an independent implementation of doc/llr.rst."""

import random

import pytest

from conftest import run_sim, verilator_build

SOURCES = [
    "rtl/sbr_pkg.sv",
    "rtl/sbr_llr_pkg.sv",
    "rtl/sbr_fifo.sv",
    "rtl/sbr_ram_1r1w.sv",
    "rtl/sbr_llr_lane.sv",
    "dv/units/llr/sbr_llr_lane_tb.sv",
]

SUB_SINGLE, SUB_PAIR, SUB_LOWER, SUB_UPPER = range(4)
REL_MAX = 127
A_MAX = {False: 50, True: 48}
WORD = 16
SIDE_LAG = 9


@pytest.fixture(scope="module")
def lane_binary():
    return verilator_build("lanes/llr_lane", SOURCES, "sbr_llr_lane_tb")


# Reference arithmetic
def bit_llrs(rel, symbol, pair):
    def tie(value, decided):
        if value == 0:
            return -1 if decided else 1
        return value

    if not pair:
        return [tie(rel[1] - rel[0], symbol & 1)]
    bit0 = min(rel[1], rel[3]) - min(rel[0], rel[2])
    bit1 = min(rel[2], rel[3]) - min(rel[0], rel[1])
    return [tie(bit0, symbol & 1), tie(bit1, symbol >> 1)]


def output_llr(posterior, apriori, scale, erase):
    if erase:
        return 0
    product = (posterior - apriori) * scale
    magnitude = min((abs(product) + 4) // 8, 127)
    return -magnitude if product < 0 else magnitude


class Window:
    def __init__(self, ctx, sub, track_low, out_tracks, rslot, slot, core_first, scale, steps,
                 warm=(2, 5)):
        self.ctx = ctx
        self.sub = sub
        self.track_low = track_low
        self.out_tracks = out_tracks
        self.rslot = rslot
        self.slot = slot
        self.core_first = core_first
        self.scale = scale
        self.steps = steps
        self.pair = sub != SUB_SINGLE
        # warm-up steps before and after the core, sideband only
        self.warm = warm

    def out_bit(self, bit):
        if bit == 1 and not self.pair:
            return False
        return bool((self.out_tracks >> (self.track_low + bit)) & 1)

    def expected_words(self):
        words = []
        quality = 0
        for first in range(0, len(self.steps), WORD):
            tracks = [[0] * WORD, [0] * WORD]
            for lane in range(WORD):
                symbol, rel, erase, apriori = self.steps[first + lane]
                posterior = bit_llrs(rel, symbol, self.pair)
                for bit, value in enumerate(posterior):
                    tracks[bit][lane] = output_llr(value, apriori[bit], self.scale, erase)
                    if self.out_bit(bit) and not erase and abs(value) < 8:
                        quality += 1
            last = first + WORD >= len(self.steps)
            words.append((self.rslot, first // WORD, int(last), quality if last else None,
                          tracks[0] + tracks[1]))
        return words

    def expected_decisions(self):
        if self.sub != SUB_LOWER:
            return []
        return [(self.slot, self.core_first + index, symbol & 1)
                for index, (symbol, _, _, _) in enumerate(self.steps)]


def random_step(rng, pair):
    symbol = rng.randrange(4 if pair else 2)
    rel = [rng.choice([0, 1, 2, rng.randrange(REL_MAX + 1), REL_MAX]) for _ in range(4)]
    if rng.random() < 0.2:
        rel = [rng.choice([0, 5]) for _ in range(4)]
    if not pair:
        rel[2] = rel[3] = REL_MAX
    rel[symbol] = 0
    limit = A_MAX[pair]
    apriori = [rng.choice([-limit, limit, 0, rng.randint(-limit, limit)]) for _ in range(2)]
    if not pair:
        apriori[1] = 0
    erase = int(rng.random() < 0.08)
    return (symbol, rel, erase, apriori)


def directed_steps():
    """Study example, ties and saturated wrong-sign a-priori, then filler."""
    return [
        # study example: 00, 01, 10, 11 at 1.0, 0, 0.8, 0.6 (40 LSBs a unit), decision 01
        (1, [40, 0, 32, 24], 0, [0, 0]),
        # ties
        (0, [0, 0, 3, 3], 0, [0, 0]),
        (1, [0, 0, 3, 3], 0, [0, 0]),
        (3, [0, 0, 0, 0], 0, [0, 0]),
        (0, [0, 0, 0, 0], 0, [0, 0]),
        # a-priori of -127 against a decided 0, clipped to -48 by the BMU
        (0, [0, 30, 30, 30], 0, [-48, -48]),
        # a-priori of +127 against a decided 1
        (3, [100, 100, 100, 0], 0, [48, 48]),
        # erased step
        (2, [9, 4, 0, 7], 1, [10, -10]),
    ] + [(0, [0, 20, 20, 40], 0, [0, 0])] * 8


def schedule(rng, windows):
    """Interleave the contexts' sidebands and engine outputs cycle by cycle."""
    lines = []
    for window in windows:
        core_last = window.core_first + len(window.steps) - 1
        lines.append("window %d %d %d %d %d %d %d %d %d %d %d" % (
            window.ctx, window.sub, window.track_low, window.out_tracks, window.rslot,
            window.slot, window.core_first, window.scale, window.core_first - window.warm[0],
            core_last, core_last + window.warm[1]))
    sides = {}
    for window in windows:
        filler = [(0, [0, 0, 0, 0], 0, [0, 0])]
        sides[window.ctx] = (filler * window.warm[0] + window.steps + filler * window.warm[1])
    side_next = {w.ctx: 0 for w in windows}
    out_next = {w.ctx: 0 for w in windows}
    by_ctx = {w.ctx: w for w in windows}
    cycle = 0
    while any(out_next[c] < len(by_ctx[c].steps) or side_next[c] < len(sides[c]) for c in by_ctx):
        side_ctx = cycle % 2
        out_ctx = 1 - side_ctx
        side = [0, 0, 0, 0, 0]
        engine = [0, 0, 0, 0, 0, 0, 0, 0]
        window = by_ctx.get(side_ctx)
        if window and side_next[side_ctx] < len(sides[side_ctx]) and rng.random() < 0.85:
            _, _, erase, apriori = sides[side_ctx][side_next[side_ctx]]
            side = [1, side_ctx, erase, apriori[0], apriori[1]]
            side_next[side_ctx] += 1
        window = by_ctx.get(out_ctx)
        if window:
            index = out_next[out_ctx]
            sent_core = side_next[out_ctx] - window.warm[0]
            ready = index < len(window.steps) and (
                sent_core - index > SIDE_LAG or sent_core >= len(window.steps))
            if ready and index < sent_core and rng.random() < 0.9:
                symbol, rel, _, _ = window.steps[index]
                last = int(index == len(window.steps) - 1)
                engine = [1, out_ctx, last, symbol] + rel
                out_next[out_ctx] += 1
        lines.append("cycle " + " ".join(str(v) for v in side + engine))
        cycle += 1
    lines.append("idle 40")
    return lines


def parse(path):
    words = {0: [], 1: []}
    decisions = []
    done = []
    for line in path.read_text().splitlines():
        parts = line.split()
        if parts[0] == "word":
            ctx, rslot, word, last, quality = (int(v) for v in parts[1:6])
            words[ctx].append((rslot, word, last, quality, [int(v) for v in parts[6:]]))
        elif parts[0] == "dec":
            decisions.append(tuple(int(v) for v in parts[1:]))
        elif parts[0] == "done":
            done.append(int(parts[1]))
    return words, decisions, done


def run_windows(binary, tmp_path, phases, seed):
    rng = random.Random(seed)
    lines = []
    for windows in phases:
        lines += schedule(rng, windows)
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stim.write_text("\n".join(lines) + "\n")
    run_sim(binary, [f"stim={stim}", f"out={out}", f"seed={seed}"], timeout=120, seed=seed)
    return parse(out)


def check(phases, words, decisions, done):
    for ctx in (0, 1):
        expected = [w for windows in phases for window in windows if window.ctx == ctx
                    for w in window.expected_words()]
        got = words[ctx]
        assert len(got) == len(expected), f"context {ctx}: {len(got)} words, want {len(expected)}"
        for index, (have, want) in enumerate(zip(got, expected)):
            assert have[:3] == want[:3], f"context {ctx} word {index}: header {have[:3]} != {want[:3]}"
            assert have[4] == want[4], f"context {ctx} word {index}: LLRs differ\n{have[4]}\n{want[4]}"
            if want[3] is not None:
                assert have[3] == want[3], f"context {ctx} word {index}: quality {have[3]} != {want[3]}"
    expected_decisions = sorted(d for windows in phases for w in windows for d in w.expected_decisions())
    assert sorted(decisions) == expected_decisions
    windows_per_ctx = [sum(1 for windows in phases for w in windows if w.ctx == c) for c in (0, 1)]
    assert [done.count(0), done.count(1)] == windows_per_ctx


def test_study_example_ties_and_saturated_apriori(lane_binary, tmp_path):
    window = Window(0, SUB_PAIR, 0, 0b011, 3, 1, 64, 8, directed_steps())
    phases = [[window]]
    words, decisions, done = run_windows(lane_binary, tmp_path, phases, seed=1)
    check(phases, words, decisions, done)

    llrs = words[0][0][4]
    track0, track1 = llrs[:WORD], llrs[WORD:]
    # study: bit LLRs 0.6 (first bit, track 1) and -0.8 (second bit, track 0)
    assert (track1[0], track0[0]) == (round(0.6 * 40), round(-0.8 * 40))
    # ties take one LSB with the decision's sign
    assert track0[1:5] == [1, -1, -1, 1]
    # wrong-sign saturated a-priori: the extrinsic keeps the channel's sign
    assert track0[5] == 30 + 48 and track1[5] == 30 + 48
    assert track0[6] == -127 and track1[6] == -127
    # erasure
    assert track0[7] == 0 and track1[7] == 0


@pytest.mark.parametrize("seed", [11, 12, 13])
def test_random_windows(lane_binary, tmp_path, seed):
    rng = random.Random(seed)
    phases = []
    slot = 0
    # One window of every seed is a lower one, so decision writes are checked on each
    lower_at = (rng.randrange(4), rng.randrange(2))
    for phase in range(4):
        windows = []
        for ctx in (0, 1):
            sub = rng.choice([SUB_SINGLE, SUB_PAIR, SUB_LOWER, SUB_UPPER])
            if (phase, ctx) == lower_at:
                sub = SUB_LOWER
            pair = sub != SUB_SINGLE
            track_low = 1 if sub == SUB_UPPER else 0
            out_tracks = {SUB_SINGLE: 0b001, SUB_PAIR: 0b011, SUB_LOWER: 0b001,
                          SUB_UPPER: 0b110}[sub]
            steps = [random_step(rng, pair) for _ in range(WORD * rng.randint(2, 5))]
            windows.append(Window(ctx, sub, track_low, out_tracks, rng.randrange(24),
                                  slot % 4, 64 + 16 * rng.randrange(100), rng.randrange(16), steps))
            slot += 1
        phases.append(windows)
    assert any(w.expected_decisions() for windows in phases for w in windows)
    words, decisions, done = run_windows(lane_binary, tmp_path, phases, seed)
    check(phases, words, decisions, done)
