"""Timing loop, bit for bit and cycle by cycle: Mueller-Muller detector on T0's error,
second-order loop filter, zero-phase start, preamble frequency estimate and loss of lock."""

from collections import deque

D_LOOP = 23
CORDIC_STEPS = (512, 302, 160, 81, 41, 20, 10, 5)
# Fine angle of the same CORDIC in 1/65536 turn, with four more steps
FINE_STEPS = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5)
FINE_W = 14
EQ_DELAY = 14
# The loop hold for a front-end word comes this many cycles after the word
HOLD_LATENCY = 7
SERVO_DELAY = 21
UPDATE_STAGE = 5
# Shift steps of a data word read without K
NO_K_KP_STEP = 1
NO_K_KI_STEP = 2
# Largest |2z - u| of a lane whose pairs count on a data word read without K
NO_K_RESIDUAL_LIMIT = 48
LOCK_DELAY = 2
# The trigger in cycle y measures the front-end words of cycles y - 25 to y - 18
MEASURE_FIRST = 25
MEASURE_WORDS = 8
# The frequency estimate of a first sector compares the words of cycles y - 31 to
# y - 24 with those of y + 1 to y + 8, 32 words later, in the first tracking
# cycle y + 24, and lands in FA when the data start without K
ESTIMATE_FIRST = 31
ESTIMATE_SECOND = 8
ESTIMATE_SHIFT = 5
# Fine-angle moves the estimate takes, under a quarter bit over 128 bits (about
# 1,950 ppm, the range of the frequency code)
ESTIMATE_RANGE = (-4096, 4095)
# Cycles of the tracking flag kept. An update reads only the flag of the
# cycle before, and the sample path keeps a deep copy of this state every
# 1,024 cycles, so flags kept since reset would grow every copy with the run.
TRACKING_KEPT = 64

IDLE, SETTLE, TRACK = range(3)


