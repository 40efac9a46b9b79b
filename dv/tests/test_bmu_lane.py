"""BMU lane against an independent implementation of doc/bmu.rst."""

import math
import random

import pytest

from conftest import run_sim, verilator_build

SOURCES = [
    "rtl/sbr_pkg.sv",
    "rtl/sbr_bmu_pkg.sv",
    "rtl/sbr_bmu_weight.sv",
    "rtl/sbr_bmu_fetch.sv",
    "rtl/sbr_bmu_metric.sv",
    "rtl/sbr_bmu_lane.sv",
    "dv/units/bmu/sbr_bmu_lane_tb.sv",
]

STEP_BIAS = 64
SUB_SINGLE, SUB_PAIR, SUB_LOWER, SUB_UPPER = range(4)
ITI_NONE, ITI_KNOWN, ITI_DECIDED = range(3)
PASS_FIRST, PASS_ITER = 0, 1
C_MAX = {False: 150, True: 240}
A_MAX = {False: 50, True: 48}
MEM_STEPS = 420


@pytest.fixture(scope="module")
def lane_binary():
    return verilator_build("lanes/bmu_lane", SOURCES, "sbr_bmu_lane_tb")


# Reference arithmetic
def level(bit):
    return 1 if bit else -1


VAR_FLOOR = 2048


def scale(variance):
    value = max(variance, VAR_FLOOR)
    half = (value.bit_length() - 1) // 2
    index = value >> (2 * half - 5)
    entry = math.floor(2 ** 15 / math.sqrt(index + 0.5) + 0.5)
    return (entry + 2 ** (half - 3)) >> (half - 2)


def table(taps, s):
    """Eight entries, each standing for its value plus one half."""
    values = [0] * 8
    for i in range(4, 8):
        ideal = taps[0] + taps[1] * level((i >> 1) & 1) + taps[2] * level(i & 1)
        values[i] = (ideal * s) // 512
        values[7 - i] = -1 - values[i]
    return values


