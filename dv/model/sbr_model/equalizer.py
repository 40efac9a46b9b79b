"""Equalizer, bit for bit and cycle by cycle: FIR, slicer, loop decisions, LMS,
variance and MSE of the three track lanes."""

from collections import deque

import numpy as np

from .params import FULL

EQ_MIN, EQ_MAX = -256, 255
ACC_MIN, ACC_MAX = -(1 << 21), (1 << 21) - 1
STREAM_LATENCY = 6
OUTPUT_LATENCY = 14
# The loop hold for a word comes this many cycles after the word
HOLD_LATENCY = 7


def sat_eq(value):
    return min(max(value, EQ_MIN), EQ_MAX)


def detected(mode, track):
    return track <= mode


class Equalizer:
    """Feed one cycle at a time with step(); read outputs with the returned dict.

    Cycle inputs (dict): rst_n, clear, fe_valid, hold, fallback, reader_failed
    (mask), seq (dict of seq_t fields), fe (3 x 4 ints) and zone (dict: own
    3x4, iti 3x3, seed 4x3x3xTAPS, lms_shift, var_shift). K is looked up by
    step in `neighbor`, which is what a correctly aligned stream delivers.
    """

    def __init__(self, package=FULL, neighbor=None):
        # K bits by internal step, as the neighbor stream delivers them
        self.neighbor = neighbor
        self.taps = package.FIR_TAPS
        self.previous_lms_shift = 0
        self.lanes = package.LANES
        self.history_words = -(-(self.taps - 1) // self.lanes)
        self.tap_offsets = np.arange(self.lanes)[:, None] - np.arange(self.taps)[None, :]
        self.cycle = -1
        self.holds = {}
        self.reset()

    def reset(self):
        self.acc = np.zeros((3, 3, self.taps), dtype=np.int64)
        self.pending = [[] for _ in range(3)]
        self.x_history = np.zeros((3, self.history_words * self.lanes), dtype=np.int64)
        self.loop_history = np.zeros((3, 4), dtype=np.int64)   # a'[n-4] .. a'[n-1]
        self.below_history = {1: np.zeros(2, dtype=np.int64), 2: np.zeros(2, dtype=np.int64)}
        self.own = np.zeros((3, 4), dtype=np.int64)
        self.iti = np.zeros((3, 3), dtype=np.int64)
        self.pattern = np.zeros(4, dtype=np.int64)
        self.substituted = False
        self.previous_preamble = False
        self.previous_active = False
        self.variance = np.zeros(3, dtype=np.int64)
        self.detected_at_start = 0b001     # tracks detected at the last sector start
        self.mse = np.zeros(3, dtype=np.int64)
        self.stat_pending = []
        self.stream_slot = 0
        self.stream_step = 0
        self.sync_step = None
        self.stream_ok = False
        self.stream_start = None
        self.output_pipe = deque([None] * OUTPUT_LATENCY)

    # Coefficient loads and scheduled updates
    def _load(self, zone, seed_set):
        seeds = np.asarray(zone["seed"], dtype=np.int64)[seed_set, :, :, :self.taps]
        self.acc = seeds << 10
        self.pending = [[] for _ in range(3)]

    def _held(self, origin):
        return bool(self.holds.get(origin + HOLD_LATENCY, 0))

    def _apply_pending(self):
        """Updates landing now, scaled by lms_shift of the cycle before."""
        shift = self.previous_lms_shift
        rounding = (1 << (shift - 1)) if shift else 0
        for track in range(3):
            keep = []
            for due, product, origin in self.pending[track]:
                if due <= self.cycle:
                    if self._held(origin):
                        continue
                    delta = ((product << 9) + rounding) >> shift
                    self.acc[track] = np.clip(self.acc[track] - delta, ACC_MIN, ACC_MAX)
                else:
                    keep.append((due, product, origin))
            self.pending[track] = keep

    def step(self, inputs):
        self.cycle += 1
        out = {"stream_start": self.stream_start}
        self.stream_start = None
        lms_shift = int(inputs["zone"]["lms_shift"])
        if not inputs["rst_n"] or inputs["clear"]:
            # Registered outputs still show this cycle; the clear acts at the edge
            out = self._emit(None, out)
            self.reset()
            self.previous_lms_shift = lms_shift
            return out
        seq = inputs["seq"]
        zone = inputs["zone"]
        self.holds[self.cycle] = int(inputs["hold"])
        self.holds.pop(self.cycle - 64, None)

        # Sector start and seed loads
        start = seq["active"] and not self.previous_active
        self.previous_active = seq["active"]
        statistics = (np.minimum(self.variance >> 9, 65535), np.minimum(self.mse >> 9, 65535))
        if start:
            self.own = np.asarray(zone["own"], dtype=np.int64).copy()
            self.iti = np.asarray(zone["iti"], dtype=np.int64).copy()
            self.mse[:] = 0
            self.sync_step = None
            self.stream_ok = False
        if inputs["fallback"] and inputs["reader_failed"]:
            lowest = (inputs["reader_failed"] & -inputs["reader_failed"]).bit_length() - 1
            self._load(zone, 1 + lowest)
        elif start:
            self._load(zone, seq["seed_set"])
        self._apply_pending()
        t0_variance = int(self.variance[0])
        self._apply_statistics(zone, start)
        if start:
            self._seed_variance(seq["mode"], t0_variance)

        # Neighbor stream request, on the port in the next cycle
        if seq["sync_pulse"]:
            self.sync_step = seq["step"]
            self.stream_ok = bool(inputs["fe_valid"])
            if seq["nbr_use"]:
                self.stream_start = (seq["slot"], seq["step"] + 4 * (STREAM_LATENCY - 4))
        elif self.sync_step is not None and not inputs["fe_valid"]:
            self.stream_ok = False

        word = self._word(inputs, seq, zone) if inputs["fe_valid"] else None
        self.previous_lms_shift = lms_shift
        return self._emit(word, out, statistics)

    def _seed_variance(self, mode, t0_variance):
        """A track detected now and not at the last sector start takes T0's V
        as held in the start cycle, in place of its own update of the cycle."""
        now = sum(1 << track for track in range(3) if detected(mode, track))
        for track in (1, 2):
            if now >> track & 1 and not self.detected_at_start >> track & 1:
                self.variance[track] = t0_variance
        self.detected_at_start = now

    def _apply_statistics(self, zone, start):
        """V and M take a word's q 12 + 2t cycles after it was presented."""
        shift = int(zone["var_shift"])
        keep = []
        for due, track, q, data, origin in self.stat_pending:
            if due > self.cycle:
                keep.append((due, track, q, data, origin))
                continue
            if self._held(origin):
                continue
            self.variance[track] = (self.variance[track] - (self.variance[track] >> shift)
                                    + (q << (15 - shift)))
            if data and not start:
                self.mse[track] = self.mse[track] - (self.mse[track] >> 10) + (q << 5)
        self.stat_pending = keep

    def _word(self, inputs, seq, zone):
        lanes = self.lanes
        failed = inputs["reader_failed"]
        fe = np.array([[0] * lanes if (failed >> reader) & 1 else inputs["fe"][reader]
                       for reader in range(3)], dtype=np.int64)
        samples = np.concatenate([self.x_history, fe], axis=1)
        base = self.x_history.shape[1]
        self.x_history = samples[:, -base:]

        # FIR of every track and lane with the coefficients held now
        windows = samples[:, base + self.tap_offsets]               # reader, lane, tap
        total = np.einsum("krt,rlt->kl", self.acc >> 10, windows)
        z = [[sat_eq((value + 256) >> 9) for value in row] for row in total.tolist()]

        mode = seq["mode"]
        k_in_use = (seq["data"] and seq["nbr_use"] and self.sync_step is not None
                    and self.stream_ok
                    and seq["step"] >= self.sync_step + 4 * (STREAM_LATENCY - 3))
        k_series = None
        if k_in_use:
            first = seq["step"] - 2
            k_series = [int(value) for value in self.neighbor[first:first + lanes + 2]]

        # Slicer: sliced bits chain within the word, loop decisions across words.
        # The loops run on Python ints, which is much faster than numpy scalars.
        first_preamble = seq["preamble"] and not self.previous_preamble
        self.previous_preamble = seq["preamble"]
        sliced = [None] * 3
        loop = [None] * 3
        error = [[0] * lanes for _ in range(3)]
        substitute = False
        pattern = self.pattern.tolist()
        below_loop = None
        for track in range(3):
            own = self.own[track].tolist()
            iti = self.iti[track].tolist()
            history = self.loop_history[track].tolist()
            series = k_series if track == 0 else self.below_history[track].tolist() + below_loop

            # chain holds a'[n-4] .. a'[n-1] and then this word's bits as they are sliced
            chain = history + [0] * lanes
            for lane in range(lanes):
                own_sum = (own[0] * (2 * chain[lane + 3] - 1) + own[1] * (2 * chain[lane + 2] - 1)
                           + own[2] * (2 * chain[lane + 1] - 1) + own[3] * (2 * chain[lane] - 1))
                iti_sum = 0
                if series is not None:
                    iti_sum = (iti[0] * (2 * series[lane + 2] - 1)
                               + iti[1] * (2 * series[lane + 1] - 1)
                               + iti[2] * (2 * series[lane] - 1))
                chain[lane + 4] = 1 if 2 * z[track][lane] - iti_sum - own_sum >= 0 else 0
            row = chain[4:]
            sliced[track] = row

            if track == 0:
                if first_preamble:
                    pattern = [row[0], row[1], 1 - row[0], 1 - row[1]]
                    self.pattern = np.array(pattern, dtype=np.int64)
                substitute = bool(seq["preamble"] and (first_preamble or self.substituted)
                                  and row == pattern)
                self.substituted = substitute
            loop[track] = list(pattern) if substitute else list(row)

            # Error over the loop decisions
            decided = loop[track]
            chain = history + decided
            for lane in range(lanes):
                own_sum = (own[0] * (2 * chain[lane + 3] - 1) + own[1] * (2 * chain[lane + 2] - 1)
                           + own[2] * (2 * chain[lane + 1] - 1) + own[3] * (2 * chain[lane] - 1))
                if track == 0 and substitute:
                    below = [pattern[(lane - j) % 4] for j in range(3)]
                elif series is None:
                    below = None
                else:
                    below = [series[lane + 2], series[lane + 1], series[lane]]
                iti_sum = 0
                if below is not None:
                    iti_sum = (iti[0] * (2 * below[0] - 1) + iti[1] * (2 * below[1] - 1)
                               + iti[2] * (2 * below[2] - 1))
                ideal = 64 * (2 * decided[lane] - 1) + own_sum + iti_sum
                error[track][lane] = sat_eq((2 * z[track][lane] - ideal + 1) >> 1)
            below_loop = decided

        # Histories move only on valid words
        for track in (1, 2):
            self.below_history[track] = np.array(loop[track - 1][-2:], dtype=np.int64)
        self.loop_history = np.array([(self.loop_history[track].tolist() + loop[track])[-4:]
                                      for track in range(3)], dtype=np.int64)

        # LMS, scheduled to take effect 12 + 2t cycles later
        for track in range(3):
            if not (seq["active"] and not seq["preamble"]
                    and detected(mode, track) and (track or k_in_use)):
                continue
            product = error[track][0] * windows[:, 0, :]
            self.pending[track].append((self.cycle + 12 + 2 * track, product, self.cycle))

        # Variance and MSE
        for track in range(3):
            if not (seq["active"] and detected(mode, track)):
                continue
            if track == 0 and not (k_in_use or substitute):
                continue
            q = sum(min(value * value, 65535) for value in error[track]) >> 2
            self.stat_pending.append((self.cycle + 12 + 2 * track, track, q, bool(seq["data"]),
                                      self.cycle))

        words = np.array([z, sliced, error], dtype=np.int64)
        for track in range(3):
            if not detected(mode, track):
                words[:, track] = 0
        return {"sample": words[0], "decision": words[1], "error": words[2]}

    def _emit(self, word, out, statistics=None):
        """Outputs of this cycle: the word of 14 cycles ago and the statistics."""
        self.output_pipe.append(word)
        delayed = self.output_pipe.popleft()
        out["valid"] = delayed is not None
        zero = np.zeros((3, self.lanes), dtype=np.int64)
        out["sample"] = zero if delayed is None else delayed["sample"]
        out["decision"] = zero if delayed is None else delayed["decision"]
        out["error"] = zero if delayed is None else delayed["error"]
        if statistics is None:
            statistics = (np.minimum(self.variance >> 9, 65535), np.minimum(self.mse >> 9, 65535))
        out["var"], out["mse"] = statistics
        if out["stream_start"] is not None:
            self.stream_slot, self.stream_step = out["stream_start"]
        out["stream_slot"], out["stream_step"] = self.stream_slot, self.stream_step
        return out
