# Saraburi-TDMR

Saraburi-TDMR is a three-reader two-dimensional magnetic recording read-channel
detector for shingled drives. It takes four 7-bit samples a cycle from each of
three readers, recovers timing, equalizes each detected track with a 2-D FIR,
buffers the equalized samples of two sectors, and detects one, two or three
tracks on ten 16-state soft-output Viterbi engines. 8-bit extrinsic LLRs leave
on a 128-bit AXI4-Stream to the LDPC decoder and a-priori LLRs come back on
another, for global iterations. It runs on one 533 MHz clock in ASAP7.

```
             +-----------+   +--------+   +-----------+   +--------------+
 ADC x3 ---->| frontend  |-->| equal- |-->| sync and  |-->| sample       |
 gates  ---->| DC, AGC,  |   | izer   |   | sequencer |   | buffer       |
             | interp.   |   | 3 x 21 |   +-----------+   +------+-------+
             +-----+-----+   | taps   |         |                |
                   |         +---+----+   +-----+-----+   +------+-------+
 AFE codes <--- timing <---------+        | scheduler |-->| BMU lanes x10|
                   ^                      +-----+-----+   +------+-------+
                   |   defect monitor           |                |
                   +---- (holds, erasure)       |         +------+-------+
                                                |         | SOVA engines |
 APB4 <--> registers, command and status queues |         | x10          |
                                                |         +------+-------+
 AXI4 <--> neighbor fetch ----------------------+                |
                                                          +------+-------+
 LLR stream <---------------------------------------------| LLR unit     |
 a-priori stream ---------------------------------------->| and ring     |
                                                          +--------------+
```

