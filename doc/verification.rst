Verification
============

The block has one transaction-level reference model, ``sbr_model`` in
``dv/model``, written in Python with NumPy and SciPy from these documents by
engineers who did not read the RTL. It is bit-exact: each unit has a model
function that the unit tests drive, and the sector-level composition takes the
port activity that the top-level testbench records. It also carries a
floating-point Max-Log-MAP detector of the same trellis and the firmware's
joint target and equalizer design (the shingled-recording study, section II,
equations 6 to 8), which produces the zone targets and seeds that the tests
load.

Expected values come from the model or from an independent implementation
inside a test, never from the design. The tests are pytest files in
``dv/tests`` and run with ``make test``. Every random test draws from a fixed
seed.

Unit tests
----------

The hardest units have their own testbenches in ``dv/units``. A harness reads
a stimulus file, drives the unit every cycle and writes every output to a
file, which the test compares with the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test file
     - What it checks
   * - ``test_sova.py``
     - SOVA engine against the model: random and extreme branch metrics, both
       trellises, both contexts interleaved, stalls, clear mid-window,
       noiseless decisions and the sign invariant.
   * - ``test_sova_harness.py``
     - The engine harness runs and stops on a broken interleave rule.
   * - ``test_bmu.py``, ``test_bmu_lane.py``
     - BMU lane against the model and against an independent implementation
       of :doc:`bmu`, every trellis, aborted sectors.
   * - ``test_llr.py``, ``test_llr_lane.py``
     - LLR lane against the model and an independent implementation,
       including the study's two-track example, ties and saturated
       wrong-sign a-priori.
   * - ``test_llr_unit.py``
     - Retirement order, packets and TUSER, the a-priori ring and its discard
       rule, the ring's release with interleaved three-track windows, drain
       and clear, reset in mid-traffic.
   * - ``test_llr_model.py``
     - The model against the worked examples of the documents and the study.
   * - ``test_model_sector.py``
     - The sector-level model on sectors from its own media model: noiseless
       sectors of every mode decoded without error, two-track packet order,
       global iterations (extrinsic signs with agreeing and with saturated
       wrong-sign a-priori), aborted sectors and the a-priori order rule.
   * - ``test_model_speed.py``
     - Run time of the model's detection side on a 4 KB two-track sector
       with one iteration, under 60 s.
   * - ``test_accuracy.py``
     - Fixed-point model against the floating-point detector on the study's
       channel, one sector a mode. The full sweep of the accuracy target is
       in the long tier and in ``make accuracy``.
   * - ``test_equalizer.py``, ``test_timing.py``
     - Equalizer and timing loop against the model, cycle by cycle.
   * - ``test_eq_timing_harness.py``
     - Both harnesses from random initial state with assertions on.
   * - ``test_frontend.py``, ``test_sync.py``, ``test_defect.py``
     - Front end, sequencer and defect monitor against the model.
   * - ``test_frontend_unit.py``, ``test_sync_unit.py``, ``test_defect_unit.py``
     - The same units against independent implementations of their documents.
   * - ``test_sample_buffer.py``, ``test_scheduler.py``
     - Buffer data integrity, ordering, release, overflow and abort. Window
       tiling, issue rules, ordering, release, status and retry.

Top-level tests
---------------