def rounded(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fold(c, s):
    if c == 0 and s == 0:
        return 0, 0
    if c > 0 and s >= 0:
        return c, s
    if c <= 0 and s > 0:
        return s, -c
    if c < 0 and s <= 0:
        return -c, -s
    return -s, c


def preamble_angles(c, s):
    """theta in 1/256 turn after eight CORDIC steps, and the fine angle in
    1/65536 turn after twelve, modulo 90 degrees."""
    x, y = fold(c, s)
    angle = 0
    fine = 0
    for k, table in enumerate(FINE_STEPS):
        coarse = CORDIC_STEPS[k] if k < len(CORDIC_STEPS) else 0
        if y >= 0:
            x, y = wrap(x + (y >> k), 18), wrap(y - (x >> k), 18)
            angle, fine = angle + coarse, fine + table
        else:
            x, y = wrap(x - (y >> k), 18), wrap(y + (x >> k), 18)
            angle, fine = angle - coarse, fine - table
    return (angle + 8) >> 4, fine % (1 << FINE_W)


def preamble_phase(c, s):
    """theta in 1/256 turn from the folded vector, by eight CORDIC steps."""
    return preamble_angles(c, s)[0]


def window_sums(terms):
    return wrap(sum(c for _, c in terms), 16), wrap(sum(s for s, _ in terms), 16)


def frequency_estimate(first, second):
    """FA step from the fine angles of two windows 32 words apart, or None when
    the phase moved too far for a preamble read at a plausible offset."""
    moved = wrap(first - second, FINE_W)
    if not ESTIMATE_RANGE[0] <= moved <= ESTIMATE_RANGE[1]:
        return None
    return moved << ESTIMATE_SHIFT


def jump(theta):
    return ((32 - theta + 32) % 64) - 32


class Timing:
    """step(inputs) per cycle; inputs: rst_n, clear, active, preamble, hold,
    servo_gate, fe_valid, fe (3 x 4), eq_valid, z (4), error (4), decisions (mask), and
    zone (kp, ki, lol_threshold, lol_count, own[4]). data and nbr_use (the
    sequencer's flags) read as 0 when absent. Returns phase, freq, lock_lost."""

    def __init__(self):
        self.history = deque(maxlen=SERVO_DELAY + 1)
        self.preamble_terms = deque(maxlen=ESTIMATE_FIRST)
        self.reset()

    def reset(self):
        self.pa = 0
        self.fa = 0
        self.filtered = 0
        self.count = 0
        self.decisions = [0, 0, 0, 0]       # a[-4] .. a[-1]
        self.previous_z = 0
        self.previous_error = 0
        self.previous_u = None
        self.state = IDLE
        self.track_from = None
        self.previous_preamble = False
        self.pending = []                    # (cycle, kind, value)
        self.lock_lost = False
        self.lock_at = None
        self.acquired = False
        self.first_angle = 0
        self.estimate = None
        self.estimate_from = 0
        self.previous_data = False
        self.preset_now = False
        self.tracking = {}
        self.history.clear()
        self.preamble_terms.clear()

    def _ideal(self, bits, own):
        """u for the newest bit of `bits` (oldest first, five bits)."""
        value = 64 * (2 * bits[-1] - 1)
        for i in range(1, 5):
            value += int(own[i - 1]) * (2 * bits[-1 - i] - 1)
        return value

    def step(self, cycle, inputs):
        if not inputs["rst_n"] or inputs["clear"]:
            # Registered outputs still show this cycle; the clear acts at the edge
            out = self._outputs(cycle)
            self.reset()
            return out
        zone = inputs["zone"]
        self.history.append(inputs)

        # Accumulator updates due at the end of the previous cycle. The estimate
        # takes the place of the integral step of an update in the same cycle.
        due_now = [entry for entry in self.pending if entry[0] < cycle]
        self.preset_now = any(kind == "preset" for _, kind, _ in due_now)
        for due, kind, value in due_now:
            if kind == "update":
                self._apply(value, zone)
            elif kind == "jump":
                self.pa = (self.pa + (value << 6)) % 4096
            elif kind == "preset":
                self.fa = min(max(self.fa + value, -131072), 131071)
        self.pending = [entry for entry in self.pending if entry[0] >= cycle]
        if self.lock_at is not None and cycle >= self.lock_at:
            self.lock_lost = True
            self.lock_at = None

        # State of this cycle, then the sequencer moves it from the next cycle on
        if self.state == SETTLE and cycle >= self.track_from:
            self.state = TRACK
            self.filtered = 0
            self.count = 0
            if not self.acquired:
                # Words y + 1 to y + 8 of the trigger in cycle y
                terms = [(0, 0)] * (ESTIMATE_FIRST - len(self.preamble_terms)) + list(
                    self.preamble_terms)
                measured = terms[ESTIMATE_SECOND:ESTIMATE_SECOND + MEASURE_WORDS]
                second = preamble_angles(*window_sums(measured))[1]
                self.estimate = frequency_estimate(self.first_angle, second)
                self.estimate_from = cycle + 1
        self.tracking[cycle] = self.state == TRACK
        self.tracking.pop(cycle - TRACKING_KEPT, None)
        lock_output = int(self.lock_lost)

        # The first data after reset or clear load the estimate if they are read without K
        data = bool(inputs.get("data", 0))
        if data and not self.previous_data and not self.acquired:
            ready = self.estimate is not None and cycle >= self.estimate_from
            if ready and not inputs.get("nbr_use", 0) and self.tracking[cycle]:
                self.pending.append((cycle, "preset", self.estimate))
            self.acquired = True
            self.estimate = None
        self.previous_data = data

        trigger = inputs["active"] and inputs["preamble"] and not self.previous_preamble
        self.previous_preamble = bool(inputs["preamble"])
        if not inputs["active"]:
            self.state = IDLE
            self.lock_lost = False
            self.lock_at = None
        if trigger:
            # Words older than the last reset or clear were never kept and count as zero
            terms = [(0, 0)] * (ESTIMATE_FIRST - len(self.preamble_terms)) + list(
                self.preamble_terms)
            offset = ESTIMATE_FIRST - MEASURE_FIRST
            measured = terms[offset:offset + MEASURE_WORDS]
            self.pending.append((cycle, "jump", jump(preamble_phase(*window_sums(measured)))))
            self.first_angle = preamble_angles(*window_sums(terms[:MEASURE_WORDS]))[1]
            self.state = SETTLE
            self.track_from = cycle + 1 + D_LOOP

        # This cycle's front-end word, oldest entry y - 25 at the next trigger
        if inputs["fe_valid"]:
            y = [sum(inputs["fe"][reader][lane] for reader in range(3)) for lane in range(4)]
            self.preamble_terms.append((y[0] - y[2], y[1] - y[3]))
        else:
            self.preamble_terms.append((0, 0))

        # Detector on the equalized word, on its error where the sector reads with K
        if inputs["eq_valid"]:
            delayed = list(self.history)
            flags = delayed[-1 - EQ_DELAY] if len(delayed) > EQ_DELAY else None
            with_k = bool(flags and flags.get("data", 0) and flags.get("nbr_use", 0))
            bits = list(self.decisions)
            values = list(inputs["error"] if with_k else inputs["z"])
            mask = inputs["decisions"]
            us = []
            for lane in range(4):
                bits.append((mask >> lane) & 1)
                us.append(self._ideal(bits[-5:], zone["own"]))
            previous_u = self.previous_u if self.previous_u is not None else self._ideal(
                [0] * 5, zone["own"])
            # Without K a lane whose sample is far from its ideal value most likely
            # holds a wrong decision, and its pairs are left out of the sum
            no_k = bool(flags and flags.get("data", 0) and not flags.get("nbr_use", 0))
            trusted = [True] * 5
            if no_k:
                samples = [self.previous_z] + list(inputs["z"])
                ideals = [previous_u] + us
                trusted = [abs(2 * z - u) <= NO_K_RESIDUAL_LIMIT for z, u in zip(samples, ideals)]
            total = 0
            for lane in range(4):
                if not (trusted[lane] and trusted[lane + 1]):
                    continue
                value_before = (values[lane - 1] if lane
                                else self.previous_error if with_k else self.previous_z)
                u_before = us[lane - 1] if lane else previous_u
                total += values[lane] * u_before - value_before * us[lane]
            pe = wrap((total + 32) >> 6, 16)
            self.decisions = bits[-4:]
            self.previous_z = inputs["z"][3]
            self.previous_error = inputs["error"][3]
            self.previous_u = us[3]
            held = delayed[-1 - EQ_DELAY + HOLD_LATENCY]["hold"] if flags is not None else 1
            servo = delayed[-1 - SERVO_DELAY] if len(delayed) > SERVO_DELAY else None
            if (self.tracking[cycle] and flags is not None and servo is not None
                    and not held and flags["active"] and not servo["servo_gate"]):
                self.pending.append((cycle + UPDATE_STAGE, "update", (pe, cycle, no_k)))
        out = self._outputs(cycle)
        out["lock_lost"] = lock_output
        return out

    def _apply(self, value, zone):
        pe, origin, no_k = value
        if not self.tracking.get(origin + UPDATE_STAGE, False):
            return
        kp, ki = zone["kp"], zone["ki"]
        if no_k:
            kp, ki = kp + NO_K_KP_STEP, ki + NO_K_KI_STEP
        proportional = min(max(rounded(pe, kp), -1023), 1023)
        self.pa = (self.pa + proportional) % 4096
        if not self.preset_now:
            self.fa = min(max(self.fa + rounded(pe << 4, ki), -131072), 131071)
        self.filtered = wrap(self.filtered + ((pe - self.filtered) >> 4), 16)
        if abs(self.filtered) > zone["lol_threshold"]:
            self.count += 1
        else:
            self.count = 0
        if zone["lol_count"] and self.count == zone["lol_count"]:
            self.lock_at = origin + UPDATE_STAGE + LOCK_DELAY

    def _outputs(self, cycle):
        return {"phase": self.pa >> 6, "freq": self.fa >> 8, "lock_lost": int(self.lock_lost)}
