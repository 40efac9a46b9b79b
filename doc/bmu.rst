Branch-metric unit
==================

``sbr_bmu`` holds ten lanes, one in front of each engine. A lane runs the two
contexts of its engine. For each context it fetches the window's samples,
neighbor bits, lower-track decisions and a-priori LLRs, removes the ITI that
lies outside the trellis, and turns every step into the branch metrics of one
``eng_in_t`` word. Beside each step it sends the erasure flag and the clipped
a-priori values it applied (``side_t``) to the LLR lane of the same engine.

Every value a lane produces is a function of the descriptor, the sector
configuration and the data read from the stores. Stalls change when a step
leaves, never what it carries.

Windows and contexts
--------------------

The scheduler starts a window with ``i_issue_valid[lane]``, ``i_issue_ctx`` and
``i_issue_desc``. The context must be idle. The lane latches the descriptor,
and from ``i_sector_cfg[desc.slot]`` the taps and the variances of the tracks
it detects. Setup follows (see below), then the context runs steps
``first_step`` to ``last_step`` in order, one step at a time. ``first_step`` and ``last_step + 1`` must be multiples of 16, which
holds for every window the tiling produces. ``i_clear`` returns both contexts
to idle in the next cycle and drops every outstanding fetch count.

The lower trellis track is ``track_low`` (0, or 1 for an upper window) and the
upper one ``track_low + 1``. A window of sub-detector ``SUB_SINGLE`` runs the
one-track trellis on ``track_low``. Every other sub-detector runs the
two-track trellis.

Step order into the engine
--------------------------

A free-running phase bit alternates every cycle. Context 0 may issue a step
only in phase 0 and context 1 only in phase 1, so each context sends at most
one step every second cycle and the two interleave through the engine's
two-stage loop. A context that is not ready in its phase sends nothing in
that cycle (``valid`` low), and the engine holds that context's state. The
pipeline behind the issue point never stalls.

