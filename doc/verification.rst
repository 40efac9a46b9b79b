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
seed. ``SBR_SMALL`` is a reduced configuration for simulation, proofs and
layout, and the stated targets are for the full size.

Every Verilator run starts from a random initial state. ``run_sim`` in
``dv/tests/conftest.py`` starts each simulation binary with
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, and because the builds
use ``--x-initial unique``, every flop and memory word without a reset starts
from a value drawn from N. N also sets the values that ``--x-assign unique``
gives explicit X assignments. The stimulus still comes from
the test's own seed (the benches' ``+seed`` plusarg, the script's
``set seed``). N is fixed by the test, so a failure repeats when the test is
run again:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Run
     - N
   * - Unit bench or harness with a seed of its own (``test_regs[2]``)
     - That seed
   * - ``test_top_random_*``, ``test_top_decoder_random_inside``
     - The test's seed
   * - ``test_top_onetrack_random_initial_state``
     - 12345
   * - Any other top-level run, gate-level runs included
     - A hash of the run's name (``onetrack_snr20``)
   * - Any other unit run
     - A hash of the test's node id, parameters included

Verilator reads the seed with ``atoi`` and picks a seed of its own for 0, so
a seed of 0 or above 2,147,483,647 is hashed like a name. Every run prints
its seed (``sbr_regs_tb +verilator+seed+2``), which pytest shows with a
failing test's captured output, and the message of a failed run or of a
top-level run without ``TB PASS`` gives it too. To repeat a run by hand, we
start the binary under ``build/`` from the repository root with the same
plusargs. A top-level record of cycle 0 holds the flops' values from before
the first edge, which are random and can look like a handshake, a sector
start or an overflow. Every reader of a top-level trace (``llr.txt``,
``apr.txt``, ``sector.txt``, the AXI records and the rest) therefore goes
through ``tb_run.trace``, which leaves out the records taken before reset is
released. The release is the first cycle whose ADC record (``adc.txt``, which
carries ``i_rst_n``) shows the reset high, cycle 9 after the testbench's
opening reset, and a recording without one fails the reader. The model reads
its inputs the same way. The unit-boundary comparisons with the model and
the AFE code comparisons are the exception, because the model gives the
values in reset too. They start at cycle 1 (``tb_run.FIRST_COMPARED_CYCLE``),
after the first edge. The ADC record itself and the AFE model's position
record are read whole, since they are the testbench's and not the block's.
For the same reason the address-range
assertions of ``sbr_ram_sp`` and ``sbr_ram_1r1w`` are disabled until the
first clock edge has passed, and a unit bench must ignore the unit's outputs
while reset is applied. The same holds for the other checks of units without
a reset (the clock gate model from its first falling edge, ``sbr_sova_best``
after one edge and ``sbr_bmu_weight`` after two) and for the reset checks of
``sbr_llr`` and ``sbr_top``. ``sbr_sova_rel_update`` has no clock, so its
check is a deferred immediate assertion.

Unit tests
----------

The hardest units have their own testbenches in ``dv/units``. A harness reads
a stimulus file, drives the unit every cycle and writes every output to a
file, which the test compares with the model. The register block, the AXI
manager and the RAM wrappers have self-checking testbenches instead, which
carry their own reference (the register map, a hashed memory image, a
reference array) and pass with ``TB PASS``. The capture testbench records its
stimulus and write channels, and the test builds the expected bytes from the
stimulus.

The harnesses of the front end, defect monitor, equalizer, timing loop and
sync take their clock and their stimulus and output files from
``dv/units/sbr_unit_stimulus.svh``. The self-checking benches of the AXI
manager, the register block, the sample buffer and the scheduler draw their
own stimulus instead and end with ``TB PASS`` or ``TB FAIL``. They share the
clock, the error count, a cycle watchdog and the verdict through
``dv/units/sbr_unit_checks.svh``, and each sets the error limit and the cycle
limit at which its run stops. Both files are included with their path from the
repository root, so Verilator must run there, as ``dv/tests/conftest.py`` does.

A self-checking bench must fail on its own when the unit hangs. Without a
limit, a bench that waits for a handshake is only stopped by the test's
wall-clock time-out, which says nothing about where it stuck. The watchdog ends
the run with ``TB FAIL watchdog`` and a non-zero exit once the bench reaches
its cycle limit without a verdict, and the verdict line gives the cycle count
(``TB PASS after 11260 cycles``). The capture bench
(``dv/units/axi/sbr_capture_tb.sv``) has the same watchdog of its own, set
with ``+max_cycles``. A run that stops without a verdict fails the test too,
because the tests require ``TB PASS`` in the output. Each limit sits well above
the longest run among the bench's tests, full and reduced builds alike:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Bench
     - Longest passing run (cycles)
     - Watchdog (cycles)
     - Own loop limit (cycles)
   * - AXI manager
     - 13,695
     - 200,000
     -
   * - Capture
     - 686
     - 20,000
     -
   * - Register block
     - 11,260
     - 200,000
     -
   * - Sample buffer
     - 93,962
     - 1,000,000
     - 400,000
   * - Scheduler
     - 148,003
     - 3,000,000
     - 2,000,000

The sample buffer and scheduler benches also end their main loop at a limit of
their own and report what did not finish (the scheduler lists its unfinished
sectors). Their watchdog sits above that limit and only catches a wait outside
the loop.

