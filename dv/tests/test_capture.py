"""Diagnostic capture unit: each source against the recorded stimulus, 4 KB
splits, write backpressure, error responses and a soft reset in mid-burst."""

from dataclasses import dataclass, field
from pathlib import Path

import pytest

from conftest import BUILD, run_sim, verilator_build

SOURCES = ["rtl/sbr_axi.f", "dv/units/axi/sbr_capture_tb.sv"]

# Figures of the capture document
READERS, TRACKS, LANES = 3, 3, 4
ADC_W, FE_W, EQ_W = 7, 10, 9
FE_LATENCY, EQ_LATENCY = 7, 14
STEP_BIAS = 64
DELAY = 48
BURST = 16
FIFO_DEPTH = 64
OUTSTANDING = 4
AXI_ID = 1
ADC, FE, EQ = 0, 1, 2
WORD_BYTES = {ADC: 12, FE: 15, EQ: 8}
LABEL_OFFSET = {ADC: LANES * FE_LATENCY, FE: 0, EQ: -LANES * EQ_LATENCY}
CACHE, PROT = 0xB, 0x2
TAG, EPOCH = 0x5A, 3


@pytest.fixture(scope="module")
def binary():
    return verilator_build("capture/capture_unit", SOURCES, "sbr_capture_tb")


@dataclass
class Run:
    stim: list = field(default_factory=list)
    aw: list = field(default_factory=list)
    w: list = field(default_factory=list)
    b: list = field(default_factory=list)
    status: dict = field(default_factory=dict)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def field_of(value, index, bits):
    return (value >> (index * bits)) & ((1 << bits) - 1)


def simulate(binary, name, **knobs):
    folder = BUILD / "capture" / "runs" / name
    folder.mkdir(parents=True, exist_ok=True)
    args = [f"outdir={folder}"]
    for key, value in knobs.items():
        args.append(f"{key}={value:x}" if key.endswith("addr") else f"{key}={value}")
    result = run_sim(binary, args, timeout=300, seed=knobs.get("seed"))
    assert "TB PASS" in result.stdout, result.stdout[-3000:]
    run = Run()
    for line in (folder / "stim.txt").read_text().splitlines():
        words = line.split()
        if words[0] == "#":
            names = ["valid", "busy", "done", "overrun", "aborted", "errors", "tag", "epoch",
                     "beats"]
            run.status = {n: int(v, 16 if n == "tag" else 10) for n, v in zip(names, words[2:11])}
            run.status["drained_at"] = int(words[12])
            continue
        cycle, sync, step, start, drain = (int(x) for x in words[:5])
        run.stim.append(dict(cycle=cycle, sync=sync, step=step, start=start, drain=drain,
                             adc=int(words[5], 16), fe=int(words[6], 16), eq=int(words[7], 16),
                             busy=int(words[8])))
    for line in (folder / "aw.txt").read_text().splitlines():
        c, a, length, ident, size, burst, lock, cache, prot = line.split()
        run.aw.append(dict(cycle=int(c), addr=int(a, 16), len=int(length) + 1, id=int(ident),
                           size=int(size), burst=int(burst), lock=int(lock), cache=int(cache),
                           prot=int(prot)))
    for line in (folder / "w.txt").read_text().splitlines():
        c, a, strb, data, last = line.split()
        run.w.append(dict(cycle=int(c), addr=int(a, 16), strb=int(strb, 16),
                          data=int(data, 16), last=int(last)))
    for line in (folder / "b.txt").read_text().splitlines():
        c, resp = line.split()
        run.b.append(dict(cycle=int(c), resp=int(resp)))
    return run


# Independent expectation from the stimulus

def word_bytes(row, source, track):
    """The bytes of one source word, as the capture document lays them out."""
    out = []
    if source == FE:
        value = row["fe"]
        out = [(value >> (8 * i)) & 0xFF for i in range(WORD_BYTES[FE])]
    elif source == EQ:
        for lane in range(LANES):
            sample = signed(field_of(row["eq"], LANES * track + lane, EQ_W), EQ_W)
            out += [sample & 0xFF, (sample >> 8) & 0xFF]
    else:
        for reader in range(READERS):
            for lane in range(LANES):
                out.append(signed(field_of(row["adc"], LANES * reader + lane, ADC_W), ADC_W) & 0xFF)
    return out


