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
    """Accepted a-priori beats per tag and epoch, in arrival order.

    A sector pass takes its beats in the order of the interface: data word by
    data word, the tracks of one word lowest first. A beat that is not the next
    one expected is dropped, as the ring drops it. Beats that arrive before
    the sector waits for them, or while another sector is incomplete, are not
    told apart here and are taken as if they came in time.
    """

    def __init__(self, rows):
        self.queues = defaultdict(deque)
        for row in rows:
            cycle, tag, epoch, track, step, tlast = (int(value) for value in row[:6])
            self.queues[(tag, epoch)].append((cycle, track, step, tlast, row[6]))

    def take(self, tag, epoch, tracks, data_len, steps, package=FULL):
        """A-priori LLRs (3, steps) by internal step and the cycle of the last beat,
        or None when the recording ends before the pass has all its beats."""
        queue = self.queues[(tag, epoch)]
        values = np.zeros((3, steps), dtype=np.int64)
        expected = [(16 * word, track) for word in range(data_len // WORD_STEPS)
                    for track in range(tracks)]
        position = 0
        cycle = None
        while position < len(expected):
            if not queue:
                return None
            cycle, track, step, _, data = queue.popleft()
            if (step, track) != expected[position]:
                continue
            first = package.STEP_BIAS + step
            values[track, first:first + WORD_STEPS] = beat_llrs(data)
            position += 1
        return values, cycle
