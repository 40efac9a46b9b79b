"""LLR conversion lane against the reference model, through its harness."""

import numpy as np
import pytest

from conftest import run_sim, verilator_build
from sbr_model import llr, stimulus
from sbr_model.params import FULL

SOURCES = ["rtl/sbr_pkg.sv", "rtl/sbr_llr_pkg.sv", "rtl/sbr_fifo.sv", "rtl/sbr_ram_1r1w.sv",
           "rtl/sbr_llr_lane.sv", "dv/units/llr/sbr_llr_lane_tb.sv"]


@pytest.fixture(scope="module")
def lane():
    return verilator_build("vmodel/llr_lane", SOURCES, "sbr_llr_lane_tb")


def expected_lane(queues):
    """Per context: word tuples, the decision writes and the window qualities."""
    words = {0: [], 1: []}
    decisions = []
    qualities = {0: [], 1: []}
    for queue in queues:
        for window in queue:
            out = llr.llr(window.rel, window.symbol, window.pair, window.apriori,
                          window.erase, window.scale)
            posterior = llr.bit_llrs(window.rel, window.symbol, window.pair)
            sent = [bool(window.out_tracks >> (window.track_low + bit) & 1) for bit in range(2)]
            qualities[window.ctx].append(llr.quality(posterior, window.erase, sent))
            count = len(window.symbol) // 16
            for word in range(count):
                values = out[16 * word:16 * word + 16]
                llrs = tuple(tuple(values[:, bit].tolist()) if sent[bit] else None
                             for bit in range(2))
                words[window.ctx].append((window.rslot, word, int(word == count - 1), llrs))
            if window.sub == 2:
                decisions += [(window.slot, window.core_first + step, int(symbol & 1))
                              for step, symbol in enumerate(window.symbol)]
    return words, decisions, qualities


def parse_lane(path, queues):
    words = {0: [], 1: []}
    word_quality = {0: [], 1: []}
    decisions = []
    done = {0: 0, 1: 0}
    sent_masks = {ctx: [] for ctx in (0, 1)}
    for ctx, queue in enumerate(queues):
        for window in queue:
            count = len(window.symbol) // 16
            sent = [bool(window.out_tracks >> (window.track_low + bit) & 1) for bit in range(2)]
            sent_masks[ctx] += [sent] * count
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "word":
            ctx, rslot, word, last, quality = map(int, fields[1:6])
            values = list(map(int, fields[6:]))
            sent = sent_masks[ctx][len(words[ctx])]
            llrs = tuple(tuple(values[16 * bit:16 * bit + 16]) if sent[bit] else None
                         for bit in range(2))
            words[ctx].append((rslot, word, last, llrs))
            word_quality[ctx].append((last, quality))
        elif fields[0] == "dec":
            decisions.append(tuple(map(int, fields[1:4])))
        elif fields[0] == "done":
            done[int(fields[1])] += 1
    return words, decisions, done, word_quality


def window_qualities(word_quality):
    """Quality per window, reading the word field as a running count."""
    out = []
    for last, quality in word_quality:
        if last:
            out.append(quality)
    return out


@pytest.mark.parametrize("seed,kind", [(1, "random"), (2, "extreme"), (3, "ties")])
def test_lane_random(lane, tmp_path, seed, kind):
    rng = np.random.default_rng(seed)
    queues = [[], []]
    subs = [0, 1, 2, 3]
    rslot = 0
    for ctx in range(2):
        for index in range(4):
            sub = subs[(index + ctx + seed) % 4]
            core = int(rng.choice([480, 384, 528 if sub == 3 else 480, 336 if sub == 3 else 96]))
            core_first = FULL.STEP_BIAS + 480 * int(rng.integers(0, 70))
            queues[ctx].append(stimulus.random_lane_window(
                rng, ctx, core, sub, rslot, int(rng.integers(0, 4)), core_first, kind))
            rslot += 1
    commands = stimulus.lane_timeline(rng, queues, FULL.PATH_DEPTH)
    stim = tmp_path / "stim.txt"
    out = tmp_path / "out.txt"
    stim.write_text("\n".join(commands) + "\n")
    run_sim(lane, [f"stim={stim}", f"out={out}", f"seed={seed}"], timeout=120, seed=seed)

    want_words, want_decisions, want_quality = expected_lane(queues)
    got_words, got_decisions, done, word_quality = parse_lane(out, queues)
    for ctx in range(2):
        assert len(got_words[ctx]) == len(want_words[ctx])
        for index, (want, got) in enumerate(zip(want_words[ctx], got_words[ctx])):
            assert got == want, f"ctx {ctx} word {index}: expected {want}, RTL gave {got}"
        assert done[ctx] == len(queues[ctx])
        assert window_qualities(word_quality[ctx]) == want_quality[ctx]
    assert sorted(got_decisions) == sorted(want_decisions)
