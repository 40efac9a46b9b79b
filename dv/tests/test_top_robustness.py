"""Robustness target: full-scale thermal asperities in three-track sectors at
the accuracy run's SNR, flagged, erased and kept from the bits around them."""

from concurrent.futures import ThreadPoolExecutor

import numpy as np
import pytest

from test_top_defect import (DEFECT_ZONE, FLAG_LIMIT_BITS, FULL_SCALE, asperity,
                             check_llrs_zero_on_span, erased_data_bits, event_positions,
                             flag_latencies, sector_writes, setup)
from test_top_onetrack import compare_with_model, tb_run
from test_top_threetrack import ACCURACY_SNR, RUN_TIMEOUT, sector, track_packets
from tb_regs import IRQ_STATUS, STATUS_AVAILABLE, SYNC_FAIL

EVENTS = 500
DATA_LEN = 512
FLAGGED_TARGET = 0.95
BER_RATIO_TARGET = 1.5
LONGEST = 64
SHORTEST = 8
# A short asperity decays within a few bits, before the eight-sample sum gets
# large, and the front end saturates at about 42 ADC codes, where data peaks
# saturate it too. So the ADC level test catches it when the ADC does not clip.
# Random data at the accuracy SNR peak at about 46 codes (4.5e-6 of the
# samples in a clean run reach it), and the sum's threshold of 3,400 is crossed
# at about 1e-5 of a reader's steps. A long asperity trips the detectors only
# while it is large and decays over the rest of its length, which a post-margin
# of the longest asperity erases.
ZONE = dict(DEFECT_ZONE, ta_threshold=3400, ta_adc_threshold=46, erase_post=LONGEST)
# Spans hide the events inside them, so the flags are timed in a run of the
# same sectors with both margins zero, where every erased step is an event.
FLAG_ZONE = dict(ZONE, erase_pre=0, erase_post=0)
# Onsets leave room for the span and the post margin inside the data
FIRST_ONSET = 32
LAST_ONSET = DATA_LEN - LONGEST - ZONE["erase_post"] - 32
MODEL_SECTORS = 3
SLOTS = 4
# Cycles from a record's pop until its slot is surely free again
SLOT_RELEASE = 40


def draw_events(count, seed=71):
    """One asperity a sector: onset in data bits, length and reader mask."""
    rng = np.random.default_rng(seed)
    return [(int(rng.integers(FIRST_ONSET, LAST_ONSET + 1)),
             int(rng.integers(SHORTEST, LONGEST + 1)),
             int(rng.integers(1, 8))) for _ in range(count)]


def tag(index):
    return index & 0xFF


def robustness_script(events, with_asperities=True, zone=ZONE):
    """One sector for each event, laid and pushed one after the other, so that
    each sector keeps its own asperity on the media."""
    s = setup(data_len=DATA_LEN, snr=ACCURACY_SNR, seed=72, zone=zone, design_snr=ACCURACY_SNR)
    s.set("max_cycles", 1200 * len(events) + 100000)
    popped = 0
    for index, (at, length, readers) in enumerate(events):
        # A command is prepared only into a free slot, and a slot frees when its
        # sector's record is out. So the next sector is laid only once a slot
        # will be free for it, or its read gate would find no command.
        while popped < index - SLOTS + 1:
            pop_record(s)
            popped += 1
        if with_asperities:
            asperity(s, at=at, length=length, height=FULL_SCALE, readers=readers)
        sector(s, tag(index), DATA_LEN, first=index == 0)
    while popped < len(events):
        pop_record(s)
        popped += 1
    return s


def pop_record(s):
    s.poll(IRQ_STATUS, STATUS_AVAILABLE, STATUS_AVAILABLE, reads=2000)
    tb_run.read_status(s, 1)
    s.idle(SLOT_RELEASE)


def sector_status(records, count):
    """Status records by sector index. A sector that fails sync sends its
    record before the sectors ahead of it finish, so records are matched by
    tag, in order within a tag."""
    by_tag = {}
    for record in tb_run.status_records(records):
        by_tag.setdefault(record[0] & 0xFF, []).append(record)
    status = []
    for index in range(count):
        queue = by_tag.get(tag(index), [])
        assert queue, f"no status record for sector {index}"
        status.append(queue.pop(0))
    assert not any(by_tag.values()), "status records of no sector"
    return status


def sector_llrs(records, count):
    """LLRs of every track of every synced sector, by sector index. Tags come
    round again after 256 sectors, so each tag's packets are split at their
    final packets and handed to its synced sectors in order."""
    status = sector_status(records, count)
    synced = [index for index, record in enumerate(status) if not record[0] & SYNC_FAIL]
    by_key = {}
    for beat in records.llr():
        by_key.setdefault((beat.tag, beat.track), []).append(beat)
    out = {index: [None] * 3 for index in synced}
    for track in range(3):
        for value in range(256):
            owners = [index for index in synced if tag(index) == value]
            beats = by_key.get((value, track), [])
            for index in owners:
                end = next(i for i, b in enumerate(beats) if b.final and b.last) + 1
                out[index][track] = track_packets(beats[:end], value, 0, track, DATA_LEN)
                beats = beats[end:]
            assert not beats, f"tag {value:#x} T{track}: beats of no synced sector"
    return out


def errors_outside(records, llrs, excluded):
    """Bit errors and bits counted outside the excluded data bits of each sector."""
    media = records.media()
    errors = bits = 0
    for index, tracks in llrs.items():
        keep = [bit for bit in range(DATA_LEN) if bit not in excluded[index]]
        for track, values in enumerate(tracks):
            written = media[(index, track + 1)]["bits"]
            wrong = set(tb_run.bit_errors(values, written))
            errors += len(wrong.intersection(keep))
            bits += len(keep)
    return errors, bits


