Known issues
============

These are the limits of this release that we know of, each in a paragraph
of its own. A test that does not pass yet stays in the suite, marked
expected-to-fail with its reason, and is listed here. In this release no test
is marked that way.

Function
--------

* The interface gives no least time from a ``CMD_PUSH`` to the read gate of
  its sector. Read from the RTL and measured in one directed bench of the
  register block (empty queue, free slot, no neighbor fetch), the prepared
  command is ready 164 cycles after the push completes, and the sequencer
  takes the command 25 cycles after read gate rises. A read gate that rises
  138 cycles or less after the push therefore finds the queue empty, the
  sector is ignored with ``EV_CMD_EMPTY``, and the command waits for the
  next read gate. A neighbor fetch adds to the time. No project test
  measures the figure.

* A read gate that stays high through a datapath soft reset counts as a new
  rise after the clear, because the clear returns the sequencer's gate delay
  line to low, as :doc:`sync` allows. The sequencer then finds no command and
  counts ``EV_CMD_EMPTY`` once more. Seen in a scratch bench of the sequencer
  only.

* The AXI manager tells an old fetch's beats from those of the newest fetch
  of a slot by a 2-bit generation. A slot taken four times while a burst of
  its first fetch is still in flight would make that burst's beats look
  new. Each take needs a whole sector (or an aborted one) to pass through
  the slot, so this needs a read burst to stay outstanding that long. Read
  from the RTL, not simulated.

* When the sample buffer overflows on the last word that the sync writer
  flushes for a sector, after the writer has closed that sector, the
  overflow may be ignored and the word not written, which could leave
  ``o_written`` short of the sector's end. Read from the RTL, not
  simulated, and not checked against :doc:`sync`.

* A status record takes the capture fields when its tag and epoch match the
  latest capture. The epoch has two bits, so after four soft resets a sector
  that reuses the tag of an old capture and has no capture of its own shows
  that capture's outcome. This is what :doc:`interface_registers` states.

* The reference model keeps the sequencer's ``mode`` and ``slot`` at the last
  sector's values after a hardware reset or a soft reset's clear, where the
  block returns them to 0 as :doc:`sync` states. From the cycle after the
  clear the model's equalizer then uses the last sector's mode. In the
  full-size runs of ``test_top_soft_reset_apriori.py`` the difference never
  reached the ports, but in one three-track run of the reduced build the AFE
  codes and the next sector's LLRs differed from the model. The model is not
  mended in this release.

Timing and layout
-----------------

* Layout sign-off (``make pnr-unit``) is met on this release's RTL by the
  SOVA engine at its layout set, the register unit, the scheduler at its
  layout set, the front-end lane, the sync unit's soft mark search, sector
  start FIFO (``sbr_fifo``), preamble detector and writer, ``sbr_defect``,
  ``sbr_timing`` and the AXI manager, and on RTL that this release does not
  change by the BMU lane and the equalizer track at its layout size. The
  engine passed in its fifth attempt, the first with the 20 ps hold margin,
  the register unit and the scheduler in their third, the first with the
  ports on a reference pin (the register unit again on its final RTL), and the AXI manager on its final
  RTL at 34 % utilization, after failures at 35 % and 33 % (:doc:`results`).

