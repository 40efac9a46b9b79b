Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. The table keeps each fault, its fix in
the design and the test or run that covers it. A case marked "not yet
covered" has its fix in the specification and no test yet, and it is listed
among the known issues in the README.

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
     - not yet covered
   * - R2
     - serious
     - Upper windows offset by 32 need the last core steps of lower window
       w - 1, hold their contexts too long and need 25 contexts.
     - Offset of 48 steps. Upper window w lies inside lower windows w and
       w + 1.
     - not yet covered
   * - R3
     - serious
     - Windows at the sector edges wait for bits that never come (K before the
       data, T0 over the preamble, a-priori outside the data).
     - The known edge bits are loaded at sync. A-priori is zero outside the
       data and the ring checks data steps only.
     - not yet covered
   * - R4
     - serious
     - Loss of lock mid-sector leaves an issued window stalled on samples that
       never come.
     - An abort records the end step. Issued windows finish with the steps past
       it erased and never stalled on. Lanes check a step against their own
       sector's written range.
     - not yet covered
   * - R5
     - serious
     - A soft reset with every port busy leaves late read data, short write
       bursts, a dropped TVALID or a packet without TLAST.
     - Drain before clearing, as described in :doc:`interface`.
     - not yet covered
   * - R6
     - serious
     - A saturated wrong-sign a-priori added before one clip makes both
       branches clip, giving an extrinsic against the channel.
     - The channel term is clipped to C_MAX and each bit's a-priori cost to
       A_MAX, so the sum never clips. The LLR lane subtracts the clipped
       a-priori actually applied.
     - not yet covered
   * - R7
     - serious
     - A dead reader keeps the drop-out span open, so every later LLR is zero
       and the loops hold forever.
     - A failed reader is masked from defect detection and its own loops, and
       the span closes after the post-switch margin.
     - not yet covered
   * - R8
     - serious
     - A slow decoder makes the buffer overflow or the backlog grow.
     - The decoder contract in :doc:`interface`, and an a-priori ring of ten
       window ranges.
     - not yet covered
   * - R9
     - serious
     - The 200-sector throughput proof alone fills the CI budget.
     - The model is built once per run, top-level tests use short sectors,
       and 4 KB proofs run at full size in the longer tier where needed.
     - not yet covered
   * - R10
     - minor
     - First-pass weights from the variance at the first data bit race with
       window 0.
     - First-pass weights use the estimate latched at sync.
     - not yet covered
   * - R11
     - minor
     - Lower windows in three-track mode would also send T1 under the same
       tag, track and pass as the upper windows.
     - An output-track mask per descriptor.
     - not yet covered
   * - R12
     - minor
     - A metric tie gives a zero a-posteriori LLR with decision 1.
     - A zero becomes one LSB with the decision's sign.
     - not yet covered
   * - R13
     - minor
     - A sector held for retry pins half of a circular buffer.
     - Segments with a free list and a per-sector segment map.
     - not yet covered
   * - R14
     - minor
     - A two-track sector with an iteration followed by two three-track sectors
       needs 27 contexts.
     - The limit is specified and reported as an overflow.
     - not yet covered
   * - R15
     - minor
     - A reduced layout of fewer engines can't get under 40,000 cells.
     - The layout reduces path and reliability depth, lane count and FIR taps
       and keeps the real critical paths.
     - not yet covered
   * - S1
     - serious
     - After a soft reset the decoder still sends a-priori data for a sector
       that no longer exists. The ring fills and later iterations hang, or a
       reused tag picks up old LLRs.
     - A-priori beats for a sector and pass not awaiting them are accepted and
       discarded. An epoch field on both streams changes with each soft reset.
     - not yet covered
   * - S2
     - serious
     - A neighbor fetch started at read gate can never finish before sync (288
       beats against a shorter preamble and sync mark), so K is never used in
       the sample path.
     - The fetch starts when the command reaches the head of the queue, before
       its read gate, and the neighbor buffer has room for every sector slot.
     - not yet covered
   * - S3
     - serious
     - Read gate falling mid-data leaves a window stalled forever.
     - Read gate falling before the last stored postamble step aborts the
       sector with its own status bit through the end-step mechanism.
     - not yet covered
   * - S4
     - serious
     - The buffer overflows when the decoder uses the whole 7,000 cycles it is
       allowed.
     - Two spare segments, and the 7,000-cycle bound derived from the segment
       size, window time and pipeline delay.
     - not yet covered
   * - S5
     - serious
     - The LLRs sent for an aborted sector depend on backpressure, which the
       model can't know.
     - After an abort every first-pass window whose core starts before the end
       step is still issued, and no other. The abort flag is set only in the
       last packet of each track.
     - not yet covered