None of the harnesses can hang, those of the BMU lane, the LLR lane and unit
and the SOVA engine included. They drive every cycle from the stimulus file
and never wait for the unit. A unit that stalls shows up as missing or wrong
records in the comparison with the model. The one wait among them, ``await``
in the LLR unit harness, stops the run after 100,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test file
     - What it checks
   * - ``test_sova.py``
     - SOVA engine against the model: random and extreme branch metrics, both
       trellises, both contexts interleaved, stalls, clear mid-window,
       noiseless decisions and the sign invariant. Each extreme run has an
       all-tie, an all-BM_MAX and two 0/BM_MAX windows at both sizes.
   * - ``test_sova_harness.py``
     - The engine harness runs and stops on a broken interleave rule.
   * - ``test_bmu.py``, ``test_bmu_lane.py``
     - BMU lane against the model and against an independent implementation
       of :doc:`bmu`, every trellis, aborted sectors.
   * - ``test_bmu_weight.py``
     - The scale unit for every variance from 0 to 65,535 against the scale
       formula of :doc:`bmu`, with the unit's accuracy and floor checks on.
   * - ``test_llr.py``, ``test_llr_lane.py``
     - LLR lane against the model and an independent implementation,
       including the study's two-track example, ties and saturated
       wrong-sign a-priori.
   * - ``test_llr_unit.py``
     - Retirement order, packets and TUSER, the a-priori ring and its discard
       rule, an answer presented one to four cycles after the last LLR beat
       of a first pass or an iteration in every mode (no discard, TREADY held
       for three cycles, data read back), an answer to a retry presented in
       the cycle of the retry handshake or the next in every mode (no
       discard, TREADY low in the handshake cycle only, data read back), the
       read port's skid and registered ready, the ring's release with
       interleaved three-track windows, a drain inside a packet and the
       closing beat it adds (every field checked against :doc:`llr`), drain
       and clear, reset in mid-traffic, with the retirement checker of the
       formal proofs bound in. A drain whose first cycle meets each beat of a
       six-beat a-priori packet, or comes before or after it: TREADY in that
       cycle, the beats taken and the discard count.
   * - ``test_llr_model.py``
     - The model against the worked examples of the documents and the study.
   * - ``test_model_sector.py``
     - The sector-level model on sectors from its own media model: noiseless
       sectors of every mode decoded without error, two-track packet order,
       global iterations (extrinsic signs with agreeing and with saturated
       wrong-sign a-priori), aborted sectors and the a-priori order rule, and
       the register model's refusal of commands and retries out of range.
   * - ``test_model_sample_path.py``
     - The sample-path model alone: the soft mark search against the
       correlation examples of :doc:`sync` and against the hard search on
       clean samples, a threshold above the peak, preamble re-acquisition
       within the retry limit and not below it, the firmware's clear of a
       failed reader, the variance of a newly detected track taken from T0's,
       and timing, equalizer and front-end states that must not grow over a
       long run, because the replay copies them at every checkpoint.
   * - ``test_model_speed.py``
     - Run time of the model's detection side on a 4 KB two-track sector
       with one iteration, under 60 s.
   * - ``test_accuracy.py``
     - Fixed-point model against the floating-point detector on the study's
       channel, one sector a mode. The full sweep of the accuracy target is
       in the long tier and in ``make accuracy``. In the long tier,
       ``test_top_rtl_at_accuracy_snr`` feeds the same channel to the whole
       block at the one- and two-track operating points. Every beat must
       equal the model, and the bit errors of every track must be exactly the
       model's own on the same samples.
   * - ``test_equalizer.py``, ``test_timing.py``
     - Equalizer and timing loop against the model, cycle by cycle.
   * - ``test_timing_first_sector.py``
     - The model's sample path in closed loop on a first sector after reset,
       in the long tier. At -300 ppm with the 256-bit first-sector preamble,
       every closed-loop seed must find its mark at the right step at 22 and
       24 dB from either starting phase. A 224-bit preamble is below that
       minimum, so there the bound is the model's own count of 16 of 16. A
       first sector of 8,192 bits read without K at ±50 to ±300
       ppm must keep its phase error under 0.25 bit and end with a mean
       frequency code within 8 codes of the offset.
   * - ``test_eq_timing_harness.py``
     - Both harnesses from random initial state with assertions on.
   * - ``test_frontend.py``, ``test_sync.py``, ``test_defect.py``
     - Front end, sequencer and defect monitor against the model, with every
       output line of the harness compared. The model's AGC tracks noiseless
       random data in the testbench's zone within 12 % of its mean. Each soft
       search case of ``test_sync.py`` must also show the outcome it is named
       for in the model's end records (sync_fail and sync_retries of both
       sectors). Its clean peak for the harness's 16-bit mark is 2,004 to
       2,126, so the case above the peak uses a threshold of 2,500. In the
       long tier, ``test_soft_search_closed_loop`` runs the model's sample
       path in closed loop on 32 one-track sectors a point. The soft search
       must find every mark at the right step at 18, 20 and 24 dB. Nothing is
       promised at 14 dB or for the hard search, so those points must reach
       the model's own counts (soft 30 at 14 dB, hard 9, 24, 28 and 32 at 14,
       18, 20 and 24 dB).
   * - ``test_frontend_unit.py``, ``test_sync_unit.py``, ``test_defect_unit.py``
     - The same units against independent implementations of their documents.
   * - ``test_defect_corners.py``
     - Defect monitor corners against the model: readers stuck far from zero
       with the asperity detector off, which must drop out and fail a
       reader, an asperity flagged just before a clear, and the ADC level
       flag at thresholds 1, 46 and 63 on both signs and at both rails.
   * - ``test_sample_buffer.py``, ``test_scheduler.py``
     - Buffer data integrity, ordering, release, overflow and abort. Window
       tiling, issue rules, ordering, release, status and retry.
   * - ``test_regs.py``
     - Register block: reset values, masks, PSTRB and PSLVERR, zone words and
       the snapshot the sequencer sees (also a zone write that meets a
       command's take), commands through the preparer, status records,
       counters and interrupts, retry, soft reset and a reset in
       mid-transfer, on three seeds, and back-to-back transfers with PSEL
       held high. Commands and retries out of range go between good ones,
       and only the good ones may reach the preparer and the scheduler.
       ``STATUS_POP`` (with 1 to 3 records queued), ``CMD_PUSH``, ``RETRY``
       and ``CTRL.soft_reset`` writes whose first access cycle is one cycle
       before, at and one cycle after the soft reset's clear cycle. Zone
       writes with every ``PSTRB`` value and a hardware reset of 1 to 6
       cycles from their first access cycle, their ``PREADY`` cycle or the
       cycle after, with the word read back after the reset.
   * - ``test_axi.py``
     - AXI manager: fetch bursts (attributes, 4 KB boundaries, the
       outstanding limit), error bits and written bounds, the lanes' buffer
       reads and the stream, a soft reset in mid-fetch and the clear after
       it, write channels idle without a capture. Seven knob sets vary the
       sector length, outstanding limit, error rate, backpressure and bank
       contention. Four directed runs give the slot of a 480-bit sector with
       a fetch to a shorter or a longer sector without one, once the fetch
       is complete or while it is in flight, and check the slot's progress
       against that fetch in every cycle. Two more lower
       ``AXI_CFG.outstanding`` from 6 to 0 and flip the cache and protection
       bits in one cycle, swept from three cycles before the AR handshake of
       a fetch's first burst to one after the second's, with ``ARREADY`` for
       the second burst at once or three cycles late. Every burst is checked
       against the ``AXI_CFG`` of the cycle before its ``ARVALID`` rose.
       An error beat taken from two cycles before to two cycles after the
       cycle before a drain: the error pulses, the written count and the
       error bits.
   * - ``test_capture.py``
     - Capture unit: each source on several lanes and tracks, from the
       earliest window start on, the soft mark search, windows split at
       4 KB, write backpressure the FIFO absorbs and one it does not
       (overrun), a write error response, a soft reset with a burst open, a
       sector that syncs while a capture waits, captures not armed and of
       zero beats. The previous capture's last write response in every
       cycle from four before a sector's sync pulse to three after its start
       record, on the hard and the soft mark path, with the second sector
       captured from its own window or not at all.
   * - ``test_ram.py``
     - One- and two-port RAM wrappers under random traffic, as plain arrays
       and as tiles of the macro models, at the neighbor bank's 34 x 1152
       and an odd 100 x 300.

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
   * - ``test_tb_layout.py``
     - The testbench's own sector layout, in Python without a build: placed
       by the media's rule, each back-to-back sector lies its prepare gap
       past the AFE or its sequence gap past the sector before, including a
       4 KB sector after short ones.
   * - ``test_tb_holds.py``
     - The tests' TREADY hold placement and its check, in Python without a
       build: a hold after a beat that closes a window is refused, in two-
       and three-track passes and across passes of different modes, and on
       made-up records a hold that took a beat, met no waiting beat or never
       started fails.
   * - ``test_tb_trace.py``
     - The trace readers on a made-up recording whose cycle-0 records look
       like events on every trace (an LLR and an a-priori beat, AXI and APB
       handshakes, a start and an overflowed end of a stray tag, a clear).
       Each reader must give the recording's real events, where a reader of
       the whole trace picks up the stray ones (``armed_cycle`` of the capture
       test gives cycle 0, ``overflow_cycles`` of the decoder tests an
       overflow). A recording without a release of reset is an error. Then an
       idle top-level run on the first of seeds 1 to 8 whose cycle-0 record
       holds an event, in which every reader must find nothing and reset must
       be released in cycle 9.
   * - ``test_top_regs.py``
     - Reset values, read and write, PSTRB, PSLVERR, back-to-back transfers,
       queue full and empty, status order, counters and interrupts, soft reset,
       hardware reset in mid-traffic with an access in the first cycle after.
       Each kind of command out of range pushed between good sectors, which
       must run bit-exact with the model while the bad ones never fetch or
       start. A ``STATUS_POP``, a ``CMD_PUSH``, a ``RETRY`` and a status word
       read whose first access cycle is one before, at and one after the soft
       reset's clear cycle, with one to three records queued: PSLVERR, the
       read data, ``CMD_DROPPED`` and the rejected retries as the register
       rules give them, the queues empty and the epoch advanced after it, and
       the next sectors' records once each as the model has them. Each run
       checks in ``clear.txt`` that its transfer fell where it was placed.
       Zone writes with every ``PSTRB`` value and a hardware reset of 1, 3 or
       6 cycles from their first access cycle, their ``PREADY`` cycle or the
       cycle after (``apb_write_reset``), the placement checked in
       ``apb.txt`` and every word read back after the reset.
   * - ``test_top_media.py``
     - The head, media and AFE models against the interface contract.
   * - ``test_top_onetrack.py``
     - One-track sectors end to end: noiseless, noisy and bit-exact, back to
       back, frequency offset.
   * - ``test_top_onetrack_control.py``
     - One-track sectors under flow control, errors and resets: TREADY held
       low for the decoder contract's whole allowance after a sector's first
       beat (a beat of its window must wait through every cycle of the hold),
       random and periodic TREADY, early and late neighbor data, a neighbor
       error response, sync failure, an empty command queue, both resets in
       mid-traffic with an access in the first cycle after, a soft reset with
       a fetch outstanding, random initial state. A reset in mid-traffic must
       land after at least 8 and before all 63 beats of the sector, and the
       soft reset's closing beat must follow the rule of :doc:`llr`. The
       sector after either reset must equal the model. The sector that the
       soft reset cuts is left out of the model comparison, because the
       block's timing decides where the drain cuts it. Of the sector that the
       hardware reset cuts, the beats sent before the reset must be the first
       beats the model gives for that sector run to its end, and it must
       leave no status record.
   * - ``test_top_twotrack.py``
     - Two-track sectors: noiseless (512 bits and 4 KB), noisy and bit-exact,
       back to back, a one-, two-, one-track mode change.
   * - ``test_top_threetrack.py``
     - Three-track sectors with K: noiseless, noisy and bit-exact, back to
       back at lengths that put windows on both sector edges, LLR
       backpressure with the cascade in flight (TREADY low for the allowance
       after each sector's third beat, and a beat must wait through every
       cycle of the hold), K late (the BMU waits) and K with an error
       response, mode changes to and from three tracks, the soft mark search,
       and sectors at the accuracy run's SNR. With the soft search both
       sectors must sync at 18 dB. The 160-bit preamble is a known miss at
       14 dB, so there the floor is the model's own count on the same
       samples, 2 of 2, and block and model must sync the same sectors. At
       the accuracy run's SNR the bit errors of every track must be exactly
       the model's own on the same samples.
   * - ``test_top_noiseless.py``
     - Noiseless sectors in every mode on fixed seeds, back to back at up to
       4 KB, at 0 and ±300 ppm with K in time and with K late. With K late
       every sector of the run, the first after reset included, is read
       without K (see :doc:`timing`). Every sector must be free of bit errors
       on its matching tracks (T0 and T1 in three-track mode) and every port
       must equal the model. Three short sectors a mode run in ``make test``,
       and eight runs of four sectors a mode (24 runs) in ``make test-long``.
   * - ``test_top_iteration.py``
     - One global iteration of one- and two-track sectors, bit-exact, a-priori
       saturated with the wrong sign, a-priori beats no pass waits for, signs
       of a noiseless iteration.
   * - ``test_top_apriori_start.py``
     - A-priori answers offered 1, 2 or 3 cycles after the last first-pass LLR
       beat of a sector in each mode, and 1, 2, 3 or 16 cycles after the last
       beat of iteration 1 of a sector with two iterations. Every beat must
       be taken and none discarded, every pass must send its record, and
       every port must equal the model. Where the block holds TREADY, the
       cycle in which the first beat was offered is read from
       ``apr_wait.txt``.
   * - ``test_top_soft_reset_apriori.py``
     - A datapath soft reset written while a sector waits for the a-priori
       data of its next iteration, timed with the script's ``wait_pass``:
       the ``CTRL`` write's setup phase 2, 3, 5 or 40 cycles after the edge
       that took the last first-pass beat of a 288-bit sector in each mode
       with 1, 2 or 3 iterations, 2 cycles after the last beat of iteration 1
       of a sector waiting for its second answer, and 130 cycles after the
       first pass of the first of four sectors of mixed modes in flight. The
       write's cycle is checked in ``apb.txt`` against ``llr.txt``. No
       assertion may fire, the soft reset must complete (``CTRL.soft_reset``
       and busy clear, epoch 1, the done bit set), the cut sectors must close
       their packets and the waiting one send nothing more, a late answer in
       the old epoch must be dropped and counted in ``ERR_COUNT5``, and a
       sector with the same tag after the soft reset must run every pass with
       clean records and equal the model.
   * - ``test_top_decoder.py``
     - The decoder contract: 4 KB two-track sectors with an iteration with the
       decoder at every bound at once, TREADY low for the whole allowance late
       in each first pass or in the middle of each iteration, far past each
       bound (late or slow a-priori, TREADY held too long) and just past them
       (an answer a few cycles past the measured margin, a hold one cycle over
       the allowance), searches for the smallest lateness and hold that
       overflow, a random decoder inside the contract, LLR backpressure during
       an iteration, a soft reset in mid-iteration. Every TREADY hold starts
       after a beat that has another beat of its window behind it. The
       random decoder gives each sector one-cycle holds after beats of
       either pass drawn at random among those, one for every 20 cycles of
       the sector's read time, so TREADY is low about one cycle in twenty.
       Every test with holds, except the margin searches, fails unless a
       beat waited in every hold (``llr_wait.txt``).
   * - ``test_top_defect.py``
     - Asperities and drop-outs through the front end, defect monitor and
       erasure spans (LLRs over a span zero, AFE codes unchanged in every
       cycle a hold stops, for a long hold and for the shortest one of a
       single event step), an asperity over the
       sync mark, a drop-out at the start of data, overlapping spans, a reader
       failing mid-sector (dead and stuck) with the switch to the two-reader
       seeds until firmware clears it. The erased steps come from the model's
       own defect detection on the same samples. The LLRs must be zero
       exactly on them, and ``erased_steps`` and ``defect_events`` must equal
       the model's counts.
   * - ``test_top_defect_sync.py``
     - An asperity on one reader over the sync mark, with the mark found on
       the other tracks and the span reaching into the data.
   * - ``test_top_retry.py``
     - Retry of held one-, two- and three-track sectors under the zone's retry
       policy (three-track pass, other LLR scale, a-priori from the decoder,
       release by the policy), a retry for a sector not held, held sectors
       filling the buffer until the next sector overflows, a soft reset with a
       sector held, a retry and a release with mode 3 refused ahead of a good
       retry, and an answer to a retry with a-priori input whose first beat
       is offered in the cycle after the ``RETRY`` write and must be taken
       in the next (``apr_wait.txt``, ``apr.txt``) with no discard. Two held
       4 KB sectors leave two segments, so the next sector must end with its
       overflow at exactly step 4,096.
   * - ``test_top_random.py``
     - Constrained-random runs, one plan a seed: groups of up to four
       back-to-back noiseless sectors of 64 bits to 4 KB in mixed modes, with
       K in time or late, random AXI latency and AR backpressure, up to two
       iterations fed the written bits, the wrong sign (saturated or at the
       lanes' clip), zero or random values, one held sector a group retried
       under a random zone policy (and released when the policy keeps it),
       and up to four TREADY holds a sector after random beats of its
       passes, within the contract's allowance in all. Every LLR
       beat and AFE code must equal the model, and the status records must
       be the model's, each sector's in pass order and in any order between
       sectors, as the status queue allows. Every pass must leave one clean
       record, no overflow, discard or rejected retry may be counted, and
       every pass that should decode the written bits must on its matching
       tracks (T0 and T1 in three-track mode). These are first passes,
       retries in the command's own mode without a-priori input, and
       iterations fed the written bits, judged a-posteriori. A beat must have
       waited in every hold (``llr_wait.txt``). Two short seeds run in
       ``make test`` and eight longer ones in ``make test-long``.
   * - ``test_top_soft_reset_random.py``
     - Datapath soft resets at drawn moments among groups of one to three
       back-to-back sectors in mixed modes and lengths (64 to 1,008 bits),
       with or without K, iterations answered 0 to 40 cycles after their
       pass, held sectors retried with and without a-priori input, random
       TREADY or holds, and K in time or late. Each soft reset comes 0 to 8
       cycles after a pass, inside an a-priori answer, after a ``RETRY``
       write, around a ``STATUS_POP`` or a ``CMD_PUSH``, in mid-pass, while
       a group is prepared or read, or with the status queue full, and some
       are written twice back to back or followed by pops in the drain.
       Every soft reset must end once with the next epoch, empty queues and
       the done interrupt. ``CMD_PUSH`` and ``RETRY`` must end with
       ``PSLVERR`` exactly when their first access cycle falls in a drain.
       No LLR beat of an epoch may leave after its clear, the drain may send
       only the output FIFO's beats and one closing beat, and every packet
       of a cut sector must be its window's packet or the start of it closed
       by that beat. A-priori beats in a drain, from its first cycle, must
       finish the packet in progress. ``ERR_COUNT5`` must count every beat
       after a clear for a sector of an earlier epoch and no other, and no
       beat taken in a drain. Every record
       is read once, each sector's records are the first of its passes in
       order, and the sectors after the last soft reset must complete and
       equal the model in every beat and record, with the AFE codes of the
       whole run. Three seeds of at least 14 soft resets run in ``make test``
       and six of at least 30 in ``make test-long``.
   * - ``test_top_axi_manager.py``
     - A slot reused by a shorter sector without a neighbor fetch after a
       sector with one, and ``AXI_CFG.outstanding`` lowered from 6 to 0 at
       every cycle from three before to three after the AR handshake of a
       fetch's first burst, with ``ARREADY`` held (``axi_ar_hold``). The
       write's cycle is checked in ``apb.txt`` and ``axi_ar.txt``, every
       burst whose ``ARVALID`` rose two or more cycles after the write must
       have no other burst in flight, and every port must equal the model.
       A soft reset written in each of seven cycles against a fetch with
       error beats, so that an error beat's handshake falls from three cycles
       before to three after the write's ``PREADY`` cycle. ``ERR_COUNT4``
       must count the error beats taken before the drain, as found in
       ``axi_r.txt`` and ``apb.txt``.
   * - ``test_top_capture.py``
     - Diagnostic capture of each source against the recorded ports, a window
       across 4 KB boundaries, the outstanding limit, write backpressure the
       FIFO absorbs and one it does not (overrun), a write error response, a
       soft reset in mid-burst. The front-end and equalizer words are traced
       from the block's wiring, so a capture of those sources first needs
       every unit boundary of the run to agree with the model.
   * - ``test_top_capture_rearm.py``
     - Pairs of capturing sectors, the first capture's write response held
       so that it comes from 9 cycles after to 8 cycles before the second
       sector's sync pulse (from ``seq.txt`` and ``axi_b.txt``), with the mark
       ending in every lane, at start 16 and -58. The second sector must be
       captured from its own window (bytes against ``adc.txt``) or not at
       all, with ``CAPTURE_STATUS`` and ``CAPTURE_WRITTEN`` to match, and each
       lane must meet both outcomes.
   * - ``test_top_soft_reset_drain_start.py``
     - A soft reset whose drain's first cycle meets each beat of a six-beat
       a-priori packet of an idle block, with another packet behind it, and
       beats 0, 1, 6 and 11 of the answer a one-track sector waits for.
       The placement is read from ``apb.txt`` and ``apr.txt``. A packet in
       progress must be taken to its TLAST and nothing else in the drain,
       TREADY must stay low with a beat waiting (``apr_wait.txt``), and
       ``ERR_COUNT5`` must rise by exactly the beats taken outside the drain
       that no sector waited for.
   * - ``test_top_stats.py``
     - Every statistics field of the status record against the model or the
       testbench's own count, on sectors with defects, sync misses, neighbor
       errors and re-acquisitions, and the error counters' saturation and
       clear rules. On the sector with defects, ``erased_steps``,
       ``defect_events`` and the zero LLRs must follow the model's own defect
       detection.
   * - ``test_top_occupancy.py``
     - Three back-to-back three-track sectors with the engine trace on: the
       latency target on every sector, no overflow and, on 4 KB sectors, at
       most 19 of the 20 contexts busy on average over the middle sector's
       data.
   * - ``test_top_context_limit.py``
     - A 4 KB two-track sector with an iteration followed by two 4 KB
       three-track sectors, and two such two-track sectors followed by one
       three-track sector, with the decoder at the contract's bounds. No
       sector may overflow or abort, each three-track first pass must meet the
       latency target, the iteration must take its a-priori data more slowly
       than the decoder offers it (which shows that the case is past the
       context budget), and every pass must be bit-exact with the model.
   * - ``test_top_resync.py``
     - A held sector whose mark is found only after one preamble
       re-acquisition, retried at another LLR scale, both passes bit-exact.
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
keeps the one-track tests of ``test_top_onetrack.py``, the one-track resets
in mid-traffic, the media and register tests, and the short tests of the
other files, one or two in most of them. Tests that do not pass yet stay in the suite, marked
expected-to-fail with their reason, and :doc:`known_issues` lists them.

Coverage
--------

``make coverage`` runs the tier of ``make test`` once, with every unit and
top-level testbench built with Verilator's line, branch and user coverage
(``--coverage-line --coverage-user``) into ``build/coverage``, and then merges
and reports the counts with ``dv/cover/report.py``. CI runs it in place of
``make test``. Each simulation writes its own counts file, so runs on
parallel workers never share one, and the merge is made with
``verilator_coverage``, which also writes an lcov file and annotated sources
next to the report. Wall-clock limits of instrumented runs are doubled.

Only files in ``rtl/`` are counted. The testbenches, the cover modules and the
macro models are left out. We count points, not source lines:

* A line point is one of Verilator's statement blocks. The line figure is
  the share of line points in ``rtl/`` that were counted at least once, in any
  instance of any run.
* A branch point is one arm of an ``if``, ``case`` or ``?:``. The branch
  figure is the share of branch points counted at least once, in the same way.

A point inside a row of ``dv/cover/exclusions.tsv`` is left out of both
figures. Each row names a file, a line range, the text of its first line and
the reason, and the report fails when a row's first line no longer holds its
text, so an exclusion cannot drift onto other code when the RTL changes.
``build/coverage/report/missed.txt`` lists every point not hit.

The target is 90 % for each figure. The report also fails when a test fails
or when any cover point below is missed.

Cover points
~~~~~~~~~~~~

The test plan's cover points are ``cover property`` statements in the modules
of ``dv/cover``, which are bound into the RTL modules whose signals they
watch. A point therefore counts whether a unit testbench or the top-level
testbench hits it. Verilator's ``get_coverage()`` returns 0, so the report
reads each point's count from the merged counts and lists it as hit or
missed.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Item
     - Bound into
     - Points
   * - Modes
     - ``sbr_sync``
     - A sector starts in one-, two- and three-track mode.
   * - Mode changes
     - ``sbr_sync``
     - A sector starts in another mode than the sector before it: one to two
       tracks, two to one, into three tracks and out of three tracks.
   * - Errors and aborts
     - ``sbr_sync``, ``sbr_axi``, ``sbr_capture``, ``sbr_llr``,
       ``sbr_scheduler``, ``sbr_defect_reader``, ``sbr_regs``
     - An end record with ``sync_fail`` and with each ``abort_*`` bit, the
       empty command queue, a neighbor read error, a discarded a-priori beat,
       a rejected retry, a reader declared failed, a capture write error, a
       capture overrun and PSLVERR.
   * - Backpressure
     - ``sbr_llr``, ``sbr_axi``, ``sbr_capture``
     - TREADY low with TVALID high on the LLR stream and on the a-priori
       stream, and the ready low under a valid on the AXI read address, write
       address and write data channels.
   * - Resets in mid-traffic
     - ``sbr_top``
     - The hardware reset and the start of a soft reset while a sector is in
       the sample path, an engine context is busy, an LLR beat waits, a
       capture is running or a neighbor fetch is under way.
   * - Iterations and retries
     - ``sbr_scheduler``
     - A window of an iteration pass and of a retry pass is issued, and a
       retry command is taken with and without ``release_hold``.
   * - Defects
     - ``sbr_defect_reader``, ``sbr_defect``
     - An asperity and a drop-out flagged on a counted step, and a switch to
       the two-reader seeds (at any time and during a sector).
   * - Late K
     - ``sbr_sync``, ``sbr_bmu_lane``
     - A sector with ``nbr_enable`` starts without ``nbr_in_time``, and a BMU
       context waits on a neighbor word not yet written.

Results
~~~~~~~

The last run of ``.ci/run`` on this release's RTL, on an 8-core machine,
gave the figures below for ``make coverage``. The tier passed (472 tests, no
known failure), and the coverage step took 1,229 s of wall time beside
other runs.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Result
   * - Line points in ``rtl/``
     - 97.8 % (1,027 of 1,050), target 90 %
   * - Branch points in ``rtl/``
     - 99.2 % (1,432 of 1,444), target 90 %
   * - Cover points
     - 37 of 37 hit

The lowest files are ``sbr_llr_apr.sv`` (87.7 % of line points) and
``sbr_frontend_lane.sv`` (88.9 %). In both the unhit points are arms of
functions called from continuous assignments (``track_count`` and
``times_tracks``, and the interpolator's ``coef_row``). We have not excluded
them. Note that every arm of ``track_count`` reads 0 although one-, two- and
three-track sectors passed through the unit, so Verilator may not count
function lines reached from a continuous assignment.

The resets in mid-traffic are hit by ``test_top_onetrack_hw_reset_mid_traffic``
and ``test_top_onetrack_soft_reset_mid_traffic``, which run in the tier for
that reason. The reset tests of ``test_top_regs.py`` reset the block with no
sector in flight. The capture write points are bound into ``sbr_capture``,
where ``test_capture.py`` hits them.

The instrumented builds are slower. The full-size top-level testbench took
at least 2,450 CPU seconds to build with coverage, against about 1,100
without, on a loaded machine, and the reduced scheduler testbench ran 1.45
times the CPU time of its plain build (7.27 s against 5.00 s over six runs).
The top-level simulations were not timed against a plain build.

Corner cases
------------

The requirements name five corner cases. Each has its own top-level test,
which must match the model bit for bit. These tests run many cycles, so they
are in the long tier (``make test-long``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Corner case
     - Test
   * - An asperity over the sync mark
     - ``test_top_defect.py::test_top_defect_asperity_on_sync_mark`` and
       ``test_top_defect_sync.py::test_top_defect_asperity_on_mark_one_reader``
   * - A reader failing mid-sector
     - ``test_top_defect.py::test_top_defect_reader_failure`` (``dead`` and
       ``stuck``)
   * - A-priori LLRs saturated with the wrong sign
     - ``test_top_iteration.py::test_top_iteration_wrong_apriori_clipped``
       (``onetrack`` and ``twotrack``)
   * - A mode change between back-to-back sectors while the buffer is
       occupied
     - ``test_top_twotrack.py::test_top_twotrack_mode_change``,
       ``test_top_threetrack.py::test_top_threetrack_mode_change``, and past
       the context budget ``test_top_context_limit.py``
   * - Known-neighbor data arriving late, which must stall rather than be
       used stale
     - ``test_top_threetrack.py::test_top_threetrack_neighbor_late`` and
       ``test_top_onetrack_control.py::test_top_onetrack_neighbor_timing``
       (``2500-False``)

The first asperity test puts a full-scale asperity on every reader over all
16 bits of the mark. It requires the asperity to be flagged within 8 bits
and, if the mark is found, the LLRs over the span to be zero. With its seed
the block and the model both miss the mark, so the second test covers a
found mark: the asperity is on reader 0 only, from 12 bits before the data,
and the sector must sync with T0 in ``sync_miss`` and zero LLRs on every
track over the span.

Both late-K tests require that no LLR beat leaves before the AXI beat that
carries K under its last step. Both mode-change tests require each sector's
start record, which comes the cycle before its first buffer write, to come
before the last LLR beat of the sector ahead of it, so every change is made
with the buffer occupied.

Every test in the table passed at full size in one ``make test-long`` run on
this release's RTL, before the ACS got its trellis parameters (Yosys finds
the default build equivalent to the ACS before them).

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
The stand-in holds TREADY low for 36 cycles after the 60th beat before the
end of each first pass, where the rest of a window is waiting. A second run
does the same with a random decoder inside the contract, which spends up to
the same 36 cycles a sector in up to four holds after random first-pass beats
that do not close a window. In both runs every hold must keep every beat back
and meet a beat waiting in at least one of its cycles.

The media is noiseless, so every LLR of both passes of every sector must
carry its written bit's sign, and every status record must be free of aborts
and sync failures. The model cannot hold a whole run, so it runs twice on a
copy of the recording cut after the last beat of the sectors it checks:
once for the first ten sectors and once for sector 100. Each time every LLR
beat of both passes of those sectors, every AFE code and every status record
read up to the cut must equal the model's. Records of different sectors are
compared in the order the interface allows (each sector's own records in pass
order). The 10-sector runs (``test_top_throughput_short`` at the bounds and
``test_top_throughput_short_random``) make the same checks on a shorter run,
without the occupancy target.

The model needs 4.8 GB and 20 to 30 minutes on the cut after
sector 100. So we start each comparison as soon as the recording has passed
its cut, while the simulation goes on. The testbench flushes its record files
every 16,384 cycles, which tells the test how far a file being written is
complete. When the run has finished, the cut is made again from the whole
recording, and the earlier comparison stands only if the two cuts hold the
same records. Otherwise the comparison is made again. Every check of a run
prints its outcome (occupancy, a-priori delays, status records, bit errors by
sector and track, the first-pass latency and both comparisons), and the
failures are raised together at the end, so one run gives every figure.

The interface lets the block take an a-priori beat late while its ring is
full, which it names only for an iteration that meets three-track first
passes, in the three cycles after the handshake of every LLR beat with TLAST
and ``final_packet`` set, and in the cycle a retry is taken. These runs have
two-track sectors alone and no retry, so each answer's first beat must be
taken in the first cycle from its offer that lies in none of the
final-packet holds. The offer is the answer's delay after the
sector's last first-pass beat, or later while the answer ahead of it is still
being sent. The test works it out from the recorded a-priori stream, paced as
the stand-in paces it. At the bounds this is checked to the cycle. The random
stand-in also skips 40 % of the cycles before a first beat, so there the beat
may come up to 16 cycles after its offer, and a hold can add to that.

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
run of the same sectors without asperities. The spans that the status records
of that clean run count are the false alarms. A few sectors are compared with
the model bit for bit.

``make robustness`` on the previous release's RTL, with the timing detector's residual
limit on words read without K and the AGC's slower data tracking, gave the
figures below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Result
     - Target
   * - Asperities flagged within 8 bits
     - 486 of 500 (97.2 %)
     - 95 %
   * - BER outside the spans
     - 1.84e-3 against 1.52e-3 clean, 1.21 times
     - 1.5 times
   * - False spans in the 500 clean sectors
     - 25, in 25 sectors, 0.57 % of their data bits erased
     -

Before those two changes the same run gave 480 of 500 (96.0 %), 1.12 times
the clean BER and 19 false spans. Before the zone's per-track variance floor
and the timing detector on T0's error it gave 486 of 500, 1.11 times and 16
false spans.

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
The table is from ``make accuracy`` on this release's model, with the
variance floor at 2,048. The figures are the same as before the floor rose
from 512, because every variance of the sweep near BER 1e-3 lies above it.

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

Gate level
----------

Outside CI, ``make gate`` runs the checks below on the synthesized netlist of
the reduced top. ``make gate-reset`` starts the netlist from X in Icarus, holds
every input at zero and checks that the handshake outputs are low under
reset and that every control output is known for 200 cycles after it.
``make gate-test`` runs two 512-bit one-track sectors at 24 dB through the
netlist in the top-level testbench and compares every LLR beat, AFE code and
status word with the model. ``make gate-test-engine`` and
``make gate-test-ports`` run the same test with only some units from the
netlist and the rest from the RTL. :doc:`implementation` describes the
netlist, the simulation view the runs use, and the results.

We tried the reset check on a stand-in top whose LLR valid comes from a
register without reset, with every other output tied low. It failed under
reset and in each of the 200 cycles after it, and passed once that register
was reset.

We also ran ``make gate-test-engine``'s test on copies of the engine netlist
with one output bit of the reliability update inverted. With the top bit of
the first reliability, the one a one-track sector uses, the test failed at
the first LLR beat. With the top bit of the third reliability, which a
one-track sector does not use, it passed, as it should.

The whole-netlist test was tried the same way. We inverted the top bit of
the first reliability in the view's reliability update module, which all 224
instances share, and the test failed at the first LLR beat. The edit alone
was enough for the next run to rebuild that module's library and the
testbench.

Formal proofs
-------------

The proofs run on SymbiYosys at the reduced sizes (``SBR_SMALL``), each from
its own sby file and harness in ``dv/formal``. A harness drives the unit's
ports freely, within the assumptions listed below, and keeps its own
reference state. Yosys takes immediate assertions and clocked assertions of
one expression only. The proved properties are written as immediate
assertions under ``FORMAL`` and the same rules are concurrent assertions in
the RTL, which every Verilator build checks (the unit and top-level
testbenches build with ``--assert``). The metric-spread proof also reads the
ACS's own concurrent assertions, which are written as one expression each.

We prove by k-induction with the smtbmc engine, using Yices for the window
order and Bitwuzla for the buffer segments, the LLR retirement and the metric
spread, where Yices did not finish the induction step, and for the bus
protocol. Induction only closes on an inductive property, so each harness
also asserts helper invariants that tie its reference state to the unit's own
registers (for example, the scheduler harness's mirror of busy contexts
equals the issue unit's ``ctx_busy_r`` except for the window reported on
``issue_valid`` in that cycle). The helpers are proved along with the
property. Every sby file sets a time limit, and ``make formal`` fails on a
failed, undecided or timed-out run. ``make -j formal`` runs the proofs side
by side. The metric spread is proved on small trellises. Its runs at the full
16 states do not close by induction yet and are collected in ``make
formal-open``, outside CI. CI runs ``make formal`` first and alone, because
beside the builds the proofs were starved past their limits.

The results and times below are from each make target on this release's
RTL, run one after the other on the shared 8-core machine at a load of about
12. The times are user CPU time. The CPU time hardly depends on the load, but
the wall time does (on earlier RTL the segment proof once took 175 s of wall
time at a load of 23), which is why the time limits are several times the CPU
figures. The AXI runs were timed the same way at a load of about 8, and
``apb-zone-wait``, ``apb-read-defined`` and ``apb-reset`` at a load of about
40.

.. list-table::
   :header-rows: 1
   :widths: 22 24 8 10 36

   * - Proof
     - Make target
     - Depth
     - Solver
     - Result
   * - Window order and issue progress
     - ``make formal-window-order``
     - 3
     - Yices
     - unbounded, passes (11 s of CPU)
   * - LLR retirement order
     - ``make formal-retire-order``
     - 1
     - Bitwuzla
     - unbounded, passes (50 s of CPU)
   * - LLR retirement progress under backpressure
     - ``make formal-retire-progress``
     - 1
     - Bitwuzla
     - unbounded, passes (47 s of CPU)
   * - Buffer segment ownership
     - ``make formal-segment-ownership``
     - 1
     - Bitwuzla
     - unbounded, passes (33 s of CPU)
   * - Metric spread, two tracks, 8 states
     - ``make formal-metric-spread-two-track``
     - 2
     - Bitwuzla
     - unbounded, passes (155 s of CPU)
   * - Metric spread, one track, 4 states
     - ``make formal-metric-spread-one-track``
     - 2
     - Bitwuzla
     - unbounded, passes (4 s of CPU)
   * - Metric spread, two tracks, 16 states
     - ``make formal-metric-spread-two-track-full``
     - 2
     - Bitwuzla
     - not closed, base case passes and induction reaches the 10-minute limit
   * - Metric spread, one track, 16 states
     - ``make formal-metric-spread-one-track-full``
     - 2
     - Bitwuzla
     - not closed, base case passes and induction reaches the 10-minute limit
   * - AXI reset and ready outputs
     - ``make formal-axi-reset``
     - 2
     - Bitwuzla
     - unbounded, passes (0.9 s of CPU)
   * - AXI valid and payload held
     - ``make formal-axi-hold``
     - 2
     - Bitwuzla
     - unbounded, passes (1.2 s of CPU)
   * - AXI burst attributes
     - ``make formal-axi-attributes``
     - 2
     - Bitwuzla
     - unbounded, passes (26 s of CPU)
   * - APB wait states
     - ``make formal-apb-wait-states``
     - 4
     - Bitwuzla
     - unbounded, passes (1.3 s of CPU)
   * - APB PSLVERR
     - ``make formal-apb-slverr``
     - 4
     - Bitwuzla
     - unbounded, passes (2.1 s of CPU)
   * - AXI AWVALID and WVALID held
     - ``make formal-axi-valid-hold``
     - 2
     - Bitwuzla
     - unbounded, passes (1.8 s of CPU)
   * - AXI write cache and protection
     - ``make formal-axi-write-cache``
     - 2
     - Bitwuzla
     - unbounded, passes (2.0 s of CPU)
   * - AXI 4 KB boundary and write length
     - ``make formal-axi-boundary``
     - 2
     - Bitwuzla
     - unbounded, passes (29 s of CPU)
   * - AXI read address rate
     - ``make formal-axi-read-rate``
     - 2
     - Bitwuzla
     - unbounded, passes (30 s of CPU)
   * - AXI write data against its address
     - ``make formal-axi-write-data``
     - 2
     - Bitwuzla
     - unbounded, passes (2.4 s of CPU)
   * - AXI read bursts in flight
     - ``make formal-axi-read-limit``
     - 2
     - Bitwuzla
     - unbounded, passes (26 s of CPU)
   * - AXI write bursts in flight
     - ``make formal-axi-write-limit``
     - 2
     - Bitwuzla
     - unbounded, passes (2.0 s of CPU)
   * - APB PREADY in reset
     - ``make formal-apb-reset``
     - 4
     - Bitwuzla
     - unbounded, passes (0.8 s of CPU)
   * - APB zone-table wait
     - ``make formal-apb-zone-wait``
     - 2
     - Bitwuzla
     - unbounded, passes (0.9 s of CPU)
   * - APB read data defined
     - ``make formal-apb-read-defined``
     - 2
     - Bitwuzla
     - unbounded, passes (74 s of CPU)

Window order
~~~~~~~~~~~~

``sbr_scheduler_order_formal`` holds the eight window generators of four
slots and the issue unit, with two lanes of two contexts and six retirement
slots. It checks that every window of a generator is issued once, with its
``core_first`` one step after the previous window's ``core_last``, and never
after the pass's last window. The window goes to an idle context and a
retirement slot that is not held, on one lane, and is handed to retirement
in the next cycle with the same descriptor, so retirement sees windows in
issue order. While a window of a running slot has its inputs, a context and a
retirement slot are free and no drain is on, some window is issued within 3
cycles.

The environment starts a pass only on a slot that is not running, keeps every
sector length a multiple of 16 steps up to the maximum and unchanged, reports
a context done only while it is busy and returns only held retirement slots,
and keeps a pass running while a window of it is pending. The concurrent
forms are ``a_window_order`` and ``a_last_window_done`` in
``sbr_scheduler_tiler`` and ``a_ctx_free_on_issue``,
``a_rslot_free_on_issue`` and ``a_retire_in_issue_order`` in
``sbr_scheduler_issue``.

Buffer segments
~~~~~~~~~~~~~~~

``sbr_sample_buffer_segments_check`` is bound into the segment unit (eight
segments, four slots, maps of eight entries). It keeps the place of every
segment, either a position on the free list or a live map entry of one slot,
and asserts that each place holds the segment placed there and that the free
list and the live entries together are exactly eight. So no segment is on two
maps, on a map and the free list at once, or lost. The unit's own
``owned_r`` mirror must agree, as in ``a_alloc_unowned``, ``a_release_owned``
and ``a_free_count``.

The environment keeps the unit's own conditions: the words of a sector are
written in order, a sector starts only on an empty slot and is not written in
its start cycle, a slot never holds more segments than its map, and no sector
is longer than the largest one (73 segments).

The invariants are inductive at depth 1, so the proof covers every
reachable state, not only those within a bound. To check that the proof can
fail, we ran it on a copy of the unit whose release walker frees the map
entry after the one that is due. The induction step then fails on the
free-list assertion.

Metric spread
~~~~~~~~~~~~~

The ACS keeps its path metrics modulo 2048 and compares them by the top bit
of their difference, which is only right while the metrics being compared are
less than 1,024 apart. The proof shows that they are, on small builds of the
ACS that the proof makes through its parameters (``TRELLIS_W``, ``LOWER_W``,
``METRIC_W``, ``BRANCH_W``, ``BRANCH_MAX_1T`` and ``BRANCH_MAX_2T``, whose
defaults are the product values). A small build has the product's two-stage
pipeline, two interleaved contexts, clock gates, window start and modulo
compare, and it takes its predecessors from the same rule on the state bits:
each track field of the to-state moves up one bit and the track's bit of the
dropped symbol fills the field's lowest bit. The lower track holds the low
``LOWER_W`` bits in two-track mode, and one-track mode has a single field.
At the defaults this is the 16-state trellis of :doc:`sova`. Yosys's
``equiv_simple`` finds the default build equivalent to the ACS as it was
before the parameters, and generic synthesis gives both 11,882 cells.

.. list-table::
   :header-rows: 1
   :widths: 16 26 12 16 14 16

   * - Run
     - Trellis
     - Metric bits
     - Branch metrics
     - Widest bound
     - Bound plus one branch metric
   * - Two tracks
     - 8 states, upper track 2 bits, lower track 1
     - 6 (half range 32)
     - 3 bits, limit 7
     - 14
     - 21
   * - One track
     - 4 states, memory 2
     - 6 (half range 32)
     - 3 bits, limit 6
     - 12
     - 18
   * - Product, two tracks
     - 16 states
     - 11 (half range 1,024)
     - 9 bits, limit 336
     - 672
     - 1,008
   * - Product, one track
     - 16 states, memory 4
     - 11 (half range 1,024)
     - 9 bits, limit 200
     - 800
     - 1,000

The 8-state trellis is the smallest two-track one in which not every state
shares its predecessors. States with equal bit 1 share theirs, and any two
states meet 2 steps back. With 4 states and one bit a track, every state
would have the same four predecessors.

The invariant is pairwise. Two states whose paths can meet in one state j
steps back have metrics at most j branch-metric limits apart, measured the
shorter way round the modulo range. Within one track field of w bits, j is w
less the number of low bits that the two states share, and in two-track mode
the larger j of the two fields counts. In the product two-track trellis, for
example, states 5 (0101) and 7 (0111) have j = 1 and must be within 336,
while states 5 and 4 (0100) have j = 2 and must be within 672. The invariant
holds after every step in exact arithmetic. If b takes its survivor through
predecessor p, a has a predecessor q whose path meets that of p one step
sooner, so the new metric of a is at most that of q plus one limit, which is
at most that of p plus j limits. The widest bound plus one more branch
metric stays below half the range, so every candidate comparison is exact
and the modulo arithmetic follows the exact one.

Taken modulo, the pair bounds only place all metrics of a context inside one
arc of the range while three times the widest bound is below the full range.
This holds at the small sizes (42 of 64 for two tracks) and for the product's
two-track trellis (2,016 of 2,048), but not for its one-track trellis (2,400
of 2,048). There metrics in three groups about 700 apart meet every pair
bound and still go round the whole range. Without more, the full-size
induction step finds such states (one had a context's metrics near 500,
1,270 and 1,860) and fails on ``a_metric_spread`` or on the pair bound. The
checker therefore also keeps every metric within the widest bound above one
of them in a trellis where this can happen.

The properties are concurrent assertions of one expression each in
``sbr_sova_acs``, so Verilator checks them in every engine and top-level
test, and the proof reads the same lines.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Assertion
     - Property
   * - ``a_metric_pairs``
     - The pairwise bound on the held metrics of every context in a bounded
       window.
   * - ``a_candidate_step``
     - Every candidate in stage one of a bounded step lies 0 to one limit
       above the held metric of its predecessor (above 0 on a window start).
   * - ``a_survivor_min``
     - The survivor metric is the modulo minimum of the candidates and one
       of them.
   * - ``a_metric_spread``
     - Some metric of the context in stage two has every metric of the
       context within the half range above it.

A window is bounded from a start step whose branch metrics are within the
limit of its trellis for as long as every step stays in that trellis and
within its limit. The ACS keeps that flag for each context in code outside
synthesis. The engine test that switches trellis inside a window is
therefore not held to either bound.

``sbr_sova_acs_spread_check`` is bound into the ACS for the proof. It asserts
the pairwise and candidate bounds again as immediate assertions, because a
clocked assertion is only sampled at rising edges and the induction would
otherwise lack them in the half cycle before a metric write. Its helpers tie
the ACS's bounded flags to the contexts that started a window since reset,
keep stage one in the run's trellis and keep the registered pair compares
equal to the compares of the registered candidates.

The environment keeps the branch metrics of every used branch within the
limit of the trellis, lets a context step again two cycles later at the
earliest, and starts a window before a context's first step after reset. The
harness holds ``i_pair`` for a whole run, which is enough because a window
start loads the branch metrics alone. The clock gates are their simulation
model, so these runs use ``multiclock on`` with a clock from
``sbr_formal_clock.v`` that toggles every solver step, and
``sbr_clock_gate_check`` holds the gates' sampled enables equal to their
enables while the clock is low. A depth of 2 is one clock cycle. Depth 1 also
closes (two tracks in about 2 minutes), because the helpers are checked on
both halves of the cycle. In a trial with 5-bit metrics, Yices did not finish
the two-track induction step in 5 minutes, where Bitwuzla needed about 2.5
minutes of CPU.

To check that the proof can fail, we ran it on scratch copies of the ACS,
each with one line changed. No copy was committed.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Fault
     - Run
     - Result
   * - Stage two takes the high pair on the wrong sign of the cross
       difference
     - two tracks
     - induction step fails on ``a_survivor_min``, and a bounded run from
       reset fails it at solver step 8
   * - Stage one compares branches 0 and 1 the wrong way round
     - one track
     - induction step fails on the helper for the registered compares, at
       step 6 from reset, and without that helper on ``a_survivor_min`` at
       step 8
   * - One-track branches read the two-track predecessors
     - one track
     - induction step fails on the candidate bound, at step 10 from reset

LLR retirement
~~~~~~~~~~~~~~

``sbr_llr_retire_check`` is bound into ``sbr_llr_retire`` and keeps its own
record of the retirement: the descriptor of every window handed over on
``i_retire_valid``, whether its last word has been written, and one list of
retirement slots per pass class (first passes, later passes) in handover
order. It parses the LLR stream into windows and checks every beat. The first
beat of a window must belong to the oldest unsent window of the class that
its ``pass`` names, and that window's last word must be in. The beats that
follow must make up the window's packets, one per output track, lowest track
first, each of ``(core_last - core_first + 1) / 16`` beats with ``step``,
``track``, ``pass``, ``iteration``, ``first`` and TLAST as the descriptor
gives them. One cycle after the last beat of a window,
``o_window_sent_valid`` and ``o_rslot_free_valid`` must pulse with that
window's descriptor and slot, and at no other time. So no window leaves
twice, in part, or ahead of an older window of its class, and with the
progress bound below every window whose last word is in does leave.

The same checker counts progress. A window is ready when its last word is
in and it is the oldest unsent window of its class. While one is ready and no
window has left, the checker counts the cycles, and separately the cycles
with ``i_llr_tready`` low and high. The interface document allows TREADY low
for fewer than 37 cycles a sector at the minimum format, so the stall limit
is 36. While no more than 36 of the counted cycles had TREADY low, a window
must leave within ``36 + 2 * SLOT_WORDS + 4`` cycles, 58 at ``SBR_SMALL`` and
106 at full size (``a_retire_progress``). Counted without the stalls, it must
leave within ``2 * SLOT_WORDS + 4`` cycles with TREADY high, whatever the
decoder does (``a_retire_ready``). The bound is one whole window of two
tracks (``2 * SLOT_WORDS`` beats), two cycles from the slot's last word to the
start of its window, and two cycles through the read stage and the output
FIFO.

This is the retirement's share of the three-track cascade. Upper windows wait
for the decisions of lower windows issued before them, iteration windows wait
for a-priori LLRs that must be in the ring before they are issued, and every
window waits for a context and a retirement slot. The window-order proof
shows that the issue unit issues within 3 cycles once these are there, and
this check shows that a retirement slot whose window is complete comes back
within the bound under decoder backpressure. Because ``i_llr_tready`` never
waits on ``o_apr_tready`` (the decoder contract), the a-priori side cannot
hold the LLR stream, so TREADY is a free input here limited only by the
stall count. The engines and lanes finishing a window they were given is not
part of any proof. It is checked in simulation only.

The checker's rules on its inputs are asserted in simulation and assumed in
the proof. A window is handed over only on a slot that is not held, with
``track_low`` below 3, ``core_first`` and ``core_last + 1`` on 16-step
boundaries, at most ``SLOT_WORDS`` words and at least one output track, and
words are offered only for a held slot whose last word has not been written.
The first rule is what ``a_rslot_free_on_issue`` and
``a_retire_in_issue_order`` of the issue unit guarantee, and the window-order
proof assumes in turn that only held slots come back, which this checker
asserts. Both signals between the units are registered, so each proof may
lean on the other's property.

The LLR unit testbench and the top-level testbench bind the checker
(``dv/formal/sbr_llr_retire_bind.sv``), with the checks off from a drain
until the clear that follows it, because a drain cuts windows short on
purpose.

The proofs run ``sbr_llr_retire_formal``, which holds the unit and the
checker at ``SBR_SMALL`` (six retirement slots, four requesters). The store
is replaced by ``sbr_formal_ram_1r1w.sv``, whose read data is a free value
every cycle, because no property reads the LLR values. Descriptor fields that
the unit only passes along (``slot``, ``iti``, ``apriori``, ``first_step``,
``last_step``, ``last_window``) are held at zero and ``core_last`` is kept
below 1,024, to keep the state small. The drain and clear inputs are held
low. For induction the harness ties the checker's lists to the unit's slot
state and window queues, and replays the checker's parser over every beat in
the output FIFO and the read stage and over the sender's position. The
progress run adds one helper that bounds the cycles left to the next window
end by the beats ahead of it and the start-up of the read stage.

Both runs use Bitwuzla and map the FIFO memories to flops before the proof.
With Yices the order run's induction step did not finish within the
10-minute limit. Each run needs about 50 s of CPU (see the table above). On
earlier RTL, on a machine loaded about four times over by builds, both ran
into their 10-minute limit in ``make -j 2 formal``, which is one more reason
for CI to run the proofs alone. Bounded runs of the same properties slow
down sharply once beats can appear (about step 8) with Yices, ABC and btormc
alike, so there is no bounded companion run.

Bus protocol
~~~~~~~~~~~~

The two bus ports are checked against the AMBA rules and :doc:`interface`
alone, with checkers that see only the unit's ports and were written without
the RTL body. ``sbr_axi_bus_formal`` holds ``sbr_axi`` at ``SBR_SMALL`` with
``sbr_axi_bus_check``, and ``sbr_regs_apb_formal`` holds ``sbr_regs`` with
``sbr_regs_apb_check``. Unlike the other proofs, the checkers are not run
in simulation, but part of their rules are. The RTL's own assertions hold
AR, AW and W until the handshake, keep bursts inside 4 KB and bound the
bursts in flight (``sbr_axi``, ``sbr_capture_write``), and keep ``PREADY`` low
in reset and outside the access phase (``sbr_regs``). The port checker of the
top-level testbench (``dv/tb/tb_checks.sv``) asserts every valid and ready
low in reset, the holds, INCR bursts of 16-byte beats and the 4 KB rule in
every top-level simulation, and the register bench checks ``PSLVERR`` and the wait
states of each of its own accesses. The IDs, cache, protection and lock, the
write burst length, the AR rate and ``WLAST`` are checked as rules only in
these proofs. The
neighbor buffer, the capture FIFO and the zone table are replaced by models
whose read data is a free value every cycle (``sbr_formal_ram_1r1w.sv`` and
``sbr_formal_ram_sp.sv``), because no property reads their contents. Yosys
then removes the sample and neighbor data paths, which lead only into those
stores.

The AXI subordinate is free within the AXI4 rules. R and B hold their valid
and payload until the handshake and are low in reset. R beats come only for a
burst whose AR handshake is done, oldest burst first (every AR has the same
ID), with that burst's ID and with RLAST on its ARLEN + 1st beat. A B comes
only for a burst whose AW and last W handshakes are both done, with its AWID.
The register side keeps its own rules: fetch lengths are multiples of 16 up
to 36,864 bits (address bits 3:0 stay free, because the unit ignores them),
the drain holds until the clear, the clear lasts one cycle and comes only
after ``o_drained`` was high. ``AXI_CFG``, the capture set-up, the
sequencer, the samples and the lane reads are free and can change in any
cycle. The checker keeps the ``AXI_CFG`` of the cycle before each ``ARVALID``
or ``AWVALID`` rose, and holds the burst on the bus to those values while it
waits.

The APB requester follows APB4. ``PSEL`` is low in reset, a setup cycle is
followed by the access phase, the request holds until ``PREADY``,
``PENABLE`` rises only after a setup or a waiting access cycle, and
``PSTRB`` is 0 on reads. The datapath inputs of the register block are free.

Each group of rules is one task of ``sbr_axi_bus.sby`` or
``sbr_regs_apb.sby``, run by ``make formal-<run>`` with the run named below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Rules
   * - ``axi-reset``
     - ``ARVALID``, ``AWVALID``, ``WVALID``, ``RREADY`` and ``BREADY`` are low
       while ``i_rst_n`` is low. ``RREADY`` and ``BREADY`` are high from the
       second cycle after reset, so R and B are accepted in the cycle they
       are offered.
   * - ``axi-hold``
     - ``ARVALID`` holds until ``ARREADY``, and the payload of AR, AW and W
       holds while its valid waits.
   * - ``axi-attributes``
     - ``ARID`` 0, ``AWID`` 1, INCR bursts of 16-byte beats, no lock, and
       ``ARCACHE`` and ``ARPROT`` from the ``AXI_CFG`` of the cycle before
       ``ARVALID`` rose.
   * - ``axi-valid-hold``
     - ``AWVALID`` and ``WVALID`` hold until their ready.
   * - ``axi-write-cache``
     - ``AWCACHE`` and ``AWPROT`` from the ``AXI_CFG`` of the cycle before
       ``AWVALID`` rose.
   * - ``axi-boundary``
     - No read or write burst crosses a 4 KB boundary, and a write burst has
       at most 16 beats.
   * - ``axi-read-rate``
     - No AR handshake in two cycles in a row.
   * - ``axi-write-data``
     - W beats of a burst go out only once its AW is presented, and
       ``WLAST`` marks exactly its AWLEN + 1st beat.
   * - ``axi-read-limit``
     - An AR is presented only while fewer read bursts are in flight than
       the ``AXI_CFG.outstanding`` (0 counts as 1) of the cycle before its
       ``ARVALID`` rose, and while ``o_drained`` is high in a drain no AR is
       presented or in flight.
   * - ``axi-write-limit``
     - At most 4 write bursts from ``AWVALID`` to the B handshake, and while
       ``o_drained`` is high in a drain no AW or W is presented and no
       response is owed.
   * - ``apb-wait-states``
     - ``PREADY`` is low in the first access cycle and high in the second,
       outside the zone table.
   * - ``apb-slverr``
     - ``PSLVERR`` only in the access phase. An unmapped address fails and
       reads 0, a write to a read-only register fails, and every other read
       and every other write except ``CMD_PUSH``, ``RETRY`` and
       ``STATUS_POP`` completes without error.
   * - ``apb-reset``
     - ``PREADY`` is low from the first clock edge with ``i_rst_n`` low
       through the cycle after the last such edge.
   * - ``apb-zone-wait``
     - An access has at most 161 wait states.
   * - ``apb-read-defined``
     - Read data does not depend on state that reset leaves unset. Two
       copies of the block run on the same inputs from independent initial
       states, and after a reset they must agree on ``PREADY`` and
       ``PSLVERR`` and on the read data of every read outside the zone
       table, whose RAM is not reset. The copies get their own input ports,
       held equal by assumption, because with shared inputs Yosys merged the
       two copies and the planted fault below went unseen.

Every run closes by k-induction with Bitwuzla, the APB wait states,
``PSLVERR`` and reset at depth 4 and the others at depth 2, and runs in ``make
formal``. Five of them close on the checkers' rules alone. In the other ten,
the induction step fails without helpers (for nine of them even at depth 16,
and at 24 in an earlier grouping of the same rules), in traces that start
from a state no run from reset reaches and end in a violation. The checkers
keep counts (bursts in flight, beats, wait cycles) or compare two copies, and
with only the ports to go by, nothing tied those counts to the unit's own
registers. Because the subordinate may hold its ready low for any number of
cycles, such a state can last through any depth. For example, the trace of ``axi-write-cache``
starts with the capture not busy but with beats left to issue, so it is
armed in the same cycle as a write burst is issued. The AW registers are not
loaded in that cycle, so the burst goes out with the previous burst's cache
bits. From reset, a capture that is not busy never has beats left to issue,
unless a drain is waiting for its clear.

So the harnesses also assert helper invariants on the unit's registers, next
to the checker's counts. Unlike the checkers, the helpers were written from
the RTL. They are assertions, not assumptions, so each is proved along with
the rule, and with them the ten runs close at depth 2. The
AXI harness enables them with ``SBR_AXI_READ_HELPERS`` and
``SBR_AXI_WRITE_HELPERS``, the APB harness with ``SBR_APB_ZONE_HELPERS`` and
``SBR_APB_COPY_HELPERS``, and the sby tasks that need them set the defines.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Helper
     - Invariant
   * - ``inv_issue``, ``inv_fetch_queue``
     - ``ARVALID`` is high only for an active fetch with beats left, and the
       AR payload is the issue registers' next burst, cut at the 4 KB
       boundary. Every queued fetch has at least one beat.
   * - ``inv_read_flight``
     - The outstanding count equals the checker's read bursts in flight, plus
       one while the registered last beat of a burst has yet to retire it. It
       also equals the burst queue's level plus its head, and it stays within
       15 and, while ``ARVALID`` is high, below the limit the checker keeps for
       the burst on AR. The head and every queued burst have the
       checker's ARLEN + 1 beats, in the checker's order, and the beat counts
       of the head burst agree.
   * - ``inv_capture``
     - A capture that is not busy has no window open, no beat on its way to
       the FIFO and no write burst outstanding, and nothing left to issue
       unless a drain waits for its clear. An ended capture has no window
       open.
   * - ``inv_write_issue``
     - While ``AWVALID`` is high, AWLEN is below 16, the burst stays inside
       4 KB and the cache and protection are those the checker keeps for the
       burst on AW.
   * - ``inv_write_flight``
     - The writer's outstanding count is at most 4 and equals the checker's
       bursts from AW to B plus the AW still waiting. It splits into bursts
       whose data is all sent and bursts still in the W queue (or closing on
       W). Every queued length is the AWLEN + 1 of the checker's burst in the
       same place, or of the AW still waiting, and the beat counts of the
       burst on W agree.
   * - ``inv_wait``, ``inv_load``
     - A zone-table access that waits is held only by a zone load, which
       reads one word every cycle, and the checker's wait count is at most
       the index of the word being read (at most 160 once the load is done).
       A load runs only in the load state and below the last used word.
   * - ``inv_registers``, ``inv_preparer``, ``inv_queues``
     - After a reset the two copies agree on every register that has a
       reset, on the queue pointers and levels, and on the words inside each
       queue. A register added to ``sbr_regs`` with a reset must be added to
       this list, or the induction step of ``apb-read-defined`` can fail on
       it.

The first form of ``apb-reset`` asked for ``PREADY`` low in every cycle with
``i_rst_n`` low, and it failed at solver step 0, the power-up cycle before the
first clock edge, where ``PREADY`` is the value its register held before the
reset (X in simulation). The reset is synchronous, so no registered output
has a defined value before that edge. The interface now says that the ports
refuse transfers from the first edge with ``i_rst_n`` low, and the rule
checks that. AXI outputs are low even in the power-up cycle.

To check that each rule can fail, we ran the proofs on scratch copies with
one fault each. No copy was committed. For the five runs that close without
helpers, the copies wrap the unit and change one output or input at the port.
Where the committed depth is too short for the base case to reach the fault,
the induction step fails instead, which fails the target as well, and a base
case of 16 cycles finds the trace.

.. list-table::
   :header-rows: 1
   :widths: 44 18 38

   * - Fault
     - Run
     - Result
   * - ``RREADY`` high in reset
     - ``axi-reset``
     - base case fails at step 0
   * - ``ARVALID`` dropped after one cycle without ``ARREADY``
     - ``axi-hold``
     - induction step fails, base case of 16 fails
   * - ``AWADDR`` bit 4 flipped while AW waits
     - ``axi-hold``
     - induction step fails, base case of 16 fails
   * - ``WDATA`` bit 0 flipped while W waits
     - ``axi-hold``
     - induction step fails, base case of 16 fails
   * - ``PREADY`` high in the first access cycle
     - ``apb-wait-states``
     - base case fails
   * - ``PSLVERR`` high in the setup cycle
     - ``apb-slverr``
     - base case fails
   * - No ``PSLVERR`` at the unmapped address 0x001C
     - ``apb-slverr``
     - base case fails
   * - ``PREADY`` high in the cycle after each clock edge with ``i_rst_n`` low
     - ``apb-reset``
     - base case fails at step 1

For the ten runs with helpers, the fault is a one-line change in a copy of
the RTL, or a register and the line that reads it. We ran the committed task
on the copy, and then a bounded run of the same task without the helper
defines, which checks the rule alone from reset. A step below is a solver
step of that bounded run.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Fault
     - Run
     - Result
   * - ``sbr_capture_write`` clears ``awvalid_r`` in every cycle without a
       new burst, not only on ``AWREADY``
     - ``axi-valid-hold``
     - induction step fails on ``inv_write_flight``, the rule alone fails at
       step 9
   * - ``sbr_capture_write`` clears ``wvalid_r`` in every cycle without a new
       beat, not only on ``WREADY``
     - ``axi-valid-hold``
     - induction step fails on ``inv_write_flight``, the rule alone fails at
       step 10
   * - ``sbr_capture_write`` inverts bit 0 of ``AWPROT`` when it issues a
       burst
     - ``axi-write-cache``
     - induction step fails on ``inv_write_issue``, the rule alone fails at
       step 8
   * - ``sbr_capture_write`` takes ``AXI_CFG.cache`` through one register
       more, so ``AWCACHE`` comes from a cycle too early
     - ``axi-write-cache``
     - induction step fails on ``inv_write_issue``, the rule alone fails at
       step 8
   * - ``sbr_axi`` drives ``ARSIZE`` 3 when ``ARADDR`` bit 4 is set
     - ``axi-attributes``
     - induction step fails on the rule, the rule alone fails at step 5
   * - ``sbr_axi`` takes ``AXI_CFG.cache`` through one register more, so
       ``ARCACHE`` comes from a cycle too early
     - ``axi-attributes``
     - induction step fails on the rule, the rule alone fails at step 5
   * - ``sbr_axi`` counts one beat more to the 4 KB boundary
     - ``axi-boundary``
     - induction step fails on the read 4 KB rule, the rule alone fails at
       step 5
   * - ``sbr_capture_write`` counts one beat more to the 4 KB boundary
     - ``axi-boundary``
     - induction step fails on the write 4 KB rule and
       ``inv_write_issue``, the rule alone fails at step 9
   * - ``sbr_capture_write`` cuts bursts at 17 beats
     - ``axi-boundary``
     - induction step fails on ``inv_write_issue`` and ``inv_write_flight``,
       the rule alone fails at step 25 on the burst length
   * - ``sbr_axi`` keeps ``ARVALID`` high after a handshake while the fetch
       has beats left
     - ``axi-read-rate``
     - induction step fails on ``inv_issue`` and ``inv_read_flight``, the
       rule alone fails at step 6
   * - ``sbr_capture_write`` puts ``WLAST`` one beat after the burst's last
     - ``axi-write-data``
     - induction step fails on ``inv_write_flight``, the rule alone fails at
       step 9
   * - ``sbr_axi`` issues a read burst while ``AXI_CFG.outstanding`` bursts
       are in flight
     - ``axi-read-limit``
     - induction step fails on ``inv_read_flight``, the rule alone fails at
       step 7
   * - ``sbr_axi`` decides a read burst with ``AXI_CFG.outstanding`` taken
       through one register more, from a cycle too early
     - ``axi-read-limit``
     - induction step fails on ``inv_read_flight``, the rule alone fails at
       step 7
   * - ``sbr_capture_write`` issues a write burst while 4 are outstanding
     - ``axi-write-limit``
     - induction step fails on ``inv_write_flight``, the rule alone passes a
       bounded run of 30 steps, and a run to 64 steps was stopped at step 45
       after 30 minutes
   * - ``sbr_capture_write`` reports its bursts done with one still
       outstanding, so a drain ends with a response owed
     - ``axi-write-limit``
     - induction step fails on the drain rule and ``inv_capture``, the rule
       alone fails at step 9
   * - ``sbr_regs_prep`` loads 161 zone words instead of 160
     - ``apb-zone-wait``
     - induction step fails on the wait bound, the rule alone fails at step
       170 (a bounded run of 166 steps passes)
   * - ``sbr_regs`` leaves ``enable_r`` out of its reset
     - ``apb-read-defined``
     - base case fails at step 1 on ``inv_registers``, the rule alone fails
       at step 3

Not proved yet
~~~~~~~~~~~~~~

The metric spread has no unbounded proof at the full 16 states with 11-bit
metrics. The runs of ``make formal-open`` are the small set-up at the
default parameters. On this release's RTL both base cases pass, and with
Bitwuzla neither induction step finished at depth 2 within the 10-minute
limit on the loaded machine. In an earlier trial without the window above,
the one-track induction step failed within 2 minutes on a state of the kind
described there.

Before the small trellises, we tried the following at full size with the
earlier set-up, each on a scratch copy that is not committed. That set-up
bounded every metric by the window above the context's smallest one, with
closer bounds for states that share ancestors.

* Yices at depth 1, within the 10-minute limit and in a 40-minute run. A
  bounded run from reset reached 8 solver steps, and the ninth did not
  finish in 19 minutes in either trellis. Those 8 steps end before the first
  metric is written.
* Bitwuzla in both trellises and Boolector for two tracks. None finished the
  induction step in 40 minutes (about 12 minutes of solver CPU each on the
  loaded machine).
* The pairwise form of the bound on every pair of states, with the modulo
  distance taken both ways. Yices did not finish the induction step in 15
  minutes, Bitwuzla in 14 and Boolector in 5 (about 5 minutes of solver CPU
  for the first two on the loaded machine).
* The same with 7-bit metrics and branch metrics up to 21 and 12, which keeps
  the margins to half the range. Yices did not finish in 14 minutes (5.5
  minutes of solver CPU).
* Splitting the invariant over several runs, each proving one kind of term
  and assuming every term at the previous clock edge. One pair of states
  closes in 10 s, but a run over one row of 15 pairs did not finish in 5
  minutes, and 120 pairs in each of two contexts and two trellises are too
  many runs for CI.
* ABC's PDR on the whole invariant as one property, which had not converged
  when we stopped it after 3 minutes.

The small proofs cover the ACS's structure (pipeline, interleave, clock
gates, window start, modulo compare and predecessor rule), not its product
widths and 16 states. At full size the spread is checked in simulation, by
the four assertions above, which are on in every test of the engine and the
top.

The retirement proofs leave one link of the three-track cascade to
simulation: that the engines and lanes finish every window they were given.

Mutants
-------

The file ``dv/mutants/mutants.tsv`` holds 51 one-line faults spread over the
units. Each row gives the file and line, the old and new text and the unit
test that must catch it. They are deliberate test bugs and never enter the
design.

Rows M01 to M31 were drawn. ``dv/mutants/draw.py`` drew the lines once with
``shuf`` from a fixed seed, half of them from control logic, and took each
line's fault from the first operator of its fixed list that applies. That draw
left the SOVA engine with one row, the front end with none and the AXI
manager with capture, the timing loop, the sample buffer, the registers and
the equalizer with one or two each. Rows M32 to M47 were therefore picked by
hand in those units. Each is a bug a designer could plausibly make (a reversed
tie rule, a wrong comparison, an off-by-one bound or index, a term dropped
from an enable, a dropped saturation or sign extension) in a line whose
behaviour the specification states, and each names one quick unit test that
should fail on it. Rows M48 to M52 were also picked by hand. Each removes the
handling of one corner case at the block's ports (a capture armed in the cycle
its predecessor ends, a zone write whose PREADY cycle is the first cycle of a
hardware reset, an a-priori beat and the a-priori TREADY in the first cycle of
a drain, and a neighbor read beat taken in the cycle before a drain), and each
names the unit test written for that corner.

Every row except M46 and M47 was committed before its first run. Those two
were first tried on a copy of ``rtl/`` against every quick test of their
units, and were committed with the tests that kill them (see the survivors
below). A row leaves the table only
when its line no longer builds or is gone from the RTL, later rows are only
added, and ids are never reused. When edits move a row's line, its line
number is updated and its text stays as it was written.

``make mutants`` runs ``dv/mutants/run.py``. It exports the committed tree of
HEAD with ``git archive``, so edits in the working tree do not reach the
verdicts, and runs every named test there on the unmodified RTL first. It then
copies ``rtl/`` for each row, applies the row and runs its test with
``SBR_RTL_ROOT`` and ``SBR_BUILD_TAG`` pointing at the copy. Rows run side by
side, ``MUTANT_JOBS`` at a time (half the cores by default), and each Verilator
build uses ``SBR_BUILD_JOBS`` (2) compile jobs. The unmodified runs share one
build folder, so tests of one harness build it once, and a rerun on the same
commit reuses every build. If a row's line number no longer holds its text but
exactly one line of the file does, that line is mutated and the run says so.

A row is killed when its test fails in simulation, including the testbench's
cycle watchdog. Anything else fails the check: a survivor, a build error, a
wall-clock time-out (1,800 s a run, build included), a setup error, a row
whose line is gone, or a test that does not pass on the unmodified RTL. A row
listed in ``dv/mutants/equivalent.tsv`` is not simulated. Instead eqy compares
the row's module before and after the fault (``read_slang`` of the whole file
list, ``prep`` of that module, the partitions of each module grouped into one,
SAT strategy), and the row counts as equivalent only when eqy proves the
designs equivalent. The grouping matters because the LLR lane otherwise splits
into about 3,600 partitions and eqy runs for more than 15 minutes. The list
may hold at most two rows. The run ends with one line, for example::

   mutants: 28 killed, 2 equivalent-waived, 0 survived, 0 error (30 rows in 1253 s)

