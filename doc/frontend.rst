Reader front end
================

``sbr_frontend`` has one lane per reader. A lane removes the DC offset and
baseline wander of its ADC samples, scales them with a digital AGC, and delays
them by the zone's integer and fractional delay so that the three readers line
up down-track. Both loops are blind, working on the reader's own samples. They
do not close through the equalizer, whose LMS already follows small gain
errors, so the equalizer ports ``i_eq_decision``, ``i_eq_error`` and
``i_eq_valid`` are not used. The lane runs four samples a cycle and its latency
is 7 cycles.

Lane pipeline
-------------

ADC word a of reader r holds samples x[4a + i] for lanes i = 0 to 3, 7-bit two's
complement. All arithmetic below is exact integer arithmetic, ``>>>`` is an
arithmetic shift right (floor division by a power of two), and sat(v, n)
clamps v to the range of an n-bit signed number.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Cycle
     - Register
     - Value for word a
   * - a + 1
     - X, clip, servo
     - The ADC word, its clip flags and ``i_servo_gate`` of cycle a.
   * - a + 2
     - U (14 bits, 5 fraction bits)
     - u = 32 x − (dc_acc >>> 8), with dc_acc as it stands in cycle a + 1.
   * - a + 3
     - product
     - u × g, with g = gain_acc >>> 10 as it stands in cycle a + 2.
   * - a + 4
     - V (12 bits, 5 fraction bits), taps
     - v = sat((u × g + 2048) >>> 12, 12), and for every lane the four
       samples v[n − D − j], j = 0 to 3.
   * - a + 5
     - tap products
     - c[f][j] × v[n − D − j].
   * - a + 6
     - pair sums
     - Taps 0 + 1 and 2 + 3.
   * - a + 7
     - ``o_sample`` (10 bits, 5 fraction bits)
     - y[n] = sat((sum + 128) >>> 8, 10).

``o_clip`` in cycle a + 7 is high for the lanes of ADC word a that sit at
either rail (−64 or +63). It is not moved by the interpolator delay.
``o_valid`` in cycle a + 7 is ``i_servo_gate`` of cycle a inverted, and low
while the pipeline fills after reset or a clear. Samples are computed and
passed on during servo gate as well.

DC and baseline-wander loop
---------------------------

Each reader keeps dc_acc, a 21-bit signed accumulator with 13 fraction bits of
an ADC LSB, reset to 0. The sum of the four corrected samples of word a is
registered in cycle a + 3 and, when the update is enabled in that cycle,
added in:

    dc_acc ← sat(dc_acc + ((S × 256) >>> dc_shift), 21)

where S = u0 + u1 + u2 + u3 is the sum of the word's corrected samples.
The new value is first used by word a + 3, so the loop delay is three words.
A larger ``dc_shift`` gives a slower loop with a time constant of about
2^``dc_shift`` samples.

AGC
---

gain_acc is a 24-bit unsigned accumulator, and the gain g = gain_acc >>> 10 is
14 bits with 12 fraction bits (0 to 3.9998). It resets to 2^20, which is a gain
of 0.25. The loop has two targets. ``agc_target`` is the mean \|v\| wanted on
data, and ``agc_pre_target`` is the amplitude wanted on the 2T preamble when
the gain is right for data. Both are unsigned, in front-end LSBs, and the
firmware computes both for the zone's channel.

For word a the unit registers two amplitudes in cycle a + 5:

    A = \|v0\| + \|v1\| + \|v2\| + \|v3\|

    P = pair(v0, v1) + pair(v2, v3)

where pair(p, q) = max(h, h − (h >>> 3) + (l >>> 1)) with h = max(\|p\|, \|q\|)
and l = min(\|p\|, \|q\|). In cycle a + 6 it registers E = 4 × ``agc_target`` − A
and E\ :sub:`P` = 2 × ``agc_pre_target`` − P, each with the target as it
stands in cycle a + 5. In the update cycle a + 6, when the update is enabled
(see below), the loop does one of three things, with ``agc_shift`` also as it
stands in cycle a + 5:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Condition in cycle a + 6
     - Update
   * - ``seq.data`` high (tracking)
     - gain_acc ← clamp(gain_acc + ((E × 1024) >>> (``agc_shift`` + 4)), 0, 2^24 − 1)
   * - ``seq.data`` low, word a is a preamble word
     - gain_acc ← clamp(gain_acc + ((E\ :sub:`P` × 1024) >>> s), 0, 2^24 − 1),
       with s = max(``agc_shift`` − 2, 0)
   * - ``seq.data`` low, any other word
     - gain_acc keeps its value

Word a is a preamble word when 4k + 80 ≤ ``preamble_len``. The count k is 0
in the first cycle after a reset or clear and in every cycle that follows a
cycle with ``seq.active`` low, and otherwise one more than in the cycle before
(it stops at 1023). The first update of a sector is made in the cycle in
which ``seq.active`` rises, on the word that holds preamble bits 76 to 79, so
the preamble words are exactly the words that lie wholly inside the
preamble. The new gain is first used by word a + 5, so the loop delay is five
words.

Normal operation runs like this. The loop acquires on the preamble from bit
76 with the faster shift and the preamble target, holds its gain over the end
of the preamble, the mark and the data before sync, and tracks with the data
target from the cycle ``seq.data`` rises. Because the preamble target already
gives the data's gain, nothing moves at the mark. For example, with
``agc_target`` 160 on the study's read sensitivity matrix the mean \|y\| of
random data is 1.107 media units (over the 512 patterns of the 3 × 3
neighbourhood) and the preamble amplitude is 2.553, so the firmware sets
``agc_pre_target`` to 160 × 2.553 × 0.9938 / 1.107 = 367.

