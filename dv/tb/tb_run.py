"""Build and run the top-level testbench, and read back what its monitors wrote."""

import os
from array import array
from bisect import bisect_left
from dataclasses import dataclass
from functools import lru_cache
from pathlib import Path

import conftest
from sbr_model import records as model_records

ROOT = conftest.ROOT
RUNS = conftest.BUILD / "vtb" / "runs"

# SBR_TB_SMALL=1 builds the reduced sizes of the package, for quick local runs
SMALL = os.environ.get("SBR_TB_SMALL") == "1"
SOURCES = ["rtl/sbr_top.f", "dv/tb/tb.f"]


def build(defines=()):
    name = "vtb/top"
    if SMALL:
        defines = tuple(defines) + ("SBR_SMALL",)
    if defines:
        name += "_" + "_".join(d.lower() for d in defines)

    # SBR_TB_REUSE=1 runs an earlier build of this session's name as it is
    binary = conftest.BUILD / name / "tb_top"
    if os.environ.get("SBR_TB_REUSE") == "1" and binary.exists():
        return binary
    return conftest.verilator_build(name, SOURCES, "tb_top", defines=defines)


class Script:
    """Command script for tb_script, one command a line."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(w) for w in words))
        return self

    def set(self, key, value):
        return self.add("set", key, value)

    def write(self, addr, data, strb=0xF):
        return self.add("apb_write", f"{addr:04x}", f"{data & 0xFFFFFFFF:08x}", f"{strb:x}")

    def write_expect(self, addr, data, strb=0xF, slverr=0):
        return self.add("apb_write_expect", f"{addr:04x}", f"{data & 0xFFFFFFFF:08x}",
                        f"{strb:x}", slverr)

    def read(self, addr):
        return self.add("apb_read", f"{addr:04x}")

    def expect(self, addr, data, mask=0xFFFFFFFF, slverr=0):
        return self.add("apb_expect", f"{addr:04x}", f"{data & 0xFFFFFFFF:08x}",
                        f"{mask & 0xFFFFFFFF:08x}", slverr)

    def poll(self, addr, mask, value, reads=200):
        return self.add("apb_poll", f"{addr:04x}", f"{mask:08x}", f"{value:08x}", reads)

    def idle(self, cycles):
        return self.add("idle", cycles)

    def wait_pass(self, tag, epoch, tracks, iteration=0, cycles=30000):
        """Wait for the final packets of a pass (0 the first, i iteration i) on
        the tracks in the mask. The next command starts in the second cycle
        after the edge that took the last of them."""
        return self.add("wait_pass", tag, epoch, tracks, iteration, cycles)

    def reset(self, cycles):
        return self.add("reset", cycles)

    def write_reset(self, addr, data, strb, offset, cycles):
        """A write with i_rst_n low from offset cycles after its first access
        cycle, for the given number of cycles."""
        return self.add("apb_write_reset", f"{addr:04x}", f"{data & 0xFFFFFFFF:08x}", f"{strb:x}",
                        offset, cycles)

    def text(self):
        return "\n".join(self.lines + ["finish"]) + "\n"


@dataclass
class ApbRecord:
    cycle: int
    write: bool
    addr: int
    data: int
    strb: int
    slverr: int


@dataclass
class LlrBeat:
    cycle: int
    tag: int
    epoch: int
    track: int
    pass_: int
    iteration: int
    step: int
    first: int
    abort: int
    final: int
    last: int
    llrs: list


# Traces of the block's ports and units are read through trace(), which leaves
# out what was recorded before reset was released. The ADC record is the reset
# trace and the AFE model's position record is the testbench's own, so both
# are read whole.
release_cycle = model_records.release_cycle
trace = model_records.trace


def _rows(path):
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            yield line.split()


def _llrs(hex_text):
    value = int(hex_text, 16)
    out = []
    for i in range(16):
        byte = (value >> (8 * i)) & 0xFF
        out.append(byte - 256 if byte >= 128 else byte)
    return out


class Records:
    """Files written by tb_monitor and tb_script for one run."""

    def __init__(self, folder, stdout):
        self.folder = Path(folder)
        self.stdout = stdout

    def apb(self):
        return [ApbRecord(int(r[0]), r[1] == "W", int(r[2], 16), int(r[3], 16), int(r[4], 16),
                          int(r[5])) for r in trace(self.folder, "apb.txt")]

    def reads(self, addr=None):
        return [r for r in self.apb() if not r.write and (addr is None or r.addr == addr)]

    def llr(self):
        return [LlrBeat(*[int(x) for x in r[:11]], _llrs(r[11]))
                for r in trace(self.folder, "llr.txt")]

    def afe(self, first=None):
        return [(int(r[0]), int(r[1]), int(r[2])) for r in trace(self.folder, "afe.txt", first)]

    def adc(self):
        return [[int(x) for x in r] for r in _rows(self.folder / "adc.txt")]

    def media(self):
        """Written data bits per (sector, track), with the sector's positions."""
        sectors = {}
        for r in _rows(self.folder / "media.txt"):
            sector, track, first, start, length = (int(x) for x in r[:5])
            bits = []
            for digit in r[5]:
                value = int(digit, 16)
                bits += [(value >> j) & 1 for j in range(4)]
            sectors[(sector, track)] = dict(first=first, data_start=start, bits=bits[:length])
        return sectors