* The sync unit's sequencer, the reduced sample buffer and the LLR unit
  have no finished layout, and each is a listed miss. With the
  earlier port clock latencies the first two failed their hold repair after
  CTS: detailed placement failed on the sample buffer at 45 %, and the
  sequencer's repair reached its buffer limit at 7 % after its pin
  placement failed at 8 %. With the ports on a reference pin both pass CTS
  and global routing (setup +79.7 and +428.0 ps in the flow's report), but
  neither has been routed in detail. Detailed routing took 13.8 GB on the
  engine and 14.2 GB on the register unit, so on this 24 GB machine one
  such run goes at a time, and the sample buffer was not routed in the time
  left. The sequencer's detailed routing passed 20 GB in its first
  iteration on its 7 % die and was stopped. The LLR unit's only layout, of
  the RTL before this release's a-priori holds and with the earlier
  latencies, was stopped in global routing after its repair had added 3,460
  hold buffers.

* After clock-tree synthesis the layout's port delays refer to the clock
  pin of the unit's flip-flop nearest the mean arrival at both corners
  (``syn/pnr_cts_post.tcl``), and sign-off times them against the same pin.
  The earlier hooks set one source latency for both corners on a virtual
  clock, which made the register unit's repair buffer every output and its
  inputs at the slow corner. OpenSTA does not remove the clock path common
  to the reference pin and a capturing flip-flop, which makes input hold
  checks pessimistic by up to 15 ps (fast corner) or 22 ps (slow corner).
  Every passing layout in the table but the register unit's, the
  scheduler's and the AXI manager's was made before this change: the BMU
  lane and the equalizer track with one latency for both corners, the
  defect and timing units with early and late latencies without the 50 ps
  margin, and the others with that margin. That a neighbor's clock arrives
  with ours is unconfirmed until a block-level layout.

* The LLR unit is over 40,000 cells at the layout set with its two lanes
  (41,542), so it is laid out with one lane, and the equalizer track is
  43,397 cells at two taps a reader, so it is laid out with one, where the
  LMS error and step size reach 3 gradient products against 21 at full size.

* Four paths in the LLR unit still run from an input port to an output
  port without a register. Two start at ``i_rst_n``, which holds
  ``o_apr_tready`` and ``o_llr_tvalid`` low during reset, and each passes
  one AND gate behind the reset's buffers (+751.8 ps and +846.2 ps against
  the layout SDC at the layout size). The third runs from
  ``i_retry_accept`` through one gate to ``o_apr_tready``, which is low in
  the cycle of a retry handshake, and the fourth from ``i_drain`` through
  two gates to ``o_apr_tready``, which is low in a drain's first cycle
  unless an a-priori packet is in progress (:doc:`llr`). At the top
  ``i_drain`` is a decode of the register unit's soft reset state. These
  two are newer than the ``make synth-unit`` netlists at the layout size and
  at full size and have not been timed. OpenSTA found no other such path in
  those netlists. The
  path from ``i_apr_rd_word`` through the a-priori read grant to
  ``o_apr_rd_ready`` is gone, because ready now comes from a flop behind a
  one-entry request skid (:doc:`results` gives the floorplans before and
  after it). At full size the request ports reach the grant's address
  register with +133.9 ps against the layout SDC before placement, which
  leaves little for wires.

