"""A-priori answers that start one or two cycles after the pass they follow."""

import pytest

from test_top_onetrack import sector, tb_run
from test_top_twotrack import PASS_FIRST, PASS_ITER, RUN_TIMEOUT, check_status, check_with_model
from tb_run import Format, Script
from tb_regs import APR_DISCARD, STATUS_POP, STATUS_WORD

ONE_TRACK, TWO_TRACKS, THREE_TRACKS = 0, 1, 2
MODES = (ONE_TRACK, TWO_TRACKS, THREE_TRACKS)
MODE_NAMES = ("onetrack", "twotrack", "threetrack")
DATA_LEN = 192
APR_RANDOM = 3
APR_MAGNITUDE = 60
# The first answer of a sector with two iterations comes well after its first
# pass, so that only the second answer can start early
CLEAR_DELAY = 16
# Cycles from the last LLR beat of a pass to the first beat of its answer. A
# sector waits from the cycle after that beat, so 1 is the earliest answer.
FIRST_PASS_DELAYS = (1, 2, 3)
ITERATION_DELAYS = (1, 2, 3, CLEAR_DELAY)
# Cycles a sector is given after its first pass for its answers and
# iterations. A lost answer leaves the sector waiting, so the run goes on to
# the next sector rather than waiting for beats that never come.
SETTLE_CYCLES = 1500


def tag_of(iterations, mode, delay):
    return 0x40 + 0x20 * (iterations - 1) + 4 * mode + delay


def beats(mode):
    return (mode + 1) * DATA_LEN // 16


def setup(seed):
    s = Script().set("seed", seed).set("snr", 24).set("gap", 400).set("apb_gap", 1)
    tb_run.media_format(s, Format(), DATA_LEN)
    for mode in MODES:
        tb_run.program_zone(s, mode, tb_run.zone_words(mode))
    return s


def read_records(s, count):
    """Read and pop count status records. A pop of an empty queue is
    refused and left unchecked, so a missing record reads as zeros and the
    test says which one it was."""
    for _ in range(count):
        for address in STATUS_WORD:
            s.read(address)
        s.write(STATUS_POP, 1)


def script_cases(s, cases):
    """One sector after another, each answered after every pass but its
    last. A case is (mode, iterations, delay). The pass before the last is
    answered delay cycles after its last beat, any earlier pass CLEAR_DELAY
    cycles after. Each sector's records and the discard count are read once
    it has had time to finish, before the next sector is laid."""
    for index, (mode, iterations, delay) in enumerate(cases):
        tag = tag_of(iterations, mode, delay)
        tracks = (1 << (mode + 1)) - 1
        for number in range(iterations):
            wait = delay if number == iterations - 1 else CLEAR_DELAY
            if number == 0:
                s.add("apr_answer", index, tag, 0, tracks, wait, APR_RANDOM, APR_MAGNITUDE)
            else:
                s.add("apr_answer_iteration", index, tag, 0, tracks, number, wait, APR_RANDOM,
                      APR_MAGNITUDE)
        sector(s, tag, DATA_LEN, first=index == 0, mode=mode, iterations=iterations)
        s.add("wait_llr", beats(mode), 30000, tag)
        s.idle(iterations * SETTLE_CYCLES)
        s.read(APR_DISCARD)
        read_records(s, iterations + 1)


def apriori_waits(records):
    """Last cycle of every stretch in which an a-priori beat waited for
    TREADY, mapped to its first cycle, by tag."""
    return {(int(row[2]), int(row[1])): int(row[0])
            for row in tb_run.trace(records.folder, "apr_wait.txt")}


def case_problems(records, mode, iterations, delay, discarded, status):
    """What went wrong for one sector, as text."""
    tag = tag_of(iterations, mode, delay)
    where = f"{MODE_NAMES[mode]} iterations {iterations} delay {delay} (tag {tag:#x})"
    problems = []
    llr = records.llr()
    apr = [int(row[0]) for row in tb_run.trace(records.folder, "apr.txt") if int(row[1]) == tag]
    waits = apriori_waits(records)

    # Every beat offered at its delay and taken
    if len(apr) != iterations * beats(mode):
        problems.append(f"{where}: {len(apr)} a-priori beats taken of {iterations * beats(mode)}")
    for number in range(iterations):
        pass_ = PASS_FIRST if number == 0 else PASS_ITER
        ends = [b.cycle for b in llr if b.tag == tag and (b.pass_, b.iteration) == (pass_, number)]
        if not ends or len(apr) <= number * beats(mode):
            continue
        taken = apr[number * beats(mode)]
        offered = waits.get((tag, taken - 1), taken)
        wanted = delay if number == iterations - 1 else CLEAR_DELAY
        if offered - max(ends) != wanted:
            problems.append(f"{where}: answer {number + 1} offered {offered - max(ends)} cycles "
                            f"after the pass, not {wanted}")
    if discarded:
        problems.append(f"{where}: ERR_COUNT5 counted {discarded}")

    # Every pass complete
    for number, record in enumerate(status):
        pass_ = PASS_FIRST if number == 0 else PASS_ITER
        if not any(record):
            problems.append(f"{where}: status record {number + 1} missing")
            continue
        try:
            check_status(record, tag, DATA_LEN, pass_, number)
        except AssertionError as error:
            problems.append(f"{where}: status record {number + 1}: {error}".splitlines()[0])
    for number in range(1, iterations + 1):
        for track in range(mode + 1):
            try:
                tb_run.check_packets(llr, tag, 0, track, DATA_LEN, PASS_ITER, number,
                                     windows=tb_run.track_windows(DATA_LEN, mode, track))
            except AssertionError as error:
                problems.append(f"{where}: iteration {number} T{track}: {error}")
    return problems


def run_cases(name, seed, cases):
    s = setup(seed)
    script_cases(s, cases)
    records = tb_run.run(s, name, timeout=RUN_TIMEOUT)

    discards = [r.data & 0xFFFF for r in records.reads(APR_DISCARD)]
    status = tb_run.status_records(records)
    problems = []
    position = 0
    for index, (mode, iterations, delay) in enumerate(cases):
        discarded = discards[index] - (discards[index - 1] if index else 0)
        own = status[position:position + iterations + 1]
        position += iterations + 1
        problems += case_problems(records, mode, iterations, delay, discarded, own)
    try:
        check_with_model(records)
    except AssertionError as error:
        problems.append(f"against the model: {error}")
    assert not problems, "\n".join(problems)


@pytest.mark.parametrize("delay", FIRST_PASS_DELAYS,
                         ids=[f"delay{delay}" for delay in FIRST_PASS_DELAYS])
def test_top_apriori_after_first_pass(delay):
    """One sector of every mode with one iteration, answered delay cycles after
    its last first-pass beat with the decoder always ready. Every a-priori beat
    is taken and none discarded, both records come, and every beat, record and
    AFE code is the model's."""
    run_cases(f"apriori_first_pass_{delay}", 700 + delay,
              [(mode, 1, delay) for mode in MODES])


@pytest.mark.parametrize("delay", ITERATION_DELAYS,
                         ids=[f"delay{delay}" for delay in ITERATION_DELAYS])
def test_top_apriori_after_iteration(delay):
    """One sector of every mode with two iterations, the first answer well after
    the first pass and the second delay cycles after iteration 1's last beat."""
    run_cases(f"apriori_iteration_{delay}", 710 + delay,
              [(mode, 2, delay) for mode in MODES])