def run(script, name, timeout=600, plusargs=(), defines=(), trace=True, seed=None):
    """Run a script from random initial state. Without a seed of its own the
    run takes one hashed from its name, which names the test's case."""
    binary = build(defines)
    folder = RUNS / name
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("*.txt"):
        old.unlink()
    (folder / "script.txt").write_text(script.text())
    if trace:
        plusargs = (*plusargs, "trace_units")
    result = conftest.run_sim(binary, [f"script={folder / 'script.txt'}", f"outdir={folder}",
                                       *plusargs], timeout=timeout,
                              seed=name if seed is None else seed)
    assert "TB PASS" in result.stdout, \
        f"{name} +verilator+seed+{result.seed}\n{result.stdout[-3000:]}"
    return Records(folder, result.stdout)


# Sector setup shared by the end-to-end tests

def _package():
    from sbr_model import params
    return params.SMALL if SMALL else params.FULL


STEP_BIAS = 64
WIN_CORE = _package().WIN_CORE
EVENT_CMD_EMPTY = 0
EVENT_SYNC_FAIL = 1


# Shortest preambles the block supports (timing document, preamble length). The
# first sector after a reset or clear has no FIR seeds until its pop and needs more.
MIN_PREAMBLE = 160
FIRST_SECTOR_PREAMBLE = 256


@dataclass
class Format:
    preamble_len: int = MIN_PREAMBLE
    sync_pattern: int = 0xA3B5
    sync_len: int = 16
    sync_tolerance: int = 1
    sync_window: int = 64
    postamble_len: int = 64
    sync_threshold: int = 0
    sync_retry_limit: int = 0


@dataclass
class Loops:
    dc_shift: int = 12
    agc_shift: int = 4
    agc_target: int = 160
    timing_kp_shift: int = 1
    timing_ki_shift: int = 2
    lms_shift: int = 15
    var_shift: int = 6


def _mean_abs_media(rng_seed=1, length=20000):
    """Mean |y| of one reader over random bits, in media units."""
    import numpy as np
    from sbr_model import media
    rng = np.random.default_rng(rng_seed)
    bits = media.random_bits(rng, media.TRACK_ROWS, length)
    return float(np.mean(np.abs(media.read_samples(bits)[1][2:-2])))