* Hold before placement fails by 50.0 ps in ``sbr_llr`` and by 7.9 to 8.0 ps
  in ``sbr_regs``, ``sbr_sync``, ``sbr_axi`` and the top (``make synth`` on
  the previous release's RTL), with an ideal clock and a minimum input delay
  of zero. On this release's RTL ``make synth-unit`` gives the register unit
  +5.3 ps, the AXI manager -7.9 ps, the front end -1.9 ps and the engine at
  its layout set -2.3 ps (:doc:`results`). Hold buffers are added in layout.
  Of the units above, the sync unit (its preamble detector, writer and
  sector start FIFO) and the register unit have layouts that pass on this
  release's RTL.

* The reduced top's netlist (``make gate-netlist``) grew from 1,082,047 to
  1,115,868 cells (3.1 %) and lost 8 flip-flops between the run before the
  register block's command range check and the run after it. The range
  check is the only change of synthesized RTL between them, and a few
  comparators and two sticky bits should not add that many cells. The cause
  was not looked for. On this release's RTL before the register block's
  mends for the soft reset's clear cycle the netlist was 1,114,403 cells
  with 101,293 flip-flops, and after them it was 1,087,522 cells with
  101,294. The mends add one flip-flop and two gates, so the count moves by
  more than the RTL explains in both directions. The later mends of the
  capture, the AXI manager, the zone write and the a-priori port add 17
  flip-flops (a 16-bit step count and one flag) and a few gates, and the
  netlist then has 1,084,622 cells with 101,305 flip-flops, 11 more.

* The full-size ``make synth`` was last run on the previous release's RTL.
  The units that changed since were synthesized alone with
  ``make synth-unit``, the engine only at its layout set, so the whole block
  has no synthesis or timing figures of this release's RTL. The LLR unit's
  a-priori holds of this release were not synthesized at all.

* The full-size SOVA engine is 331,881 cells against 200,000. The 240
  reliability-update units are about 290,000 of them (1,209 cells each). The
  block is 4.85 million cells against the plan's two million.

* The sample buffer's response pick, decoded a cycle earlier, cut the bank
  module from 41,287 to 32,407 generic gates (Yosys ``stat`` with the
  hierarchy kept), but the mapped unit grew from 194,110 cells in
  ``make synth`` on the RTL before the response pick to 219,756 in the
  previous release's. The cause is not found.

* The detailed router peaked at 5.8 to 13.9 GB in the layouts of 12,900 to
  48,500 cells, so on this 24 GB machine the layouts run one at a time, up
  to about four hours each.

* The whole-netlist test (``make gate-test``) is built in pieces. Verilator
  would need about 11.5 GB for the simulation view in one verilation, and
  its ``--hierarchical`` mode parses the whole view first and passed 6.5 GB
  doing so. ``dv/gate/test_gate.py`` therefore verilates 13 modules of the
  view alone into protected libraries (at most 947 MB each, two at a time)
  and the testbench with the rest (2.41 GB). The build took 38 minutes on
  the loaded shared machine of the previous release and 14 minutes on this
  one. The LLR unit has no test of its own from the netlist, because
  synthesis flattened its top into ``sbr_top``, but its lanes, retirement
  and a-priori modules stay separate and run in the whole-netlist test.

* The gate-level runs are heavy for the shared machine. Yosys needs 6.7 GB
  to write the simulation view that ``make gate-reset`` and the gate tests
  read, and the Icarus compile of ``make gate-reset`` needs 7.35 GB. On this
  release's RTL that compile ran beside a layout in detailed routing, and
  the out-of-memory killer stopped the layout (13.9 GB) rather than the
  compile. Gate-level runs and layouts should not share the machine.

Performance and margins
-----------------------

* The a-priori margin is smaller than the sample buffer's derivation says.
  On three back-to-back 4 KB two-track sectors with the decoder otherwise at
  the bounds, the third sector overflows when the first sector's answer
  comes 434 or more cycles past the 7,000-cycle bound, and not at 433
  (``test_top_decoder_apriori_margin``). With the measured gap G of
  46 cycles and T of 1,019 cycles the derivation's bound leaves P at about
  191 cycles, so T + P is about 1,210 rather than the 1,000 first estimated
  in :doc:`sample_buffer`, which now gives the measured margin, and the
  margin at G = 0 would be about 340 cycles rather than 550. P is inferred
  this way and not measured.

* The 7,000-cycle decoder bound holds only while the sector's last
  first-pass LLR time plus the retirement latency stays within 1,552 cycles
  plus twice the gap between sectors (:doc:`sample_buffer`). The decoder
  tests measured a last first-pass LLR 1,019 cycles after the last sample at
  a gap of 46 cycles, and the margin test puts the retirement latency at
  about 191 cycles, so a sector at the 2,000-cycle latency limit needs a gap
  of about 320 cycles. That case (a first pass near the 2,000-cycle latency
  limit with G below about 320 cycles) is not in the interface's contract,
  and no test reaches it.

* A TREADY hold late in every first pass overflows the third sector from
  183 cycles on, and not at 182, against an allowance of 45
  (``test_top_decoder_tready_margin``). The first sector's hold delays its
  answer, and the second sector's hold falls while the first sector's
  iteration packets leave. Both searches assume that more lateness or a
  longer hold never undoes an overflow. One cycle over the allowance
  (``test_top_decoder_tready_just_long``) overflows nothing.

* The accuracy margin in three-track mode is thin (0.29 dB of 0.3 with 100
  errors a point, 0.20 dB with 500), because T2's reader also sees T3, which
  is neither detected nor known. The comparison assumes ideal timing and
  fixed gain and taps.

* The noiseless margin of T1 in two-track mode is thin. In the worst case
  over the data around it, the misfit of the testbench's 20 dB zone design
  takes about 0.76 of a single T1 error's half distance (0.34 on T0), about
  60 % of it from T2 and T3, which two-track mode neither detects nor knows.
  A blind AGC that tracks data too fast adds the rest, which is what cost
  the T1 bits of ``test_top_random_long[15]`` and ``[20]`` before the slower
  data tracking. Designing the zone at a higher SNR helps little and costs
  noise (24 dB: 0.67 of the half distance, 8 % more MSE at 20 dB).

* The 160-bit minimum preamble is not met at 14 dB. With the soft mark
  search (a zone's ``sync_threshold`` set) the closed-loop model finds the
  mark at the right step in 30 of 32 sectors at 14 dB and in every sector at
  18, 20 and 24 dB (``make test-long``, ``test_sync.py``, on the model
  before the frequency estimate, see :doc:`results`). Of the two at 14 dB, one sector misses its mark and one locks 4
  steps off, a false lock. The search on sliced bits, which zones with a
  threshold of 0 still use, finds 9, 24, 28 and 32. The first sector after a
  reset or clear needs 256 preamble bits. With the fixed closed-loop harness
  the model finds every first sector's mark with 224 bits too, so the
  256-bit rule rests on the detection budget alone.

* The frequency estimate that a first sector after reset or clear read
  without K loads from its preamble is limited by the ADC's quantization of
  the preamble. In the model's noiseless closed-loop runs of
  ``test_first_sector_without_k_at_offset`` (``make test-long``) the code
  16 cycles after the mark was 3 to 13 codes off at ±300 ppm but up to 31
  codes (about 120 ppm) off at ±50 to ±150 ppm, and the one-track sector at
  -50 ppm kept lock with a phase error of 0.226 bit against the test's limit
  of 0.25 bit. On a noisy preamble the estimate can be far worse (47 codes
  off at 18 dB and 0 ppm in ``test_top_twotrack_noisy_bitexact[18]`` when it
  was loaded with K as well), and its spread has not been measured. A first
  sector read without K in noise may therefore start its data further off
  than at reset.

* A sector is read without K unless its whole neighbor fetch is in by sync,
  so a 4 KB sector's fetch must start about 1,700 cycles before its sync.
  Without K, 9.4 % of T0's tentative decisions are wrong on the noiseless
  sectors of the model's closed-loop test at the right phase, and 13.7 % at
  0.2 bit early. The residual limit and the lower gains keep the six 4 KB
  sectors of the model's closed-loop test locked, but the loop is slower and
  noisier than with K, so sectors should be read with K.

* The first AGC update of the first sector after reset uses the zone port's
  value of the cycle before the sector starts, which after reset is the
  empty zone (targets and shift 0). In the model this halves the gain in one
  cycle, and the preamble then acquires it again. The model and the RTL
  agree and every test passes, but the update is not a useful one.

* The ADC level test of the asperity detector is set a few codes above the
  data's ADC peak (``ta_adc_threshold``), so its setting depends on the
  zone's gain and SNR.

* The BMU's table set-up takes 17 or 18 cycles after issue, about 1% of a
  window's context time, which the scheduler's budget does not count.

Verification gaps
-----------------

* The stated targets are measured outside CI. The CI test tier checks the
  2,000-cycle latency on three back-to-back 4,032-bit three-track sectors
  and the fixed-point detector against the floating-point one on one sector
  a mode. The 200-sector throughput run, the robustness run, the 4 KB
  latency run and the accuracy sweep are in the long tier and in their own
  make targets (``make throughput``, ``make robustness``, ``make latency``,
  ``make accuracy``), which ``.ci/run`` does not call.

* Where the specification promises nothing, the closed-loop sync tests and
  the three-track soft search at 14 dB are bounded by the model's own counts
  on the same stimulus rather than by a requirement: soft search 30 of 32 at
  14 dB, the sliced-bit search 9, 24, 28 and 32 of 32, the 224-bit first
  sector 16 of 16, and three-track soft sync 2 of 2 at 14 dB.

* The 200-sector throughput runs (``make throughput``) check the a-priori
  answers against the TREADY holds of this release (after every final LLR
  packet and in the cycle a retry is taken), taking each answer's first beat
  in the first cycle outside them, exactly at the bounds and within 16
  cycles for the random decoder. Both runs pass on this release's final
  RTL, and in neither did a first beat meet a hold, so the holds' effect on
  the answers is checked only in the shorter decoder tests.

* Every Verilator run starts from a random state drawn from a seed that the
  test fixes (:doc:`verification`), so a run tries one start pattern, and
  another pattern is tried only when the seed changes. The simulations are
  two-state, so an unreset flop is seen only when its random value makes a
  check fail, and X propagation from reset is checked only on the reduced
  top's netlist (``make gate-reset``). The record of cycle 0 and the first
  clock edge of the RAM wrappers' address-range assertions see the state
  from before reset and are not checked. The tests' trace readers start at
  the reset's release, and the model comparisons at cycle 1. The testbench
  AFE applies the block's AFE codes from cycle 0, which are random before
  reset acts, so two runs of one script with different seeds sample the
  media at slightly different positions. Runs that are compared value for
  value with each other therefore share one seed. The long tier ran from
  random starts (195 of 197 passed, with the quick top-level tests); the two
  that failed were the TREADY backpressure tests, whose runs had different
  seeds, and they now share one. The 200-sector throughput runs and
  ``test_top_throughput_twotrack_iteration`` were not run from random
  starts.

* The throughput runs do not reach every bound of the decoder contract. They
  hold TREADY low for 36 cycles a sector, the allowance for one low ADC word
  between sectors, while the testbench leaves two (read gate is low for
  2 cycles between sectors in the recordings), which allows 37. The whole
  allowance of the decoder tests' own format (45 cycles with a 64-bit
  postamble and the two low words, which
  ``test_top_decoder_whole_allowance`` counts in its recording) is run late
  in every first pass and in the middle of every iteration, with every
  answer exactly at the a-priori bound, and passes.

* A TREADY hold checks something only while a beat waits on it. The tests
  used to time some holds by the clock, and a hold right after a first pass
  can meet no beat at all (the first sector's hold of the old
  ``test_top_decoder_at_bounds`` met none). Every hold of the 4 KB decoder
  tests and the throughput runs now starts after a beat that has another
  beat of its window behind it. Except in the margin searches, the run fails
  unless a beat waited in the hold (``llr_wait.txt``). The throughput runs
  place theirs after the 60th beat before the end of each first pass, or,
  for the random decoder, in up to four stretches after random first-pass
  beats. With this placement the 200-sector run at the bounds and the
  10-sector runs (``test_top_throughput_short`` and
  ``test_top_throughput_short_random``) pass on this release's RTL, and in
  each a beat waited through every cycle of every hold (200 holds of
  36 cycles, ten holds of 36 cycles, and 27 random holds of 193 cycles in
  all). The 200-sector run with the random decoder passes on this release's
  RTL from a random initial state, and a beat waited through every cycle of
  its 572 holds (1 to 33 cycles each).
  ``test_top_decoder_llr_backpressure_in_iteration`` holds for 67 cycles
  after the middle beat of its iteration, and the random tests
  (``test_top_random.py``) give each sector up to four holds, 45 cycles at
  most in all, after random beats of any of its passes. Both fail unless a
  beat waited in every hold. In a three-track pass the random tests hold
  only within the first lower and the last upper window, because the windows
  in between leave in an order set at run time. All ten random seeds and the
  backpressure test pass, and a beat waited through every cycle of every
  hold (179 random holds of 1,284 cycles in all, 50 of them in three-track
  passes, 41 in iterations and 33 in retries). Every TREADY hold in the
  tests now starts after a beat. The one- and three-track backpressure tests
  (``test_top_onetrack_llr_backpressure`` and
  ``test_top_threetrack_llr_backpressure``) hold for the whole allowance
  after a sector's first beat (259 cycles) and after each sector's third
  beat (45 cycles), and ``test_top_decoder_random_inside`` gives each sector
  one-cycle holds after random beats, one for every 20 cycles of its read
  time. All three pass, and a beat waited through every cycle of every hold
  (39 and 54 random holds in the two seeds).

* The reliability-update check of ``sbr_sova_rel_update`` (240 instances
  an engine at full size) costs simulation time. On the reduced engine
  harness with a 19,200-line stimulus the CPU time went from 0.52 s to
  0.67 s, and 0.53 s without that check. The slowdown of the top-level runs
  was not measured.

* ``test_top_onetrack_frequency_offset[300]`` and ``[-300]`` fail at the
  reduced size (``SBR_TB_SMALL=1``, "LLR beats: 318 of 512 in 60000
  cycles") on the RTL before and after the last assertions were added, with
  no assertion firing. The seven runs of
  ``test_top_axi_manager.py::test_top_axi_outstanding_lowered`` fail there
  the same way ("318 of 2064"), and three tests of ``test_tb_holds.py``
  fail there too, on this release's RTL and on the RTL before its last
  mends. Five runs of ``test_top_soft_reset_apriori.py`` failed there as
  well, four with a sync failure of the sector after the soft reset and one
  with LLRs that differ from the model (the model limit listed under
  Function). They pass at full size, which is the size CI runs.

* The metric spread is proved on a 4-state one-track and an 8-state
  two-track build of the ACS with 6-bit metrics, not at the product's 16
  states and 11 bits. The same set-up at full size (``make formal-open``)
  does not close within 10 minutes in either trellis, so at full size the
  pairwise bound and the spread are checked in simulation only, by the ACS's
  assertions.

* The helper invariants of ``formal-apb-read-defined`` list the register
  block's registers by name, so a register added to ``sbr_regs`` with a
  reset must be added there too (:doc:`verification`).

* The APB proofs assume that ``PSEL`` and ``PENABLE`` are low while
  ``i_rst_n`` is low, so they never meet a transfer whose ``PREADY`` cycle
  is the first cycle of a hardware reset. That case is simulated only
  (``test_regs.py``, ``test_top_regs.py``). With the assumption relaxed, the
  copy invariant of ``formal-apb-read-defined`` would have to leave out the
  zone RAM's request flops at the first reset edge, because they then take
  the request of a transfer that began before reset.

* The deadlock proof covers window issue and the LLR retirement, with the
  scheduler's side as assumptions and the LLR values abstracted. That the
  engines and lanes finish every window they are given is checked in
  simulation only. The retirement proofs take about 100 s of CPU each and
  reached their 10-minute limit beside builds on a loaded machine, so CI
  runs ``make formal`` first and alone.

* ``make elab`` checks each module of the full-size design separately, so a
  combinational loop that closes through the ports of two modules is found
  only in the reduced build, which is checked flat.

* The register block refuses a sector command or retry with a field out of
  its documented range (PSLVERR, ``IRQ_STATUS`` bits 10 and 11), but it
  does not check that a neighbor fetch ends below the top of the 40-bit
  address space. Such a fetch wraps to address 0 in bursts that still keep
  to the 4 KB rule, which was read from the RTL and not simulated.

* The front-end DC and AGC loops are blind (not decision-directed), and LMS
  updates from one lane in four. The plan had the DC and AGC loops work on
  the slicer's decisions, and no design review of this change is recorded in
  :doc:`design_review`, which keeps only the reviews of the plan.

Model
-----

* The model takes an a-priori beat that reaches the block before its
  sector waits for it (before the cycle after the last LLR beat of the pass
  it answers, or the cycle after the ``RETRY`` write) as if it had come in
  time, where the block drops it and the rest of that answer. No test sends
  an answer for a pass before its sector waits for it, so the comparisons
  do not meet the difference.

* The reference model's sample path replays a recorded run about three
  times; the detection side of a 4 KB two-track sector with one iteration
  takes a few seconds (``dv/tests/test_model_speed.py`` asserts under 60 s).
  Slot assignment (push index mod 4) and the zone snapshot (taken at the
  command push) are simplified in the model, and slots are left out of the
  comparison.

* The model keeps no segment count, so it cannot tell when the buffer
  overflows, and it takes an aborted sector's end step from the sequencer's
  record rather than the lower of that and ``o_written``. For an overflowed
  sector the two differ (4,116 against 4,096 in
  ``test_top_decoder_apriori_just_late``), and the model then sends LLRs for
  steps that the block erases. That test therefore gives the model the
  overflow cycle from the block's end record and cuts the end step back to
  the segment boundary, as the sample buffer chapter specifies, before it
  compares the overflowed sector's LLRs. The far-past tests still check that
  sector's packets only.

* The 200-sector runs of ``make throughput`` need the model for 20 to 30
  minutes and 4.8 GB on the cut after sector 100 (about 958,000 cycles), and
  the early comparisons of a running test add to the simulation's memory. On
  the previous release's RTL the two runs were therefore simulated side by side with
  the test's script alone (1.87 million cycles in 12 minutes and 0.3 GB
  each, after a 7-minute build of the top). The test then checked the
  finished recordings one after the other (``SBR_TB_RECORDED=1``), and the
  check of the run at the bounds took 24 minutes and 4.8 GB. While layouts
  shared the machine the out-of-memory killer stopped earlier attempts at
  the sector-100 comparison four times. On that RTL it stopped the
  random decoder's check three times, at 2.6 GB, at 4.2 GB and once in the
  simulation, before the run passed whole (38.8 minutes with its
  comparisons while running) on a machine with one layout beside it.

* The model's memory used to grow faster than the cycle count. The timing
  model kept a flag for every cycle since reset, and the sample path's
  replay copied it into every checkpoint, which made the memory grow with
  the square of the cut's length. That is fixed, and the records are
  unchanged. On a 142,028-cycle cut of the 200-sector run the peak fell from
  1.28 GB to 0.73 GB (9.0 to 5.2 KB a cycle). The rest grows with the cut,
  mostly the per-cycle records of the front end and the equalizer (about
  3 KB a cycle).
