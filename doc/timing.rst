Timing recovery
===============

The timing loop is a decision-directed second-order loop. A Mueller-Muller phase
detector works on T0's equalizer error and decisions, a proportional path
moves the sampling phase and an integral path sets the sampling frequency. Both
go to the AFE as codes. At the start of each sector the loop measures the phase
of the 2T preamble on the front-end samples and jumps straight to it (zero-phase
start) before it begins to track. The first sector after reset or clear also
measures the frequency offset on its preamble, and loads it into the integral
path if its data are read without K.

Ports
-----

=====================  ===  ==========================================================
Port                   Dir  Meaning
=====================  ===  ==========================================================
``i_clear``            in   Datapath clear, same effect as reset
``i_zone``             in   Loop gains and loss-of-lock settings of the sector
``i_seq``              in   Sequencer state, aligned with ``i_fe_sample``
``i_hold``             in   Loop hold for the front-end word of 7 cycles earlier
``i_servo_gate``       in   Servo gate of the block port, aligned with ``i_adc_sample``
``i_fe_sample``        in   Front-end samples, used only by the zero-phase start
``i_fe_valid``         in   The front-end word exists
``i_eq_error``         in   Equalizer error, only T0 is used
``i_eq_decision``      in   Tentative decisions, only T0 is used
``i_eq_valid``         in   The equalized word exists
``o_afe_phase``        out  Phase code, PHASE_W bits, 1/64 bit, modulo 64
``o_afe_freq``         out  Frequency code, FREQ_W bits, two's complement
``o_lock_lost``        out  Loss of lock, high from the trip while the loop tracks
=====================  ===  ==========================================================

AFE contract
------------

The AFE keeps a sampling position P in bits on the media, growing with time, so
that a larger position means a later sample. It applies the codes that were on
``o_afe_phase`` and ``o_afe_freq`` in cycle c to the ADC word it presents on
``i_adc_sample`` in cycle c + 2. For the word of cycle k, with phase code
phi_k and frequency code f_k taken this way, the four samples lie at

  P_k + i (1 + f_k 2^-18),  i = 0 to 3 (lane i)

  P_k+1 = P_k + 4 (1 + f_k 2^-18) + w(phi_k+1 - phi_k) / 64

where w() maps a code difference modulo 64 into -32 to 31. A phase code that
wraps from 63 to 0 is therefore a step of +1/64 bit, not a jump back. One LSB of
the frequency code is 2^-18 bit a sample (about 3.8 ppm), so the code covers
about +-1,950 ppm.

Phase detector
--------------

The detector is Mueller-Muller on ideal target values rather than on bit
levels. With bit levels, a target whose first own tap is not zero gives the
detector a bias at the right phase, which the LMS then fights. So we rebuild
T0's ideal value from its decisions and own taps (g_1..g_4 =
``i_zone.target_own[0][0..3]``, 1/64 units, main tap 1):

  u_k = 64 (2 a_k - 1) + sum over i = 1..4 of g_i (2 a_(k-i) - 1)

For T0's values v_l and decisions a_l of lanes l = 0 to 3, with lane -1
meaning lane 3 of the previous valid word,

  pe = ( sum over l = 0..3 of ( v_l u_(l-1) - v_(l-1) u_l ) + 32 ) >> 6

On a data word of a sector read with K (``i_seq.data`` and ``i_seq.nbr_use``
high, both taken from cycle e - 14 like the flags of the loop update below),
v is T0's equalizer error, lane -1 included. On every other word v is T0's
equalized sample, again lane -1 included.

The error is the sample less half of T0's ideal value with K's ITI, once K is
in use (see :doc:`equalizer`). The own part of the ideal value cancels in the
sum, so the error gives the detector the same gain as the sample, but without
K's ITI. Those bits are independent of T0's and add no bias, yet they make up
most of the detector noise on a clean sector. In the model's closed loop, a
noiseless two-track 4 KB sector at -300 ppm read with K had a phase error of up
to 0.26 bit and a frequency code that wandered by 6.1 codes (standard
deviation over the last 4,096 cycles) with the sample in the sum, and lost two
T1 bits where the moving phase met a large misfit of the FIR. With the error
the figures are 0.11 bit and 1.8 codes, without a bit error. A word read
without K gains nothing from the error, which then holds K's ITI as well.
Such words keep the sample, and on data words read without K some lanes are
left out of the sum (see the section on words read without K below).