def expected_stream(run, source, track, start, beats, start_gap=4, sector=0):
    """Bytes the capture of a sector must write, and the port cycle of its first word."""
    sync = [r for r in run.stim if r["sync"]][sector]
    arm = [r["cycle"] for r in run.stim if r["start"]][sector]
    assert arm == sync["cycle"] + start_gap

    def label(cycle):
        return sync["step"] + LANES * (cycle - sync["cycle"]) + LABEL_OFFSET[source]

    oldest = arm + 1 - DELAY
    by_cycle = {r["cycle"]: r for r in run.stim}
    target = STEP_BIAS + start
    first = next(c for c in range(oldest, oldest + 100000) if label(c) + LANES - 1 >= target)
    stream = []
    cycle = first
    # A run that stops early records fewer words than the window needs
    while len(stream) < 16 * beats and cycle in by_cycle:
        stream += word_bytes(by_cycle[cycle], source, track)
        cycle += 1
    return stream[:16 * beats], first, label(first)


def expected_bursts(addr, beats):
    bursts = []
    addr &= ~0xF
    while beats:
        page_left = (4096 - (addr & 0xFFF)) // 16
        length = min(BURST, page_left, beats)
        bursts.append((addr, length))
        addr += 16 * length
        beats -= length
    return bursts


def beat_bytes(data):
    return [(data >> (8 * i)) & 0xFF for i in range(16)]


def check_protocol(run, addr):
    """Every burst is well formed and gets exactly its beats and one response."""
    for aw in run.aw:
        assert (aw["id"], aw["size"], aw["burst"], aw["lock"]) == (AXI_ID, 4, 1, 0)
        assert (aw["cache"], aw["prot"]) == (CACHE, PROT)
        assert (aw["addr"] & 0xFFF) + 16 * aw["len"] <= 4096, f"burst crosses 4 KB: {aw}"
        assert aw["len"] <= BURST
    beats = sum(aw["len"] for aw in run.aw)
    assert len(run.w) == beats
    assert sum(w["last"] for w in run.w) == len(run.aw) == len(run.b)
    index = 0
    for aw in run.aw:
        group = run.w[index:index + aw["len"]]
        assert [w["addr"] for w in group] == [aw["addr"] + 16 * i for i in range(aw["len"])]
        index += aw["len"]

    # Outstanding bursts, from AW handshake to B handshake
    events = sorted([(aw["cycle"], 1) for aw in run.aw] + [(b["cycle"], -1) for b in run.b])
    level = 0
    for _, step in events:
        level += step
        assert level <= OUTSTANDING
    assert all(w["strb"] in (0, 0xFFFF) for w in run.w)
    bases = [aw["addr"] for aw in run.aw]
    assert bases == sorted(bases) and (not bases or bases[0] == addr & ~0xF)


def check_data(run, addr, stream):
    """Strobed beats hold the stream at their offset from the capture address."""
    written = [w for w in run.w if w["strb"]]
    for w in written:
        offset = (w["addr"] - (addr & ~0xF)) // 16
        assert 16 * offset < len(stream), f"beat {offset} past the window"
        assert beat_bytes(w["data"]) == stream[16 * offset:16 * offset + 16], f"beat {offset}"
    return written


CASES = {
    # name: knobs
    "adc": dict(source=ADC, start=40, lane=1, beats=37, aw_percent=70, w_percent=80),
    "fe": dict(source=FE, start=100, lane=3, beats=45, aw_percent=90, w_percent=90),
    "eq_t0": dict(source=EQ, start=0, lane=0, beats=20, track=0),
    "eq_t2": dict(source=EQ, start=-16, lane=2, beats=33, track=2, w_percent=60),
    "eq_t3_is_t2": dict(source=EQ, start=8, lane=1, beats=5, track=3),
    "adc_earliest": dict(source=ADC, start=-72, lane=0, beats=9),
    "fe_earliest": dict(source=FE, start=-100, lane=0, beats=9),
    "eq_earliest": dict(source=EQ, start=-156, lane=0, beats=9, track=1),
    "eq_clamped": dict(source=EQ, start=-1000, lane=2, beats=9, track=1),
    "late_start": dict(source=FE, start=2000, lane=2, beats=24),
    "one_beat": dict(source=ADC, start=4, lane=1, beats=1),
}