and exits non-zero unless every row is killed or proved equivalent. CI runs
``make mutants`` in ``.ci/run`` beside lint, elaboration and the tests.

In the run of ``.ci/run`` on this release's RTL, on the 8-core machine with
a full-size synthesis beside it, ``make mutants`` ended with 28 killed and 2
proved equivalent in 356 s of wall time. An earlier run on a machine at a load
average of 36 to 54 took 1,253 s and 2,312 s of CPU time, at most 0.9 GB in
one process. In the run of ``.ci/run`` on two cores (``taskset -c 0,1``),
where the default is one job, it took 1,785 s beside the other checks.

Those runs had the 30 drawn rows only. The 16 hand-picked rows were run alone
with ``dv/mutants/run.py`` at its default of two jobs, on the shared 8-core
machine at a load average of about 11, and took 180 s of wall time and 517 s
of CPU time, the builds of their unmodified tests included, at most 0.35 GB
in one process. The last run of ``.ci/run``, with all 51 rows at the four
jobs of ``make mutants`` on 8 cores, ended with 49 killed and 2 proved
equivalent in 664 s, beside the other checks and the long tier.

Verdicts
~~~~~~~~

The verdicts of M01 to M31 below are from the 8-core run of ``.ci/run`` on
this release's RTL, with the small configuration where a test has one. Every named test passed on
the unmodified RTL first. Seven rows (M03, M10, M12, M13, M17, M18 and M29)
had moved, because lines were added above them in the sync unit, the
equalizer and the timing loop, and their line numbers were updated before the
run. Later the sequencer moved into ``rtl/sbr_sync_seq.sv`` (M03, M10, M13
and M18) and lines moved in the LLR lane (M11, M15, M21 and M27) and the
defect monitor (M05), so those rows name their new file and line, with their
text unchanged. No row was redrawn. The verdicts of M32 to M47 are from
``dv/mutants/run.py`` run on those rows alone, on the same RTL, after the
checks described under the survivors below were added. Lines added to the
capture, the a-priori ring, the register block and the AXI manager then
moved M08, M09, M23, M31, M38, M39, M40 and M44, and their line numbers were
updated. The verdicts of M48 to M52 come from runs of ``dv/mutants/run.py``
on those rows and the moved ones.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 10 10

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Survived
   * - scheduler
     - 5
     - 5
     - 0
     - 0
   * - llr
     - 7
     - 6
     - 1
     - 0
   * - bmu
     - 4
     - 4
     - 0
     - 0
   * - sync
     - 4
     - 4
     - 0
     - 0
   * - defect
     - 3
     - 3
     - 0
     - 0
   * - sova
     - 4
     - 4
     - 0
     - 0
   * - frontend
     - 3
     - 3
     - 0
     - 0
   * - axi and capture
     - 6
     - 6
     - 0
     - 0
   * - timing
     - 4
     - 3
     - 1
     - 0
   * - regs
     - 4
     - 4
     - 0
     - 0
   * - equalizer
     - 4
     - 4
     - 0
     - 0
   * - sample_buffer
     - 2
     - 2
     - 0
     - 0
   * - fifo
     - 1
     - 1
     - 0
     - 0
   * - Total
     - 51
     - 49
     - 2
     - 0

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
     - eqy on ``sbr_timing``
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
     - eqy on ``sbr_llr_lane``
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
   * - M32
     - sova
     - killed
     - ``test_sova.py::test_extreme_metrics_with_stalls[small-11]``
   * - M33
     - sova
     - killed
     - ``test_sova.py::test_random_windows[small-2-two]``
   * - M34
     - sova
     - killed
     - ``test_sova.py::test_mode_change_within_window[small]``
   * - M35
     - frontend
     - killed
     - ``test_frontend.py::test_gates_holds_and_failed_reader``
   * - M36
     - frontend
     - killed
     - ``test_frontend.py::test_gates_holds_and_failed_reader``
   * - M37
     - frontend
     - killed
     - ``test_frontend.py::test_clear_and_extremes``
   * - M38
     - axi
     - killed
     - ``test_axi.py::test_axi[slow_pop_slow_memory]``
   * - M39
     - capture
     - killed
     - ``test_capture.py::test_capture_source[adc]``
   * - M40
     - capture
     - killed
     - ``test_capture.py::test_capture_error_count_saturates``
   * - M41
     - timing
     - killed
     - ``test_timing.py::test_loss_of_lock``
   * - M42
     - timing
     - killed
     - ``test_timing.py::test_preamble_frequency_estimate[300-1]``
   * - M43
     - sample_buffer
     - killed
     - ``test_sample_buffer.py::test_sample_buffer[small-stream-1]``
   * - M44
     - regs
     - killed
     - ``test_regs.py::test_regs[1]``
   * - M45
     - equalizer
     - killed
     - ``test_equalizer.py::test_modes_back_to_back``
   * - M46
     - timing
     - killed
     - ``test_timing.py::test_frequency_rails``
   * - M47
     - equalizer
     - killed
     - ``test_equalizer.py::test_lms_into_both_rails``
   * - M48
     - capture
     - killed
     - ``test_capture.py::test_capture_armed_as_previous_ends``
   * - M49
     - regs
     - killed
     - ``test_regs.py::test_regs_zone_write_reset_race``
   * - M50
     - llr
     - killed
     - ``test_llr_unit.py::test_apriori_drain_first_cycle``
   * - M51
     - axi
     - killed
     - ``test_axi.py::test_axi[error_beat_around_drain]``
   * - M52
     - llr
     - killed
     - ``test_llr_unit.py::test_apriori_drain_first_cycle``