The products and their sum are exact (the sum fits 22 bits), and pe is 16 bits
in units of 2^-5 of a squared level (a level of 1.0 is 32 LSBs of z). The decision history is zero after reset
or clear and moves only on valid words. A positive pe means the sampling is
early. The decisions are the slicer's own (``o_eq_decision``), also during the
preamble. The ideal-value table is rebuilt from ``i_zone`` every cycle and used
one cycle later, and ``i_zone`` is stable over a sector.

Loop filter
-----------

The phase accumulator PA has 12 bits, six of them below the phase code, and
wraps modulo 2^12. The frequency accumulator FA has 18 bits with eight fraction
bits below the frequency code and clamps to -2^17 to 2^17 - 1. With kp and ki
the shifts of the word (``timing_kp_shift`` and ``timing_ki_shift``, raised on
words read without K as described below), and round(v, s) =
(v + 2^(s-1)) >> s for s > 0 and v for s = 0 (arithmetic shift):

  P = clamp( round(pe, kp), -1023, 1023 )

  I = round(pe << 4, ki)

  PA = PA + P (modulo 2^12)

  FA = clamp( FA + I, -131072, 131071 )

  ``o_afe_phase`` = PA >> 6,  ``o_afe_freq`` = FA >> 8

FA can also take the preamble's frequency estimate once after each reset or
clear (see the section on the frequency estimate below). The clamp on P keeps a single step below 16 phase codes, so the AFE never
mistakes a step for a wrap. The four extra bits of I keep the integral path from
stalling on small phase errors, since round(pe, ki) alone would drop every pe
smaller in magnitude than 2^(ki-1). The integral path reaches the sampling phase only
through the AFE's own integration of the frequency code.

A loop update is made for an equalized word in cycle e when the word is valid,
the loop is tracking in cycle e and still tracking in cycle e + 5, and these
delayed inputs show no hold, no servo gate and an active sector: ``i_hold`` of
cycle e - 7, ``i_seq.active`` of cycle e - 14 and ``i_servo_gate`` of cycle
e - 21. Eq word e is front-end word e - 14, and the defect monitor gives its
verdict on front-end word f in cycle f + 7 (see :doc:`defect`), so all three
flags belong to the same samples. With the hold of cycle e - 14 instead, the
loop kept updating on the first seven words of an asperity.

Words read without K
--------------------

T0's decisions are only as good as the ITI that its slicer can take off, and
that ITI comes from K. In a sector read without K (``i_seq.nbr_use`` low after
the mark, because the fetch was off, failed or not complete at sync) the slicer
leaves K's ITI in, and T0's LMS holds, so the FIR keeps its seed for the whole
sector. On the noiseless sectors of the closed-loop test the seed gives T0 a
main tap of about 50/64 instead of 1 (the own and ITI taps match the target),
and with up to 47/64 of K's ITI on top, 9.4 % of T0's decisions are wrong at
the right phase and 13.7 % at 0.2 bit early.

Wrong decisions bias the detector, not just add noise. A wrong a_k enters u_k
and, through g_1, u_(k+1), and the sample it is paired with is the one that
caused the error, so the products no longer cancel the way they do for right
decisions. The table gives the mean pe over the data of a noiseless one-track
sector of 8,192 bits (seed 2) with the loop open and the samples at a fixed
offset from the bit centres, on the open-loop set-up of
``test_detector_without_k_at_offset`` (``dv/tests/test_timing.py``, run by
``make test-long``). The last column is with the residual limit described
below. The test itself runs the two rows at 0.2 bit of that column, and on
this release's model it gave +5.45 and −5.39. We ran the other offsets and
the two columns without the limit by hand on the same set-up and this
release's model, with the limit set out of reach. For the column of right
decisions the detector was given T0's written bits in place of the slicer's
decisions.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Sampling offset (bit)
     - Right decisions, no limit
     - Slicer decisions, no limit
     - Slicer decisions, with limit
   * - −0.3 (early)
     - +63.7
     - +2.0
     - +4.3
   * - −0.2
     - +43.8
     - −1.0
     - +5.5
   * - −0.1
     - +23.4
     - −0.8
     - +3.6
   * - 0
     - +2.9
     - +1.3
     - −1.3
   * - +0.1
     - −17.8
     - −5.7
     - −3.6
   * - +0.2
     - −38.3
     - −15.3
     - −5.4
   * - +0.3 (late)
     - −58.1
     - −19.8
     - −5.7

