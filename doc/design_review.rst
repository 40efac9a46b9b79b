Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan found the
cases S1 to S5. The table keeps each fault, its fix in the design and the test
or run that covers it. A case marked "not yet covered" has its fix in the
specification and no test yet, and it is listed in :doc:`known_issues`.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 32 23

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - serious
     - The T0 slicer feeds back K, but the sample path can't stall. With K
       arriving late, the loops see other decisions than with an early fetch,
       so the output depends on AXI latency.
     - K is used in the sample path only when the whole fetch was in before
       sync. The flag is latched at sync, reported in the status record and
       derived by the model from the recorded response cycles.
     - ``test_equalizer.py::test_one_track_with_neighbor``, ``test_top_onetrack_control.py::test_top_onetrack_neighbor_timing`` (early and late K, flag in status, bit-exact with the model), ``test_top_threetrack.py::test_top_threetrack_neighbor_late`` (K 2,500 cycles late, flag clear, no beat before the K beat under its last step) and ``::test_top_threetrack_neighbor_error_response``
   * - R2
     - serious
     - Upper windows offset by 32 need the last core steps of lower window
       w - 1, hold their contexts too long and need 25 contexts.
     - Offset of 48 steps. Upper window w lies inside lower windows w and
       w + 1.
     - ``test_scheduler.py`` (three-track tiling and issue), ``test_llr_model.py::test_window_tiling``, ``test_top_threetrack.py`` (every three-track sector, bit-exact with the model), ``test_top_occupancy.py::test_top_occupancy_threetrack`` (three back-to-back 4 KB sectors, ``make test-long`` on this release's RTL: latency 1,321, 1,323 and 1,293 cycles against 2,000, 18.61 of 20 contexts busy over the middle sector, no overflow, bit-exact with the model)
   * - R3
     - serious
     - Windows at the sector edges wait for bits that never come (K before the
       data, T0 over the preamble, a-priori outside the data).
     - The known edge bits are loaded at sync. A-priori is zero outside the
       data and the ring checks data steps only.
     - ``test_scheduler.py`` (decision-store edge bits), ``test_bmu.py`` (every ITI source), ``test_axi.py`` (edge bits), ``test_top_threetrack.py::test_top_threetrack_back_to_back`` (lengths that put lower and upper windows on both edges, a sector shorter than one core) and ``::test_top_threetrack_neighbor_late``
   * - R4
     - serious
     - Loss of lock mid-sector leaves an issued window stalled on samples that
       never come.
     - An abort records the end step. Issued windows finish with the steps past
       it erased and never stalled on. Lanes check a step against their own
       sector's written range.
     - ``test_sync.py::test_errors_and_aborts``, ``test_scheduler.py``, ``test_bmu_lane.py::test_abort_mid_window``, ``test_sample_buffer.py`` (abort)
   * - R5
     - serious
     - A soft reset with every port busy leaves late read data, short write
       bursts, a dropped TVALID or a packet without TLAST.
     - Drain before clearing, as described in :doc:`interface`.
     - ``test_llr_unit.py::test_drain_closes_packet``, ``test_axi.py`` (drain mid-fetch), ``test_scheduler.py`` (drain with windows waiting), ``test_top_regs.py::test_top_regs_soft_reset``, ``test_top_onetrack_control.py::test_top_onetrack_soft_reset_mid_traffic`` and ``test_top_onetrack_soft_reset_fetch_outstanding`` (soft reset with a neighbor fetch still returning beats and an a-priori packet arriving), ``test_top_decoder.py::test_top_decoder_soft_reset_mid_iteration`` (iteration LLRs and a-priori both in flight), ``test_top_capture.py`` (soft reset in mid-burst), ``test_regs.py::test_regs_clear_race`` and ``::test_regs_ctrl_clear_race`` and ``test_top_regs.py::test_top_regs_soft_reset_pop`` and ``::test_top_regs_soft_reset_meets`` (register accesses whose first access cycle is one before, at and one after the clear cycle), ``test_top_soft_reset_random.py`` (soft resets at drawn moments of random traffic), ``test_llr_unit.py::test_apriori_drain_first_cycle`` and ``test_top_soft_reset_drain_start.py`` (an a-priori beat in the drain's first cycle), ``test_axi.py`` (an error beat around the drain's start) and ``test_top_axi_manager.py::test_top_axi_error_beat_at_soft_reset`` (an error beat in the soft reset write's cycle)
   * - R6
     - serious
     - A saturated wrong-sign a-priori added before one clip makes both
       branches clip, giving an extrinsic against the channel.
     - The channel term is clipped to C_MAX and each bit's a-priori cost to
       A_MAX, so the sum never clips. The LLR lane subtracts the clipped
       a-priori actually applied.
     - ``test_llr_lane.py::test_study_example_ties_and_saturated_apriori``, ``test_bmu.py`` (a-priori clipping), ``test_model_sector.py`` (iteration with saturated wrong-sign a-priori in the model), ``test_top_iteration.py::test_top_iteration_wrong_apriori_clipped``
   * - R7
     - serious
     - A dead reader keeps the drop-out span open, so every later LLR is zero
       and the loops hold forever.
     - A failed reader is masked from defect detection and its own loops, and
       the span closes after the post-switch margin.
     - ``test_defect.py::test_reader_failure_and_clear_by_firmware``, ``test_equalizer.py::test_reader_failure_and_gap``, ``test_top_defect.py::test_top_defect_reader_failure`` (dead and stuck, failed state kept until the firmware clear, bit-exact with the model)
   * - R8
     - serious
     - A slow decoder makes the buffer overflow or the backlog grow.
     - The decoder contract in :doc:`interface`, and an a-priori ring of ten
       window ranges.
     - ``test_top_decoder.py::test_top_decoder_at_bounds`` (every bound at once, no overflow) and ``::test_top_decoder_random_inside``, ``::test_top_decoder_whole_allowance``, ``::test_top_decoder_apriori_margin`` and ``::test_top_decoder_tready_margin`` (the whole TREADY allowance late in a first pass and in an iteration, and the measured margin past each bound), ``test_top_onetrack_control.py::test_top_onetrack_llr_backpressure`` (TREADY low for the contract's whole allowance), ``test_top_throughput.py`` (``make throughput``: occupancy 92.2 % at the bounds and 92.4 % with the random decoder, both on the previous release's RTL, no overflow or abort, no bit error, README)
   * - R9
     - serious
     - The 200-sector throughput proof alone fills the CI budget.
     - The model is built once per run, top-level tests use short sectors,
       and 4 KB proofs run at full size in the longer tier where needed.
     - Every top-level test of a run shares one full-size build (a lock per
       build in ``dv/tests/conftest.py``). CI times in :doc:`results`
   * - R10
     - minor
     - First-pass weights from the variance at the first data bit race with
       window 0.
     - First-pass weights use the estimate latched at sync.
     - ``test_sync.py`` (start record variance), ``test_equalizer.py``, and at the top level with iterations in flight: ``test_top_twotrack.py::test_top_twotrack_mode_change`` (second passes pending across a mode change), ``test_top_decoder.py::test_top_decoder_llr_backpressure_in_iteration``
   * - R11
     - minor
     - Lower windows in three-track mode would also send T1 under the same
       tag, track and pass as the upper windows.
     - An output-track mask per descriptor.
     - ``test_scheduler.py`` (output-track mask of every descriptor)
   * - R12
     - minor
     - A metric tie gives a zero a-posteriori LLR with decision 1.
     - A zero becomes one LSB with the decision's sign.
     - ``test_llr_lane.py::test_study_example_ties_and_saturated_apriori``, ``test_llr_model.py::test_tie_takes_sign_of_decision``, and the sign of every bit LLR against its hard decision on every beat of ``test_top_twotrack.py``, ``test_top_iteration.py`` and ``test_top_decoder.py`` (except its two margin searches, which check only for an overflow)
   * - R13
     - minor
     - A sector held for retry pins half of a circular buffer.
     - Segments with a free list and a per-sector segment map.
     - ``test_sample_buffer.py``, ``test_scheduler.py`` (retry while sectors stream), ``make formal`` (segment ownership, unbounded), ``test_top_retry.py`` (held sectors filling the buffer until the next sector overflows, sectors behind a held one still written)
   * - R14
     - minor
     - A two-track sector with an iteration followed by two three-track sectors
       needs 27 contexts.
     - The 20-context budget is specified (scheduler, context budget). First
       passes keep priority and the iteration runs behind them, with the
       a-priori stream held by ``o_apr_tready``, which the decoder contract
       allows. Contexts alone never cause an overflow, which is reported only
       when a writing sector finds no free segment.
     - ``test_top_context_limit.py::test_top_context_limit_iteration_behind``
       (the row's case) and ``::test_top_context_limit_two_iterations_behind``
       (two two-track sectors with an iteration, then a three-track sector):
       no overflow, three-track latency within 2,000 cycles, a-priori taken
       more slowly than offered, every sector bit-exact with the model
   * - R15
     - minor
     - A reduced layout of fewer engines can't get under 40,000 cells.
     - The layout reduces path and reliability depth, lane count and FIR taps
       and keeps the real critical paths.
     - ``make synth`` on the previous release's RTL: full-size BMU lane
       44,167 cells and engine 331,881 cells (over the review's figure, listed
       in :doc:`known_issues`). ``make synth-unit`` with ``SMALL=1 LAYOUT=1`` on this
       release's RTL: engine 41,912 cells. ``make pnr-unit`` has laid out the
       full-size BMU lane and the engine at its layout size, with the results
       in :doc:`results`
   * - S1
     - serious
     - After a soft reset the decoder still sends a-priori data for a sector
       that no longer exists. The ring fills and later iterations hang, or a
       reused tag picks up old LLRs.
     - A-priori beats for a sector and pass not awaiting them are accepted and
       discarded. An epoch field on both streams changes with each soft reset.
     - ``test_llr_unit.py::test_apriori_ring`` (discards), ``test_top_iteration.py::test_top_iteration_apriori_not_waited_for`` (beats of another sector and of an old epoch), ``test_top_decoder.py::test_top_decoder_apriori_not_waited_for`` (out of order, other sector, other epoch, after the pass) and ``::test_top_decoder_soft_reset_mid_iteration``, ``test_top_soft_reset_apriori.py`` (a soft reset while a sector of each mode with one to three iterations waits for its answer, then a late answer of the old epoch)
   * - S2
     - serious
     - A neighbor fetch started at read gate can never finish before sync (288
       beats against a shorter preamble and sync mark), so K is never used in
       the sample path.
     - The fetch starts when the command reaches the head of the queue, before
       its read gate, and the neighbor buffer has room for every sector slot.
     - ``test_regs.py`` (fetch requested at preparation), ``test_axi.py``
   * - S3
     - serious
     - Read gate falling mid-data leaves a window stalled forever.
     - Read gate falling before the last stored postamble step aborts the
       sector with its own status bit through the end-step mechanism.
     - ``test_sync.py::test_errors_and_aborts`` (read-gate abort)
   * - S4
     - serious
     - The buffer overflows when the decoder uses the whole 7,000 cycles it is
       allowed.
     - Two spare segments, and the 7,000-cycle bound derived from the segment
       size, window time and pipeline delay.
     - derivation in :doc:`sample_buffer`, ``test_top_decoder.py::test_top_decoder_at_bounds`` (4 KB two-track sectors with an iteration, every bound at once, no overflow) and ``::test_top_decoder_past_bound`` (each bound exceeded: the third sector overflows and runs no iteration, the others bit-exact)
   * - S5
     - serious
     - The LLRs sent for an aborted sector depend on backpressure, which the
       model can't know.
     - After an abort every first-pass window whose core starts before the end
       step is still issued, and no other. The abort flag is set only in the
       last packet of each track.
     - ``test_scheduler.py`` (aborts, also with the buffer stopping short), ``test_llr_unit.py`` (abort and final flags)