def term(twice_error):
    """min(floor(e^2 / 64), 255) for e = twice_error / 2."""
    return min(twice_error * twice_error // 256, 255)


def clip_apriori(value, pair):
    limit = A_MAX[pair]
    return max(-limit, min(limit, value))


class Sector:
    def __init__(self, rng, slot, data_len, tap_span=70):
        self.slot = slot
        self.data_len = data_len
        choices = [0, 1, 300, 512, 2047, 2048, 4000, 40000, 65535]
        self.var_sync = [rng.choice(choices + [rng.randrange(65536)]) for _ in range(3)]
        self.var_end = [rng.choice([700, 2500, rng.randrange(65536)]) for _ in range(3)]
        self.own = [[rng.randint(-tap_span, tap_span) for _ in range(4)] for _ in range(3)]
        self.iti = [[rng.randint(-tap_span, tap_span) for _ in range(3)] for _ in range(3)]
        self.sample = [[rng.randint(-256, 255) for _ in range(MEM_STEPS)] for _ in range(3)]
        self.erase = [int(rng.random() < 0.05) for _ in range(MEM_STEPS)]
        self.kbit = [rng.randrange(2) for _ in range(MEM_STEPS)]
        self.kerr = [int(rng.random() < 0.05) for _ in range(MEM_STEPS)]
        self.dec = [rng.randrange(2) for _ in range(MEM_STEPS)]
        self.apr = [[rng.choice([-128, 127, -127, rng.randint(-128, 127)]) for _ in range(MEM_STEPS)]
                    for _ in range(3)]
        self.end_step = None

    def records(self):
        taps = [t for track in self.own for t in track] + [t for track in self.iti for t in track]
        lines = ["cfg %d %d %s %s %s" % (self.slot, self.data_len, " ".join(map(str, self.var_sync)),
                                         " ".join(map(str, self.var_end)), " ".join(map(str, taps)))]
        for step in range(MEM_STEPS):
            lines.append("mem %d %d %d %d %d %d %d %d %d %d %d %d" % (
                self.slot, step, self.sample[0][step], self.sample[1][step], self.sample[2][step],
                self.erase[step], self.kbit[step], self.kerr[step], self.dec[step],
                self.apr[0][step], self.apr[1][step], self.apr[2][step]))
        return lines


class Window:
    def __init__(self, cycle, ctx, sector, pass_, sub, iti, apriori, first, core_first, core_last, last):
        self.cycle = cycle
        self.ctx = ctx
        self.sector = sector
        self.pass_ = pass_
        self.sub = sub
        self.track_low = 1 if sub == SUB_UPPER else 0
        self.iti = iti
        self.apriori = apriori
        self.first, self.core_first, self.core_last, self.last = first, core_first, core_last, last

    def record(self):
        return "win %d %d %d %d %d %d %d %d %d %d %d %d" % (
            self.cycle, self.ctx, self.sector.slot, self.pass_, self.sub, self.track_low, self.iti,
            int(self.apriori), self.first, self.core_first, self.core_last, self.last)

    def expected(self):
        sec = self.sector
        pair = self.sub != SUB_SINGLE
        low, up = self.track_low, self.track_low + 1
        variances = sec.var_sync if self.pass_ == PASS_FIRST else sec.var_end
        s_low = scale(variances[low])
        s_up = scale(variances[up]) if pair else s_low
        h = sec.own[low]
        if pair:
            first = table([64, sec.own[up][0], sec.own[up][1]], s_up)
            second = table(sec.iti[up], s_up)
        else:
            first = table([64, h[0], h[1]], s_low)
            second = table([0, h[2], h[3]], s_low)
        lower = table([64, h[0], h[1]], s_low)
        g = sec.iti[low]
        cmax = C_MAX[pair]

        steps, sides = [], []
        for k in range(self.first, self.last + 1):
            past = sec.end_step is not None and k >= sec.end_step
            erased = past or sec.erase[k]
            if self.iti == ITI_KNOWN:
                iti = sum(g[j] * level(sec.kbit[k - j]) for j in range(3) if not sec.kerr[k - j])
            elif self.iti == ITI_DECIDED:
                iti = sum(g[j] * level(sec.dec[k - j]) for j in range(3))
            else:
                iti = 0
            # Doubled values, so every half LSB is a whole one
            r0 = 2 * ((2 * sec.sample[low][k] - iti) * s_low // 512) + 1
            r1 = 2 * ((2 * sec.sample[up][k]) * s_up // 512) + 1 if pair else r0
            data = STEP_BIAS <= k < STEP_BIAS + sec.data_len and not past
            apr = [0, 0]
            if self.apriori and data:
                apr[0] = clip_apriori(sec.apr[low][k], pair)
                if pair:
                    apr[1] = clip_apriori(sec.apr[up][k], pair)

            def cost(j, bit):
                return max(-apr[j], 0) if bit == 0 else max(apr[j], 0)

            bm = []
            for s in range(16):
                b = [(s >> i) & 1 for i in range(4)]
                for m in range(4):
                    if not pair:
                        if m >= 2:
                            bm.append(0)
                            continue
                        v = (s << 1) | (m & 1)  # a[k] .. a[k-4]
                        ideal = 2 * first[v >> 2] + 1 + 2 * second[4 | (v & 3)] + 1
                        c = 0 if erased else min(term(r0 - ideal), cmax)
                        bm.append(c + cost(0, b[3]))
                    else:
                        v = (b[3] << 5) | (b[2] << 4) | ((m >> 1) << 3) | (b[1] << 2) | (b[0] << 1) | (m & 1)
                        ideal_up = 2 * first[v >> 3] + 1 + 2 * second[v & 7] + 1
                        ideal_low = 2 * lower[v & 7] + 1
                        c = 0 if erased else min(term(r1 - ideal_up) + term(r0 - ideal_low), cmax)
                        bm.append(c + cost(0, b[1]) + cost(1, b[3]))
            core = self.core_first <= k <= self.core_last
            steps.append([int(pair), int(k == self.first), int(core), int(k == self.last)] + bm)
            sides.append([int(erased), apr[0], apr[1]])
        return steps, sides


def run(binary, tmp_path, sectors, windows, extra, run_cycles, seed):
    lines = []
    for sector in sectors:
        lines += sector.records()
    lines += [w.record() for w in windows] + extra + ["run %d" % run_cycles]
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stim.write_text("\n".join(lines) + "\n")
    run_sim(binary, [f"stim={stim}", f"out={out}", f"seed={seed}"], timeout=120, seed=seed)
    steps = {0: [], 1: []}
    sides = {0: [], 1: []}
    rates = {0: [], 1: []}
    for line in out.read_text().splitlines():
        parts = line.split()
        values = [int(v) for v in parts[1:]]
        if parts[0] == "step":
            steps[values[0]].append(values[1:])
        elif parts[0] == "side":
            sides[values[0]].append(values[1:])
        elif parts[0] == "rate":
            rates[values[0]].append(values[1:])
    return steps, sides, rates


def check(windows, steps, sides):
    for ctx in (0, 1):
        want_steps, want_sides = [], []
        for window in windows:
            if window.ctx == ctx:
                s, d = window.expected()
                want_steps += s
                want_sides += d
        assert len(steps[ctx]) == len(want_steps), f"context {ctx}: step count"
        for index, (have, want) in enumerate(zip(steps[ctx], want_steps)):
            assert have == want, f"context {ctx} step {index}:\n{have}\n{want}"
        assert sides[ctx] == want_sides, f"context {ctx}: sideband differs"


def growing_bounds(slot, start_cycle, every, buf_from, nbr_from, dec_from, top):
    """Store bounds that advance one word every few cycles, so the lane stalls."""
    lines = []
    buf, nbr, dec = buf_from, nbr_from, dec_from
    cycle = start_cycle
    while min(buf, nbr, dec) < top:
        lines.append("bound %d %d %d %d %d" % (cycle, slot, buf, nbr, dec))
        buf, nbr, dec = min(buf + 16, top), min(nbr + 16, top), min(dec + 16, top)
        cycle += every
    lines.append("bound %d %d %d %d %d" % (cycle, slot, top, top, top))
    return lines


@pytest.mark.parametrize("seed", [21, 22])
def test_windows_all_trellises(lane_binary, tmp_path, seed):
    rng = random.Random(seed)
    sector = Sector(rng, 0, 256)
    top = STEP_BIAS + 256 + 32
    windows = [
        Window(10, 0, sector, PASS_FIRST, SUB_SINGLE, ITI_KNOWN, False, 32, 64, 159, 191),
        Window(11, 1, sector, PASS_ITER, SUB_PAIR, ITI_KNOWN, True, 96, 128, 223, 255),
        Window(1500, 0, sector, PASS_ITER, SUB_UPPER, ITI_DECIDED, True, 160, 192, 319, 351),
        Window(1503, 1, sector, PASS_FIRST, SUB_LOWER, ITI_NONE, False, 32, 64, 303, 335),
    ]
    extra = growing_bounds(0, 0, 24, 64, 48, 64, top)
    steps, sides, _ = run(lane_binary, tmp_path, [sector], windows, extra, 3200, seed)
    check(windows, steps, sides)


def test_abort_mid_window(lane_binary, tmp_path):
    rng = random.Random(31)
    sector = Sector(rng, 2, 256)
    sector.end_step = 200
    windows = [
        Window(5, 0, sector, PASS_FIRST, SUB_PAIR, ITI_KNOWN, False, 32, 64, 303, 335),
        Window(6, 1, sector, PASS_FIRST, SUB_SINGLE, ITI_KNOWN, True, 128, 160, 303, 335),
    ]
    # Samples stop at 192. The abort flushes steps 192 to 199, the partial
    # word must still be read, and steps from 200 on must neither stall nor
    # carry data.
    extra = growing_bounds(2, 0, 30, 64, 64, 64, 192)
    extra += ["abort 600 2 200", "bound 600 2 200 352 352"]
    steps, sides, _ = run(lane_binary, tmp_path, [sector], windows, extra, 2000, 31)
    check(windows, steps, sides)


def test_clear_during_setup(lane_binary, tmp_path):
    """A clear while both contexts build their tables drops those windows, and
    the next windows build theirs afresh."""
    rng = random.Random(41)
    first = Sector(rng, 0, 256)
    second = Sector(rng, 3, 256)
    top = STEP_BIAS + 256 + 32
    dropped = [
        Window(10, 0, first, PASS_ITER, SUB_PAIR, ITI_KNOWN, True, 32, 64, 159, 191),
        Window(11, 1, first, PASS_FIRST, SUB_SINGLE, ITI_NONE, False, 32, 64, 159, 191),
    ]
    windows = [
        Window(40, 0, second, PASS_FIRST, SUB_SINGLE, ITI_KNOWN, True, 96, 128, 223, 255),
        Window(41, 1, second, PASS_ITER, SUB_UPPER, ITI_DECIDED, False, 48, 80, 175, 207),
    ]
    # Issued at 10 and 11, the contexts send build slots from cycle 15 to 26.
    extra = ["clear 20"]
    extra += ["bound 0 %d %d %d %d" % (slot, top, top, top) for slot in (0, 3)]
    steps, sides, _ = run(lane_binary, tmp_path, [first, second], dropped + windows, extra,
                          1500, 41)
    check(windows, steps, sides)


@pytest.mark.parametrize("seed", [23])
def test_full_rate(lane_binary, tmp_path, seed):
    """With every word written in advance both contexts step every second cycle."""
    rng = random.Random(seed)
    sector = Sector(rng, 1, 256)
    top = STEP_BIAS + 256 + 32
    windows = [
        Window(10, 0, sector, PASS_FIRST, SUB_SINGLE, ITI_KNOWN, False, 32, 64, 303, 335),
        Window(11, 1, sector, PASS_ITER, SUB_PAIR, ITI_KNOWN, True, 32, 64, 303, 335),
        Window(900, 0, sector, PASS_ITER, SUB_UPPER, ITI_DECIDED, True, 48, 80, 303, 335),
        Window(901, 1, sector, PASS_FIRST, SUB_LOWER, ITI_NONE, False, 32, 64, 303, 335),
    ]
    extra = ["bound 0 1 %d %d %d" % (top, top, top)]
    steps, sides, rates = run(lane_binary, tmp_path, [sector], windows, extra, 1900, seed)
    check(windows, steps, sides)
    for ctx in (0, 1):
        lengths = [window.last - window.first + 1 for window in windows if window.ctx == ctx]
        assert [count for count, _ in rates[ctx]] == lengths, f"context {ctx}: window steps"
        for count, cycles in rates[ctx]:
            assert cycles == 2 * (count - 1), f"context {ctx}: {count} steps took {cycles} cycles"