The top-level testbench in ``dv/tb`` holds a 2-D head-and-media model with the
study's 3x3 read sensitivity, AWGN, frequency offset, asperities, drop-outs and
a dying reader, an AFE that obeys the phase and frequency codes, an APB host,
an AXI memory with programmable latency and error injection, and a decoder
stand-in. Monitors record every port for the model, and protocol assertions
watch every port. A cycle watchdog fails a run that hangs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test file
     - What it checks
   * - ``test_top_regs.py``
     - Reset values, read and write, PSTRB, PSLVERR, back-to-back transfers,
       queue full and empty, status order, counters and interrupts, soft reset,
       hardware reset in mid-traffic with an access in the first cycle after.
   * - ``test_top_media.py``
     - The head, media and AFE models against the interface contract.
   * - ``test_top_onetrack.py``
     - One-track sectors end to end: noiseless, noisy and bit-exact, back to
       back, frequency offset.
   * - ``test_top_onetrack_control.py``
     - One-track sectors under flow control, errors and resets: TREADY held
       low for the decoder contract's whole allowance, early and late
       neighbor data, a neighbor error response, sync failure, an empty
       command queue, both resets in mid-traffic with an access in the first
       cycle after, a soft reset with a fetch outstanding, random initial
       state.
   * - ``test_top_twotrack.py``
     - Two-track sectors: noiseless (512 bits and 4 KB), noisy and bit-exact,
       back to back, a one-, two-, one-track mode change.
   * - ``test_top_threetrack.py``
     - Three-track sectors with K: noiseless, noisy and bit-exact, back to
       back at lengths that put windows on both sector edges, LLR
       backpressure with the cascade in flight, K late (the BMU waits) and K
       with an error response, mode changes to and from three tracks, the soft
       mark search, and sectors at the accuracy run's SNR.
   * - ``test_top_noiseless.py``
     - Noiseless sectors in every mode on fixed seeds, back to back at up to
       4 KB, at 0 and ±300 ppm with K in time, and at 0 ppm with K late (a
       first sector without K cannot take up an offset, see :doc:`timing`).
       Every sector must be free of bit errors on its matching tracks (T0 and
       T1 in three-track mode) and every port must equal the model. Three
       short sectors a mode run in ``make test``, and 24 sectors a mode in
       ``make test-long``.
   * - ``test_top_iteration.py``
     - One global iteration of one- and two-track sectors, bit-exact, a-priori
       saturated with the wrong sign, a-priori beats no pass waits for, signs
       of a noiseless iteration.
   * - ``test_top_decoder.py``
     - The decoder contract: 4 KB two-track sectors with an iteration with the
       decoder at every bound at once, past each bound (late or slow a-priori,
       TREADY held too long), a random decoder inside the contract, LLR
       backpressure during an iteration, a soft reset in mid-iteration.
   * - ``test_top_defect.py``
     - Asperities and drop-outs through the front end, defect monitor and
       erasure spans (loops held, LLRs over a span zero), an asperity over the
       sync mark, a drop-out at the start of data, overlapping spans, a reader
       failing mid-sector (dead and stuck) with the switch to the two-reader
       seeds until firmware clears it.
   * - ``test_top_retry.py``
     - Retry of held one-, two- and three-track sectors under the zone's retry
       policy (three-track pass, other LLR scale, a-priori from the decoder,
       release by the policy), a retry for a sector not held, held sectors
       filling the buffer until the next sector overflows, a soft reset with a
       sector held.
   * - ``test_top_capture.py``
     - Diagnostic capture of each source against the recorded ports, a window
       across 4 KB boundaries, the outstanding limit, write backpressure the
       FIFO absorbs and one it does not (overrun), a write error response, a
       soft reset in mid-burst.
   * - ``test_top_stats.py``
     - Every statistics field of the status record against the model or the
       testbench's own count, on sectors with defects, sync misses, neighbor
       errors and re-acquisitions, and the error counters' saturation and
       clear rules.
   * - ``test_top_robustness.py``
     - The robustness target (``make robustness``).
   * - ``test_top_latency.py``
     - The latency target on a 4 KB sector, and the sector against the model.
   * - ``test_top_throughput.py``
     - The throughput target (``make throughput``).

The noisy tests are judged on bit-exactness with the model on every sector
(LLR beats, AFE codes, status words), because at 14 and 18 dB a sector can
lose its mark in block and model alike. Error-free detection is checked on the
noiseless sectors and at 24 dB. Runs of many cycles carry the ``long`` mark
and run with ``make test-long`` instead of ``make test``. The per-landing tier
keeps the one-track tests of ``test_top_onetrack.py``, the media and
register tests, and one or two short tests of each other file. Tests that do not pass yet stay in the
suite, marked expected-to-fail with their reason, and the README lists them
among the known issues.

Throughput
----------

The throughput target is measured with ``make throughput``
(``test_top_throughput.py``): 200 back-to-back 4 KB two-track sectors of the
minimum format, each with one global iteration, with the decoder stand-in at
the decoder contract's bounds. Engine occupancy is the number of busy
context-cycles divided by 20 contexts times the cycles from the first window
issue to the last context done of the run. A context is busy from its
window's issue (``issue_valid``) until its ``ctx_done`` pulse, and the
testbench records both with ``+trace_engines``. The target is an occupancy of
at least 85 % with no overflow, no abort and every sector's LLRs complete.

Robustness
----------

