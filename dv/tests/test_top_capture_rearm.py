"""A capture armed right as the previous one ends, at the top level."""

from collections import defaultdict

import pytest

from test_top_capture import (BUSY, CAPTURE_ERRORS_SHIFT, CAPTURE_FIELDS, DONE, FE_LATENCY,
                              SOURCE_ADC, STEP_BIAS, VALID, check_bursts, check_memory,
                              program_capture, register_pairs, word_bytes, write_bursts)
from test_top_onetrack import push_sector_command, tb_run
from tb_run import APB_CYCLES, Format, Script
from tb_regs import (CAPTURE, CAPTURE_ADDR_LO, CAPTURE_STATUS, CAPTURE_WRITTEN, CTRL,
                     CTRL_CAPTURE_ENABLE, CTRL_ENABLE, NBR_ENABLE)

FORMAT = Format(preamble_len=256)
DATA_LEN = 64
BEATS = 12
BEAT_BYTES = 16
ADC_WORD_BYTES = 12
WINDOW_WORDS = BEATS * BEAT_BYTES // ADC_WORD_BYTES
TAG_FIELD = 0xFF << 16
SECTOR_BITS = FORMAT.preamble_len + FORMAT.sync_len + DATA_LEN + FORMAT.postamble_len
LLR_BEATS = DATA_LEN // 16
AXI_OKAY = 0

# With the hard mark search seq.step is 135 - l at the sync pulse, l being the
# lane in which the mark ends, and the start record follows 4 cycles later
PULSE_STEP = 135
START_RECORD_DELAY = 4
LANES = 4

# Every window gets a 4 KB page of its own, and K of every sector too
WINDOW_BASE = 0x9_4000_0000
NBR_BASE = 0x8_4000_0000
FIRST_TAG = 0x10

# All pairs of sectors are laid at once, PAIR_BITS apart, so that each one's
# place on the media is fixed in bits. The second sector of pair k follows the
# first one's postamble after SPACING_BITS + k bits, so that over four pairs
# its mark ends once in every lane and its sync pulse comes a cycle later. A
# pair lasts 1,300 cycles. At the full size the second sector's LLRs leave
# about 320 cycles after its sync pulse, and the next pair's commands are
# then pushed and prepared with about 250 cycles to spare.
PAIR_BITS = 5200
SPACING_BITS = 1000
PAIRS = 68
PAIR_WRITES = 16

# The first window's response is held so that it comes back from about 9
# cycles after the second sector's sync pulse (pair 0) to about 8 cycles before
# it (pair 67), at either size. The first window ends earlier for an earlier
# start, so its delay is longer. Every later response comes a cycle after its
# last beat, and the delay is changed in between, once the first window's last
# beat is out.
LATE_RESPONSE = {16: 302, -58: 320}
SHORT_RESPONSE = 1
SHORT_RESPONSE_AFTER = 150

# Offsets of the first window's B handshake from the second sector's sync
# pulse that every lane must meet
REQUIRED_OFFSETS = range(-4, 7)


def setup():
    s = Script().set("seed", 11).set("snr", 99).set("apb_gap", 1)
    tb_run.media_format(s, FORMAT, DATA_LEN)
    tb_run.program_zone(s, 0, tb_run.zone_words(0, FORMAT))
    return s


def window_address(pair, second):
    return WINDOW_BASE + 0x2000 * pair + (0x1000 if second else 0)


def nbr_address(tag):
    return NBR_BASE + 0x1000 * tag


def first_tag(pair):
    return FIRST_TAG + 2 * pair


def lay_pairs(s, pairs):
    """Every sector of the run, with K of each in memory. The first one is
    laid far enough ahead for the first pair's writes and preparation."""
    lead = tb_run.prepare_gap_bits(DATA_LEN) + 4 * APB_CYCLES * PAIR_WRITES
    s.set("data_len", DATA_LEN).set("preamble", FORMAT.preamble_len)
    for pair in range(pairs):
        gap = lead + PAIR_BITS * pair
        tag = first_tag(pair)
        for number, offset in ((tag, 0), (tag + 1, SECTOR_BITS + SPACING_BITS + pair)):
            s.set("nbr_addr", f"{nbr_address(number):x}").set("gap", gap + offset).add("sector")
    s.set("nbr_addr", -1)