On data the loop runs with 4 more shifts than the zone's ``agc_shift``, which
makes it 16 times slower than the zone's shift alone and 64 times slower than
acquisition. A blind loop follows the data's own amplitude, and over a few
hundred bits of noiseless data the mean magnitude differs from reader to
reader by several percent. With a shift of 4 the gain has a time constant of
about 40 words, so each reader's gain followed its own data. In the noiseless
three-track run of ``test_top_noiseless_short`` at −300 ppm, the gains that
meet the target over the data of the 528-bit second sector were 0.35, 0.33
and 0.38 for the three readers, against 0.38 acquired on the preamble, and
the tracked gains swung between 0.33 and 0.40. The 2-D FIR takes the
neighbour tracks off by weighing the readers against each other, so an
imbalance of that size leaves ITI in T1 and T2, and the run lost T1 bit 337
of that sector. We replayed the run in the model with the AFE following the
model's codes. The bit's LLR was −8, +29 with the gain frozen after the
first sector, +4 with ideal timing and +19 with the extra 4 shifts, so the
AGC was the main cause. Slow changes of the read-back amplitude are still
tracked, with a time constant of about 600 words at a zone shift of 4.

We use a separate preamble target for two reasons. A 2T preamble reads back
larger than random data (mean \|y\| 1.81 against 1.11 when sampled at the bit
centres), so acquiring with the data target would leave the gain at about 0.6
of what data needs. And mean \|v\| on a 2T tone changes with the sampling phase
by up to 1.41 times. The samples of a period-4 preamble with v[n + 2] = −v[n]
form an exact sampled sinusoid, so any two neighbours p, q satisfy p² + q² =
amplitude², and pair() estimates that root within −3.0 % and +0.8 % at every
phase. Its mean over the phase is
0.9938 of the amplitude, which is the factor in the example. Note that the
loop acquires only on bits 76 to ``preamble_len`` − 1, so ``preamble_len``
must not exceed the preamble actually written. A longer written preamble is
harmless, because the loop holds through it.

Loop hold
---------

A loop of reader r updates in a cycle only when all of these hold in that
cycle: ``seq.active`` is high, ``i_hold`` is low, ``i_reader_failed[r]`` is
low, and the servo gate carried with the word being added in is low. Otherwise
the accumulator keeps its value. A word presented in or before the cycle of the
last reset or clear does not exist for the loops, so the first update after a
clear is made by the first word presented after it. Both loops keep their state
from one sector to the next and are reset only by ``i_rst_n`` and ``i_clear``.
The zone fields are read in the cycle in which they are used, except that the
AGC takes its targets and shift from the cycle before, and both delays of word
a are read in cycle a + 3.

The defect monitor gives its verdict on ADC word a (front-end word a + 7) in
cycle a + 14, while the DC loop has already updated on that word in cycle a + 3
and the AGC in cycle a + 6. Waiting for the verdict would add 11 and 8 cycles
to the loops, so instead we roll them back. In a cycle h in which ``i_hold`` is
high and was low in cycle h − 1, every reader's DC accumulator takes the value
it held in cycle h − 11, and its AGC accumulator the value it held in cycle
h − 8, which drops exactly the updates made on the words the verdict covers.
No update is made in cycle h itself, because the hold is high. After reset or
clear the hold counts as low in the previous cycle and both histories hold the
reset values. For example, an asperity whose first event is in ADC word 1000
raises the hold in cycle 1014, and the DC loop goes back to its value of cycle
1003, the last one before it added word 1000.

Interpolator
------------

The interpolator delays reader r by D + 1 + f/16 bits, where D = ``delay_int[r]``
(0 to 15) and f = ``delay_frac[r]`` (0 to 15). The constant 1 is common to the
readers. Output lane i of the word from ADC word a is sample n = 4a + i:

    y[n] = sat((c[f][0] v[n − D] + c[f][1] v[n − D − 1] + c[f][2] v[n − D − 2] + c[f][3] v[n − D − 3] + 128) >>> 8, 10)

The coefficients are third-order Lagrange interpolation at a delay of 1 + f/16
taps, rounded to 8 fraction bits, with the largest rounding error adjusted so
that every row sums to 256. Samples v of words presented in or before the cycle
of the last reset or clear are 0.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - f
     - c[f][0]
     - c[f][1]
     - c[f][2]
     - c[f][3]
   * - 0
     - 0
     - 256
     - 0
     - 0
   * - 1
     - −5
     - 247
     - 17
     - −3
   * - 2
     - −9
     - 236
     - 34
     - −5
   * - 3
     - −12
     - 224
     - 52
     - −8
   * - 4
     - −14
     - 210
     - 70
     - −10
   * - 5
     - −16
     - 195
     - 89
     - −12
   * - 6
     - −16
     - 179
     - 107
     - −14
   * - 7
     - −17
     - 162
     - 126
     - −15
   * - 8
     - −16
     - 144
     - 144
     - −16
   * - 9
     - −15
     - 126
     - 162
     - −17
   * - 10
     - −14
     - 107
     - 179
     - −16
   * - 11
     - −12
     - 89
     - 195
     - −16
   * - 12
     - −10
     - 70
     - 210
     - −14
   * - 13
     - −8
     - 52
     - 224
     - −12
   * - 14
     - −5
     - 34
     - 236
     - −9
   * - 15
     - −3
     - 17
     - 247
     - −5

A failed reader keeps its loops on hold but its samples still pass through the
lane, because the equalizer's two-reader seeds give it zero weight.
