"""A-priori packets of the recorded stream, matched to sector passes."""

from collections import defaultdict, deque

import numpy as np

from .params import FULL

WORD_STEPS = 16


def beat_llrs(hex_text):
    """Sixteen signed 8-bit LLRs of a 128-bit beat, LLR 0 in the low byte."""
    value = int(hex_text, 16)
    out = np.array([(value >> (8 * i)) & 0xFF for i in range(WORD_STEPS)], dtype=np.int64)
    return np.where(out >= 128, out - 256, out)


class Stream:
    """Accepted a-priori beats per tag, epoch and retry number, in arrival order.

    A sector pass takes its beats in the order of the interface: data word by
    data word, the tracks of one word lowest first. A beat that is not the next
    one expected is dropped, as the ring drops it. Beats that arrive before
    the sector waits for them, or while another sector is incomplete, are not
    told apart here and are taken as if they came in time.

    The retry number (0 for global iterations) is the eighth column of the
    recording. Older recordings have no such column and carry only iterations.

    drain, when given, is o_drain by cycle. A beat taken in a soft reset's
    drain is left out, because the drain drops it whatever it matches.
    """

    def __init__(self, rows, drain=None):
        self.queues = defaultdict(deque)
        for row in rows:
            cycle, tag, epoch, track, step, tlast = (int(value) for value in row[:6])
            if drain is not None and cycle < len(drain) and drain[cycle]:
                continue
            retry = int(row[7]) if len(row) > 7 else 0
            self.queues[(tag, epoch, retry)].append((cycle, track, step, tlast, row[6]))

    def take(self, tag, epoch, tracks, data_len, steps, package=FULL, retry=0, since=-1,
             until=None):
        """A-priori LLRs (3, steps) by internal step and the cycle of the last beat,
        or None when the recording ends before the pass has all its beats.

        A hardware reset or a datapath clear empties the ring, so beats taken
        up to cycle `since`, the last one before the sector started, are dropped.
        The clear or reset in cycle `until` ends the sector, so later beats are
        left to the sectors after it and a pass still short of beats never runs.
        """
        queue = self.queues[(tag, epoch, retry)]
        values = np.zeros((3, steps), dtype=np.int64)
        expected = [(16 * word, track) for word in range(data_len // WORD_STEPS)
                    for track in range(tracks)]
        position = 0
        cycle = None
        while position < len(expected):
            if not queue or (until is not None and queue[0][0] > until):
                return None
            cycle, track, step, _, data = queue.popleft()
            if cycle <= since or (step, track) != expected[position]:
                continue
            first = package.STEP_BIAS + step
            values[track, first:first + WORD_STEPS] = beat_llrs(data)
            position += 1
        return values, cycle
