2-D equalizer
=============

The equalizer has three track lanes, T0, T1 and T2. Each lane is a 2-D FIR
over the three readers, followed by a slicer that makes tentative decisions
with decision feedback, an error against the target, decision-directed LMS on
the FIR coefficients, and a noise-variance estimate. Everything runs at four
steps a cycle and never stalls. A word is the four samples of one cycle, lane 0
being the earliest step.

All three lanes run all the time, but only the detected tracks count. These
are T0 in one-track mode, T0 and T1 in two-track mode, and all three in
three-track mode (``i_seq.mode`` of the word). A lane that is not detected
drives zeros on ``o_eq_sample``, ``o_eq_decision`` and ``o_eq_error`` and does
not adapt or update its statistics.

Ports
-----

=====================  ===  ===========================================================
Port                   Dir  Meaning
=====================  ===  ===========================================================
``i_clear``            in   Datapath clear, same effect as reset on every register
``i_zone``             in   Zone of the current sector (targets, seeds, shifts)
``i_seq``              in   Sequencer state, describing the word on ``i_fe_sample``
``i_fe_sample``        in   Front-end samples, FE_W bits with FE_FRAC fraction bits
``i_fe_valid``         in   The word on ``i_fe_sample`` exists (low for dropped samples)
``i_hold``             in   Loop hold for the word presented 7 cycles earlier
``i_reader_failed``    in   Failed readers, their samples are treated as zero
``i_fallback``         in   One-cycle pulse, load the two-reader seeds
``o_stream_start``     out  One-cycle request for the K bit stream
``o_stream_slot``      out  Sector slot of the request
``o_stream_step``      out  Internal step of the first K bit requested
``i_stream_bits``      in   Four K bits a cycle, lane 0 the earliest step
``o_eq_sample``        out  Equalized sample z, EQ_W bits with EQ_FRAC fraction bits
``o_eq_decision``      out  Tentative decision a, always the slicer's own
``o_eq_error``         out  Error e = z - d, EQ_W bits with EQ_FRAC fraction bits
``o_eq_valid``         out  The output word exists
``o_var``              out  Noise variance per track, VAR_W bits
``o_mse``              out  Mean-squared error per track, MSE_W bits
=====================  ===  ===========================================================

Timing
------

Every output of the equalizer belongs to the word that was presented on
``i_fe_sample`` exactly 14 cycles earlier. ``o_eq_valid`` is ``i_fe_valid``
delayed by 14 cycles, and while it is low ``o_eq_sample``, ``o_eq_decision`` and
``o_eq_error`` are zero. The word's own ``i_seq`` and ``i_fe_valid`` travel
with it, so every per-word rule below uses the flags that were presented with
that word. The one exception is the hold. The defect monitor gives its verdict
on a front-end word 7 cycles after the word (see :doc:`defect`), so the hold of
the word presented in cycle c is ``i_hold`` of cycle c + 7, and that is the
hold the rules below mean. It is in time, because no update of a word lands
before cycle c + 12. A cycle with ``i_fe_valid`` low carries no word: nothing
in the sample history moves and no update is made.

In the formulas, n is the step of a sample in the order the words arrive, and
x_r[n] is reader r's front-end sample, taken as zero while ``i_reader_failed[r]``
is high in the cycle the word is presented.

FIR
---

Each track t has a coefficient c_t[r][j] per reader r (0 to 2) and tap j (0 to
FIR_TAPS-1), COEF_W bits with COEF_FRAC fraction bits. The equalized sample is

  z_t[n] = sat_EQ( (S + 256) >> 9 ),  S = sum over r and j of c_t[r][j] * x_r[n - j]

Products are 22 bits with 14 fraction bits, and S is the exact sum in 27 bits,
so nothing wraps before the rounding. ``>>`` is an arithmetic shift (floor) and
sat_EQ clamps to -256 to 255. Taps are causal, so firmware places the main tap
near the middle of the seed (j = 3 for seven taps) to get a centred response.

The samples x_r[n - j] reach back two words, so the first two words after reset
or clear see zeros for the missing history. Coefficients used for a word are
those held in the cycle after it is presented (see the LMS latency below).

