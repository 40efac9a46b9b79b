"""Reader front end, bit for bit and cycle by cycle: DC loop, AGC and the
Lagrange fractional-delay interpolator of the three reader lanes."""

from collections import deque

import numpy as np

# Interpolator rows c[f][0..3], 8 fraction bits
LAGRANGE = np.array([
    [0, 256, 0, 0], [-5, 247, 17, -3], [-9, 236, 34, -5], [-12, 224, 52, -8],
    [-14, 210, 70, -10], [-16, 195, 89, -12], [-16, 179, 107, -14], [-17, 162, 126, -15],
    [-16, 144, 144, -16], [-15, 126, 162, -17], [-14, 107, 179, -16], [-12, 89, 195, -16],
    [-10, 70, 210, -14], [-8, 52, 224, -12], [-5, 34, 236, -9], [-3, 17, 247, -5]])

# The same rows as int tuples for the per-lane sums
LAGRANGE_ROWS = [tuple(int(value) for value in row) for row in LAGRANGE]

LATENCY = 7
GAIN_RESET = 1 << 20
HISTORY = 24
COUNT_MAX = 1023
# At a rise of the hold the loops go back to their values of this many cycles ago
DC_ROLLBACK = 11
GAIN_ROLLBACK = 8
# Extra AGC shift on data words
DATA_SHIFT_STEP = 4


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(min(value, top), -top - 1)


def pair(p, q):
    """Amplitude estimate of two neighbouring samples of a 2T tone."""
    high, low = max(abs(p), abs(q)), min(abs(p), abs(q))
    return max(high, high - (high >> 3) + (low >> 1))


class Frontend:
    """step(cycle_inputs, zone) -> outputs present in that cycle.

    Inputs: rst_n, clear, servo_gate, active, data, hold, failed (mask), adc
    (3 x 4). Zone: dc_shift, agc_shift, agc_target, agc_pre_target, preamble_len,
    delay_int[3], delay_frac[3]. A zone without the last two preamble fields
    reads them as 0, as a harness that does not drive them.
    Outputs: valid, clip (mask, bit 4r + l), samples (3 x 4), and known (False
    while the pipeline fills, when the sample and clip fields mean nothing).
    """

    def __init__(self):
        self.cycle = -1
        self.previous_target = 0
        self.previous_pre_target = 0
        self.previous_shift = 0
        self.reset()

    def reset(self):
        self.count = 0
        self.previous_active = 0
        self.dc = [0, 0, 0]
        self.gain = [GAIN_RESET] * 3
        self.previous_hold = 0
        self.dc_history = deque([[0, 0, 0]] * (DC_ROLLBACK + 1), maxlen=DC_ROLLBACK + 1)
        self.gain_history = deque([[GAIN_RESET] * 3] * (GAIN_ROLLBACK + 1),
                                  maxlen=GAIN_ROLLBACK + 1)
        self.words = {}
        self.v_history = [[0] * HISTORY for _ in range(3)]

    def step(self, inputs, zone):
        self.cycle += 1
        cycle = self.cycle
        out = self._output(cycle - LATENCY)
        if not inputs["rst_n"] or inputs["clear"]:
            self.reset()
            self.previous_target = zone["agc_target"]
            self.previous_pre_target = zone.get("agc_pre_target", 0)
            self.previous_shift = zone["agc_shift"]
            return out

        # Values held in this cycle, for a rollback in a later one
        self.dc_history.append(list(self.dc))
        self.gain_history.append(list(self.gain))
        hold_rise = inputs["hold"] and not self.previous_hold
        self.previous_hold = int(inputs["hold"])

        # Word of this cycle enters; registered stages run for older words
        adc = [[int(value) for value in reader] for reader in inputs["adc"]]
        self.words[cycle] = {"x": adc, "servo": int(inputs["servo_gate"])}

        word = self.words.get(cycle - 1)
        if word is not None:
            word["u"] = [[32 * x - (self.dc[r] >> 8) for x in word["x"][r]] for r in range(3)]
        word = self.words.get(cycle - 2)
        if word is not None:
            word["product"] = [[u * (self.gain[r] >> 10) for u in word["u"][r]] for r in range(3)]
        word = self.words.get(cycle - 3)
        if word is not None:
            word["delay_int"] = list(zone["delay_int"])
            word["delay_frac"] = list(zone["delay_frac"])
        word = self.words.get(cycle - 4)
        if word is not None:
            word["v"] = [[sat((p + 2048) >> 12, 12) for p in word["product"][r]]
                         for r in range(3)]
            word["y"] = []
            for r in range(3):
                history = (self.v_history[r] + word["v"][r])[-HISTORY:]
                self.v_history[r] = history
                c0, c1, c2, c3 = LAGRANGE_ROWS[word["delay_frac"][r]]
                samples = []
                for lane in range(4):
                    newest = HISTORY - 4 + lane - word["delay_int"][r]
                    total = (c0 * history[newest] + c1 * history[newest - 1]
                             + c2 * history[newest - 2] + c3 * history[newest - 3])
                    samples.append(sat((total + 128) >> 8, 10))
                word["y"].append(samples)

        # Loop updates at the end of this cycle
        enabled = inputs["active"] and not inputs["hold"]
        self.count = min(self.count + 1, COUNT_MAX) if self.previous_active else 0
        self.previous_active = inputs["active"]
        preamble_word = 4 * self.count + 80 <= zone.get("preamble_len", 0)
        word = self.words.get(cycle - 3)
        if word is not None and enabled and not word["servo"]:
            for r in range(3):
                if (inputs["failed"] >> r) & 1:
                    continue
                total = sum(word["u"][r])
                self.dc[r] = sat(self.dc[r] + ((total * 256) >> zone["dc_shift"]), 21)

        # Tracking on data, acquisition on whole preamble words, hold otherwise
        word = self.words.get(cycle - 6)
        tracking = inputs["data"]
        if (word is not None and enabled and not word["servo"]
                and (tracking or preamble_word)):
            # The shift is registered too, so it is the zone's of the cycle before
            shift = (self.previous_shift + DATA_SHIFT_STEP if tracking
                     else max(self.previous_shift - 2, 0))
            for r in range(3):
                if (inputs["failed"] >> r) & 1:
                    continue
                # E and E_P are registered in cycle a + 6, so they saw the targets of cycle a + 5
                v = word["v"][r]
                if tracking:
                    error = 4 * self.previous_target - sum(abs(value) for value in v)
                else:
                    error = 2 * self.previous_pre_target - pair(v[0], v[1]) - pair(v[2], v[3])
                self.gain[r] = min(max(self.gain[r] + ((error * 1024) >> shift), 0),
                                   (1 << 24) - 1)
        if hold_rise:
            self.dc = list(self.dc_history[0])
            self.gain = list(self.gain_history[0])
        self.words.pop(cycle - LATENCY, None)
        self.previous_target = zone["agc_target"]
        self.previous_pre_target = zone.get("agc_pre_target", 0)
        self.previous_shift = zone["agc_shift"]
        return out

    def _output(self, origin):
        word = self.words.get(origin)
        if word is None:
            return {"known": False, "valid": 0}
        clip = 0
        for r in range(3):
            for lane in range(4):
                if word["x"][r][lane] in (-64, 63):
                    clip |= 1 << (4 * r + lane)
        return {"known": True, "valid": int(not word["servo"]), "clip": clip,
                "samples": word["y"]}