With the slicer's decisions the detector is dead from 0.2 bit early to the
right phase and negative on average, so the loop drifts early until it slips
a bit, and the integral path takes up the average with every slip. That is the steady walk of the frequency code to −50 and −39 codes that
these sectors showed. In a further hand run on the same set-up we took K's
ITI, formed from K's written bits, out of T0's sample and kept the slicer's
decisions, without the limit. The early side stayed weak (+10.6 at 0.3 bit early against +63.7 with
right decisions), so the decisions are the cause rather than the ITI in the
sample.

We therefore leave untrusted lanes out of pe. On a data word read without K
(``i_seq.data`` high and ``i_seq.nbr_use`` low, both taken from cycle e − 14
like the active flag), a lane l of T0, lane −1 included, is trusted when

  | 2 v_l − u_l | <= 48

with v the equalized sample and u the ideal value of the detector. The limit is
three quarters of a level. For a right decision the gap is K's ITI (at most
47) and the FIR misfit, and for a wrong one it is mostly more than a level. The
term of lane l in pe counts only when lanes l and l − 1 are both trusted, and
is zero otherwise. Every other word uses all four terms. The residuals are
taken in cycle e + 1 and the trust flags are registered next to the products,
so the pipeline keeps its length. The test above checks that pe points back to
the bit centre at 0.2 bit either side (+5.5 and −5.4 with the limit, −1.0 and
−15.3 without).

On those words the loop also uses kp + 1 and ki + 2, half the bandwidth with
the same damping, because T0's decisions are still noisy and the limit lowers
the detector gain to under half of that with K. Every other word keeps the
zone's shifts. We chose the steps in hand runs of the closed-loop harness
below. With kp + 2 and ki + 4 (a quarter of the bandwidth) a first one-track
sector read without K could not take up what the preamble's frequency estimate
had left over. It slipped at −50 ppm and reached 0.35 bit at −150 ppm. With the
zone's shifts it held, but the phase error of 4 KB sectors at 0 ppm rose to
0.15 to 0.21 bit.

The closed-loop test of the model (``test_closed_loop_4k_without_k`` in
``dv/tests/test_timing.py``, run by ``make test-long``) reads six noiseless
4 KB sectors without K in the three modes and requires the phase error to stay
below 0.25 bit and the frequency code within 32 codes of zero. All six pass.
The test prints these figures with ``-s``:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Sector
     - Largest phase error (bit)
     - Frequency code
   * - One track, seed 1
     - 0.114
     - −8 to 7
   * - One track, seed 2
     - 0.097
     - −7 to 3
   * - Two tracks, seed 1
     - 0.123
     - −7 to 7
   * - Two tracks, seed 2
     - 0.090
     - −7 to 4
   * - Two tracks, seed 3
     - 0.135
     - −8 to 4
   * - Three tracks, seed 4
     - 0.121
     - −7 to 3

These are first sectors after reset, so their frequency code starts from the
preamble's estimate, which is close to zero here. With kp + 2 and ki + 4 and no
estimate the same six sectors stayed within 0.074 to 0.111 bit. Before the
limit, seed 2 slipped in one and two tracks.