@pytest.mark.parametrize("name", sorted(CASES))
def test_capture_source(binary, name):
    knobs = dict(seed=3, addr=0x20_0000_1000, **CASES[name])
    run = simulate(binary, f"source_{name}", **knobs)
    source, track, start, beats = (knobs["source"], min(knobs.get("track", 0), 2),
                                   knobs["start"], knobs["beats"])
    stream, first, first_label = expected_stream(run, source, track, start, beats)
    if name != "eq_clamped":
        assert first_label <= STEP_BIAS + start <= first_label + LANES - 1
    check_protocol(run, knobs["addr"])
    assert [(aw["addr"], aw["len"]) for aw in run.aw] == expected_bursts(knobs["addr"], beats)
    written = check_data(run, knobs["addr"], stream)
    assert len(written) == beats
    assert run.status == dict(valid=1, busy=0, done=1, overrun=0, aborted=0, errors=0, tag=TAG,
                              epoch=EPOCH, beats=beats, drained_at=-1)


@pytest.mark.parametrize("name", ["eq_earliest", "adc", "fe_earliest"])
def test_capture_soft_sync(binary, name):
    """The soft mark search sends the start record 2 cycles after the sync pulse, and
    the window keeps its place relative to the mark."""
    knobs = dict(seed=5, addr=0x20_0000_1000, start_gap=2, **CASES[name])
    run = simulate(binary, f"soft_{name}", **knobs)
    source, track, start, beats = (knobs["source"], min(knobs.get("track", 0), 2),
                                   knobs["start"], knobs["beats"])
    stream, first, first_label = expected_stream(run, source, track, start, beats, start_gap=2)
    assert first_label <= STEP_BIAS + start <= first_label + LANES - 1
    check_protocol(run, knobs["addr"])
    written = check_data(run, knobs["addr"], stream)
    assert len(written) == beats
    assert run.status["done"] == 1 and run.status["beats"] == beats


def test_capture_4k_boundary(binary):
    addr = 0x7_1234_5FA0
    run = simulate(binary, "boundary", seed=5, source=EQ, track=1, start=24, beats=50, addr=addr,
                   aw_percent=50, w_percent=70)
    stream, _, _ = expected_stream(run, EQ, 1, 24, 50)
    check_protocol(run, addr)
    assert [aw["len"] for aw in run.aw] == [6, 16, 16, 12]
    assert run.aw[1]["addr"] == 0x7_1234_6000
    assert len(check_data(run, addr, stream)) == 50
    assert run.status["done"] == 1 and run.status["overrun"] == 0


def test_capture_backpressure_within_fifo(binary):
    # ADC words fill 0.75 beats a cycle, so 60 stalled cycles queue 45 beats
    addr = 0x4000
    run = simulate(binary, "stall_short", seed=6, source=ADC, start=64, beats=300, addr=addr,
                   stall_at=200, stall_len=60)
    stream, _, _ = expected_stream(run, ADC, 0, 64, 300)
    check_protocol(run, addr)
    assert not any(200 < w["cycle"] < 260 for w in run.w)
    assert len(check_data(run, addr, stream)) == 300
    assert run.status["overrun"] == 0 and run.status["done"] == 1


