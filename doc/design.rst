Design
======

Saraburi-TDMR takes the samples of three readers, recovers timing, equalizes
each detected track with a 2-D FIR, writes the equalized samples into a sector
buffer, and detects them window by window on ten soft-output Viterbi engines.
An engine runs one track on a 16-state binary trellis or two tracks jointly on
a 16-state trellis of 2-bit symbols. Three tracks are detected as an FDTS/DF
cascade of two joint two-track detectors. The lower one is fed the known bits
of the previously decoded neighbor track (K), and the upper one the final
decisions of the lower one. LLRs leave on one AXI4-Stream and a-priori LLRs
come back on another, so the LDPC decoder can run global iterations against
the buffered samples.

The trellis, the causal target and the FDTS/DF cascade follow the paper
"Reduced-complexity Viterbi detection for two-dimensional optical recording"
(the causal-ITI target with upper-triangular target matrices and a unit
diagonal, and the cascade of sub-detectors fed by the final decisions of the
track below). The joint target and equalizer design, the nonbinary SOVA
update and the extraction of bit LLRs from symbol reliabilities follow "A
Study of Multitrack Joint 2-D Signal Detection Performance and Implementation
Cost for Shingled Magnetic Recording" (section II, equations 6 to 8 and 11 to
13). The other chapters call these two the optical-storage paper and the
shingled-recording study.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job
   * - ``sbr_regs``
     - APB4 completer, registers, zone table, sector command queue and command
       preparation, status queue, error counters, interrupt, soft reset.
       See :doc:`interface`.
   * - ``sbr_frontend``
     - Three reader lanes: DC and baseline-wander correction, AGC, clip
       detection, fractional-delay interpolation. See :doc:`frontend`.
   * - ``sbr_timing``
     - Decision-directed second-order timing loop and the AFE codes.
       See :doc:`timing`.
   * - ``sbr_sync``
     - Preamble and sync-mark detection and the sector sequencer.
       See :doc:`sync`.
   * - ``sbr_equalizer``
     - Three track lanes of 3-reader FIR, slicer, LMS and noise estimation.
       See :doc:`equalizer`.
   * - ``sbr_defect``
     - Thermal asperities, drop-outs, erasure spans, reader failure.
       See :doc:`defect`.
   * - ``sbr_sample_buffer``
     - Segmented sample store of two sectors with lane read ports.
       See :doc:`sample_buffer`.
   * - ``sbr_scheduler``
     - Sector table, window tiling, issue, retirement order, decision store,
       status records. See :doc:`scheduler`.
   * - ``sbr_bmu``
     - Ten branch-metric lanes. See :doc:`bmu`.
   * - ``sbr_sova_engine``
     - One 16-state SOVA engine with two interleaved contexts, ten instances.
       See :doc:`sova`.
   * - ``sbr_llr``
     - Ten LLR conversion lanes, retirement and both streams. See :doc:`llr`.
   * - ``sbr_axi``
     - AXI4 manager for the neighbor fetch and the diagnostic capture.
       See :doc:`interface` and :doc:`capture`.
   * - ``sbr_top``
     - Instances and wiring.

Rates
-----

A track delivers four bits a cycle (2.132 Gbit/s at 533 MHz). A 4 KB sector
carries 36,864 data bits a track after the rate-8/9 code, which is 9,216
cycles of data. A window has 480 core steps and 32 warm-up steps on each side.
An engine interleaves two contexts through its two-stage ACS loop, so it
advances one step a cycle and each context one step every two cycles. One
context needs 1,088 cycles for a 544-step window.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Figure
   * - Windows a 36,864-bit sector pass
     - 77 (76 of 480 core steps, the last of 384)
   * - One pass in line
     - 4.53 steps a cycle with warm-up, 9.07 of the 20 contexts
   * - Two passes in line (one and two tracks)
     - 18.1 of 20 contexts
   * - Three tracks, one pass in line
     - 9.07 contexts each for the lower and the upper sub-detector
   * - LLR output at two tracks, two passes
     - 16 LLRs a cycle during data, above 98 % of the port

The latency of a sector is counted from the cycle in which the ADC word that
carries its last data bit is sampled to the cycle in which its last
first-pass LLR beat leaves. It must be 2,000 cycles or less.

Number formats
--------------