The lower gains make a slow frequency path, so a first sector after reset read
without K relies on the preamble's frequency estimate for most of the offset.
The closed-loop test ``test_first_sector_without_k_at_offset``
(``dv/tests/test_timing_first_sector.py``, run by ``make test-long``, figures
printed with ``-s``) reads a noiseless first sector of 8,192 bits without K
and requires the phase error to stay below 0.25 bit and the mean frequency
code over the last 512 cycles to come within 8 codes of the offset's code.
All 14 runs pass:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Sector
     - Offset's code
     - Code 16 cycles after the mark
     - Mean code, last 512 cycles
     - Largest phase error (bit)
   * - One track, seed 1, +300 ppm
     - −78.6
     - −84
     - −77.8
     - 0.123
   * - One track, seed 1, −300 ppm
     - 78.6
     - 72
     - 81.7
     - 0.120
   * - One track, seed 2, +300 ppm
     - −78.6
     - −84
     - −81.5
     - 0.097
   * - One track, seed 2, −300 ppm
     - 78.6
     - 66
     - 76.8
     - 0.170
   * - Two tracks, seed 1, +300 ppm
     - −78.6
     - −84
     - −77.2
     - 0.124
   * - Two tracks, seed 1, −300 ppm
     - 78.6
     - 72
     - 80.2
     - 0.111
   * - Three tracks, seed 4, +300 ppm
     - −78.6
     - −82
     - −79.6
     - 0.116
   * - Three tracks, seed 4, −300 ppm
     - 78.6
     - 73
     - 79.2
     - 0.103
   * - One track, seed 1, +150 ppm
     - −39.3
     - −51
     - −37.4
     - 0.125
   * - One track, seed 1, −150 ppm
     - 39.3
     - 64
     - 44.2
     - 0.158
   * - One track, seed 1, +100 ppm
     - −26.2
     - −10
     - −22.5
     - 0.145
   * - One track, seed 1, −100 ppm
     - 26.2
     - 36
     - 28.0
     - 0.138
   * - One track, seed 1, +50 ppm
     - −13.1
     - −4
     - −11.1
     - 0.132
   * - One track, seed 1, −50 ppm
     - 13.1
     - 44
     - 17.9
     - 0.226

The estimate is loaded when the data start, a few cycles after the mark. The
sector at −50 ppm is the closest to the limit, because its estimate is 31 codes
(about 120 ppm) off. Before the estimate, all four one-track runs at
±300 ppm slipped. Sectors after the first keep the frequency the loop has
found, whether they are read with K or not.

Frequency settling
------------------

While K is in use the loop is overdamped with the zone's shifts, so a frequency
offset is taken up by the integral path with a single time constant of about
Kp/Ki = 2^(ki − kp + 8) cycles, set by the loop filter alone. For kp = 1 and
ki = 2 that is 512 cycles (2,048 bits). The code of an offset of p ppm is
−p 2^18 10^-6, so −79 at +300 ppm. Without K the shifts of the data words are
raised as above, and the time constant is twice as long. A first sector read
without K starts its data from the preamble's frequency estimate, so the loop
only has to take up what the estimate left over.

Every update moves FA by a multiple of pe, so the settled code is not still
but wanders by several codes around the offset's code. We therefore judge
settling by the mean code over the last 512 cycles of a sector rather than by
a single reading.