def test_capture_backpressure_overrun(binary):
    addr = 0x8000
    stall_at = 200
    run = simulate(binary, "stall_long", seed=7, source=FE, start=32, beats=2000, addr=addr,
                   stall_at=stall_at, stall_len=400)
    stream, _, _ = expected_stream(run, FE, 0, 32, 2000)
    check_protocol(run, addr)
    written = check_data(run, addr, stream)

    # What was written is a prefix of the window, and everything that was
    # in the FIFO when the stall began or entered it afterwards was kept.
    offsets = sorted((w["addr"] - addr) // 16 for w in written)
    assert offsets == list(range(len(written)))
    before = sum(1 for w in run.w if w["cycle"] < stall_at)
    assert before + FIFO_DEPTH <= len(written) <= before + FIFO_DEPTH + 1, (before, len(written))
    assert len(written) < 2000
    assert run.status["overrun"] == 1 and run.status["done"] == 1
    assert run.status["beats"] == len(written) and run.status["aborted"] == 0


def test_capture_error_response(binary):
    addr = 0x10_0000
    run = simulate(binary, "error", seed=8, source=FE, start=16, beats=64, addr=addr,
                   error_burst=1, b_delay=5)
    stream, _, _ = expected_stream(run, FE, 0, 16, 64)
    check_protocol(run, addr)
    assert [b["resp"] for b in run.b] == [0, 2, 0, 0]
    assert len(check_data(run, addr, stream)) == 64
    assert run.status["errors"] == 1 and run.status["done"] == 1 and run.status["beats"] == 64


def test_capture_error_count_saturates(binary):
    """Every one of 260 bursts answers SLVERR. The error count stops at 255,
    and the capture still writes and counts every beat."""
    addr = 0x20_0000
    beats = 260 * BURST
    run = simulate(binary, "error_saturation", seed=13, source=FE, start=16, beats=beats,
                   addr=addr, error_all=1)
    stream, _, _ = expected_stream(run, FE, 0, 16, beats)
    check_protocol(run, addr)
    assert len(run.b) == 260 and all(b["resp"] == 2 for b in run.b)
    assert len(check_data(run, addr, stream)) == beats
    assert run.status["errors"] == 255
    assert run.status["done"] == 1 and run.status["beats"] == beats


def test_capture_soft_reset_mid_burst(binary):
    addr = 0x3000
    drain_at = 180
    run = simulate(binary, "drain", seed=9, source=ADC, start=0, beats=400, addr=addr,
                   w_percent=25, drain_at=drain_at)
    stream, _, _ = expected_stream(run, ADC, 0, 0, 400)
    check_protocol(run, addr)
    check_data(run, addr, stream)

    # A burst was open when the drain began
    index, open_bursts = 0, 0
    for aw in run.aw:
        group = run.w[index:index + aw["len"]]
        index += aw["len"]
        if aw["cycle"] < drain_at and group[-1]["cycle"] >= drain_at:
            open_bursts += 1
    assert open_bursts >= 1

    # No new burst after the drain, and only a beat already presented keeps
    # its strobes
    assert all(aw["cycle"] <= drain_at for aw in run.aw)
    late = [w for w in run.w if w["cycle"] >= drain_at]
    assert late and all(w["strb"] == 0 for w in late[1:])
    assert any(w["strb"] == 0 for w in run.w)
    assert run.status["aborted"] == 1 and run.status["done"] == 1
    assert run.status["overrun"] == 0
    assert run.status["drained_at"] > max(b["cycle"] for b in run.b)
    assert run.status["beats"] == sum(1 for w in run.w if w["strb"])


def test_capture_busy_ignores_next_sector(binary):
    # The next sector syncs while the capture waits for its start word: it is
    # not captured and does not move the window
    addr = 0x9000
    run = simulate(binary, "busy", seed=12, source=FE, start=200, lane=1, beats=20, addr=addr,
                   second_sync_at=120)
    syncs = [r["cycle"] for r in run.stim if r["sync"]]
    starts = [r["cycle"] for r in run.stim if r["start"]]
    assert syncs == [100, 120] and starts == [104, 124]
    stream, first, _ = expected_stream(run, FE, 0, 200, 20)
    assert first > 124
    check_protocol(run, addr)
    assert [(aw["addr"], aw["len"]) for aw in run.aw] == expected_bursts(addr, 20)
    assert len(check_data(run, addr, stream)) == 20
    assert run.status["tag"] == TAG and run.status["done"] == 1


@pytest.mark.parametrize("knobs", [dict(enable=0), dict(capture=0)], ids=["disabled", "no_cmd"])
def test_capture_not_armed(binary, knobs):
    run = simulate(binary, "off_" + "_".join(knobs), seed=10, source=FE, start=0, beats=16,
                   **knobs)
    assert run.aw == [] and run.w == [] and run.status["valid"] == 0


def test_capture_zero_beats(binary):
    run = simulate(binary, "zero", seed=11, source=FE, start=0, beats=0)
    assert run.aw == [] and run.w == []
    assert run.status["valid"] == 1 and run.status["done"] == 1 and run.status["busy"] == 0


def stream_from(run, source, track, first, length):
    """Bytes of the words from port cycle first on."""
    by_cycle = {r["cycle"]: r for r in run.stim}
    stream = []
    cycle = first
    while len(stream) < length and cycle in by_cycle:
        stream += word_bytes(by_cycle[cycle], source, track)
        cycle += 1
    return stream[:length]


def written_bytes(run, low, high):
    """Bytes of the strobed beats from address low up to high, in address order."""
    beats = sorted((w for w in run.w if low <= w["addr"] < high and w["strb"]),
                   key=lambda w: w["addr"])
    assert [w["addr"] for w in beats] == [low + 16 * n for n in range(len(beats))]
    return [byte for w in beats for byte in beat_bytes(w["data"])]


@pytest.mark.parametrize("gap,start", [(4, 16), (2, -58)], ids=["hard_mark", "soft_mark"])
def test_capture_armed_as_previous_ends(binary, gap, start):
    """The previous capture's write response comes in each cycle from four
    before the next sector's sync pulse to three after its start record. A
    sector whose start record finds busy low is captured from its own window
    at the new address, and one that finds busy high is not captured."""
    first_addr, second_addr = 0x20_0000_1000, 0x20_0000_8000
    beats = 12
    second_sync = 180
    offsets = range(-4, gap + 4)
    second_bursts = [(hex(base), length) for base, length in expected_bursts(second_addr, beats)]
    outcome, wanted, races = {}, {}, []
    for offset in offsets:
        knobs = dict(seed=14, source=ADC, start=start, lane=1, beats=beats, addr=first_addr,
                     start_gap=gap, second_sync_at=second_sync, second_gap=gap,
                     second_addr=second_addr, first_b_at=second_sync + offset)
        run = simulate(binary, f"armed_as_ends_{gap}_{offset}", **knobs)
        by_cycle = {r["cycle"]: r for r in run.stim}
        assert [r["cycle"] for r in run.stim if r["sync"]] == [100, second_sync]
        assert [r["cycle"] for r in run.stim if r["start"]] == [100 + gap, second_sync + gap]
        assert run.b and run.b[0]["cycle"] == second_sync + offset, "first response misplaced"
        check_protocol(run, first_addr)

        # The first capture is whole whatever follows it
        stream, _, _ = expected_stream(run, ADC, 0, start, beats, start_gap=gap)
        first_aw = [(aw["addr"], aw["len"]) for aw in run.aw if aw["addr"] < second_addr]
        assert first_aw == expected_bursts(first_addr, beats)
        assert written_bytes(run, first_addr, second_addr) == stream

        # What the chapter allows for the second sector, from busy in its start record cycle
        armed = not by_cycle[second_sync + gap]["busy"]
        if armed and by_cycle[second_sync]["busy"]:
            races.append(offset)
        stream, first, _ = expected_stream(run, ADC, 0, start, beats, start_gap=gap, sector=1)
        if armed:
            wanted[offset] = dict(bursts=second_bursts, first_word=0, tag=hex(0x77), beats=beats)
        else:
            wanted[offset] = dict(bursts=[], first_word=None, tag=hex(TAG), beats=beats)

        # What happened, with the first captured word counted from the window's
        # first word
        written = written_bytes(run, second_addr, second_addr + 0x1000)
        first_word = None
        if written:
            oldest = second_sync + gap + 1 - DELAY
            first_word = next((cycle - first for cycle in range(oldest, first + 60)
                               if stream_from(run, ADC, 0, cycle, len(written)) == written),
                              "none")
        outcome[offset] = dict(
            bursts=[(hex(aw["addr"]), aw["len"]) for aw in run.aw if aw["addr"] >= second_addr],
            first_word=first_word, tag=hex(run.status["tag"]), beats=run.status["beats"])
        assert run.status["done"] == 1 and run.status["busy"] == 0
        assert (run.status["overrun"], run.status["aborted"], run.status["errors"]) == (0, 0, 0)

    wrong = {offset: (outcome[offset], wanted[offset]) for offset in offsets
             if outcome[offset] != wanted[offset]}
    assert not wrong, "\n".join(f"response at S{offset:+d}: got {have}, expected {want}"
                                for offset, (have, want) in wrong.items())

    # Both outcomes were seen, the captured ones first, and busy fell between
    # a sync pulse and its start record in at least one run
    armed = [offset for offset in offsets if wanted[offset]["bursts"]]
    assert armed and armed == list(offsets)[:len(armed)] and len(armed) < len(offsets)
    assert races, "busy never fell between the sync pulse and the start record"