The specification starts at `doc/index.rst`. The ports, registers, stream
formats and the decoder contract are in `doc/interface.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog RTL, one module per file, and the file list `sbr_top.f` |
| `dv/model/` | bit-exact reference model `sbr_model` (Python, NumPy, SciPy) |
| `dv/tb/` | top-level testbench: head and media, AFE, APB host, AXI memory, decoder stand-in |
| `dv/units/` | testbenches of single units |
| `dv/tests/` | pytest files, unit and top level |
| `dv/cover/` | cover points bound into the RTL, coverage exclusions and the coverage report |
| `dv/formal/` | SymbiYosys set-ups at reduced size |
| `dv/mutants/` | mutant table, the eqy proofs of equivalent rows, and the draw and run scripts |
| `dv/gate/` | reset-from-X testbench and test of a synthesized netlist |
| `dv/macros/` | simulation models of the ASAP7 fakeram and fakeregfile macros |
| `doc/` | specification in reStructuredText |
| `syn/` | elaboration checks, the unit and full-size synthesis set-ups and the layout set-up |
| `sw/` | register header `sbr_regs.h` |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on the full-size and reduced builds and on each unit of the layout set alone, Verible format check |
| `make test` | self-checking unit and top-level tests (pytest on xdist workers, the full-size top built once and shared) |
| `make coverage` | the `make test` tier once on builds with Verilator line, branch and cover-point counters, then the merged report: line and branch figures of `rtl/` (target 90 % each) and each test-plan cover point hit or missed; fails on a failed test, a figure under target or a missed point |
| `make test-long` | the long top-level runs and the full accuracy sweep (outside CI) |
| `make elab` | Yosys elaboration of the full-size design unit by unit with the hierarchy kept, and of the reduced build flat, failing on latches, loops, undriven and multiply driven nets |
| `make formal` | k-induction proofs of the scheduler's window order and issue progress, the buffer segment ownership, the LLR retirement's window order and progress under decoder backpressure, the ACS metric spread on a 4-state one-track and an 8-state two-track trellis, and the AXI and APB protocol rules that close, at reduced size, each with a time limit; an undecided or timed-out run fails |
| `make formal-open` | the k-induction proofs of the ACS metric spread at the full 16 states and the bus-protocol rules that do not close yet (outside CI) |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the committed `rtl/` and runs its test, proves the rows of `dv/mutants/equivalent.tsv` equivalent with eqy, and fails unless every row is killed or proved equivalent (`MUTANT_JOBS` runs side by side, half the cores by default) |
| `make latency` | latency of a 4 KB one-track sector, prints the measured figure |
| `make throughput` | engine occupancy of 200 back-to-back 4 KB two-track sectors with one global iteration, with the decoder at the contract's bounds and with a random decoder, prints the measured figures (about 45 minutes of simulation a run at full size on a shared machine, and the model comparisons, outside CI) |
| `make robustness` | 500 three-track sectors with full-scale asperities, prints the share flagged within 8 bits, the BER outside the spans against clean sectors and the false alarms on clean sectors (outside CI) |
| `make accuracy` | fixed-point model against floating-point Max-Log-MAP on the study's channel, every mode, prints the SNR at BER 1e-3 and the gap |
| `make synth` | synthesizes the full-size design unit by unit on ASAP7, `SYNTH_JOBS` units at a time, redoing only units whose RTL digest changed, and times the top at 533 MHz through the unit models; the report fails on a unit or model of other RTL, a missing unit or a setup failure (outside CI, needs `FLOW_HOME`) |
| `make synth-unit UNIT=<module> FILELIST=<file> [SMALL=1 [LAYOUT=1]] [HIER=1] [DEFINES=...]` | synthesizes and times one module alone on ASAP7, at the layout set with `LAYOUT=1`, with further defines from `DEFINES` and with its modules kept with `HIER=1` (outside CI, needs `FLOW_HOME`) |
| `make pnr`, `make pnr-unit UNIT=<module>` | lays out units on ASAP7 from `syn/pnr_config.mk` and `syn/pnr.sdc`, then `syn/pnr_report.py` fails on a missing report section, an unrouted net, a DRC violation or negative slack at either corner (outside CI, needs `FLOW_HOME`) |
| `make gate` | synthesizes the reduced top (`make gate-netlist`), then runs the Icarus reset-from-X check and the one-track top-level test on the whole netlist, and the same test with the engines and with the register, AXI and timing units taken from it (outside CI, needs `FLOW_HOME`) |
| `bash .ci/run` | the test command CI runs: installs the Python packages, then lint, elab, formal, mutants and coverage side by side; the test tier runs inside `make coverage`, so the suite runs once |

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible,
SymbiYosys with Yices and Bitwuzla, eqy, Icarus Verilog and the OpenROAD flow
scripts, as found on the project's machines, and Python 3 with NumPy, SciPy,
pytest and pytest-xdist, which `.ci/run` installs.

Layout runs unit by unit from one config and SDC (`make pnr`). Units over
about 40,000 cells are laid out at the reduced size set (`SBR_SMALL`) with
the layout set of `SBR_LAYOUT` on top of it. The cell counts below are from
`make synth-unit` with `SMALL=1 LAYOUT=1` (for the LLR unit also
`DEFINES="-D SBR_LAYOUT_LLR"`), except the engine's, which is from the layout
flow's own synthesis.

| Unit | Layout size | Cells | What the reduction keeps |
| --- | --- | --- | --- |
| `sbr_sova_engine` | path depth 8, reliability depth 2 | 41,890 | one reliability update a state, the 11-bit ACS loop, the reliability update and the best-state tree |
| `sbr_scheduler` | window core 480 steps, sectors of up to 9,216 data steps | 32,593 | 20 windows a slot, the issue stage, the retirement-slot free list and the sector table of `SBR_SMALL` |
| `sbr_llr` | a-priori ring of 256 words, one lane (`SBR_LAYOUT_LLR`) | 28,637 | one whole conversion lane, the retirement and the ring in register-file macros as at full size |
| `sbr_equalizer_track` | one tap a reader (`FIR_TAPS` 1) | 27,699 | the full-width FIR and LMS multiplies and the three-input adder of the sum tree |

The sample buffer is laid out at `SBR_SMALL` (`NUM_SEGMENTS` 8, `SEG_WORDS`
32, 45,790 cells and 88 macros). The sync unit (85,442 cells) is laid out
module by module, each whole: the soft mark search `sbr_sync_soft`, the
sequencer, the writer, the preamble detector and the sector start FIFO
(`sbr_fifo` at 8 entries of 365 bits). One
whole BMU lane and the defect, timing, front-end lane, register and AXI units
are laid out whole. At `SBR_SMALL` the scheduler is 84,141 cells, the LLR unit
85,514 and an equalizer track 57,496, and `doc/implementation.rst` says
where those cells go.

After sign-off, `syn/pnr_report.py` prints one row a unit with these columns:

| Column | Contents |
| --- | --- |
| `cells` | instances other than fillers, tap cells and end caps, macros included |
| `macros` | RAM and register-file macros in the flow's synthesis statistics |
| `util %` | the core's utilization in the final report (`6_report.log`) |
| `nets`, `routed` | signal nets with two or more pins, and those of them that carry a routed wire |
| `drc` | violations left in the router's final list (`5_route_drc.rpt`) |
| `setup WC`, `hold WC`, `setup BC`, `hold BC` | worst slack in ps at the slow and the fast corner, with extracted parasitics |
| `flow s` | wall time of the flow, summed over its stage logs from synthesis to the final report |
| `route s`, `route MB` | wall time and peak memory of the detailed routing stage (`5_2_route`) |

The times come from the `Elapsed time` line that the flow writes into each
stage log, and memory is in MB of 1,024 KB, as in the flow's own table. Because the sum
runs over the stage logs, a layout resumed after a kill (the same `make
pnr-unit` again, which continues after the last finished stage) is counted
whole, but not the part of a stage that was killed. A missing stage log, or
one without exactly one elapsed time line, fails the report for that unit.

## Features

These are built and pass their own tests:

* Register block: APB4 with PSTRB and PSLVERR, zone table in a RAM, sector
  command queue with command preparation and neighbor prefetch, status queue
  with per-sector statistics (MSE per track, erased steps, defect events, sync
  retries, LLR quality), a variance floor per track in each zone, error
  counters with saturation and clear, interrupts, datapath soft reset with
  drain.
* Reader front end: DC and baseline correction, AGC that acquires on the
  preamble against its own target and tracks slowly on data (the zone's shift
  plus 4), clip flags, 4-tap fractional-delay interpolator with integer delay.
* Timing loop: Mueller-Muller phase detector on target values, fed T0's
  equalizer error on data words read with K and the equalized sample
  otherwise, lanes far from their ideal values left out on data read without
  K, second-order loop with half the zone's bandwidth on data read without K,
  zero-phase start measured on the detected preamble run, a frequency
  estimate from the first preamble after reset or clear that a first sector
  read without K loads, hold, loss-of-lock detection.
* Sync and sequencer: per-track preamble detection with bit-error tolerance,
  sync-mark search on sliced bits or, where the zone sets a threshold, a soft
  search that correlates T0's equalized samples with the ideal preamble end and
  mark, preamble re-acquisition up to the zone's retry limit, each track's
  variance at sync raised to the zone's floor, sector sequencing, every abort
  of the error table.
* 2-D equalizer: three tracks of 3 readers by 7 taps, look-ahead slicer with
  decision feedback, LMS, noise variance and MSE, variance seeded from T0 when
  a track becomes detected, two-reader fallback seeds.
* Defect monitor: asperities from an eight-sample sum and from an ADC level
  test, drop-outs, erasure spans with margins, loop hold applied to each
  word's own verdict (the front end's DC and AGC loops roll back a few cycles
  when the hold rises), reader failure with fallback.
* Sample buffer: banked one-port macros, segments with free list and per-sector
  maps, in-order release, overflow without overwrite, 20 lane read ports.
* Scheduler: window tiling for every mode, issue with priorities and
  dependencies, retirement order, decision store with completion per window,
  status records, retry of held sectors under the zone's retry policy (up to
  three retries, each a commanded pass, a three-track pass, a pass at another
  LLR scale or a pass with a-priori LLRs from the decoder, and the hold ended
  by firmware or by the policy).
* BMU lanes: ITI subtraction, ideal-value tables scaled once a window,
  variance scale folded into the residual, separately clipped channel and
  a-priori terms, erasure, stalls, both trellises.
* SOVA engine: two contexts through a two-stage ACS, 11-bit modulo metrics,
  4-ary reliability update over 16 steps with three stored reliabilities an
  entry, 32-deep path memory (register exchange for the updated entries, a
  column delay line in a register file with ancestor pointers for the frozen
  ones), clock gates on the per-context arrays, best-state output.
* LLR unit: bit LLRs from symbol reliabilities, tie rule, extrinsic, scaling
  and saturation, retirement slots, LLR stream, a-priori ring with discard of
  stale beats, each lane's side queues in a register-file macro.
* AXI manager: neighbor fetch with bursts inside 4 KB, outstanding limit,
  error marking, lane read ports and the equalizer's K stream, and diagnostic
  capture of ADC, front-end or equalized samples in 128-bit bursts inside
  4 KB, with overrun, error and soft-reset handling.

The reference model covers every mode, first passes, global iterations fed
from the recorded a-priori stream, and retry passes under the zone's policy.
At the top level and at full size, every mode comes through the whole block
and matches the model bit for bit on every LLR beat, AFE code and status word:
one-track sectors noiseless and at 14, 18 and 24 dB, back to back, at a
frequency offset of ±300 ppm, under LLR backpressure, with early and late
neighbor data and across both resets in mid-traffic; two-track sectors of up
to 4 KB with global iterations, with the decoder stand-in at and past every
bound of its contract and across mode changes; three-track sectors with
known-neighbor data arriving early, late or with an error response, and three
back-to-back 4 KB sectors within the latency limit; sectors with asperities
(also over the sync mark), drop-outs and a failing reader; retries of held
sectors, also after a re-acquired sync mark; and diagnostic captures of every
source compared with the recorded ports. See Known issues for what does not
pass yet.

## Measured results

Synthesis figures are from `make synth` at 533 MHz on ASAP7 before
placement (gate delays, no wires), with the worst setup slack at the slow
corner and the worst hold slack at the fast corner. Cells exclude the RAM
macros. The report checked every unit against the digest of its RTL. That
run is of the previous release's RTL. This release registers the macro
inputs of the register unit, the AXI manager with capture, the LLR unit and
the engine, and moves the front-end lane's DC shift and tracking select
behind the accumulators' adders, and `make synth` was not run again on it.
The second table gives those units from `make synth-unit` on this release's
RTL, which puts a fifth of the period of input delay on every port.

| Unit | Instances | Cells | Macros | Setup slack | Hold slack |
| --- | --- | --- | --- | --- | --- |
| `sbr_regs` | 1 | 27,207 | 8 | +689.0 ps | -8.0 ps |
| `sbr_axi` with capture | 1 | 36,770 | 40 | +635.3 ps | -7.9 ps |
| `sbr_frontend` | 1 | 149 + 3 x 23,843 | 0 | +59.8 ps | +1.1 ps |
| `sbr_timing` | 1 | 21,668 | 0 | +499.5 ps | +1.1 ps |
| `sbr_sync` | 1 | 85,442 | 0 | +461.9 ps | -7.9 ps |
| `sbr_equalizer` | 1 | 365,570 | 0 | +186.0 ps | +1.1 ps |
| `sbr_defect` | 1 | 15,287 | 0 | +510.5 ps | +1.1 ps |
| `sbr_sample_buffer` | 1 | 219,756 | 280 | +743.7 ps | +8.3 ps |
| `sbr_scheduler` | 1 | 72,067 | 144 | +109.3 ps | +3.0 ps |
| `sbr_llr` | 1 | 178,039 | 54 | +268.7 ps | -50.0 ps |
| `sbr_bmu_lane` | 10 | 44,167 | 0 | +585.0 ps | +4.7 ps |
| `sbr_sova_engine` | 10 | 331,881 | 8 | +347.2 ps | +15.6 ps |
| `sbr_top` glue, timed through the models of all twelve units | 1 | 0 | 0 | +213.9 ps | -8.0 ps |

| Unit, this release's RTL | Make target | Cells | Setup slack | Hold slack |
| --- | --- | --- | --- | --- |
| `sbr_regs` | `make synth-unit UNIT=sbr_regs FILELIST=rtl/sbr_regs.f` | 26,437 | +892.4 ps | +5.3 ps |
| `sbr_axi` with capture | `make synth-unit UNIT=sbr_axi FILELIST=rtl/sbr_axi.f` | 37,973 | +773.0 ps | -7.9 ps (`i_axi_rdata` into `r_data_r`, unchanged) |
| `sbr_frontend`, flat | `make synth-unit UNIT=sbr_frontend FILELIST=rtl/sbr_frontend.f` | 75,751 | +184.9 ps | -1.9 ps (`i_servo_gate` into `valid_r`, unchanged) |
| `sbr_sova_engine`, layout set | `make synth-unit UNIT=sbr_sova_engine FILELIST=rtl/sbr_sova_engine.f SMALL=1 LAYOUT=1` | 41,912 | +485.4 ps | -2.3 ps (frozen-ring write data into its macro) |

The front end's unit run failed setup by 36.7 ps on the previous release's
RTL, from the zone's DC shift into `dc_acc_r`. The lane now forms the DC
update for all 16 shifts and the AGC update for both tracking states, and
the ports only pick one in front of each register, which costs 7.9 % more
cells in the flat front end (70,207 before). The ACS's new trellis
parameters leave the product build as it was (Yosys `equiv_simple` on the
default build against the previous ACS).

The block is 4,853,964 cells and 606 macros, of which the ten engines are
3.3 million cells. The plan's figure for the whole block is about two million
(see Known issues). A full run on the RTL before the a-priori read skid and
the preamble frequency estimate took 5,398 s of wall time with two units at a
time (`SYNTH_JOBS=2`) on an 8-core machine, while a layout and simulations
shared it, and 10,722 s of synthesis and timing summed over the units. The
run after those two changes redid only the LLR unit, the timing unit and the
top, whose RTL digests had changed, in 524 s, and its report found every
unit's netlist of the current RTL. The front end's worst path in that run was
the AGC's tracking select into `gain_acc_r`, which now only picks one of two
finished updates in front of the register. The LLR unit was 281,389 cells
before its lanes' side queues moved into register-file macros
(`make synth-unit`).

| Check | Make target | Result |
| --- | --- | --- |
| Accuracy, one track | `make accuracy` | fixed point 23.31 dB, floating point 23.29 dB at BER 1e-3, gap 0.01 dB (limit 0.3) |
| Accuracy, two tracks | `make accuracy` | 23.61 dB and 23.65 dB, gap -0.04 dB |
| Accuracy, three tracks | `make accuracy` | 26.07 dB and 25.78 dB, gap 0.29 dB |
| RTL against the model at the accuracy run's SNR | `make test-long` | one track 1 bit error in 3,024, two tracks 11 in 6,048 (23.5 dB, `test_accuracy.py` on RTL older than the previous release's), three tracks 13 in 9,072 (26 dB, this release's RTL), every beat equal to the model |
| Scheduler window order, hand-over to retirement and issue progress | `make formal` | this release's RTL: unbounded (k-induction, depth 3), passes |
| Buffer segment ownership with its invariants | `make formal` | this release's RTL: unbounded (k-induction, depth 1, Bitwuzla), passes |
| LLR retirement order: windows leave the LLR stream whole, once and in hand-over order within their pass class | `make formal` | this release's RTL: unbounded (k-induction, depth 1, Bitwuzla), passes |
| LLR retirement progress: with TREADY low for at most 36 of the counted cycles, a window whose last word is in leaves within 58 cycles (`SBR_SMALL`) | `make formal` | this release's RTL: unbounded (k-induction, depth 1, Bitwuzla), passes |
| ACS metric spread: states whose paths can meet j steps back stay within j branch-metric limits, and the survivor is the modulo minimum, on a 4-state one-track and an 8-state two-track trellis with 6-bit metrics and 3-bit branch metrics | `make formal` | this release's RTL: unbounded (k-induction, depth 2, Bitwuzla), passes |
| ACS metric spread at the full 16 states and 11-bit metrics | `make formal-open` | this release's RTL: not closed, both induction steps reach the 10-minute limit (Bitwuzla, depth 2) |
| AXI manager: valid outputs and `RREADY`, `BREADY` low in reset and both ready outputs high from the second cycle after; `ARVALID` and the AR, AW and W payloads held until the handshake; burst ID, INCR, 16-byte beats, no lock, read cache and protection from `AXI_CFG` (`SBR_SMALL`) | `make formal` (`formal-axi-reset`, `-hold`, `-attributes`) | this release's RTL: unbounded (k-induction, depth 2, Bitwuzla), passes, 1.6, 1.7 and 1.4 s of CPU |
| APB port: one wait state outside the zone table, `PSLVERR` only in the access phase and as the register map gives it | `make formal` (`formal-apb-wait-states`, `-slverr`) | this release's RTL: unbounded (k-induction, depth 4, Bitwuzla), passes, 1.3 and 2.1 s of CPU |
| AXI manager: `AWVALID` and `WVALID` held, write cache and protection, no burst across 4 KB and write bursts of at most 16 beats, one AR every two cycles, `WLAST` against its AW, read and write bursts in flight, nothing owed once drained | `make formal-open` (seven runs) | this release's RTL: not closed, each induction step fails at depth 16 (19 to 26 s of CPU each); the base cases pass 16 cycles from reset, and the 4 KB rule a bounded run of 40 |
| APB port: at most 161 wait states, and read data that does not depend on state left unset by reset (two copies, zone table left out) | `make formal-open` (`formal-apb-zone-wait`, `-read-defined`) | this release's RTL: not closed, the induction steps fail at depth 16 (10 and 144 s of CPU); the base cases pass 16 cycles, and the wait bound a bounded run of 170 |
| APB port: `PREADY` low from the first clock edge with `i_rst_n` low through the cycle after the last one | `make formal` (`formal-apb-reset`) | this release's RTL: unbounded (k-induction, depth 4, Bitwuzla), passes; the first form of the rule, `PREADY` low in every cycle with `i_rst_n` low, failed in the power-up cycle before the first clock edge, which the interface now leaves undefined for the synchronous reset |
| Latency, 4 KB one-track sector | `make latency` | this release's RTL: 1,011 cycles from the sample of the last data bit to the last first-pass LLR (limit 2,000), every beat equal to the model |
| Three-track latency and occupancy, three back-to-back 4 KB sectors | `make test-long` | this release's RTL: latency 1,321, 1,323 and 1,293 cycles (limit 2,000), 18.61 of 20 contexts busy on average over the middle sector (limit 19), no overflow, every beat equal to the model |
| Decoder at every contract bound, three 4 KB two-track sectors with an iteration, TREADY low for the whole allowance (45 cycles) after the 60th beat before the end of each first pass | `make test-long` | this release's RTL: no overflow, a beat waiting through all 45 cycles of every hold, every beat and status record equal to the model |
| Decoder with TREADY low for the whole allowance (45 cycles) once a sector, after the 60th beat before the end of each first pass or after the middle beat of each iteration, every answer exactly 7,000 cycles after the first pass, the same sectors | `make test-long` | this release's RTL, both placements: no overflow, a beat waiting through every cycle of every hold, every beat, status record and AFE code equal to the model; the same with a hold of 46 cycles late in each first pass |
| A-priori margin, the same sectors, first sector's answer late | `make test-long` | this release's RTL: the third sector overflows from 434 cycles past the bound on, none at 433 (G 46 cycles, T 1,019 cycles, the derivation's 1,552 + 2G - T = 625 less P) |
| TREADY margin, the same sectors, hold late in every first pass | `make test-long` | this release's RTL: the third sector overflows from a hold of 183 cycles on, none at 182 (allowance 45) |
| Just past the a-priori margin, four 4 KB two-track sectors, first answer 450 cycles late | `make test-long` | this release's RTL: the third sector overflows at its third segment (end step 4,096), its record has the overflow bit alone, no iteration runs and its 4,608 a-priori beats are discarded; the other three finish both passes, and every beat and record of all four equal the model given the overflow (see Known issues) |
| Throughput, 200 4 KB two-track sectors with an iteration, decoder at the contract's bounds | `make throughput` | this release's RTL, TREADY held low for 36 cycles after the 60th beat before the end of each first pass: engine occupancy 92.2 % (target 85 %), no overflow or abort, 400 status records without abort or sync failure, every a-priori answer 7,000 cycles after the first pass, the last first-pass LLR 1,101 to 1,145 cycles after the last data sample, no bit error in either pass of any sector, the first ten sectors and sector 100 equal to the model (92,160 and 9,216 beats), a beat waiting through every cycle of all 200 holds |
| Throughput, the same with a random decoder inside the contract | `make throughput` | previous release's RTL, with holds at random times: engine occupancy 92.4 %, no overflow or abort, 400 clean status records, a-priori 3,427 to 6,923 cycles after the first pass, the last first-pass LLR 1,065 to 1,194 cycles after the last data sample, no bit error, the first ten sectors and sector 100 equal to the model |
| Throughput, 10 4 KB two-track sectors with an iteration, at the contract's bounds and with a random decoder, every TREADY hold placed after a beat with another waiting | `make test-long` (`test_top_throughput_short`, `test_top_throughput_short_random`) | this release's RTL: engine occupancy 77.8 % and 80.9 % (no target for 10 sectors), no overflow or abort, a-priori 7,000 cycles and 4,320 to 6,533 cycles after the first pass, no bit error in either pass, every beat equal to the model, a beat waiting through every cycle of every hold |
| Context budget, a 4 KB two-track sector with an iteration then two 4 KB three-track sectors, decoder at the bounds (review row R14) | `make test-long` | this release's RTL: no overflow, the iteration's a-priori taken in 17,247 cycles against 9,216 offered, three-track latency 1,476 and 1,459 cycles, every pass equal to the model; two two-track sectors with iterations ahead of a three-track sector: the older iteration's a-priori taken in 16,121 cycles, latency 1,406 cycles, no overflow, every pass equal to the model |
| Robustness, 500 full-scale asperities at 26 dB | `make robustness` | this release's RTL: 486 of 500 flagged within 8 bits (97.2 %, target 95 %), BER outside the spans 1.84e-3 against 1.52e-3 clean (1.21 times, limit 1.5), 25 false spans in 500 clean sectors (0.57 % of their data bits erased) |
| Noiseless sweep, 24 runs of back-to-back sectors up to 4 KB, every mode, 0 and ±300 ppm, K in time and K late (K late at ±300 ppm included, so every sector of those runs, the first after reset too, is read without K) | `make test-long` | this release's RTL: 24 runs without a bit error and equal to the model, each sector's status records in pass order |
| Gate level, synthesis of the reduced top | `make gate-netlist` | this release's RTL, 1,082,047 cells with the hierarchy kept, 101,299 flip-flops, 304 RAM macros and 14 clock gates, 1,923 s (mapping 2.38 GB at its peak) |
| Gate level, reset from X, reduced top | `make gate-reset` | this release's RTL, passes: handshake outputs low under reset, every control output known in each of the 200 cycles after it (Icarus, on the simulation view of the netlist, which Yosys wrote in 192 s, 396 s to compile and run) |
| Gate level, two one-track sectors at 24 dB, SOVA engines from the netlist | `make gate-test-engine` | this release's RTL, passes, every LLR beat, AFE code and status word equal to the model (271 s to build and run) |
| Gate level, the same test with the register, AXI and timing units from the netlist | `make gate-test-ports` | this release's RTL, passes, every LLR beat, AFE code and status word equal to the model (104 s to build and run) |
| Gate level, the same test on the whole netlist | `make gate-test` | this release's RTL, passes, every LLR beat, AFE code and status word equal to the model (Verilator, 13 modules as protected libraries and the testbench with the rest, 825 s to build and run) |
| Constrained-random mixed back-to-back sectors, every LLR beat, AFE code and status record against the model | `make test`, `make test-long` | 2 short seeds pass; the 8 long seeds pass on this release's RTL |
| First sector after reset, closed-loop model, -300 ppm, 16 seeds | `make test-long` (`test_first_sector_preamble`) | 16 of 16 marks at the right step with 224 and with 256 preamble bits, at 22 and 24 dB |
| Sync marks found at the right step, closed-loop model, 32 sectors a point | `make test-long` | this release's model: soft search 30, 32, 32, 32 at 14, 18, 20, 24 dB (at 14 dB one mark missed and one found 4 steps off), the sliced-bit search 9, 24, 28, 32 |
| Mutants, 46 rows, 30 drawn and 16 picked by hand in the units the draw left with two rows or fewer | `make mutants` | 44 killed, 2 proved equivalent by eqy (waived with reasons in `doc/verification.rst`), 0 survived, 0 errors, 353 s in the CI run below |
| Coverage of `rtl/` over the test tier | `make coverage` | line points 97.7 % (988 of 1,011), branch points 99.2 % (1,403 of 1,414), target 90 % each; 37 of 37 cover points hit |
| Unit and top-level tests | `make coverage` (the `make test` tier) | 300 passed in the CI run below, every simulation from a random initial state, no known failure, long runs deselected |

The accuracy figures are for the detector with ideal timing and fixed gain
and taps; `doc/verification.rst` says what the comparison leaves out. They
were rerun after the variance floor rose from 512 to 2048 and did not change.
The sweep sets the variances itself, so the zone's per-track floor does not
enter it.

One run of `bash .ci/run` on the final RTL and tests, from a fresh clone with
an empty HOME on all 8 cores, took 816 s for its checks and ended with 304
passed and 0 failed: `make formal` 216 s alone, then side by side `make
coverage` 518 s (300 tests passed), lint 600 s, elaboration 359 s and mutants
353 s. Four layouts, stopped for the run, held about 9 GB of the machine's
memory. This release was not timed on two cores. The previous release took
1,640 s for its checks under `taskset -c 0,1` (limit 100 minutes), and this
one adds about two minutes of CPU in `make formal` for the metric-spread and
bus proofs and about 140 s of mutants.

On this release's RTL, before the ACS's trellis parameters (whose default
build Yosys finds equivalent to the ACS before them), one `pytest -m long`
run on three workers passed all 113 long top-level runs of the capture,
statistics, defect, defect-sync, one-track, one-track control, two-track,
three-track, iteration, latency, retry, re-sync, occupancy, context budget,
random, decoder (15) and noiseless sweep (24) files and the two 10-sector
throughput runs in 28.5 minutes, and printed the latency, three-track,
context budget, decoder margin and 10-sector throughput figures of the table.
The long random seeds and the iteration backpressure test then got holds
that must meet a waiting beat, and they pass on the final RTL. With the new
hold placement the 200-sector throughput run at the contract's bounds passes
on this release's RTL, and the one with a random decoder has not completed
its checks (see Known issues). All these long runs started every simulation from zeros.
Every run now starts from a random initial state, and of the long tier only
`test_top_onetrack_random_initial_state` has run that way. The
reference model did not change in this release, so its long runs
(`test_timing.py`, `test_timing_first_sector.py`, `test_sync.py`) and `make
accuracy`, which use the model alone, were not rerun.

### Layout

Each row is from `make pnr-unit UNIT=<module>` and its `syn/pnr_report.py`
line: setup and hold are the worst slacks in ps at the slow (WC) and the
fast (BC) corner with extracted parasitics, each corner against its own port
clock latency. The flow column says which CTS hook and hold repair the
layout was made with:

* earlier: one port clock latency for both corners at the repair;
* early/late: the early latency of the fast corner and the late one of the
  slow corner;
* early/late, 50 ps: the same, with the early latency 50 ps before the
  unrouted tree's;
* current: that, and hold repaired to 20 ps of slack (`syn/pnr_config.mk`).

| Unit | Size | RTL | Flow | Cells | Macros | Util. | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Flow time | Detailed routing | Result |
| --- | --- | --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- | --- |
| `sbr_sova_engine` | layout set | this release's | current | 48,483 | 8 | 49 % | +32.2 | +48.5 | +935.6 | +6.1 | 0 | 7,812 s | 5,433 s, 13.8 GB | passes |
| `sbr_fifo` (sync start FIFO, 8 x 365 bits) | whole | this release's | current | 20,336 | 0 | 53 % | +333.1 | +84.1 | +833.0 | +31.6 | 0 | 3,696 s | 2,537 s, 5.8 GB | passes |
| `sbr_sync_detect` | whole | this release's | early/late, 50 ps | 4,628 | 0 | not recorded | +629.9 | not recorded | not recorded | +25.4 | 0 | 575 s | not recorded | passes |
| `sbr_sync_writer` | whole | this release's | early/late, 50 ps | 13,068 | 0 | not recorded | +368.1 | not recorded | not recorded | +17.5 | 0 | 2,608 s | 7.9 GB | passes |
| `sbr_defect` | whole | this release's | early/late | 12,864 | 0 | not recorded | +221.1 | not recorded | not recorded | +3.8 | 0 | 2,914 s | not recorded | passes |
| `sbr_timing` | whole | this release's | early/late | 19,884 | 0 | not recorded | +194.5 | not recorded | not recorded | +15.2 | 0 | 2,960 s | not recorded | passes |
| `sbr_bmu_lane` | whole | unchanged since the previous release | earlier | 43,758 | 0 | not recorded | +51.9 | not recorded | not recorded | +9.4 | 0 | not recorded | 7,664 s, 13.5 GB | passes |
| `sbr_equalizer_track` | layout set (`FIR_TAPS` 1) | unchanged since the previous release | earlier | 27,287 | 0 | not recorded | +147.1 | not recorded | not recorded | +14.0 | 0 | 4,219 s | 1,380 s, 9.2 GB | passes |
| `sbr_regs` | whole | this release's | current | | | | | | | | | | | fails: detailed placement after the CTS hold repair, at 45 % and at 30 % utilization |

Units not in the table have no layout on this release's RTL (see Known
issues). The times of the rows before this release's flow are from the
`run_time` file of the earlier report, and a dash of detail that report did
not give is marked not recorded. The RAM wrappers' simulation-only checks
(inside `ifndef SYNTHESIS`) changed after these layouts and the gate-level
runs. The flow reads the RTL with `SYNTHESIS` defined and assertions ignored,
so their netlists are those of the final RTL.

## Known issues

* Layout sign-off (`make pnr-unit`) is met by `sbr_defect`, `sbr_timing`,
  the sync unit's preamble detector and writer, the BMU lane and the
  equalizer track at its layout size. The engine at its
  layout size, on this release's RTL with its ring inputs registered, routes
  every net without a DRC violation and meets setup (+55.6 ps) but fails
  hold at the fast corner by 11.3 ps, from a ring write-data register into a
  frozen-ring macro whose clock arrives 38 ps after the register's. This is
  its fourth attempt, after three on the older RTL that ended at or before
  global routing (the last at -1.0 ps of setup), and it is listed as a miss
  with this figure. The repair had put three hold buffers on that path, and
  after global routing the flow reported -5.4 ps of hold against the hook's
  latencies. A hold margin for the repair would add buffers on such
  flop-to-macro paths, and has not been run. The register unit and the
  front-end lane changed in this release (registered macro
  inputs, late selects) and have not been laid out again. The register
  unit's last layout, on the earlier RTL, failed hold by 15.5 ps on
  `i_pwdata` into a zone RAM macro, a path the new RTL no longer has. The
  LLR unit, scheduler, AXI manager, reduced sample buffer, and the sync
  unit's soft mark search, sequencer and sector start FIFO have not been laid
  out. The detailed router needs 8 to 14 GB for 13,000 to 45,000 instances,
  so on this 24 GB machine the layouts run one at a time, one to four hours
  each.
* The LLR unit is over 40,000 cells at the layout set with its two lanes
  (41,542), so it is laid out with one lane, and the equalizer track is
  43,397 cells at two taps a reader, so it is laid out with one, where the
  LMS error and step size reach 3 gradient products against 21 at full size.
* The register block passes command fields on unchecked, as the register
  map says, so a command outside the documented ranges gives undefined
  results. A fetch of 65,409 bits (`data_len` 0xFF81, above the 36,864 of
  the largest sector) at byte address 0x10 went out as a first burst of 256
  beats across a 4 KB boundary in a formal run of the AXI manager, which
  breaks the AXI rule. The bus proofs constrain the length to its range.
* Some tests print a figure without a bound or check a block output only
  against another of the block's own traces. `test_first_sector_preamble`
  (224-bit preamble) and `test_soft_search_closed_loop` (hard search, 14 dB)
  print their counts, `test_top_threetrack_soft_sync` its synced count, and
  `test_top_threetrack_accuracy_snr` and `test_top_rtl_at_accuracy_snr` their
  bit errors (both compare every beat with the model, and the accuracy limits
  are checked by `make accuracy` on the model). `check_llrs_zero_on_span` and
  `check_status_counts` in `test_top_defect` and the erased count of
  `test_top_stats_defects` compare the block with its own traces, backed only
  by the model comparison of the same tests. `test_top_throughput`'s
  a-priori check summarises late beats without failing on them, and
  `test_top_onetrack_hw_reset_mid_traffic` has no model comparison.
* Two paths in the LLR unit still run from an input port to an output port
  without a register. Both start at `i_rst_n`, which holds `o_apr_tready` and
  `o_llr_tvalid` low during reset, and each passes one AND gate behind the
  reset's buffers (+751.8 ps and +846.2 ps against the layout SDC at the
  layout size). OpenSTA found no other such path in the `make synth-unit`
  netlists at the layout size and at full size. The path from
  `i_apr_rd_word` through the a-priori read grant to `o_apr_rd_ready`, which
  failed the layout build's floorplan by 32.4 ps, is gone because ready now
  comes from a flop behind a one-entry request skid. The floorplan meets
  setup at +332.0 ps (`make -f syn/pnr.mk pnr-unit UNIT=sbr_llr
  PNR_TARGET=floorplan`). At full size the request ports reach the grant's
  address register with +133.9 ps against the layout SDC before placement,
  which leaves little for wires.
* The layout's port delays refer to a virtual clock that stands for the
  neighbors' flip-flops. After clock-tree synthesis `syn/pnr_cts_post.tcl`
  gives it the mean of the unit's earliest clock arrivals (the fast
  corner's) as its early latency and the mean of the latest (the slow
  corner's) as its late latency, and sign-off (`syn/pnr_signoff.tcl`) sets
  each corner's own mean on the routed tree. The repair therefore sees the
  inputs as sign-off does at the corner that limits each check, and the
  outputs pessimistically by the difference of the two means (87 ps on the
  timing unit). The layouts of the defect unit, the BMU lane, the equalizer
  track and the register unit were made with the earlier hook's single
  figure. That a neighbor's clock arrives with ours is unconfirmed until a
  block-level layout.
* The whole-netlist test (`make gate-test`) is built in pieces. Verilator
  would need about 11.5 GB for the simulation view in one verilation, and its
  `--hierarchical` mode parses the whole view first and passed 6.5 GB doing
  so. `dv/gate/test_gate.py` therefore verilates 13 modules of the view
  alone into protected libraries (at most 947 MB each, two at a time) and
  the testbench with the rest (2.41 GB). The build took 38 minutes on the
  loaded shared machine of the previous release and 14 minutes on this one.
  The LLR unit has no test of its own from the
  netlist, because synthesis flattened its top into `sbr_top`, but its lanes,
  retirement and a-priori modules stay separate and run in the whole-netlist
  test.
* The gate-level runs are heavy for the shared machine. Yosys needs 6.7 GB to
  write the simulation view that `make gate-reset` and the gate tests read,
  and the Icarus compile of `make gate-reset` needs 7.35 GB. On this
  release's RTL that compile ran beside a layout in detailed routing, and the
  out-of-memory killer stopped the layout (13.9 GB) rather than the compile.
  Gate-level runs and layouts should not share the machine.
* Hold before placement fails by 50.0 ps in `sbr_llr` and by 7.9 to 8.0 ps
  in `sbr_regs`, `sbr_sync`, `sbr_axi` and the top (`make synth` on the
  previous release's RTL), with an ideal clock and a minimum input delay of
  zero. Hold buffers are added in layout, which has not run on this release's
  RTL for these units except the sync unit's detector and writer.
* The sample buffer's response pick, decoded a cycle earlier, cut the bank
  module from 41,287 to 32,407 generic gates (Yosys `stat` with the hierarchy
  kept), but the mapped unit grew from 194,110 cells in the earlier release's
  `make synth` to 219,756 in this one. The cause is not found.
* Size: the full-size SOVA engine is 331,881 cells against 200,000. The 240
  reliability-update units are about 290,000 of them (1,209 cells each). The
  block is 4.85 million cells against the plan's two million.
* Formal: the metric spread is proved on a 4-state one-track and an 8-state
  two-track build of the ACS with 6-bit metrics, not at the product's 16
  states and 11 bits. The same set-up at full size (`make formal-open`) does
  not close within 10 minutes in either trellis, so at full size the pairwise
  bound and the spread are checked in simulation only, by the ACS's
  assertions.
* The deadlock proof covers window issue and the LLR retirement, with the
  scheduler's side as assumptions and the LLR values abstracted. That the
  engines and lanes finish every window they are given is checked in
  simulation only. The retirement proofs take about 100 s of CPU each and
  reached their 10-minute limit beside builds on a loaded machine, so CI runs
  `make formal` first and alone.
* The layouts of the BMU lane and the equalizer track are of RTL that this
  release does not change, made with the earlier CTS hook. The register
  unit's layout is of the RTL before its macro inputs were registered.
* The frequency estimate that a first sector after reset or clear read
  without K loads from its preamble is limited by the ADC's quantization of
  the preamble. In the model's noiseless closed-loop runs of
  `test_first_sector_without_k_at_offset` (`make test-long`) the code 16
  cycles after the mark was 3 to 13 codes off at ±300 ppm but up to 31 codes
  (about 120 ppm) off at ±50 to ±150 ppm, and the one-track sector at
  -50 ppm kept lock with a phase error of 0.226 bit against the test's limit
  of 0.25 bit. On a noisy preamble the estimate can be far worse (47 codes off
  at 18 dB and 0 ppm in `test_top_twotrack_noisy_bitexact[18]` when it was
  loaded with K as well), and its spread has not been measured. A first
  sector read without K in noise may therefore start its data further off
  than at reset.
* The 200-sector runs of `make throughput` need the model for 20 to 30
  minutes and 4.8 GB on the cut after sector 100 (about 958,000 cycles), and
  the early comparisons of a running test add to the simulation's memory. On
  this release's RTL the two runs were therefore simulated side by side with
  the test's script alone (1.87 million cycles in 12 minutes and 0.3 GB
  each, after a 7-minute build of the top). The test then checked the
  finished recordings one after the other (`SBR_TB_RECORDED=1`), and the
  check of the run at the bounds took 24 minutes and 4.8 GB. While layouts
  shared the machine the out-of-memory killer stopped earlier attempts at the
  sector-100 comparison four times. On this release's RTL it stopped the
  random decoder's check twice, once at 2.6 GB and once at 4.2 GB after 24
  minutes in that comparison.
* The model's memory used to grow faster than the cycle count. The timing
  model kept a flag for every cycle since reset, and the sample path's replay
  copied it into every checkpoint, which made the memory grow with the square
  of the cut's length. That is fixed, and the records are unchanged. On a
  142,028-cycle cut of the 200-sector run the peak fell from 1.28 GB to
  0.73 GB (9.0 to 5.2 KB a cycle). The rest grows with the cut, mostly the
  per-cycle records of the front end and the equalizer (about 3 KB a cycle).
* The throughput runs do not reach every bound of the decoder contract. They
  hold TREADY low for 36 cycles a sector, the allowance for one low ADC word
  between sectors, while the testbench leaves two (read gate is low for 2
  cycles between sectors in the recordings), which allows 37. The whole
  allowance of the decoder tests' own format (45 cycles with a 64-bit
  postamble and the two low words, which `test_top_decoder_whole_allowance`
  counts in its recording) is run late in every first pass and in the middle
  of every iteration, with every answer exactly at the a-priori bound, and
  passes.
* A TREADY hold checks something only while a beat waits on it. The tests
  used to time some holds by the clock, and a hold right after a first pass
  can meet no beat at all (the first sector's hold of the old
  `test_top_decoder_at_bounds` met none). Every hold of the 4 KB decoder
  tests and the throughput runs now starts after a beat that has another
  beat of its window behind it. Except in the margin searches, the run fails
  unless a beat waited in the hold (`llr_wait.txt`). The throughput runs place theirs after the 60th
  beat before the end of each first pass, or, for the random decoder, in up
  to four stretches after random first-pass beats. With this placement the
  200-sector run at the bounds and the 10-sector runs
  (`test_top_throughput_short` and `test_top_throughput_short_random`) pass
  on this release's RTL, and in each a beat waited through every cycle of
  every hold (200 holds of 36 cycles, ten holds of 36 cycles, and 27 random
  holds of 193 cycles in all). In the 200-sector run with the random decoder
  every check but the model comparison of sector 100 passed on this
  release's RTL, and a beat waited through every cycle of its 572 holds (1 to
  33 cycles, 3,978 in all). That comparison was stopped by the out-of-memory
  killer, so the run has not passed, and the table still gives its figures
  from the previous release's RTL with the earlier placement (at random
  times within a sector's first 8,000 cycles).
  `test_top_decoder_llr_backpressure_in_iteration` holds for 67 cycles after
  the middle beat of its iteration, and the random tests (`test_top_random.py`)
  give each sector up to four holds, 45 cycles at most in all, after random
  beats of any of its passes. Both fail unless a beat waited in every hold.
  In a three-track pass the random tests hold only within the first lower and
  the last upper window, because the windows in between leave in an order
  set at run time. All ten random seeds and the backpressure test pass, and a
  beat waited through every cycle of every hold (179 random holds of 1,284
  cycles in all, 50 of them in three-track passes, 41 in iterations and 33
  in retries). Every TREADY hold in the tests now starts after a beat. The
  one- and three-track backpressure tests
  (`test_top_onetrack_llr_backpressure` and
  `test_top_threetrack_llr_backpressure`) hold for the whole allowance after
  a sector's first beat (259 cycles) and after each sector's third beat (45
  cycles), and `test_top_decoder_random_inside` gives each sector one-cycle
  holds after random beats, one for every 20 cycles of its read time. All
  three pass, and a beat waited through every cycle of every hold (39 and 54
  random holds in the two seeds).
* The first AGC update of the first sector after reset uses the zone port's
  value of the cycle before the sector starts, which after reset is the empty
  zone (targets and shift 0). In the model this halves the gain in one
  cycle, and the preamble then acquires it again. The model and the RTL
  agree and every test passes, but the update is not a useful one.
* The a-priori margin is smaller than the sample buffer's derivation says. On
  three back-to-back 4 KB two-track sectors with the decoder otherwise at the
  bounds, the third sector overflows when the first sector's answer comes 434
  or more cycles past the 7,000-cycle bound, and not at 433
  (`test_top_decoder_apriori_margin`). With the measured gap G of 46 cycles
  and T of 1,019 cycles the derivation's bound leaves P at about 191 cycles,
  so T + P is about 1,210 rather than the 1,000 first estimated in
  `doc/sample_buffer.rst`, which now gives the measured margin, and the
  margin at G = 0 would be about 340 cycles rather than 550. P is inferred
  this way and not measured.
* A TREADY hold late in every first pass overflows the third sector from 183
  cycles on, and not at 182, against an allowance of 45
  (`test_top_decoder_tready_margin`). The first sector's hold delays its
  answer, and the second sector's hold falls while the first sector's
  iteration packets leave. Both searches assume that more
  lateness or a longer hold never undoes an overflow. One cycle over the
  allowance (`test_top_decoder_tready_just_long`) overflows nothing.
* The model keeps no segment count, so it cannot tell when the buffer
  overflows, and it takes an aborted sector's end step from the sequencer's
  record rather than the lower of that and `o_written`. For an overflowed
  sector the two differ (4,116 against 4,096 in
  `test_top_decoder_apriori_just_late`), and the model then sends LLRs for
  steps that the block erases. That test therefore gives the model the
  overflow cycle from the block's end record and cuts the end step back to
  the segment boundary, as the sample buffer chapter specifies, before it
  compares the overflowed sector's LLRs. The far-past tests still check that
  sector's packets only.
* The case in which the 7,000-cycle bound fails (a first pass near the
  2,000-cycle latency limit with G below about 320 cycles) is not in the
  interface's contract and no test reaches it.
* The 160-bit minimum preamble is not met at 14 dB. With the soft mark search
  (a zone's `sync_threshold` set) the closed-loop model finds the mark at the
  right step in 30 of 32 sectors at 14 dB and in every sector at 18, 20 and
  24 dB (`make test-long`, `test_sync.py`, this release's model). Of the two
  at 14 dB, one sector misses its mark and one locks 4 steps off, a false
  lock. The search on sliced bits, which zones with a threshold of 0 still
  use, finds 9, 24, 28 and 32. The first sector after a reset or clear
  needs 256 preamble bits. With the fixed closed-loop harness the model
  finds every first sector's mark with 224 bits too, so the 256-bit rule
  rests on the detection budget alone.
* The ADC level test of the asperity detector is set a few codes above the
  data's ADC peak (`ta_adc_threshold`), so its setting depends on the zone's
  gain and SNR.
* A sector is read without K unless its whole neighbor fetch is in by sync,
  so a 4 KB sector's fetch must start about 1,700 cycles before its sync.
  Without K, 9.4 % of T0's tentative decisions are wrong on the noiseless
  sectors of the model's closed-loop test at the right phase, and 13.7 % at
  0.2 bit early. The residual limit and the lower gains keep the six 4 KB
  sectors of the model's closed-loop test locked, but the loop is slower and
  noisier than with K, so sectors should be read with K.
* The noiseless margin of T1 in two-track mode is thin. In the worst case
  over the data around it, the misfit of the testbench's 20 dB zone design
  takes about 0.76 of a single T1 error's half distance (0.34 on T0), about
  60 % of it from T2 and T3, which two-track mode neither detects nor knows.
  A blind AGC that tracks data too fast adds the rest, which is what cost the
  T1 bits of `test_top_random_long[15]` and `[20]` before the slower data
  tracking. Designing the zone at a higher SNR helps little and costs noise
  (24 dB: 0.67 of the half distance, 8 % more MSE at 20 dB).
* The accuracy margin in three-track mode is thin (0.29 dB of 0.3 with 100
  errors a point, 0.20 dB with 500), because T2's reader also sees T3, which
  is neither detected nor known. The comparison assumes ideal timing and fixed
  gain and taps.
* The 7,000-cycle decoder bound holds only while the sector's last first-pass
  LLR time plus the retirement latency stays within 1,552 cycles plus twice the
  gap between sectors (`doc/sample_buffer.rst`). The decoder tests measured a
  last first-pass LLR 1,019 cycles after the last sample at a gap of 46 cycles,
  and the margin test puts the retirement latency at about 191 cycles, so a
  sector at the 2,000-cycle latency limit needs a gap of about 320 cycles.
* `make elab` checks each module of the full-size design separately, so a
  combinational loop that closes through the ports of two modules is found only
  in the reduced build, which is checked flat.
* The front-end DC and AGC loops are blind (not decision-directed), and LMS
  updates from one lane in four. The plan had the DC and AGC loops work on
  the slicer's decisions, and no design review of this change is recorded
  in `doc/design_review.rst`, which keeps only the reviews of the plan.
* The BMU's table set-up takes 17 or 18 cycles after issue, about 1% of a
  window's context time, which the scheduler's budget does not count.
* The reference model's sample path replays a recorded run about three times;
  the detection side of a 4 KB two-track sector with one iteration takes a few
  seconds (`dv/tests/test_model_speed.py` asserts under 60 s). Slot
  assignment (push index mod 4) and the zone snapshot (taken at the command
  push) are simplified in the model, and slots are left out of the
  comparison.
* The stated targets are measured outside CI. The CI test tier checks the
  2,000-cycle latency on three back-to-back 4,032-bit three-track sectors
  and the fixed-point detector against the floating-point one on one sector
  a mode. The 200-sector throughput run, the robustness run, the 4 KB
  latency run and the accuracy sweep are in the long tier and in their own
  make targets (`make throughput`, `make robustness`, `make latency`,
  `make accuracy`), which `.ci/run` does not call.
* The full-size `make synth` was last run on the previous release's RTL.
  The units that changed since were synthesized alone with `make
  synth-unit`, the engine only at its layout set, so the whole block has no
  synthesis or timing figures of this release's RTL.
* Nine bus-protocol runs do not close by k-induction and stay in `make
  formal-open`: seven of the AXI manager (`AWVALID` and `WVALID` held, write
  cache and protection, the 4 KB and write-burst-length rule, the AR rate,
  `WLAST`, and the read and write bursts in flight) and two of the APB port
  (at most 161 wait states, and read data that does not depend on state left
  unset by reset). Their induction steps fail at depth 16, so these rules
  are shown only by their base cases (16 cycles from reset), by bounded runs
  of the 4 KB rule (40 cycles) and the wait bound (170 cycles), and where
  simulation asserts them. Closing them needs helper invariants on the
  units' registers.
* Every Verilator run starts from a random state drawn from a seed that the
  test fixes (`doc/verification.rst`), so a run tries one start pattern, and
  another pattern is tried only when the seed changes. The simulations are
  two-state, so an unreset flop is seen only when its random value makes a
  check fail, and X propagation from reset is checked only on the reduced
  top's netlist (`make gate-reset`). The record of cycle 0 and the first
  clock edge of the RAM wrappers' address-range assertions see the state
  from before reset and are not checked. Some trace readers of the top-level
  tests still take cycle 0 (`tb_run.start_cycles`, the capture test's
  `armed_cycle`, the decoder tests' `overflow_cycles`, and readers of the
  a-priori, LLR and AXI traces); they pass on their seeds, but a seed whose
  random cycle-0 record looks like an event could make one fail. The long
  tier has not run from random starts, apart from
  `test_top_onetrack_random_initial_state`.