Hand-picked rows
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Id
     - Module
     - What the fault does
   * - M32
     - ``sbr_sova_best``
     - Ties in the first two levels of the best-state tree go to the higher
       state index, where the lower index must win.
   * - M33
     - ``sbr_sova_acs``
     - Branches 0 and 1 of a two-track step add the metrics of their
       one-track predecessors.
   * - M34
     - ``sbr_sova_engine``
     - In one-track mode only ``rel[3]`` is replaced by ``REL_MAX`` and
       ``rel[2]`` is passed on.
   * - M35
     - ``sbr_frontend``
     - The DC and AGC loops of a failed reader keep updating.
   * - M36
     - ``sbr_frontend_lane``
     - At a rise of the hold the DC loop goes back 10 cycles instead of 11.
   * - M37
     - ``sbr_frontend_lane``
     - The negative saturation of the interpolator output is dropped, so a
       sample below -512 wraps.
   * - M38
     - ``sbr_axi``
     - One neighbor-read burst more than ``AXI_CFG.outstanding`` is let into
       flight.
   * - M39
     - ``sbr_capture``
     - ADC bytes are zero-extended instead of sign-extended.
   * - M40
     - ``sbr_capture``
     - ``CAPTURE_STATUS.errors`` wraps past 255.
   * - M41
     - ``sbr_timing``
     - Loss of lock needs one large filtered error more than ``lol_count``.
   * - M42
     - ``sbr_timing``
     - The preamble frequency estimate is also loaded into a first sector read
       with K.
   * - M43
     - ``sbr_sample_buffer_segments``
     - The release walker also frees the segment that holds the release step.
   * - M44
     - ``sbr_regs``
     - ``ERR_COUNTe`` and ``CMD_DROPPED`` wrap past 0xFFFF.
   * - M45
     - ``sbr_equalizer_track``
     - LMS updates the coefficients on held words.
   * - M46
     - ``sbr_timing``
     - The frequency accumulator wraps past its positive rail instead of
       holding at it.
   * - M47
     - ``sbr_equalizer_track``
     - A coefficient accumulator wraps past its positive rail instead of
       holding at it.
   * - M48
     - ``sbr_capture``
     - The step count of the latest sector is taken at a sync pulse only while
       no capture is busy, so a capture armed in the cycle its predecessor
       ends numbers its words from the previous sector.
   * - M49
     - ``sbr_regs_prep``
     - A zone write with a strobe clear whose PREADY cycle is the first cycle
       of a hardware reset never reaches the RAM.
   * - M50
     - ``sbr_llr_apr``
     - An a-priori beat taken in the first cycle of a drain is counted as
       discarded.
   * - M51
     - ``sbr_axi``
     - A neighbor read beat taken in the cycle before a drain is judged by the
       drain of the next cycle and thrown away uncounted.
   * - M52
     - ``sbr_llr_apr``
     - The a-priori TREADY is high in the first cycle of a drain with no
       packet in progress.

