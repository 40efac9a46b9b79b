"""Defect monitor, bit for bit: per-reader detectors, events, reader failure,
erasure span and loop hold, computed over a whole recorded run."""

import numpy as np

FE_LATENCY = 7
COUNT_DELAY = 5
FAIL_DELAY = 6
HOLD_DELAY = 7
ERASE_DELAY = 29
PRE_CAP = 63
RUN_MAX = 65535


def run_defect(cycles, zone):
    """cycles: list of dicts rst_n, clear, active, fe_valid, fail_clear (mask),
    clip (mask, bit 4r + l), samples (3 x 4) and adc (3 x 4, the ADC word on
    the block's port in that cycle, zero when left out). zone: ta_threshold,
    ta_adc_threshold (0 when left out), dropout_threshold, dropout_len,
    erase_pre, erase_post, fail_len.

    Returns per cycle a tuple (loop_hold, erase mask, reader_failed mask,
    fallback, defect_event, ev_reader_fail).
    """
    total = len(cycles)
    steps = 4 * total
    ev = np.zeros(steps, dtype=bool)
    epoch = np.zeros(steps, dtype=np.int64)  # spans never reach across a reset or clear
    boundaries = []
    failed_at = np.zeros((total, 3), dtype=np.int64)
    fail_event = np.zeros(total + FAIL_DELAY + 2, dtype=np.int64)

    history = np.zeros((3, 9), dtype=np.int64)   # y[n - 8] .. y[n]
    adc_threshold = zone.get("ta_adc_threshold", 0)

    def adc_levels(word):
        """Clip mask of the ADC samples at or beyond the zone level. ADC word
        f - FE_LATENCY belongs to front-end word f, and a reset or clear in
        between flushes it."""
        source = word - FE_LATENCY
        if not adc_threshold or source < 0:
            return 0
        if any(not c["rst_n"] or c["clear"] for c in cycles[source:word]):
            return 0
        mask = 0
        for reader, values in enumerate(cycles[source].get("adc", [[0] * 4] * 3)):
            for lane, value in enumerate(values):
                if abs(int(value)) >= adc_threshold:
                    mask |= 1 << (4 * reader + lane)
        return mask

    run = np.zeros(3, dtype=np.int64)
    state = {"cycle": -1, "failed": 0}

    def failed_in(cycle):
        """Failed mask during `cycle`; a failure found in cycle c shows in c + 1."""
        while state["cycle"] < min(cycle, total - 1):
            state["cycle"] += 1
            now = state["cycle"]
            if now > 0:
                previous = cycles[now - 1]
                if not previous["rst_n"]:
                    state["failed"] = 0
                else:
                    state["failed"] = ((state["failed"] | int(fail_event[now]))
                                       & ~previous["fail_clear"])
            failed_at[now] = [(state["failed"] >> reader) & 1 for reader in range(3)]
        return state["failed"] if cycle < total else state["failed"]

    for word, entry in enumerate(cycles):
        if not entry["rst_n"] or entry["clear"]:
            history[:] = 0
            run[:] = 0
            boundaries.append(word)
            epoch[4 * (word + 1):] += 1
            continue

        check = word + COUNT_DELAY
        later = cycles[check] if check < total else None
        counts = bool(entry["fe_valid"] and later is not None and later["active"])
        failed_then = failed_in(check)
        clips = entry["clip"] | adc_levels(word)
        for lane in range(4):
            n = 4 * word + lane
            column = np.array(entry["samples"], dtype=np.int64)[:, lane:lane + 1]
            history = np.concatenate([history[:, 1:], column], axis=1)
            event = False
            for reader in range(3):
                if (not counts or (failed_then >> reader) & 1
                        or (later["fail_clear"] >> reader) & 1):
                    run[reader] = 0
                    continue
                window = history[reader]
                asperity = (zone["ta_threshold"]
                            and abs(int(window[1:].sum())) > zone["ta_threshold"])
                quiet = (zone["dropout_threshold"]
                         and int(np.abs(np.diff(window)).sum()) < 8 * zone["dropout_threshold"])
                run[reader] = min(run[reader] + 1, RUN_MAX) if quiet else 0
                dropout = zone["dropout_len"] and run[reader] >= zone["dropout_len"]
                clip = (clips >> (4 * reader + lane)) & 1
                if asperity or clip or dropout:
                    event = True
                if zone["fail_len"] and run[reader] == zone["fail_len"]:
                    event = True
                    fail_event[word + FAIL_DELAY] |= 1 << reader
            ev[n] = event
    failed_in(total - 1)

    pre = min(zone["erase_pre"], PRE_CAP)
    post = zone["erase_post"]

    def spread(before, after):
        """OR of ev[j] for n - before <= j <= n + after, within n's epoch."""
        out = np.zeros(steps, dtype=bool)
        for offset in range(-before, after + 1):
            source = np.arange(steps) + offset
            inside = (source >= 0) & (source < steps)
            source = np.clip(source, 0, steps - 1)
            out |= inside & ev[source] & (epoch[source] == epoch)
        return out

    erased = spread(post, pre)
    held = spread(post, 0)
    boundaries = np.array(boundaries, dtype=np.int64)

    def flushed(source, cycle):
        return boundaries.size and np.any((boundaries >= source) & (boundaries < cycle))

    outputs = []
    for cycle in range(total):
        failed_state = int(sum(int(bit) << reader for reader, bit in enumerate(failed_at[cycle])))
        hold = 0
        erase = 0
        event = 0
        source = cycle - HOLD_DELAY
        if source >= 0 and not flushed(source, cycle):
            hold = int(held[4 * source:4 * source + 4].any())
        source = cycle - ERASE_DELAY
        if source >= 0 and not flushed(source, cycle):
            lanes = erased[4 * source:4 * source + 4]
            erase = int(sum(int(bit) << lane for lane, bit in enumerate(lanes)))
            before = (erased[4 * source - 1] and epoch[4 * source - 1] == epoch[4 * source]
                      if source > 0 else False)
            starts = lanes & ~np.concatenate([[before], lanes[:-1]])
            event = int(starts.any())
        # A clear of the same cycle wins over the failure
        found = int(fail_event[cycle] & ~(cycles[cycle - 1]["fail_clear"] if cycle else 0) != 0)
        outputs.append((hold, erase, failed_state, found, event, found))
    return outputs