The robustness target is measured with ``make robustness``
(``test_top_robustness.py``): 500 three-track sectors of 512 data bits at the
accuracy run's three-track SNR, each with one full-scale thermal asperity of 8
to 64 bits on a random set of readers. An asperity counts as flagged within 8
bits when the first erased step at or after its onset lies at most 8 bits
after it. This is timed in a run of the same sectors with both erasure margins
zero, so that every erased step is an event, and asperities in sectors that
lose their mark are left out of the count. The LLRs over every span must be zero, and
the BER outside the spans, from the block's LLRs, is compared with the BER of a
run of the same sectors without asperities. A few sectors are compared with the
model bit for bit.

Accuracy
--------

The accuracy target is measured on the model alone with ``make accuracy``
(``dv/model/accuracy_run.py``). Random bits on five band rows are read through
the study's 3x3 read sensitivity matrix with AWGN, and the zone targets and
FIRs are designed by equations 6 to 8 at the operating SNR. Both detectors see
the same noisy readback. The fixed-point path rounds it to 7-bit ADC codes
(the media peak at 40 codes, as in the testbench), scales it by the gain at
which the AGC settles for a target of 160, and runs the equalizer FIR and the
bit-exact detection model. The floating-point path runs the unquantized FIR
and targets into the Max-Log-MAP detector on the same windows and the same
lower and upper cascade.

Timing recovery, the DC loop, AGC and LMS adaptation, the slicer's variance
estimate, sync, defects and global iterations are left out. Sampling is ideal,
the gain and the FIR taps are fixed, the variance is measured against the
written bits and K has no errors.

Each mode is swept in steps of 0.5 dB with at least 100 errors at every point,
and the SNR at a BER of 1e-3 is interpolated with log BER linear in SNR.

.. list-table::
   :header-rows: 1

   * - Mode
     - Fixed point (dB)
     - Floating point (dB)
     - Gap (dB)
     - Limit (dB)
   * - One track
     - 23.31
     - 23.29
     - 0.01
     - 0.3
   * - Two tracks
     - 23.61
     - 23.65
     - −0.04
     - 0.3
   * - Three tracks
     - 26.07
     - 25.78
     - 0.29
     - 0.3

The three-track curve is flat because T2's reader also sees T3, which is
neither detected nor known, so a small excess of errors gives a large gap in
dB. With 500 errors a point the gaps are 0.07, 0.07 and 0.20 dB. Most of the
three-track loss comes from the 7-bit ADC: without its rounding the
three-track gap is 0.09 dB.

Mutants
-------

The file ``dv/mutants/mutants.tsv`` holds one-line faults spread over the
units, about half of them in control logic. They are deliberate test bugs and
never enter the design: ``dv/mutants/run.py`` exports the committed tree of
a revision (HEAD by default) with ``git archive``, runs each named test there
on the unmodified RTL, then copies ``rtl/`` per row, applies the row and runs
its test with ``SBR_RTL_ROOT`` and ``SBR_BUILD_TAG`` set. A mutant is killed
when its test fails in simulation, including the testbench's cycle watchdog.
A build error, a wall-clock time-out, a setup error or a test that does not
pass on the unmodified RTL never counts as a kill. When a row's line has moved
or been re-aligned by the formatter, the one line of the file with the row's
text (white space folded) is mutated instead. The rows were drawn once from a
fixed seed and are never redrawn, and later draws only add rows. A row is
removed only when its line no longer builds or is gone from the RTL.