Every format is a package parameter. Samples and coefficients are two's
complement with the stated number of fraction bits.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Quantity
     - Format
     - Notes
   * - ADC sample
     - 7 bits, integer
     - Clipped at either rail.
   * - Front-end sample
     - ``FE_W`` = 10, ``FE_FRAC`` = 5
     - After DC, AGC and interpolation.
   * - Equalized sample
     - ``EQ_W`` = 9, ``EQ_FRAC`` = 5
     - One target unit is 32 LSBs. Stored in the sample buffer.
   * - Equalizer coefficient
     - ``COEF_W`` = 12, ``COEF_FRAC`` = 9
     - 
   * - Target tap
     - ``TAP_W`` = 8, ``TAP_FRAC`` = 6
     - The diagonal tap is 1 and is not stored.
   * - Noise variance
     - ``VAR_W`` = 16, unsigned
     - Units in :doc:`equalizer`.
   * - Branch metric
     - ``BM_W`` = 9, unsigned
     - Channel term at most ``C_MAX``, each bit's a-priori cost at most
       ``A_MAX``.
   * - Path metric
     - ``PM_W`` = 11, modulo
     - Compared by the sign of the modulo difference.
   * - Reliability
     - ``REL_W`` = 7, unsigned
     - Saturates at 127.
   * - LLR on the streams
     - 8 bits
     - Saturated to -127 to 127. Positive means bit 0.

The metric bounds keep the survivor-metric spread below half the modulo
range. Any state reaches any other in v steps (4 for one track, 2 for two),
so the spread stays below v x ``BM_MAX``, and (v + 1) x ``BM_MAX`` < 1024
leaves every modulo comparison exact.

.. list-table::
   :header-rows: 1

   * - Trellis
     - ``C_MAX``
     - ``A_MAX`` a bit
     - ``BM_MAX``
     - (v + 1) x ``BM_MAX``
   * - One track
     - 150
     - 50
     - 200
     - 1000
   * - Two tracks
     - 240
     - 48
     - 336
     - 1008

Steps and tracks
----------------

An internal step index is the data bit index plus ``STEP_BIAS`` (64), so every
index is positive and data bit 0 starts a 16-step word. The sample buffer
holds the 32 steps before the data and the 32 steps after it, so the first and
last windows have full warm-ups. The known bits of K and T0 reach 34 steps
before the data and 32 after, because the ITI taps of the first warm-up step
look two steps back. The streams carry the plain data bit index.

T0 is the lowest detected track, next to K. One-track mode detects T0,
two-track mode T0 and T1, and three-track mode T0, T1 and T2.

Trellises
---------

.. list-table::
   :header-rows: 1
   :widths: 20 16 24 40

   * - Mode
     - Tracks
     - State
     - Target a track
   * - One track
     - T0
     - last 4 bits of T0
     - 1 + 4 along-track taps, 3 ITI taps from K
   * - Two tracks, lower sub-detector
     - T0, T1
     - last 2 bits of each
     - 1 + 2 own taps, 3 taps from the track below (K for T0, T0 for T1)
   * - Upper sub-detector
     - T1, T2
     - last 2 bits of each
     - T1 with T0's taps subtracted from T0's final decisions, T2 with 1 + 2
       own taps and 3 taps from T1

A one-track state is s = {a[k-1], a[k-2], a[k-3], a[k-4]}, bit 3 the newest.
Input a[k] leads to {a[k], s[3:1]}, and the predecessors of s' are
{s'[2:0], m} for the dropped bit m. A two-track state is
s = {b1[k-1], b1[k-2], b0[k-1], b0[k-2]}, where b0 is the lower track of the
trellis and b1 the upper. Input symbol u = {b1[k], b0[k]} leads to
{u[1], s[3], u[0], s[1]}, and the predecessor of s' for the dropped symbol
m = {m1, m0} is {s'[2], m1, s'[0], m0}. Branch metrics are indexed by
to-state and dropped symbol. Symbol bit 0 always belongs to the lower track.

For example, the one-track state 4'b1010 was reached by a[k-1] = 1,
a[k-2] = 0, a[k-3] = 1, a[k-4] = 0. Its predecessors are 4'b0100 and 4'b0101.

Windows
-------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Window kind
     - Core steps (data index)
     - Span with warm-up
   * - Single, pair, lower w
     - 480w to 480w + 479 (last: to L - 1)
     - core - 32 to core + 32
   * - Upper 0
     - 0 to 527
     - -32 to 559
   * - Upper w > 0
     - 480w + 48 to 480w + 527 (last: to L - 1)
     - 480w + 16 to 480w + 559 (last: to L + 31)

Upper window w uses T0 decisions only from lower windows w and w + 1, so it
never waits for the end of lower window w - 1. Details of issue, retirement
and flow control are in :doc:`scheduler` and :doc:`llr`.

Nothing that enters a window's values depends on when the window is
scheduled. Every input to a window is a function of sample positions and of
the data that came in on the ports, so stalls change timing and never values,
and the reference model needs no scheduler.