The closed-loop test of the model (``test_closed_loop_frequency_settling`` in
``dv/tests/test_timing.py``, run by ``make test-long``, figures printed with
``-s``) gives, for noiseless first one-track sectors of 8,192 bits read with
K and kp = 1 and ki = 2:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Quantity
     - +300 ppm, 2 runs
     - −300 ppm, 2 runs
   * - Cycles from the first update to 63 % of the offset's code
     - 472 and 469
     - 441 and 487
   * - Cycles from the first update to 90 % of the offset's code
     - 1,005 and 841
     - 1,183 and 1,138
   * - Standard deviation of the code over the last 1,024 cycles
     - 3.2 and 3.6 codes
     - 2.7 and 2.9 codes
   * - Largest distance from the offset's code, last 1,024 cycles
     - 8 and 9 codes
     - 13 and 12 codes
   * - Mean of the code over the last 512 cycles
     - −79.8 and −80.8 (offset's code −78.6)
     - 73.6 and 74.5 (offset's code 78.6)
   * - Largest phase error from the mark to the end of the sector
     - 0.11 and 0.12 bit
     - 0.12 and 0.18 bit

The measured time constant is a little below 512 cycles because the two poles
of the loop are not far apart.

Pipeline and latency
--------------------

For the equalized word on ``i_eq_error`` in cycle e, the ideal values are
registered in cycle e + 1, the eight products in e + 2, the four lane terms in
e + 3, pe in e + 4, P and I in e + 5, and the accumulators take the update at the
end of e + 5, so the new codes are on the ports in cycle e + 6. With the AFE's
two cycles, the front end's seven (from ``i_adc_sample`` to ``i_fe_sample``) and
the equalizer's 14, a code first on the ports in cycle c reaches
``i_eq_error`` in cycle c + 23, and the loop acts on it in the codes of cycle
c + 29. We call D_LOOP = 23 the loop latency.

Zero-phase start
----------------

The start is triggered in a cycle y where ``i_seq.preamble`` is high with
``i_seq.active``, and ``preamble`` was low in the previous cycle. This is
cycle d + 4 for the preamble detected in eq word d (see :doc:`sync`). Any
trigger, also one during tracking, restarts the sequence below.

Measure. We measure the phase on the preamble the detector has already seen,
not on words that come after the detection, so the jump lands as early as the
sequencer allows. The measured words are the front-end words presented in
cycles y − 25 to y − 18, which are eq words d − 7 to d, the words whose
checked steps set off the detection. For each front-end word the readers
are summed per lane, y_l = x_0,l + x_1,l + x_2,l, and the word contributes

  s = y_0 − y_2,  c = y_1 − y_3

A word with ``i_fe_valid`` low, or presented in or before the cycle of the
last reset or clear, contributes zero. S and C are the sums of s and c over
the eight measured words, wrapped to 16 bits. A 2T pattern read back is close
to a sinusoid of period four bits, so y_l = A sin(pi l / 2 + theta) and (C, S)
points at theta.

The hardware keeps a sliding eight-word sum and runs the fold and the CORDIC
below in every cycle, with the result delayed so that the jump for words
y − 25 to y − 18 is ready in cycle y. About 740 flops hold the word history,
the pipeline and the delay. The jump needs no sector state, and no word after
the trigger is measured for it.

Fold. A multiple of 90 degrees is removed to bring (C, S) into the first
quadrant, which does not change theta modulo 90 degrees:

=========================  ==========
Case                       (x, y)
=========================  ==========
C > 0 and S >= 0           (C, S)
C <= 0 and S > 0           (S, −C)
C < 0 and S <= 0           (−C, −S)
C >= 0 and S < 0           (−S, C)
C = 0 and S = 0            (0, 0)
=========================  ==========

Angle. Eight CORDIC vectoring steps, k = 0 to 7, on 18-bit x and y (wrapping)
with the angle Z (starting at 0) in units of 1/4096 turn:

  if y >= 0:  x, y, Z = x + (y >> k), y − (x >> k), Z + T_k

  else:       x, y, Z = x − (y >> k), y + (x >> k), Z − T_k

with T = 512, 302, 160, 81, 41, 20, 10, 5 and both new values computed from the
old ones. Then theta = (Z + 8) >> 4 in units of 1/256 turn, where 64 units are
90 degrees and also one bit of sampling position.

Jump. We aim at the sampling phase of the 2T pattern in which the four samples
are (+v, +v, −v, −v) in some rotation, which is theta = 32 modulo 64. The jump
D is 32 − theta taken modulo 64 into −32 to 31, and the phase accumulator takes
PA + (D << 6) modulo 2^12 at the end of cycle y, so the new phase code is on
``o_afe_phase`` in cycle y + 1. For example, theta = 20 (28 degrees) gives
D = 12, so the sampling moves 12/64 bit later. When an update of the tracking
loop is due at the end of the same cycle (a trigger during tracking), PA takes
both steps.

Settle. Tracking starts in cycle y + 1 + D_LOOP = y + 24, so the first
equalized word that updates the loop was sampled with the new code. The start
itself never changes the frequency accumulator.

Frequency estimate
------------------

After reset or clear FA is zero, whatever the offset of the spindle. A sector
read with K takes up an offset within a few thousand bits (see the section on
frequency settling), but data words read without K run at lower gains and
their decisions are poor until the loop is close, so a first sector read
without K at ±300 ppm used to slip. The preamble is known data, so we measure
the frequency there and load it into FA when the data of a first sector read
without K start. Later sectors keep FA from the sector before, so the estimate
is used at most once after each reset or clear.

Angle. The CORDIC of the zero-phase start runs four more steps (k = 8 to 11)
on the same x and y, and keeps a second angle Z_f, 14 bits wide and wrapping,
in units of 1/65536 turn. Z_f starts at zero after the fold and follows the
same directions as Z:

  if y >= 0:  Z_f = Z_f + F_k,  else  Z_f = Z_f − F_k

with F = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5 for k = 0
to 11. Modulo 2^14, Z_f is the angle modulo 90 degrees, and one unit is
2^-14 bit of sampling position. Z alone, after eight steps, is good to about
1/200 bit, which is too coarse for a phase move of a few hundredths of a bit.

Windows. For the trigger in cycle y, Z_A is Z_f of the front-end words of
cycles y − 31 to y − 24 and Z_B that of the words of cycles y + 1 to y + 8,
each from its own sums S and C as above. The two windows are 32 words (128
bits) apart, and both are sampled before the jump, which first reaches the
front-end word of cycle y + 10. Both lie in the preamble. The first sector
after reset or clear is detected no earlier than eq word x + 25 (see the
section on the preamble length), so window A starts at eq word x + 12 or
later, and window B ends two words before the first word sampled with the
jump, which the preamble budget keeps ahead of the mark. The hardware delays
Z_f by nine cycles so that Z_A is at hand in cycle y, where it is registered.

Load. In cycle y + 24, the first cycle of tracking, the loop takes

  E = Z_A − Z_B, wrapped to 14 bits (−8192 to 8191)

and holds it until the data start. A phase move of E units over 128 bits is
E 2^-14 / 128 bit a bit, which is E × 32 LSBs of FA (2^-26 bit a sample). An E
outside −4096 to 4095 means more than a quarter bit over 128 bits, which is
beyond the range of the code and cannot come from a preamble, so it is not
kept. A later trigger before the data start (a retry of the preamble) takes a
new E in its own first tracking cycle.

In the first cycle after reset or clear in which ``i_seq.data`` rises, the loop
decides. If ``i_seq.nbr_use`` is low, the loop is tracking and a kept E
is held, FA = clamp(FA + (E << 5), −131072, 131071) at the end of that cycle,
so the new code is on ``o_afe_freq`` one cycle later. In every case the
estimate is not used again until reset or clear. When a tracking update falls
in the same cycle, its proportional step is made and E takes the place of its
integral step.

A sector read with K does not load the estimate, because its loop takes up the
offset by itself within a few thousand bits, and an estimate taken on a noisy
preamble can be far off. In a two-track run at 18 dB and 0 ppm
(``test_top_twotrack_noisy_bitexact[18]``, in ``make test``), a version of the
design that loaded the estimate in every first sector set the code to 47, and
the 512-bit sector read with K could not take that out before the next
sector, which then failed its sync. The zero-phase start unit holds about 440
more flops for the estimate (four CORDIC stages, Z_f and its delay) and the
loop 46.

Precision. On a clean preamble the estimate is limited by the ADC's
quantization, not by the CORDIC. In the model's closed loop the preamble spans
only about 16 ADC steps, so one step of a sample near a zero crossing moves the
measured angle by a few hundredths of a bit, and a noiseless preamble gives
every word of a window the same rounding. In the
noiseless closed-loop runs of ``test_first_sector_without_k_at_offset`` (see
the section on words read without K), the code 16 cycles after the mark, which
is the estimate plus the tracking updates up to then, was 3 to 13 codes off at
±300 ppm and up to 31 codes off (about 120 ppm) at smaller offsets. The data
words then take up the rest at their gains.

The estimate comes from two windows of eight words, so after the first sector
the loop's own frequency is the better figure. Its spread on a noisy preamble
has not been measured.

Preamble length
---------------

The block needs a preamble of at least 160 bits (``preamble_len`` >= 160).
The budget below is for a clean preamble, counted in bits from its first bit,
which the read gate marks (eq word x holds bits 0 to 3).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Preamble bit
   * - First step the preamble detector checks (lane 0 of eq word x + 2)
     - 8
   * - Last of the 32 checked steps of the earliest detection (eq word
       d = x + 9)
     - 39
   * - First word the AGC and DC loops update on (``seq.active`` rises in
       cycle x + 4)
     - 76
   * - First sample taken with the new phase code, 4 (d − x + 28)
     - 148
   * - First bit of the mark with the minimum preamble
     - 160

The 12 bits between the jump and the mark allow the detection to come up to
three words late, which is what slicer errors in the preamble cost. At
±300 ppm the sampling drifts by less than 0.05 bit between the measured words
and the jump, so the frequency offset does not add to the budget. The AGC
acquires from bit 76 with the faster shift and has 84 bits before the mark.

The first sector after a reset or a datapath clear is the exception. Its FIR
has no coefficients until the sector loads its seeds in cycle x + 4, so its
sliced bits mean nothing before eq word x + 18, the earliest detection is eq
word x + 25, and the jump lands at bit 212. Such a sector needs a preamble of
at least 256 bits, which leaves 44 bits (11 words) between the earliest jump
and the mark. The margin is wider than for later sectors because the first
sector starts with whatever phase the loop held before, and about 0.4 bit off
the preamble's sliced bits are noisy enough to delay the detection. The
closed-loop test of the model ``test_first_sector_preamble``
(``dv/tests/test_timing_first_sector.py``, run by ``make test-long``, figures
printed with ``-s``) reads a first sector at −300 ppm on the hard mark search
with its first sample 0.4 bit before or after a bit centre, for each of 16
seeds. Every one of the 16 found its mark at the right step at 22 and at
24 dB, with either phase, and with a 224-bit preamble as well as with 256
bits. So these runs do not show that 224 bits are too few. The figures given
here before (the detection up to 12 words late at 22 dB, and with 224 bits one
first sector of 16 missing its mark at 24 dB and two at 22 dB) were measured
before the closed-loop harnesses took new sync sectors every round, and they
did not reproduce. The detection delay has not been measured again. With a
160-bit preamble the sector reads its mark with the phase it had before the
jump, which is only safe when that phase is already close.

Sector spacing
--------------

The sample path needs no gap of its own between sectors beyond what the sync
unit needs to see a new read-gate rise. Read gate must stay high through the
ADC word that holds the 32nd postamble bit and must then be low for at least
one ADC word before the next preamble starts. The loops keep their state
across the gap and the zero-phase start measures only words of the new
preamble, so a longer gap changes nothing. The command queue sets the real
limit: the next command is prepared only after the sequencer has popped the
current one and then takes 160 cycles to load its zone, so two read-gate
rises must be more than 160 cycles (640 bits) apart, plus the time the AXI
manager takes to accept the neighbor fetch (see :doc:`interface`). The exact
figure is the register block's.

Hold and idle
-------------

Outside tracking, and on words that fail the update rule above, PA and FA keep
their values. The loop is idle from reset or clear until the first trigger, and
again from the cycle after the first cycle with ``i_seq.active`` low. The
update due at the end of that first cycle is still made. The loop keeps PA and
FA across sectors, because the spindle speed does not change between them.

Loss of lock
------------

Every update also filters pe into a 16-bit average

  F_pe = F_pe + ((pe - F_pe) >> 4)

which never leaves the range of pe. F_pe takes the update at the end of cycle
e + 4 for the word of cycle e, provided the loop is still tracking then. In the
cycle after each F_pe update, an 8-bit saturating counter counts up when
the magnitude of F_pe is greater than ``lol_threshold`` and is cleared otherwise. When
``lol_count`` is not zero, a flag is set at the end of any cycle in which the
counter holds at least ``lol_count``, and ``o_lock_lost`` is that flag while the
loop tracks. F_pe, the counter and the flag are cleared at the end of every
cycle in which the loop is not tracking, so ``o_lock_lost`` falls with the
loop's idle state (the cycle after the first cycle with ``i_seq.active`` low)
or when a new zero-phase start begins. A ``lol_count`` of zero
disables the check.

Reset and clear
---------------

Reset and ``i_clear`` zero PA, FA, F_pe, the counter and the detector history,
so both codes are zero and the loop is idle. They also clear the flag of the
frequency estimate, so the next sector takes a new one.

Assertions
----------

The loop checks that a single proportional step stays inside plus or minus 1023,
that the phase code moves outside tracking only by the zero-phase jump, that the
frequency code moves only while tracking, that lanes are left out of pe only
on data words read without K, that the sliding sums of the
zero-phase start equal the sums of their eight words, that the fold lands in
the first quadrant, that the settle counter stays in range, that the frequency
estimate is loaded at most once after reset or clear, and that ``o_lock_lost`` is only high while tracking.