M34 names the mode-change test because in a window that stays in one-track
mode ``rel[2]`` is already ``REL_MAX`` in every emitted entry, so a one-track
run cannot tell the fault from the design. The other small engine tests
pass on M34. Three rows are caught by an assertion of the design, which stops
the simulation before the testbench's own check: M33 by ``a_candidate_step``
in the ACS, M38 by ``a_outstanding_limit`` in the AXI manager and M43 by
``a_read_mapped`` in the sample buffer.

Equivalent rows
~~~~~~~~~~~~~~~

Two rows are waived as equivalent. Both reasons were checked against the
current RTL, and eqy proves both rows in every run.

* M17 changes ``filtered_r < 0`` to ``filtered_r <= 0`` in the lock detector
  of ``sbr_timing``. The two differ only when ``filtered_r`` is 0, and then
  both arms give a magnitude of 0.
* M27 changes ``a < b`` to ``a <= b`` in ``rel_min`` of ``sbr_llr_lane``. The
  two differ only when the unsigned inputs are equal, and then both arms
  return the same value.

To check that the proof can fail, we ran the same eqy set-up with faults
that do change the logic (``filtered_r > 0`` in M17's line and ``a > b`` in
M27's line), and eqy reported both designs as not equivalent.

Removed row
~~~~~~~~~~~

Row M20 was removed under the rule that a row leaves when it does not build.
Its new text in ``sbr_bmu_weight`` cast to ``RECIP_W - WEIGHT_EXP`` bits,
which with the package of that time is 8 - 14, a negative width, so it did not
build. Row M31 was drawn with the
same script to take its place, so the table keeps 30 rows. The original line
has since gone from the RTL as well, when the variance weight was folded into
the residual.

Tests added for survivors
~~~~~~~~~~~~~~~~~~~~~~~~~

The rerun of the drawn rows on the current RTL found no survivor, so no test
was added for them. The first run found two rows that the existing tests
missed (M05 and M26), and tests were added for them with expected values from
the model.
``test_defect_corners.py::test_clear_with_events_pending`` clears the monitor
while asperity events still wait in the pre-margin look-ahead and checks that
no span reaches the words after the clear (M05).
``test_defect_corners.py::test_stuck_far_from_zero`` holds readers near +400,
-450 and +505 with a little noise, with the asperity detector off so the
drop-out path is seen, and checks drop-outs and a failure (M26). Seed 11 of
``test_llr_lane.py::test_random_windows`` once drew no lower-track window and
so checked no decision writes. Every seed now draws at least one, and the test
asserts that decision writes are checked.

Two of the hand-picked rows survived their first run, M40 against
``test_capture_error_response`` and M44 against ``test_regs[1]``. The other
tests of ``test_capture.py`` and the short test of ``test_top_capture.py`` did
not kill M40, and the other tests of ``test_regs.py`` did not kill M44. Those
unit tests give at most one error response and count at most five events on a
counter. The long test ``test_top_stats_counter_saturation`` does drive a
counter past its range, but it is outside the CI tier. Both limits are stated
in :doc:`interface_registers` and :doc:`capture`, and the expected values below
come from there.

* ``test_capture.py::test_capture_error_count_saturates`` captures 260 bursts
  of 16 front-end beats with every burst answered SLVERR (the capture
  testbench's ``error_all`` knob). It checks the data of every beat against the
  stimulus, that all 260 responses were errors, that ``beats`` counts all 4,160
  beats and that ``errors`` reads 255. It kills M40, which reads 4.
* ``test_regs.py`` now holds event 2 high for 65,540 cycles inside its event
  checks and expects ``ERR_COUNT2`` to read 0xFFFF, then clears it. Every seed
  runs this check. It kills M44, which reads 4.

M46 and M47 were tried on a copy before they became rows, because the two
rails looked untested. Every quick test of ``test_timing.py`` and
``test_equalizer.py`` passed on them, and both rails are stated in
:doc:`timing` and :doc:`equalizer`, so two tests were added, with expected
values from the model.

* ``test_timing.py::test_frequency_rails`` runs a sector with a constant phase
  bias of each sign, with ``timing_kp_shift`` 4 and ``timing_ki_shift`` 1. The
  harness does not follow the codes, so the phase error never closes and FA
  walks into its rail. The test
  checks that the model holds the frequency code at 511 (and at -512) for more
  than 50 cycles and that the RTL matches the model in every cycle. M46 gives
  -512 where the model holds 511.
* ``test_equalizer.py::test_lms_into_both_rails`` runs an ordinary one-track
  sector at ``lms_shift`` 0, where the LMS diverges within about 100 cycles.
  It checks that the model ends with coefficient accumulators at both
  ``-2^21`` and ``2^21 - 1`` and that the RTL matches the model in every
  cycle. M47 first differs in T0's MSE.

Not run against mutants: the full-size configurations, the SOVA full
configuration and the top-level tests.