def capture_pair(s, pair, start):
    """Capture both sectors of a pair. The second window's address is written
    while the first capture is busy, so that only a capture armed by the
    second sector uses it."""
    tag = first_tag(pair)
    s.set("axi_b_delay", LATE_RESPONSE[start])
    program_capture(s, window_address(pair, False), BEATS, SOURCE_ADC, start=start)
    for number in (tag, tag + 1):
        push_sector_command(s, number, DATA_LEN, flags=NBR_ENABLE | CAPTURE,
                            nbr=nbr_address(number))
    s.write_expect(CTRL, CTRL_ENABLE | CTRL_CAPTURE_ENABLE)
    s.poll(CAPTURE_STATUS, BUSY | TAG_FIELD, BUSY | tag << 16, reads=1000)
    s.write_expect(CAPTURE_ADDR_LO, window_address(pair, True) & 0xFFFFFFFF)
    s.idle(SHORT_RESPONSE_AFTER)
    s.set("axi_b_delay", SHORT_RESPONSE)

    # The second sector has been read, and whatever capture it armed has ended
    s.add("wait_llr", LLR_BEATS, 4000, tag + 1)
    s.poll(CAPTURE_STATUS, BUSY, 0, reads=1000)
    s.read(CAPTURE_STATUS)
    s.read(CAPTURE_WRITTEN)
    tb_run.read_status(s, 2)


class Recording:
    """What one run recorded, read once: start records, sync pulses, ADC words,
    write bursts, APB accesses and register reads."""

    def __init__(self, records):
        self.starts = tb_run.start_cycles(records)
        self.pulses = {int(row[0]): int(row[11]) for row in tb_run.trace(records.folder, "seq.txt")
                       if int(row[7])}
        self.words = {}
        for row in tb_run.trace(records.folder, "adc.txt"):
            values = [int(value) for value in row]
            self.words[values[0]] = word_bytes(SOURCE_ADC, 0, values)
        self.bursts = write_bursts(records)
        self.apb = records.apb()
        self.registers = register_pairs(records)
        self.status = tb_run.status_records(records)

    def first_word(self, pulse, start):
        """Cycle of the ADC word holding step 64 + start, the one that becomes
        the front-end word of that step 7 cycles later."""
        return pulse + (STEP_BIAS + start - self.pulses[pulse]) // 4 - FE_LATENCY

    def window(self, cycle):
        """Bytes of a window that starts with the ADC word of a cycle."""
        stream = bytearray()
        while len(stream) < BEATS * BEAT_BYTES:
            assert cycle in self.words, f"no ADC word recorded in cycle {cycle}"
            stream += self.words[cycle]
            cycle += 1
        return bytes(stream[:BEATS * BEAT_BYTES])

    def source_of(self, bursts, near):
        """Latest cycle up to `near` + 100 whose ADC word begins a window
        equal to the bytes in the bursts, for the failure message."""
        data = b"".join(beat[1].to_bytes(BEAT_BYTES, "little")
                        for burst in bursts for beat in burst["beats"])
        for cycle in range(near + 100, near - 400, -1):
            if cycle in self.words and cycle + WINDOW_WORDS - 1 in self.words \
                    and self.window(cycle) == data:
                return cycle
        return None

    def window_bursts(self, address):
        return [burst for burst in self.bursts if burst["addr"] >> 12 == address >> 12]