Slicer and decisions
--------------------

The target of track t has four own taps g_t[1..4] = ``target_own[t][0..3]`` and
three ITI taps h_t[0..2] = ``target_iti[t][0..2]``, TAP_W bits with TAP_FRAC
fraction bits, and an implied main tap of 1. In two- and three-track mode
firmware sets g_t[3] and g_t[4] to zero. With L(a) = 2a - 1, all in units of
1/64:

  O_t[n] = sum over i = 1..4 of g_t[i] * L(a_t[n - i])

  I_t[n] = sum over j = 0..2 of h_t[j] * L(b_t[n - j])

  r_t[n] = 2 z_t[n] - I_t[n]

  a_t[n] = 1 when r_t[n] - O_t[n] >= 0, else 0

The track below, b_t, is K for T0 and the loop decisions a'_0 for T1 and a'_1
for T2 (see the known pattern below). A tie slices to 1. After reset or clear
every history bit is 0. All sums are exact.

For T0, K enters I_0 only for words in which K is in use (see the neighbor
stream). In any other word, T0's slicer uses I_0 = 0, that is, K is left out.

Four decisions a cycle fit because the slicer compares r_t against all 16
values of O_t (one per combination of the four previous bits) a cycle ahead, and
the decision cycle only chains four 2-to-1 selections. This is only how the
hardware gets there, and the result is exactly the formula above.

T1 is sliced two cycles after T0 and T2 two cycles after T1, so each uses the
registered decisions of the track below. The outputs are realigned, so all
three tracks of a word leave together.

Known pattern on the preamble
-----------------------------

``o_eq_decision`` always carries the sliced decisions a_t[n], because the sync
unit searches them for the preamble and the mark. Inside the equalizer a second
set, the loop decisions a'_t[n], replaces the sliced bits by the 2T pattern
while the preamble runs cleanly. The loop decisions are what the error, the own
history and the track above use. ``i_seq.preamble`` marks a phase of the
sequencer that ends only when the sync pulse is out, so it also covers the mark
and the first data words. We therefore stop substituting as soon as the sliced
bits stop looking like the pattern.

The pattern has a period of four steps, so it is the same four bits in every
word. The first preamble word is a valid word with ``preamble`` high whose
previous valid word had it low. T0's sliced lanes 0 and 1 of that word, p0 and
p1, fix the pattern word (p0, p1, not p0, not p1) for lanes 0 to 3. For
example, sliced lanes 0 and 1 of 1 and 0 give 1, 0, 0, 1.

A valid preamble word of T0 is substituted when it is the first preamble word
or the previous valid word was substituted, and its four sliced bits equal the
pattern word. A substituted word has a'_0 = the pattern word, any other word has
a'_0 = a_0, so T0's loop decisions always equal its sliced bits. Once a word
fails, no later word is substituted until the next first preamble word, so the
first slicer error or the mark ends the run. T1 and T2 follow T0 word by word:
when T0's word was substituted, their loop decisions are T0's loop decisions of
the same word, otherwise their own sliced bits.

We do not correct a word that misses the pattern in one lane. The word that
holds the first bits of the mark often differs from the pattern in one lane,
and feeding the pattern back from it put two errors into a clean mark, more
than the usual tolerance of one. On T0 the substitution therefore changes only
the error (K is the pattern) and which words update the variance.

Within a word the slicer chains its own sliced bits from lane to lane, as in
the formulas above. Across words, the history a_t[n - i] for i beyond the word
is the loop decisions. While T0's word is substituted, T0's error also uses K =
the pattern (lane l of K is the pattern bit of lane l, and the history before
lane 0 is the pattern too), because the tracks of a band are bit-aligned and K
carries the same preamble.