def measure(events):
    name = f"robustness_{len(events)}"
    runs = {"flags": (events, True, FLAG_ZONE), "hit": (events, True, ZONE),
            "clean": (events, False, ZONE)}
    with ThreadPoolExecutor(len(runs)) as pool:
        futures = {kind: pool.submit(tb_run.run, robustness_script(*args), f"{name}_{kind}",
                                     timeout=8 * RUN_TIMEOUT) for kind, args in runs.items()}
        return evaluate(events, *(futures[kind].result() for kind in runs))


def evaluate(events, flags, hit, clean):
    """Figures of the three runs: flags with both margins zero, hit and clean
    with the margins, without asperities on the clean one."""

    # Flagged within the limit, from the block's event steps. Sample positions
    # carry the sampling phase, so latencies are rounded to whole bits. The monitor
    # watches only the words of an active sector, and a sector that never
    # finds its mark ends at its window, so only synced sectors' events count.
    synced = sector_llrs(flags, len(events))
    media = flags.media()
    onsets = [media[(index, 1)]["data_start"] + at for index, (at, _, _) in enumerate(events)]
    latencies = flag_latencies(flags, onsets, pre=0)
    within = [late is not None and -1 <= round(late) <= FLAG_LIMIT_BITS for late in latencies]
    flagged = sum(flag for index, flag in enumerate(within) if index in synced)
    stray = [position for position in event_positions(flags, pre=0)
             if not any(start - 1 <= position <= start + length + LONGEST
                        for start, (_, length, _) in zip(onsets, events))]

    # Zero LLRs exactly over each span, and the bits outside the spans of
    # both runs, so that the clean run's own false spans count on neither side
    llrs = sector_llrs(hit, len(events))
    clean_llrs = sector_llrs(clean, len(events))
    common = sorted(set(llrs) & set(clean_llrs))
    hit_writes, clean_writes = sector_writes(hit), sector_writes(clean)
    for records, sectors, writes in ((hit, llrs, hit_writes), (clean, clean_llrs, clean_writes)):
        for index, values in sectors.items():
            check_llrs_zero_on_span(records, index, tag(index), DATA_LEN, llrs=values,
                                    writes=writes)
    # False alarms: the spans the block counted in the clean sectors' records
    clean_status = sector_status(clean, len(events))
    false_spans = sum((record[2] >> 16) & 0xFF for record in clean_status)
    false_sectors = sum(1 for record in clean_status if (record[2] >> 16) & 0xFF)
    clean_erased = sum(len(erased_data_bits(clean_writes[index], DATA_LEN)) for index in clean_llrs)

    excluded = {index: erased_data_bits(hit_writes[index], DATA_LEN)
                | erased_data_bits(clean_writes[index], DATA_LEN) for index in common}
    hit_errors, hit_bits = errors_outside(hit, {i: llrs[i] for i in common}, excluded)
    clean_errors, clean_bits = errors_outside(clean, {i: clean_llrs[i] for i in common}, excluded)
    return {"events": len(events), "counted": len(synced), "flagged": flagged,
            "flagged_all": sum(within), "latencies": latencies, "false_events": len(stray),
            "compared": len(common), "excluded": 1 - hit_bits / max(3 * DATA_LEN * len(common), 1),
            "ber": hit_errors / max(hit_bits, 1), "errors": hit_errors,
            "clean_ber": clean_errors / max(clean_bits, 1), "clean_errors": clean_errors,
            "false_spans": false_spans, "false_sectors": false_sectors,
            "clean_erased": clean_erased / max(DATA_LEN * len(clean_llrs), 1),
            "clean_synced": len(clean_llrs)}


@pytest.mark.long
def test_top_robustness_target():
    figures = measure(draw_events(EVENTS))
    late = sorted(x for x in figures["latencies"] if x is not None)
    ratio = figures["ber"] / figures["clean_ber"] if figures["clean_ber"] else float("inf")
    print(f"robustness {figures['events']} asperities, {figures['counted']} in synced sectors: "
          f"{figures['flagged']} flagged within {FLAG_LIMIT_BITS} bits "
          f"({100 * figures['flagged'] / max(figures['counted'], 1):.1f} %), "
          f"{figures['flagged_all']} of all {figures['events']}, "
          f"median latency {late[len(late) // 2] if late else 'none'} bits, "
          f"{figures['false_events']} events away from any asperity")
    print(f"robustness BER outside the spans {figures['ber']:.2e} ({figures['errors']} errors), "
          f"clean {figures['clean_ber']:.2e} ({figures['clean_errors']} errors), "
          f"ratio {ratio:.2f}, over {figures['compared']} sectors with "
          f"{100 * figures['excluded']:.1f} % of the bits in spans")
    print(f"robustness false alarms on {figures['events']} clean sectors: "
          f"{figures['false_spans']} spans in {figures['false_sectors']} sectors, "
          f"{100 * figures['clean_erased']:.2f} % of the data bits of "
          f"{figures['clean_synced']} synced sectors erased")
    assert figures["flagged"] >= FLAGGED_TARGET * figures["counted"]
    assert figures["clean_errors"] > 0, "no errors on the clean sectors to compare with"
    assert ratio <= BER_RATIO_TARGET


@pytest.mark.long
def test_top_robustness_bitexact():
    events = draw_events(MODEL_SECTORS, seed=73)
    records = tb_run.run(robustness_script(events), "robustness_bitexact", timeout=RUN_TIMEOUT)
    compare_with_model(records)
    for index, llrs in sector_llrs(records, len(events)).items():
        check_llrs_zero_on_span(records, index, tag(index), DATA_LEN, llrs=llrs)