def check_pair(run, pair, start):
    """Outcome of one pair: (lane of the second mark, offset of the first
    window's response from the second sync pulse, whether the second sector
    was captured)."""
    tag = first_tag(pair)
    for number in (tag, tag + 1):
        assert number in run.starts, f"tag {number:#x} has no start record"
    first_pulse, pulse = (run.starts[number] - START_RECORD_DELAY for number in (tag, tag + 1))
    assert first_pulse in run.pulses and pulse in run.pulses, \
        f"pair {pair}: no sync pulse {START_RECORD_DELAY} cycles before a start record"
    lane = PULSE_STEP - run.pulses[pulse]
    assert 0 <= lane < LANES, f"pair {pair}: step {run.pulses[pulse]} at the sync pulse"

    second_address = window_address(pair, True)
    written_at = [access.cycle for access in run.apb
                  if access.write and access.addr == CAPTURE_ADDR_LO
                  and access.data == second_address & 0xFFFFFFFF]
    assert len(written_at) == 1 and run.starts[tag] < written_at[0] < run.starts[tag + 1], \
        f"pair {pair}: second address written in cycle {written_at}, start records in " \
        f"{run.starts[tag]} and {run.starts[tag + 1]}"

    # The first window is always captured, and its response is the late one
    first_address = window_address(pair, False)
    first = run.window_bursts(first_address)
    check_bursts(first, first_address, BEATS)
    check_memory(first, first_address, run.window(run.first_word(first_pulse, start)), BEATS)
    response = first[0]["b_cycle"]
    delay = response - first[0]["beats"][-1][0]
    assert delay == LATE_RESPONSE[start], \
        f"pair {pair}: first response {delay} cycles after its last beat"
    assert first[0]["resp"] == AXI_OKAY
    offset = response - pulse

    # The second sector is captured from its own window, or not at all
    second = run.window_bursts(second_address)
    captured = bool(second)
    where = (f"pair {pair}, start {start}: first response {offset:+d} cycles from the sync "
             f"pulse in cycle {pulse}, mark ending in lane {lane}")
    status, written = run.registers[pair]
    if captured:
        check_bursts(second, second_address, BEATS)
        first_word = run.first_word(pulse, start)
        try:
            check_memory(second, second_address, run.window(first_word), BEATS)
        except AssertionError as error:
            source = run.source_of(second, run.starts[tag + 1])
            found = "the bytes match no window" if source is None else (
                f"the window begins with the ADC word of cycle {source}, "
                f"{run.starts[tag + 1] - source} cycles before the start record, instead of "
                f"cycle {first_word}")
            raise AssertionError(f"{where}, second sector captured from the wrong words "
                                 f"({found}): {error}") from None
        wanted = DONE | VALID | (tag + 1) << 16
    else:
        wanted = DONE | VALID | tag << 16
        record = run.status[2 * pair + 1]
        assert record[0] & 0xFF == tag + 1, f"{where}: record {record[0]:08x} out of order"
        assert not record[0] & CAPTURE_FIELDS[0] and not record[5] & CAPTURE_FIELDS[5], \
            f"{where}: capture fields in the record of a sector not captured, {record[0]:08x} " \
            f"{record[5] >> CAPTURE_ERRORS_SHIFT:02x}"
    assert status == wanted, f"{where}: CAPTURE_STATUS {status:08x}, expected {wanted:08x}"
    assert written == BEATS, f"{where}: CAPTURE_WRITTEN {written}"

    # A response that comes at or after the start record leaves the capture busy there
    assert not (captured and offset >= START_RECORD_DELAY), f"{where}: second sector captured"
    return lane, offset, captured


@pytest.mark.parametrize("start", [16, -58])
def test_top_capture_rearm(start):
    # Each pair's first capture ends with its response, which the sweep moves
    # across the second sector's sync pulse. The second sector is captured
    # while the response is early enough and not after that, and in every case
    # it is either captured from its own window or left alone.
    s = setup()
    lay_pairs(s, PAIRS)
    for pair in range(PAIRS):
        capture_pair(s, pair, start)
    records = tb_run.run(s, f"capture_rearm{start}")

    run = Recording(records)
    pages = {window_address(pair, second) >> 12 for pair in range(PAIRS)
             for second in (False, True)}
    assert all(burst["addr"] >> 12 in pages for burst in run.bursts), "a burst outside the windows"
    assert len(run.registers) == PAIRS and len(run.status) == 2 * PAIRS
    outcomes = defaultdict(list)
    problems = []
    for pair in range(PAIRS):
        try:
            lane, offset, captured = check_pair(run, pair, start)
        except AssertionError as error:
            problems.append(str(error).splitlines()[0])
            continue
        outcomes[lane].append((offset, captured))
    assert not problems, f"{len(problems)} of {PAIRS} pairs failed:\n" + "\n".join(problems)

    # Every lane meets the required offsets and sees both outcomes, early
    # responses captured and late ones not
    for lane in range(LANES):
        seen = sorted(outcomes[lane])
        missing = [offset for offset in REQUIRED_OFFSETS if offset not in dict(seen)]
        assert not missing, f"lane {lane}: no response at offsets {missing}"
        captured = [offset for offset, value in seen if value]
        left = [offset for offset, value in seen if not value]
        assert captured and left, f"lane {lane}: only one outcome, {seen}"
        assert max(captured) < min(left), f"lane {lane}: outcomes {seen}"