Every row below was run with ``make mutants`` on the committed RTL of the
design after the front-end AGC change, the banked decision store and the
a-priori ring change, one mutant at a time, with the small configuration
where the test has one. Each named test was first run on the unmodified RTL
and passed there. All 30 rows are killed or shown equivalent. Every row's
text still matches exactly one line of its file, so no row was redrawn, and
ten rows have moved and are applied at their new line. The rows in files
changed after that run (the engine, the scheduler's sector table and
decision store, the a-priori ring, the sequencer's data flag) were run again
on the changed RTL, and all ten were killed. After the zone retry policy, the
soft mark search and the equalizer's variance seed, the 13 rows on the
scheduler, the LLR unit, the sync unit and the equalizer were run again, and
all 13 were killed. The rows on the front end, timing loop, defect monitor and
equalizer were not run after the later loop-hold changes.

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 62

   * - Id
     - Unit
     - Verdict
     - Test
   * - M01
     - scheduler
     - killed
     - ``test_scheduler.py::test_scheduler[small-three-1]``
   * - M02
     - bmu
     - killed
     - ``test_bmu_lane.py::test_abort_mid_window``
   * - M03
     - sync
     - killed
     - ``test_sync.py::test_normal_sectors``
   * - M04
     - scheduler
     - killed
     - ``test_scheduler.py::test_scheduler[small-three-1]``
   * - M05
     - defect
     - killed
     - ``test_defect_corners.py::test_clear_with_events_pending[63-255]``
   * - M06
     - scheduler
     - killed
     - ``test_scheduler.py::test_scheduler[small-mix-1]``
   * - M07
     - fifo
     - killed
     - ``test_regs.py::test_regs[1]``
   * - M08
     - llr
     - killed
     - ``test_llr_unit.py::test_apriori_ring``
   * - M09
     - regs
     - killed
     - ``test_regs.py::test_regs[1]``
   * - M10
     - sync
     - killed
     - ``test_sync_unit.py::test_sectors_normal_and_errors``
   * - M11
     - llr
     - killed
     - ``test_llr_lane.py::test_random_windows[11]``
   * - M12
     - equalizer
     - killed
     - ``test_equalizer.py::test_clear_mid_sector``
   * - M13
     - sync
     - killed
     - ``test_sync.py::test_normal_sectors``
   * - M14
     - sova
     - killed
     - ``test_sova.py::test_random_windows[small-1-one]``
   * - M15
     - llr
     - killed
     - ``test_llr_lane.py::test_random_windows[12]``
   * - M16
     - defect
     - killed
     - ``test_defect.py::test_asperities_and_dropouts``
   * - M17
     - timing
     - equivalent
     - ``test_timing.py::test_loss_of_lock``
   * - M18
     - sync
     - killed
     - ``test_sync.py::test_normal_sectors``
   * - M19
     - scheduler
     - killed
     - ``test_scheduler.py::test_scheduler[small-retry-1]``
   * - M21
     - llr
     - killed
     - ``test_llr_lane.py::test_random_windows[11]``
   * - M22
     - bmu
     - killed
     - ``test_bmu_lane.py::test_windows_all_trellises[21]``
   * - M23
     - axi
     - killed
     - ``test_axi.py::test_axi[deep_outstanding_errors]``
   * - M24
     - bmu
     - killed
     - ``test_bmu_lane.py::test_windows_all_trellises[21]``
   * - M25
     - sample_buffer
     - killed
     - ``test_sample_buffer.py::test_sample_buffer[small-stream-1]``
   * - M26
     - defect
     - killed
     - ``test_defect_corners.py::test_stuck_far_from_zero``
   * - M27
     - llr
     - equivalent
     - ``test_llr_lane.py::test_random_windows[11]``
   * - M28
     - scheduler
     - killed
     - ``test_scheduler.py::test_scheduler[small-three-1]``
   * - M29
     - equalizer
     - killed
     - ``test_equalizer.py::test_one_track_with_neighbor``
   * - M30
     - bmu
     - killed
     - ``test_bmu_lane.py::test_windows_all_trellises[21]``
   * - M31
     - regs
     - killed
     - ``test_regs.py::test_regs[1]``

Two rows are equivalent and are waived:

* M17 changes ``filtered_r < 0`` to ``filtered_r <= 0`` in the lock detector
  of ``sbr_timing``. The two differ only when ``filtered_r`` is 0, and then
  both arms give a magnitude of 0.
* M27 changes ``a < b`` to ``a <= b`` in ``rel_min`` of ``sbr_llr_lane``. The
  two differ only when the unsigned inputs are equal, and then both arms
  return the same value.

Row M20 was removed because its replacement line did not build (a cast to a
negative width). Row M31 was drawn with the same script to replace it.

The existing defect tests missed M05 and M26, so
``test_defect_corners.py`` was added, with expected values from the model.
``test_clear_with_events_pending`` clears the monitor while asperity events
still wait in the pre-margin look-ahead and checks that no span reaches the
words after the clear (M05). ``test_stuck_far_from_zero`` holds readers near
+400, -450 and +505 with a little noise, with the asperity detector off so the
drop-out path is seen, and checks drop-outs and a failure (M26). Every seed
of ``test_llr_lane.py::test_random_windows`` draws at least one lower-track
window, and the test asserts that decision writes are checked.

Not run against mutants: the full-size configurations, the SOVA full
configuration and the top-level tests.