.. list-table:: ``eng_in_t`` fields as driven by a lane
   :header-rows: 1
   :widths: 15 85

   * - Field
     - Value
   * - ``valid``
     - A step is carried.
   * - ``ctx``
     - The context of the step.
   * - ``pair``
     - The window runs the two-track trellis.
   * - ``start``
     - The step is ``first_step``. The engine starts all states equal.
   * - ``core``
     - ``core_first`` <= step <= ``core_last``.
   * - ``last``
     - The step is ``last_step``.
   * - ``bm[s'][m]``
     - Branch metric into state ``s'`` with dropped symbol ``m``. Entries with
       ``m`` = 2 or 3 are zero in one-track windows.

Data fetch
----------

Each context owns one requester on each of the four read ports. The
requester index is ``2 * lane + ctx``. A request names a 16-step word (word
``w`` holds steps ``16w`` to ``16w + 15``, internal numbering) and is
accepted when ``valid`` and ``ready`` are both high. Responses come back in
order through the provider's own FIFO, the lane reads the head
(``rdata_valid``, ``rdata``) and pops it with ``rdata_pop`` once it has used
the word's last step. A context has at most four words requested and not yet
popped on each port.

.. list-table:: Words fetched for one window
   :header-rows: 1
   :widths: 16 28 56

   * - Port
     - Words
     - Request rule
   * - ``buf_rd``
     - ``first_step/16`` to ``last_step/16``
     - Word ``w`` is requested once ``16(w+1) <= i_buf_written[slot]`` (see
       aborted sectors below for a partial last word).
   * - ``nbr_rd``
     - ``first_step/16 - 1`` to ``last_step/16``, only when ``iti`` is
       ``ITI_KNOWN``
     - Word ``w`` is requested once ``16(w+1) <= i_nbr_written[slot]``, or at
       once when ``16w >= STEP_BIAS + data_len`` (edge bits loaded at sync).
   * - ``dec_rd``
     - ``first_step/16 - 1`` to ``last_step/16``, only when ``iti`` is
       ``ITI_DECIDED``
     - Requested in order. The decision store answers a word only once all its
       bits are written.
   * - ``apr_rd``
     - Data words (``STEP_BIAS/16`` <= ``w`` < ``(STEP_BIAS + data_len)/16``)
       of the window, only when ``apriori`` is set
     - Requested in order with ``o_apr_rd_track = track_low``. The ring
       answers a word only once it is in the ring.

The bounds ``i_buf_written[slot]`` and ``i_nbr_written[slot]`` are internal
step indices (every step below the bound is in the store). A word is never
requested before its bound covers it, so stale data of an earlier sector in
the same slot can't be read. The first neighbor and decision word lies below
the window and only supplies the two bits before ``first_step``.

A step is ready when the head words it needs are present: its sample word,
its neighbor or decision word (the bits of the two steps before it come from
the previous word, which the lane keeps when it pops it) and, for a data step
of a window with ``apriori`` set, its a-priori word. Until then the context
waits. This is how a late neighbor fetch, a first-pass window that catches
up with the write position, or an upper window waiting for lower decisions
stalls rather than using stale data.

Aborted sectors
^^^^^^^^^^^^^^^

Once ``i_sector_cfg[slot].aborted`` is set, every step at or past
``end_step`` is treated as erased. No word ``w`` with ``16w >= end_step`` is
requested on any port, and such a step never waits for data and gets no
a-priori cost. A word that was requested before the abort, or that holds steps
on both sides of ``end_step``, is still read and popped. Such a partial last
word is requested once ``aborted`` is set even though ``i_buf_written[slot]``
does not cover all of it (the buffer reads its missing steps as zero, and
they are erased anyway).

Arithmetic of one step
----------------------

Samples are ``EQ_W`` = 9 bits with ``EQ_FRAC`` = 5 (a level of 1.0 is 32
LSBs), and taps are ``TAP_W`` = 8 bits with ``TAP_FRAC`` = 6 (1.0 is 64). We
keep the residuals and ideal values in tap units, 1/64, by doubling the
sample, so both are exact until they are scaled. A bit ``b`` enters every sum as its written level
``x(b) = 2b - 1``, so a tap is added for a 1 and subtracted for a 0.

The taps of track ``t`` are ``h[t][j] = target_own[t][j-1]`` for delays
``j`` = 1 to 4 (the delay-0 tap is 1.0 and is not stored) and
``g[t][j] = target_iti[t][j]`` for delays 0 to 2 on the track below. The
one-track trellis uses ``h[t][1..4]``, the two-track trellis ``h[t][1..2]``.

Causal ITI
^^^^^^^^^^

The ITI of the track below the lower trellis track is subtracted before the
distance. With ``z`` the neighbor bits (``ITI_KNOWN``) or the decided T0 bits
(``ITI_DECIDED``) and ``g = g[track_low]``,

.. math::

   \mathrm{iti}_k = \sum_{j=0}^{2} g_j \, x(z_{k-j})

with a term left out when its neighbor bit carries the ``error`` flag of an
error response. With ``ITI_NONE`` the sum is zero. The sum is formed with
adders and negation only and fits 10 bits. The lower-track residual is
``r0 = 2 * sample[track_low][k] - iti`` and the upper-track residual is
``r1 = 2 * sample[track_low + 1][k]`` (11 bits signed each).

Ideal values
^^^^^^^^^^^^

In a one-track window the ideal value of the five bits
``v = {a[k], a[k-1], a[k-2], a[k-3], a[k-4]}`` is

.. math::

   I_A(v) = 64\,x(a_k) + \sum_{j=1}^{4} h_j \, x(a_{k-j})

with ``h = h[track_low]``, 32 values. In a two-track window the lower track's
ideal value depends on ``u = {b0[k], b0[k-1], b0[k-2]}`` and the upper track's
on ``v = {b1[k], b1[k-1], b1[k-2], b0[k], b0[k-1], b0[k-2]}``:

.. math::

   I_B(u) = 64\,x(b0_k) + h_1 x(b0_{k-1}) + h_2 x(b0_{k-2})

   I_A(v) = 64\,x(b1_k) + h'_1 x(b1_{k-1}) + h'_2 x(b1_{k-2})
            + \sum_{j=0}^{2} g'_j \, x(b0_{k-j})

with ``h = h[track_low]``, ``h' = h[track_low + 1]`` and
``g' = g[track_low + 1]``, so 8 plus 64 values. Every ideal value fits 11
bits signed. The lane never forms these sums per step. It multiplies them by
the track's scale once per window and keeps the products in small tables, as
described next.

Scale
^^^^^

The noise variance of a track enters as a scale that multiplies both the
residual and the ideal values, so the square of their difference is already
the weighted distance and no branch needs a multiplier of its own. The scale
``S`` (10 bits unsigned, 8 of them fraction) of track ``t`` is looked up once
at setup from its variance ``V``, which is ``var_sync[t]`` for a
``PASS_FIRST`` window and ``var_end[t]`` for any later pass. ``V`` is the
noise variance in units of 2^-16 of a squared level (64 times the variance in
squared sample LSBs). Let ``Vc = max(V, 2048)``, ``n`` the position of the
leading one of ``Vc`` and ``k = floor(n/2)`` (5 to 7). The index
``j = floor(Vc / 2^(2k-5))`` then lies in 32 to 127, and

.. math::

   R(j) = \lfloor 2^{15} / \sqrt{j + 1/2} + 1/2 \rfloor, \qquad
   S = \lfloor (R(j) + 2^{k-3}) / 2^{k-2} \rfloor

``R`` is a constant table of 96 entries (5748 down to 2902). ``S / 256`` is
close to ``sqrt(8192 / V)``, so a difference scaled by ``S / 512``, squared
and divided by 64 gives ``32 e^2 / V`` for a residual error ``e`` in tap
units, or 4 metric units per nat. For example ``V = 6000`` gives ``n = 12``, ``k = 6``,
``j = 46``, ``R(46) = 4805`` and ``S = 300``. ``S`` is 510 for ``V`` of 2048
or less and falls to 91 for ``V = 65535``.

The floor at 2048 (a standard deviation of 0.18 of a level) is there for the
first pass of clean sectors. Its ``var_sync`` comes from the words before the
mark, and on a clean preamble the equalizer's error is far smaller than on
data, where the FIR's misfit to the target remains. The first sector after a
reset has nothing else in its ``V``. We saw this on an earlier RTL, whose
floor was 512, in the noiseless 8,192-bit sector of
``test_top_onetrack_frequency_offset`` at +300 ppm. Its ``var_sync`` was 215
while the data words gave about 4,600. The scale sat at 1020, the channel
terms of the right path reached ``C_MAX_1T`` at the largest residuals of the
misfit, and three bits were wrong in block and model alike. The model
detected the recorded samples without error once the floor was 2048. The
floor lies below the variance of every point of the accuracy sweep near
BER 1e-3 (at least 4,816 in the sweep of ``dv/model/accuracy_run.py`` on the
model of that earlier RTL), so it changes the metric scale only of sectors
cleaner than those.

One floor does not fit every track, because the misfit that a clean preamble
hides differs from track to track. It is largest on the top track of a
three-track sector, whose reader also sees the track above, which is neither
detected nor known. So the zone also gives each track a floor of its own
(``var_floor``), and the sync unit raises ``var_sync`` to it before the lane
sees it (see :doc:`sync`). Firmware sets it to the misfit that its equalizer
design leaves without noise, which is the design's mean-squared error
(shingled-recording study, section II-A, equation 4) with the noise term left
out. That follows the study's branch metric, which weighs each track by its
own noise variance after equalization (section II-B, equation 9), and the
optical-storage paper on reduced-complexity Viterbi detection, which counts
the residual interference of the equalizer with the noise (section III-B).
The zones of the top-level testbench, designed at 20 dB, get floors of 69, 84
and 147 (variances 4,416, 5,376 and 9,408) for T0, T1 and T2 of a three-track
zone. The figures that follow are from ``test_top_threetrack_back_to_back``
on earlier RTL, just before and just after the floors were added. Without
the floors, its noiseless 528-bit sector latched 7,305 for T2, against
11,528 on its data, and the upper pair lost T1 bits 257 and 258 in a joint
error event with T2. On a recording of the same sector with the floors, the
model takes the same event when every track is weighed by 7,305, and none
with the floors, which give 5,515 and 9,408 for T1 and T2 (6,737 and 10,839
on the data).

Scaled tables
^^^^^^^^^^^^^

Each context holds three tables of eight entries. A table is built from
three taps ``(a0, a1, a2)`` and one scale. For ``i = {i2, i1, i0}``

.. math::

   U(i) = a_0\,x(i_2) + a_1\,x(i_1) + a_2\,x(i_0)

   T(i) = \lfloor U(i)\,S / 512 \rfloor \ \text{for}\ i_2 = 1, \qquad
   T(i) = -1 - T(i \oplus 7) \ \text{for}\ i_2 = 0

An entry stands for ``T(i) + 1/2``, the middle of the LSB that the truncated
product falls in. That makes the table odd-symmetric, so only the four
entries with ``i2 = 1`` are stored and the others are their bitwise
complements. Every entry fits 11 bits signed.

.. list-table:: Taps and scale of each table
   :header-rows: 1
   :widths: 12 44 44

   * - Table
     - One track
     - Two tracks
   * - ``P``
     - ``(64, h1, h2)``, ``S_low``
     - ``(64, h'1, h'2)``, ``S_up``
   * - ``Q``
     - ``(0, h3, h4)``, ``S_low``
     - ``(g'0, g'1, g'2)``, ``S_up``
   * - ``L``
     - not used
     - ``(64, h1, h2)``, ``S_low``

``S_low`` is the scale of ``track_low`` and ``S_up`` that of the upper track.
Up to the truncation, ``I_A(v) * S / 512`` is ``P(v_h) + Q(v_l) + 1`` and
``I_B(u) * S_low / 512`` is ``L(u) + 1/2``, with the indices of the next
section, so the three tables hold every ideal value of the window.

Distance
^^^^^^^^

The residuals are scaled once per step, ``r0' = floor(r0 * S_low / 512)`` and
``r1' = floor(r1 * S_up / 512)`` (12 bits signed), each standing for its
value plus one half like a table entry. With every term carrying its half,
the scaled errors (in units of 1/8 of the square root of a metric unit) are

.. math::

   e_A(v) = r' - P(v_h) - Q(v_l) - 1/2, \qquad
   e_B(u) = r_0' - L(u)

where ``r'`` is ``r1'`` in a two-track window and ``r0'`` in a one-track
window. In a two-track window ``v_h = v[5:3]`` and ``v_l = v[2:0]``. In a
one-track window ``v_h = v[4:2]`` and ``v_l = {1, v[1:0]}``. There is no
rounding between the scale products and the square. The channel term of a
table entry is

.. math::

   c = \min(\lfloor e^2 / 64 \rfloor, 255)

The hardware gets there without fractions. For ``e_A`` it forms
``d = r' - P - Q - 1``, so that ``e_A = d + 1/2``. It takes ``m = d``, or
``m = -1 - d`` (the one's complement of ``d``) when ``d`` is negative, and
computes ``floor(m (m + 1) / 64)``. For ``e_B`` it squares ``m = |e_B|``
directly. In both cases ``m`` above 127 gives 255. For example ``d = 40``
stands for 40.5 and gives ``floor(40 * 41 / 64) = 25``.

The unit of ``e`` is 0.088 of the noise standard deviation, about one sample
LSB at the noise of a BER near 1e-3. Counted as uniform rounding noise, the
three truncations (``r'``, ``P`` and ``Q``) add about 0.2 percent to the noise
power, or 0.01 dB.

The channel term of a transition is ``min(c_A(v), C_MAX)`` in a one-track
window and ``min(c_A(v) + c_B(u), C_MAX)`` in a two-track window. Because
each ``c`` stops at 255, above every ``C_MAX``, this equals the sum of terms
that were clipped one by one. An erased step has a channel term of zero on
every branch.

.. list-table:: Channel term clip ``C_MAX`` and a-priori clip ``A_MAX``
   :header-rows: 1
   :widths: 30 20 20 30

   * - Trellis
     - ``C_MAX``
     - ``A_MAX``
     - ``BM_MAX``
   * - one track
     - 150
     - 50
     - 200
   * - two tracks
     - 240
     - 48
     - 336

A-priori cost
^^^^^^^^^^^^^

For a data step (``STEP_BIAS`` <= ``k`` < ``STEP_BIAS + data_len``, and not
past the end of an aborted sector) of a window with ``apriori`` set, track ``track_low + j`` has the 8-bit a-priori
LLR ``L_j`` from word element ``[j][k mod 16]``, positive meaning 0.
Otherwise ``L_j`` is zero. The lane clips it to
``Lc_j = max(-A_MAX, min(A_MAX, L_j))`` (so -128 becomes ``-A_MAX``) and
charges the bit value that ``Lc_j`` disfavours:

.. math::

   \mathrm{cost}_j(0) = \max(-Lc_j, 0), \qquad
   \mathrm{cost}_j(1) = \max(Lc_j, 0)

For example ``L = -90`` in a two-track window gives ``Lc = -48``, a cost of 48
on every branch whose new bit is 0 and 0 on those whose new bit is 1. The
one-track trellis uses ``j = 0`` only.

Branch metrics
^^^^^^^^^^^^^^

For to-state ``s'`` and dropped symbol ``m`` the new bits and table indices
are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Trellis
     - ``bm[s'][m]``
   * - one track
     - ``min(c_A({s'[3:0], m[0]}), C_MAX) + cost_0(s'[3])``
   * - two tracks
     - ``min(c_A({s'[3], s'[2], m[1], s'[1], s'[0], m[0]}) + c_B({s'[1], s'[0], m[0]}), C_MAX) + cost_0(s'[1]) + cost_1(s'[3])``

The sum is at most ``BM_MAX`` and is never clipped.

Sideband to the LLR lane
------------------------

``o_side[lane]`` leaves in the same cycle as the step's ``eng_in_t``, for
every step of the window (warm-up steps included). ``ctx`` names the context,
``erase`` is the step's erasure (the buffer's flag, or past the end of an
aborted sector), and ``apriori[j]`` is ``Lc_j`` as a 7-bit signed value (zero
where no a-priori applies, and ``apriori[1]`` zero in one-track windows). The
LLR lane keeps the entries of core steps and subtracts exactly these values.
It also counts the steps, so it knows when the lane has sent ``last_step``.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Phase and readiness, step or build slot selection, pops
   * - 1
     - ITI sum and residuals (or the sums ``U`` of a build slot), a-priori
       clip
   * - 2
     - Scale products ``r0'`` and ``r'``
   * - 3
     - Differences from the context's tables, magnitudes and saturation, table
       writes of a build slot
   * - 4
     - Squares
   * - 5
     - Channel clip, two-track sum and clip, erasure
   * - 6
     - A-priori costs added, ``eng_in_t`` and ``side_t`` registered

A step issued in stage 0 in cycle ``n`` reaches the engine port in cycle
``n + 7``.

Setup
^^^^^

In the cycle after issue the lane reads the context's sector through one slot
multiplexer that both contexts share, because only one context can be in that
cycle. The two variances go to the two scale units and the table taps are
latched into the context. Four cycles after issue the scales are in the
context. The context then sends six build slots down the pipeline, one in
each of its own phase cycles. A build slot carries no step (``valid`` stays
low). In stage 1 it forms ``U`` of two entries of one table, stage 2
multiplies them on the residual multipliers by the table's scale, and stage 3
writes the two entries. After the last build slot the context primes its
neighbor or decision word, or runs. The first prime, or the first step of a
window without ITI, is 17 or 18 cycles after issue, depending on the phase.
The tables of the two contexts are separate, and a context's last table write
lands before its first step reaches stage 3. ``i_clear`` drops the build slots
in flight, and the next window builds its tables afresh.

Synthesis
---------

One full-size lane was synthesized alone with
``make synth-unit UNIT=sbr_bmu_lane FILELIST=rtl/sbr_bmu.f`` (OpenROAD flow,
ASAP7, 533 MHz) and timed before placement, so the figures hold gate delays
and ABC's buffering but no wires. Every figure of this section is of an
earlier RTL, before the variance floors, and was not measured again. The
lane of the previous release's RTL is in the ``make synth`` table of
:doc:`results`.

=================  ========  ===========  ================  ===============
Run                Cells     Area (um2)   Setup WNS, slow   Hold WNS, fast
=================  ========  ===========  ================  ===============
lane, full size    43,934    5,476        +430.2 ps         +4.7 ps
=================  ========  ===========  ================  ===============

The worst setup path runs from the sector configuration input to the
decision-store request valid (``o_dec_rd_valid``), with a fifth of the period
as input and as output delay. A report of the paths between registers on the
same netlist (run by hand, not part of the make target) puts the worst one in
stage 3, from the context select of the tables through both subtractions to
the magnitude registers, at +775.4 ps. Single operators synthesized with the
same script put the 72 squares of 7-bit magnitudes in stage 4 at about 13,500
cells, the largest block of the lane.