Error
-----

  d_t[n] = 64 L(a'_t[n]) + O'_t[n] + I'_t[n]

  e_t[n] = sat_EQ( (2 z_t[n] - d_t[n] + 1) >> 1 )

O'_t is O_t taken over the loop decisions a'_t[n - 1] to a'_t[n - 4]. I'_t
equals I_t, except on T0's substituted words, where K is the pattern and is
always included. The error e is in EQ_W bits with EQ_FRAC fraction bits,
rounded half up.

LMS
---

Each track updates all its coefficients once a cycle, from lane 0 of the word
only. The coefficients are held in 22-bit accumulators A_t[r][j] with 19
fraction bits (COEF_W plus 10 bits). The FIR uses c = A >> 10 (floor). With
s = ``i_zone.lms_shift``:

  p = e_t[n] * x_r[n - j]  (19 bits, 10 fraction bits)

  delta = ((p << 9) + R) >> s,  R = 2^(s-1) for s > 0, R = 0 for s = 0

  A_t[r][j] = clamp(A_t[r][j] - delta, -2^21, 2^21 - 1)

Here n is the step of lane 0 and x_r[n - j] the same samples the FIR used. The
shift s is taken from ``i_zone`` in cycle c + 11 + 2t for the word presented in
cycle c, and ``var_shift`` below in cycle c + 12 + 2t.

An update is made for a word when all of these hold for that word:

* the word is valid, ``i_seq.active`` is high and ``i_seq.preamble`` is low,
* the word's hold (``i_hold`` in cycle c + 7) is low,
* the track is detected in the word's mode,
* for T0 only, K is in use for the word,
* no seed load happened after the cycle the word was presented, up to and
  including the cycle its update is due. The word presented in the load cycle
  itself does update.

The 2T preamble is a single tone, so adapting on it would let the coefficients
drift along directions the tone does not see. LMS therefore pauses from the
preamble's detection to the sync pulse, while ``i_seq.preamble`` is high.
Before the detection T1 and T2 adapt, on the preamble and on whatever the read
gate covers ahead of it, and T0 adapts only once K is in use. A failed
reader's samples are zero, so its coefficients stay where the seed put them.

The error of the word presented in cycle c changes the coefficients used by the
word presented in cycle c + 12 for T0, c + 14 for T1 and c + 16 for T2. A word
presented in between still uses the older coefficients.

Seeds
-----

Seeds are loaded into every track's accumulators as A = seed << 10 from
``i_zone.seed[set][t][r][j]`` (taps j below FIR_TAPS):

* at sector start, the cycle in which ``i_seq.active`` is high and was low in
  the previous cycle, with set = ``i_seq.seed_set``;
* on ``i_fallback``, with set = 1 + the index of the lowest reader set in
  ``i_reader_failed`` in that cycle. A fallback in the sector-start cycle wins.

The word presented in the load cycle is the first one to use the seeds, and its
own update counts. Updates from words presented before the load are dropped,
including one that would have landed in the load cycle itself. The targets of ``i_zone`` are captured in the sector-start
cycle, and every word uses the targets of the last sector start at or before
the cycle it was presented in (zero targets before the first one).

Misfit of the zone design
-------------------------

Firmware designs a zone's targets and seeds at the zone's SNR (equations 6 to
8 of the shingled-recording study), so the FIR trades noise enhancement
against misfit to the target, and some misfit remains on a noiseless sector.
In two-track mode T1 gets the most, because its reader also sees T2, which is
neither detected nor known, and the third reader that cancels part of T2
brings in T3. In the testbench's two-track zone, designed at 20 dB, T1's misfit
is 0.082 of a squared level against 0.067 on T0. About half of it is T1's own
track, where the design shrinks the response below the target, and about 40 %
comes from T2 and T3. In the worst case over the data around it, a single T1
bit error then has only about a quarter of its half distance left, against
two thirds for T0. Little is therefore left for what the loops add, which is
why the AGC must track data slowly (see :doc:`frontend`).

Neighbor stream
---------------

The equalizer asks the AXI unit for K bits only in a sector that may use them.
When the word carrying ``i_seq.sync_pulse`` also has ``i_seq.nbr_use`` high, the
equalizer asserts ``o_stream_start`` in the next cycle with ``o_stream_slot`` =
``i_seq.slot`` and

  ``o_stream_step`` = s_sync + 4 (L_S - 4)

where s_sync is ``i_seq.step`` of the sync-pulse word and L_S = 6 the stream
latency of the AXI manager (``i_stream_bits`` carries steps ``o_stream_step`` +
4k to + 4k + 3 in cycle t + 6 + k for a start in cycle t). This lines the
stream up lane for lane with T0's slicer. The first streamed word only fills
the two bits of K history, and K is in use from the next word on, whose lane 0
is step s_sync + 4 (L_S - 3), that is s_sync + 12. ``o_stream_slot`` and
``o_stream_step`` hold their values until the next request.

K is in use for a word when the word is valid with ``i_seq.data`` and
``i_seq.nbr_use`` high, its lane 0 is at or past step s_sync + 4 (L_S - 3),
and every word presented between the sync-pulse word and it was valid. A
sector whose sync word has ``nbr_use`` low never starts the stream, and T0 then
holds its LMS, variance and MSE for the whole sector outside the substituted
preamble words. The stream state is cleared at every sector start.

For the steps of a neighbor beat that ended with an error response,
``i_stream_bits`` carries the stored RDATA bits, and T0's slicer, error, LMS
and variance use them as K like any other bits.

Variance and MSE
----------------

Per track, per word, with e_l the four errors of the word:

  q = ( sum over l of min(e_l^2, 65535) ) >> 2

The variance accumulator V (31 bits, unsigned, with q in its upper 16 bits)
and the variance output are, with s = ``i_zone.var_shift``:

  V = V - (V >> s) + (q << (15 - s))

  ``o_var[t]`` = min(V >> 9, 65535)

q is e^2 in units of 2^-10 of a squared level (a level of 1.0 is 32 LSBs of z),
so ``o_var`` is an exponential average of e^2 in units of 2^-16 of a squared
level, the unit the branch-metric weights expect. It saturates at a variance of
one squared level. V is updated on words that are valid, in an active sector,
not held, and whose track is detected. For T0, K must also be in use, except on
substituted words, which always update. The clean preamble therefore gives the
variance latched at sync. On a clean sector that variance is far below the
error on data, which the zone's floor of each track at sync and the branch
metrics' own floor allow for (see :doc:`bmu`).

The MSE accumulator M has the same form with a fixed shift of 10, and
``o_mse[t]`` = min(M >> 9, 65535), in the same unit. M is cleared in
the sector-start cycle (an update due in that cycle is dropped) and updated
only on words with ``i_seq.data`` high under the same conditions as V. Note
that M starts from zero, so on short sectors it reads low.

``o_var`` and ``o_mse`` in cycle c include every word presented up to cycle
c - 13 - 2t for track t.

Variance of a newly detected track
----------------------------------

A track that was not detected in the previous sector has not updated its V
since it last was, which after a reset is never. If its V simply carried on, a
two-track sector after a one-track one would latch a T1 variance at sync made
of a few preamble words only (about a tenth of T0's in a noiseless one-, two-,
one-track sequence), and the first pass would weigh T1 far too heavily.

So in the sector-start cycle, a track t of 1 or 2 that is detected in the new
sector's mode (``i_seq.mode`` of that cycle) and was not detected at the
previous sector start takes T0's V as it is held in that cycle, that is,
before any update of T0 at the end of the cycle. The seed replaces an update
of track t that is due in the same cycle. T0 is detected in every mode and is
never seeded. After reset or clear only T0 counts as detected, so the first
two-track sector seeds T1 from T0 as well. For example, in a one-, two-,
three-track sequence T1 is seeded at the second sector start and T2 at the
third, both from T0.

Nothing else of a lane needs seeding. Every lane loads its FIR seeds and
captures its targets at every sector start, M is cleared there, and the
slicer histories run on every valid word whether the track is detected or not.

Reset and clear
---------------

Reset and ``i_clear`` set every coefficient, history bit, pattern word,
accumulator and pipeline valid bit to zero, so the outputs are zero and
``o_eq_valid`` is low for 14 cycles.

Assertions
----------

The equalizer checks that coefficients change only on a load or an enabled
update and move the way the update points, that the pattern word is a 2T
rotation within one lane of the sliced word when substituted, that substitution
happens only on preamble words, that idle or invalid tracks drive zeros, that
``o_stream_start`` is a single-cycle pulse, that the three lanes stay aligned,
that ``i_fallback`` never arrives with no reader failed, that T0 is never
seeded, and that a seeded track's V equals T0's V of the seed cycle.