def zone_words(mode, fmt=Format(), loops=Loops(), snr_db=20.0):
    """The 160 zone-table words of one zone, packed as the interface document
    lays them out. Targets, variance floors and seeds come from the model's
    zone design.

    The AGC drives the mean |v| of the front-end samples to agc_target, so one
    media unit is agc_target / 32 / mean|y| front-end units.
    """
    from sbr_model import design
    tracks = {0: 1, 1: 2, 2: 3}[mode]
    fe_scale = loops.agc_target / 32.0 / _mean_abs_media()
    words = [0] * 160
    words[0] = (fmt.preamble_len & 0xFFF | (fmt.sync_threshold & 0xFFF) << 16
                | (fmt.sync_retry_limit & 0xF) << 28)
    words[1] = fmt.sync_pattern & 0xFFFFFFFF
    words[2] = fmt.sync_len | fmt.sync_tolerance << 8 | fmt.sync_window << 16
    words[3] = (fmt.postamble_len | loops.dc_shift << 8 | loops.agc_shift << 12
                | loops.agc_target << 16)
    words[4] = 0
    words[5] = (loops.timing_kp_shift | loops.timing_ki_shift << 4 | loops.lms_shift << 8
                | loops.var_shift << 12 | design.preamble_target(loops.agc_target) << 16)
    # Loss of lock off (count 0), asperity and drop-out detection out of reach
    words[6] = 0
    words[7] = 0xFFF
    words[8] = 0xFF
    words[9] = 0xFFFF

    # One lead for every track and seed set, because the FIR has the same
    # alignment on every track and a fallback switches seed sets mid-sector
    taps = _package().FIR_TAPS
    seed_sets = [(1, 1, 1), (0, 1, 1), (1, 0, 1), (1, 1, 0)]
    for seed_set, mask in enumerate(seed_sets):
        zone = design.design_zone(tracks, snr_db=snr_db, fir_taps=taps, reader_mask=mask,
                                  lead=taps // 2 + 1)
        own, iti, fir = design.quantize_zone(zone, fe_scale=fe_scale)
        if seed_set == 0:
            floors = design.variance_floors(zone)
            for track in range(3):
                words[10 + track] = sum((int(own[track][j]) & 0xFF) << (8 * j) for j in range(4))
                words[13 + track] = (sum((int(iti[track][j]) & 0xFF) << (8 * j) for j in range(3))
                                     | int(floors[track]) << 24)
        for track in range(3):
            for reader in range(3):
                n = 9 * seed_set + 3 * track + reader
                for tap in range(fir.shape[2]):
                    field = int(fir[track][reader][tap]) & 0xFFF
                    words[16 + 4 * n + tap // 2] |= field << (16 if tap % 2 else 0)
    return words


def program_zone(script, zone, words):
    for word, value in enumerate(words):
        script.write_expect(0x2000 + 1024 * zone + 4 * word, value)


# Command preparation as the register interface specifies it: the zone load
# takes 160 cycles, and K comes in 128-bit beats. The memory model at its
# default latency of 4 returns one beat every 6 cycles, because it draws each
# beat's latency in the cycle after the previous handshake and raises RVALID a
# cycle after the latency has passed. An APB transfer takes 3 cycles with the
# tests' idle cycle.
ZONE_LOAD_CYCLES = 160
BEAT_BITS = 128
BEAT_CYCLES = 6
APB_CYCLES = 3
COMMAND_WRITES = 6


def prepare_gap_bits(data_len):
    """Gap laid ahead of a sector whose command is pushed after it is laid.

    The gap covers the push and CTRL writes, the zone load and K's fetch, so the
    command is prepared and K is in before the read gate rises. The handshakes
    in between are covered by the preamble, because K is needed only at sync.
    """
    beats = -(-data_len // BEAT_BITS)
    cycles = COMMAND_WRITES * APB_CYCLES + ZONE_LOAD_CYCLES + beats * BEAT_CYCLES
    return 4 * cycles


def sequence_gap_bits(previous_len, data_len, fmt=Format()):
    """Gap between two sectors whose commands are already queued.

    The next command is prepared once the sequencer has popped this one, which
    is 24 cycles after this sector's read gate rises, and the pop of the next
    one comes as long after its own rise. So the rises must be a zone load and
    K's fetch apart. At least two words of gap are left so that read gate falls.
    The gap is counted from the previous sector's end only when it is set
    through lay_sectors.
    """
    beats = -(-data_len // BEAT_BITS)
    rises = 4 * (ZONE_LOAD_CYCLES + beats * BEAT_CYCLES)
    span = fmt.preamble_len + fmt.sync_len + previous_len + fmt.postamble_len
    return max(rises - span, 8)


def lay_sectors(script, sectors, fmt=Format(), first_preamble=FIRST_SECTOR_PREAMBLE,
               push_writes=COMMAND_WRITES):
    """Lay sectors in one go for commands pushed after them, and return the
    gaps they were given. sectors holds (data_len, nbr_addr) pairs. The first
    sector gets the prepare gap plus push_writes APB writes for each later
    command, and every later one the sequence gap after the sector before it.

    The media counts a gap from the AFE's position unless the track already
    reaches past it, so a sequence gap longer than what the batch has laid
    would put its sector too early (a long sector after short ones). We
    therefore set every gap from the AFE's position, past all that the batch
    has laid. The batch must start on a track that ends before its first gap,
    as it does once earlier sectors have passed the heads.
    """
    gaps = []
    laid = 0
    for index, (length, address) in enumerate(sectors):
        if index == 0:
            gap = prepare_gap_bits(length) + 4 * APB_CYCLES * push_writes * (len(sectors) - 1)
            preamble = first_preamble
        else:
            gap = sequence_gap_bits(sectors[index - 1][0], length, fmt)
            preamble = fmt.preamble_len
        script.set("data_len", length).set("nbr_addr", f"{address:x}")
        script.set("gap", laid + gap).set("preamble", preamble)
        script.add("sector")
        gaps.append(gap)
        laid += gap + preamble + fmt.sync_len + length + fmt.postamble_len
    script.set("nbr_addr", -1)
    return gaps


# The decoder contract keeps TREADY low for fewer cycles a sector than the
# non-data time less this margin
TREADY_MARGIN = 16


def tready_allowance(fmt=Format(), gate_low_bits=0):
    """Most cycles a sector may hold TREADY low under the decoder contract,
    with gate_low_bits of low read gate before the next sector."""
    non_data = (fmt.preamble_len + fmt.sync_len + fmt.postamble_len + gate_low_bits) // 4
    return non_data - TREADY_MARGIN - 1


# TREADY holds tied to a tag's beat count. A window's beats leave back to back
# (LLR unit document), so a hold that starts after any beat but the last of its
# window has the window's next beat waiting. The last beat of a window is
# refused, because the next window may not be complete yet. Windows of one
# pass leave in issue order. The count runs on across a tag's passes, which
# follow each other because every answer or retry comes after the pass before.

@dataclass
class LlrHold:
    tag: int
    beat: int
    cycles: int


THREE_TRACKS = 3


@lru_cache
def window_end_beats(data_len, tracks):
    """Beat numbers, from 1, that close a window in one pass of a sector. In a
    three-track pass every beat that might close one is included."""
    if tracks == THREE_TRACKS:
        return _three_track_ends(data_len)
    ends, count = set(), 0
    for first, last in core_windows(data_len):
        count += tracks * (last - first + 1) // 16
        ends.add(count)
    return frozenset(ends)


def _three_track_ends(data_len):
    """A three-track pass interleaves its lower (T0) and upper (T1, T2) windows
    in an order set by when each may issue. Only two windows have a fixed
    place: lower window 0 always goes first and the last upper window always
    goes last, since upper window w waits until lower window w + 1 or every
    lower window has issued. We treat every beat between the two as a window
    end."""
    total = THREE_TRACKS * data_len // 16
    lower_first, lower_last = core_windows(data_len)[0]
    upper_first, upper_last = upper_windows(data_len)[-1]
    head = (lower_last - lower_first + 1) // 16
    tail = 2 * (upper_last - upper_first + 1) // 16
    return frozenset(range(head, total - tail + 1)) | {total}


def inside_window(beat, data_len, tracks):
    """Whether beat (every pass of the tag counted together, from 1) has a
    later beat of its own window. tracks is the track count of every pass, or
    the counts pass by pass."""
    if isinstance(tracks, int):
        pass_beats = tracks * data_len // 16
        return (beat - 1) % pass_beats + 1 not in window_end_beats(data_len, tracks)
    for count in tracks:
        pass_beats = count * data_len // 16
        if beat <= pass_beats:
            return beat not in window_end_beats(data_len, count)
        beat -= pass_beats
    return False


# A late hold starts this many beats before the end of a first pass
LATE_HOLD_LEFT = 60


def late_first_pass_beat(data_len, tracks, left=LATE_HOLD_LEFT):
    """The first-pass beat left beats before the pass ends."""
    return tracks * data_len // 16 - left


def hold_llr(script, tag, beat, cycles, data_len, tracks):
    """TREADY low for cycles after the edge that takes beat number beat of tag.
    tracks is as for inside_window."""
    assert inside_window(beat, data_len, tracks), \
        f"tag {tag:#x}: beat {beat} closes a window, so no beat need be waiting after it"
    script.add("llr_hold", tag, beat, cycles)
    return LlrHold(tag, beat, cycles)


def llr_waits(folder):
    """Stretches of cycles in which an LLR beat waited on TREADY, as
    (first, last, tag, pass)."""
    return [tuple(int(x) for x in row) for row in trace(folder, "llr_wait.txt")]


def hold_outcomes(folder, holds):
    """Where each hold fell in a recording, as (hold, first low cycle, beats
    taken during it, cycles a beat waited during it). The first low cycle is
    None for a hold whose beat never came. The LLR record is read line by line,
    because a long run holds millions of beats."""
    wanted = {(hold.tag, hold.beat) for hold in holds}
    counts, starts, cycles = {}, {}, array("q")
    for row in trace(folder, "llr.txt"):
        cycle, tag = int(row[0]), int(row[1])
        cycles.append(cycle)
        counts[tag] = counts.get(tag, 0) + 1
        if (tag, counts[tag]) in wanted:
            starts[(tag, counts[tag])] = cycle + 1
    waits = llr_waits(folder)
    wait_ends = [last for _, last, _, _ in waits]

    outcomes = []
    for hold in holds:
        start = starts.get((hold.tag, hold.beat))
        if start is None:
            outcomes.append((hold, None, 0, 0))
            continue
        end = start + hold.cycles
        taken = bisect_left(cycles, end) - bisect_left(cycles, start)
        waited = 0
        for first, last, _, _ in waits[bisect_left(wait_ends, start):]:
            if first >= end:
                break
            waited += min(last + 1, end) - max(first, start)
        outcomes.append((hold, start, taken, waited))
    return outcomes


def hold_problems(folder, holds):
    """Holds that did not keep every beat back or met no beat waiting, as text,
    and a summary of the cycles the beats waited."""
    problems, waited = [], []
    if not holds:
        problems.append("no hold to check")
    for hold, start, taken, cycles in hold_outcomes(folder, holds):
        where = f"tag {hold.tag:#x} hold after beat {hold.beat}"
        if start is None:
            problems.append(f"{where}: the beat never came")
            continue
        if taken:
            problems.append(f"{where}: {taken} beats taken in its {hold.cycles} cycles from "
                            f"cycle {start}")
        if not cycles:
            problems.append(f"{where}: no beat waiting in its {hold.cycles} cycles from "
                            f"cycle {start}")
        waited.append(cycles)
    summary = (f"{len(holds)} holds, a beat waiting in {min(waited)} to {max(waited)} of their "
               f"cycles" if waited else f"{len(holds)} holds, none placed")
    return problems, summary


def check_llr_holds(records, holds):
    problems, summary = hold_problems(records.folder, holds)
    assert not problems, "; ".join(problems[:8])
    return summary


# The a-priori port's TREADY is low for this many cycles after the handshake of
# every LLR beat with TLAST and final_packet set, on top of a full ring
# (doc/interface_streams.rst, a-priori stream)
APR_FINAL_HOLD = 3


def final_beat_cycles(folder):
    """Handshake cycles of the LLR beats with TLAST and final_packet set, in
    order. The record is read line by line, because a long run holds millions
    of beats."""
    return array("q", (int(row[0]) for row in trace(folder, "llr.txt")
                       if int(row[9]) and int(row[10])))


def apriori_ready(cycle, final_beats):
    """First cycle from cycle on outside every final-packet hold of the
    a-priori port, final_beats being the sorted cycles of those LLR beats.
    Holds that meet or overlap run on into each other. TREADY is also low in
    the cycle the scheduler takes a RETRY command, which is left out here, so
    only runs without a RETRY write can use this."""
    while True:
        first = bisect_left(final_beats, cycle - APR_FINAL_HOLD)
        last = bisect_left(final_beats, cycle)
        if first == last:
            return cycle
        cycle = final_beats[last - 1] + APR_FINAL_HOLD + 1


def first_beat_offers(beats, releases, period):
    """Earliest cycle in which the decoder stand-in offers each answer's first
    a-priori beat, by tag, and with no random gaps exactly that cycle. beats
    gives (cycle, tag) of every a-priori handshake in order, and releases the
    cycle from which each tag's answer may go. A beat is offered at its
    release at the earliest, in the cycle after the beat ahead of it was
    taken, and period cycles after that one was offered. Answers are told
    apart by their tags, and one whose tag has no release ends the walk,
    because no later offer is known."""
    offers = {}
    offered = taken = current = None
    for cycle, tag in beats:
        if tag != current:
            if tag not in releases:
                break
            current = tag
            offer = releases[tag]
            if offered is not None:
                offer = max(offer, taken + 1, offered + period)
            offers[tag] = offer
        else:
            offer = max(taken + 1, offered + period)
        offered, taken = offer, cycle
    return offers


def media_format(script, fmt, data_len):
    script.set("preamble", fmt.preamble_len).set("sync_pattern", f"{fmt.sync_pattern:x}")
    script.set("sync_len", fmt.sync_len).set("postamble", fmt.postamble_len)
    script.set("data_len", data_len)


def push_command(script, tag, data_len, mode=0, zone=0, iterations=0, nbr_addr=None,
                 llr_scale=8):
    """Stage and push one command. An LLR scale of 8 is a gain of one."""
    word0 = tag | zone << 8 | mode << 12 | iterations << 16 | llr_scale << 24
    if nbr_addr is not None:
        word0 |= 1 << 21
    script.write_expect(0x0040, word0)
    script.write_expect(0x0044, data_len)
    script.write_expect(0x0048, (nbr_addr or 0) & 0xFFFFFFFF)
    script.write_expect(0x004C, (nbr_addr or 0) >> 32)
    script.write_expect(0x0050, 1)


def read_status(script, count):
    """Read and pop count status records, six words each."""
    for _ in range(count):
        for word in range(6):
            script.read(0x0080 + 4 * word)
        script.write_expect(0x0098, 1)


def status_records(records):
    reads = [r for r in records.reads() if 0x0080 <= r.addr <= 0x0094]
    return [tuple(r.data for r in reads[i:i + 6]) for i in range(0, len(reads) - 5, 6)]


def core_windows(data_len, first_core=WIN_CORE):
    """Core step ranges of the single-track windows of a sector, or with a
    longer first core those of the upper windows."""
    ranges = [(0, min(first_core, data_len) - 1)]
    first = first_core
    while first < data_len:
        ranges.append((first, min(first + WIN_CORE, data_len) - 1))
        first += WIN_CORE
    return ranges


# Upper windows of three-track mode lie 48 steps behind the lower ones, so
# their first core is 48 steps longer
UPPER_FIRST_CORE = WIN_CORE + 48


def upper_windows(data_len):
    return core_windows(data_len, UPPER_FIRST_CORE)


def track_windows(data_len, mode, track):
    """Window tiling of one track: upper windows for the tracks above T0 in
    three-track mode, single-track windows otherwise."""
    return upper_windows(data_len) if mode == 2 and track > 0 else core_windows(data_len)


def packets(beats):
    """Beats grouped into packets by TLAST, per (tag, epoch, track, pass, iteration)."""
    groups = {}
    open_packets = {}
    for beat in beats:
        key = (beat.tag, beat.epoch, beat.track, beat.pass_, beat.iteration)
        open_packets.setdefault(key, []).append(beat)
        if beat.last:
            groups.setdefault(key, []).append(open_packets.pop(key))
    return groups, open_packets


def check_packets(beats, tag, epoch, track, data_len, pass_=0, iteration=0, windows=None):
    """Packet structure of one track and pass against the window tiling, the
    single-track one unless windows gives another. Returns the LLRs of the data
    steps in order."""
    groups, left_open = packets(beats)
    key = (tag, epoch, track, pass_, iteration)
    assert key not in left_open, f"packet of {key} without TLAST"
    assert key in groups, f"no packets for {key}"
    windows = windows or core_windows(data_len)
    got = groups[key]
    assert len(got) == len(windows), f"{key}: {len(got)} packets for {len(windows)} windows"
    llrs = []
    for index, (packet, (first, last)) in enumerate(zip(got, windows)):
        steps = [b.step for b in packet]
        assert steps == list(range(first, last + 1, 16)), f"{key} window {index} steps {steps}"
        assert [b.first for b in packet] == [1] + [0] * (len(packet) - 1), \
            f"{key} window {index} first flags"
        assert all(b.abort == 0 for b in packet), f"{key} window {index} aborted"
        final = 1 if index == len(windows) - 1 else 0
        assert all(b.final == final for b in packet), f"{key} final_packet in window {index}"
        for b in packet:
            llrs += b.llrs
    return llrs


def bit_errors(llrs, bits):
    """Positions where the LLR's sign disagrees with the written bit. A zero
    LLR counts as an error because the sign rule makes every LLR nonzero."""
    assert len(llrs) == len(bits), f"{len(llrs)} LLRs for {len(bits)} written bits"
    return [i for i, (llr, bit) in enumerate(zip(llrs, bits))
            if llr == 0 or (llr < 0) != (bit == 1)]


def model_top():
    """The model's top-level run."""
    from sbr_model import top
    return top


def start_cycles(records):
    """Cycle of each tag's start record, the cycle before its first buffer write."""
    return {int(r[3]): int(r[1]) for r in trace(records.folder, "sector.txt") if r[0] == "S"}


def check_buffer_shared(records, tags):
    """Each sector starts to write the buffer before the sector ahead of it has
    sent its last LLR beat, so the buffer still holds that one."""
    starts = start_cycles(records)
    for tag, following in zip(tags, tags[1:]):
        last = max(b.cycle for b in records.llr() if b.tag == tag)
        assert starts[following] < last, \
            f"tag {tag:#x} had left the buffer when {following:#x} started"


def positions(records):
    return [(int(r[0]), float(r[1])) for r in _rows(records.folder / "position.txt")]


# Unit boundaries of the sample path against the model, from a +trace_units run

SEQ_FIELDS = ("pop", "active", "mode", "slot", "preamble", "data", "sync_pulse", "end_pulse",
              "nbr_use", "seed_set", "step")
# The scheduler hands out the lowest free slot, which depends on when earlier
# sectors finish, and the model numbers slots in turn. Slots are left out.
SLOT_FIELD = 1
START_FIELDS = 10
END_FIELDS = 20
WRITE_FIELDS = 16


# The record of cycle 0 holds the flops' values from before the first edge, at
# which the synchronous reset first acts. From a random initial state they are
# random, so comparisons start at cycle 1. Unlike the event readers, they take
# in the cycles of reset, because the model has the reset values too.
FIRST_COMPARED_CYCLE = 1


def _table(records, name):
    return [[int(x) for x in r] for r in trace(records.folder, name, FIRST_COMPARED_CYCLE)]


def _first(pairs):
    """First (cycle, what, block, model) where block and model differ."""
    for cycle, what, got, want in pairs:
        if got != want:
            return cycle, what, got, want
    return None


def _fe_pairs(rows, model):
    for row in rows:
        cycle = row[0]
        if cycle >= len(model):
            return
        want = model[cycle]
        yield cycle, "fe valid", row[1], want["fe_valid"]
        if row[1] and want["fe_valid"]:
            yield cycle, "fe samples", row[2:14], [v for reader in want["samples"] for v in reader]


def _eq_pairs(rows, model):
    for row in rows:
        cycle = row[0]
        if cycle >= len(model):
            return
        want = model[cycle]
        yield cycle, "eq valid", row[1], want["eq_valid"]
        if row[1] and want["eq_valid"]:
            yield cycle, "eq decisions", row[2], want["decisions"]
            yield cycle, "eq samples", row[3:15], [v for track in want["samples"] for v in track]
            yield cycle, "eq var", row[15:18], want["var"]
            yield cycle, "eq mse", row[18:21], want["mse"]
        yield cycle, "lock_lost", row[21], want["lock_lost"]


def _seq_pairs(rows, model):
    for row in rows:
        cycle = row[0]
        if cycle >= len(model):
            return
        for name, got in zip(SEQ_FIELDS, row[1:]):
            if name != "slot":
                yield cycle, f"seq.{name}", got, model[cycle][name]


def _defect_pairs(rows, model):
    for row in rows:
        cycle = row[0]
        if cycle >= len(model):
            return
        yield cycle, "defect hold erase failed fallback event", row[1:6], list(model[cycle][:5])


def _record_pairs(got, want, what, width):
    for index in range(max(len(got), len(want))):
        g = list(got[index][:width]) if index < len(got) else None
        w = list(want[index][:width]) if index < len(want) else None
        for line in (g, w):
            if line is not None:
                line[SLOT_FIELD] = None
        cycle = (g or w)[0]
        yield cycle, f"{what} {index}", g, w


def model_sample_path(records, package=None):
    """The model's sample path on the run's recorded ports: AFE codes, sync
    lines (start, end and buffer writes), defect lines and unit outputs."""
    from sbr_model import records as model_records
    from sbr_model import sample_path
    package = package or _package()
    recording = model_records.load(records.folder)
    commands, ctrl, _ = model_records.decode_apb(recording.apb, package,
                                                 model_records.reset_cycles(recording.adc))
    return sample_path.run(recording.adc, commands, ctrl, recording.axi_r, package,
                           recording.clear, sample_path.reader_fail_clears(recording.apb),
                           axi_ar=recording.axi_ar)


def unit_differences(records, package=None):
    """First difference at every unit boundary of the sample path, earliest
    first. The earliest one is where block and model part."""
    path = model_sample_path(records, package)
    lines = path["sync"]
    sector_rows = list(trace(records.folder, "sector.txt", FIRST_COMPARED_CYCLE))
    starts = [[int(x) for x in r[1:]] for r in sector_rows if r[0] == "S"]
    ends = [[int(x) for x in r[1:]] for r in sector_rows if r[0] == "E"]
    afe = [(c, (p, f)) for c, p, f in records.afe(FIRST_COMPARED_CYCLE)]
    model_afe = dict((c, (p, f)) for c, p, f in path["afe"])
    found = [
        _first((c, "afe phase freq", list(v), list(model_afe[c])) for c, v in afe
               if c in model_afe),
        _first(_fe_pairs(_table(records, "fe.txt"), path["frontend"])),
        _first(_eq_pairs(_table(records, "eq.txt"), path["cycles"])),
        _first(_seq_pairs(_table(records, "seq.txt"), lines["seq"])),
        _first(_defect_pairs(_table(records, "defect.txt"), path["defect"])),
        _first(_record_pairs(starts, lines["start"], "start record", START_FIELDS)),
        _first(_record_pairs(ends, lines["end"], "end record", END_FIELDS)),
        _first(_record_pairs(_table(records, "write.txt"), lines["write"], "write", WRITE_FIELDS)),
    ]
    return sorted((entry for entry in found if entry), key=lambda entry: entry[0])


def describe_differences(records):
    """Text of unit_differences for a failure message."""
    try:
        found = unit_differences(records)
    except (OSError, ValueError, KeyError, IndexError) as error:
        return f"unit boundaries not compared: {error!r}"
    if not found:
        return "every unit boundary of the sample path agrees with the model"
    return "\n".join(f"first difference at cycle {cycle}, {what}: block {got}, model {want}"
                     for cycle, what, got, want in found)


def planned_bursts(address, beats, burst_beats):
    """(address, AxLEN) of each burst of beats 16-byte beats from address, at
    most burst_beats a burst and never across a 4 KB boundary."""
    plan = []
    while beats:
        room = (4096 - address % 4096) // 16
        length = min(burst_beats, room, beats)
        plan.append((address, length - 1))
        address += length * 16
        beats -= length
    return plan
