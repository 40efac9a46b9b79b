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

The specification starts at [doc/index.rst](doc/index.rst). The ports,
registers, stream formats and the decoder contract are in
[doc/interface.rst](doc/interface.rst).

## Features

These are built and pass their own tests:

* Register block: APB4 with PSTRB and PSLVERR, zone table in a RAM, sector
  command queue with a range check of each command, command preparation and
  neighbor prefetch, status queue with per-sector statistics (MSE per track,
  erased steps, defect events, sync retries, LLR quality), a variance floor
  per track in each zone, error counters with saturation and clear,
  interrupts, datapath soft reset with drain.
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
and matches the model bit for bit on every LLR beat, AFE code and status
word. `doc/results.rst` lists the cases that are run.

## Folders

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

## Building and testing

Every target runs from the top of the checkout, and the build goes to
`build/`. `SBR_SMALL` is a reduced configuration for simulation, proofs and
layout, and the stated targets are for the full size. On a machine shared
with other runs, `TEST_WORKERS` sets fewer pytest workers than the default of
one a core. The synthesis, layout and gate-level targets need `FLOW_HOME` set
to the OpenROAD flow directory.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on the full-size and reduced builds and on each unit of the layout set alone, Verible format check |
| `make test` | self-checking unit and top-level tests (pytest on xdist workers, the full-size top built once and shared) |
| `make coverage` | the `make test` tier once on builds with Verilator line, branch and cover-point counters, then the merged report: line and branch figures of `rtl/` (target 90 % each) and each test-plan cover point hit or missed; fails on a failed test, a figure under target or a missed point |
| `make test-long` | the long top-level runs and the full accuracy sweep (outside CI) |
| `make elab` | Yosys elaboration of the full-size design unit by unit with the hierarchy kept, and of the reduced build flat, failing on latches, loops, undriven and multiply driven nets |
| `make formal` | k-induction proofs of the scheduler's window order and issue progress, the buffer segment ownership, the LLR retirement's window order and progress under decoder backpressure, the ACS metric spread on a 4-state one-track and an 8-state two-track trellis, and the AXI and APB protocol rules, at reduced size, each with a time limit; an undecided or timed-out run fails |
| `make formal-open` | the k-induction proofs of the ACS metric spread at the full 16 states (outside CI) |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the committed `rtl/` and runs its test, proves the rows of `dv/mutants/equivalent.tsv` equivalent with eqy, and fails unless every row is killed or proved equivalent (`MUTANT_JOBS` runs side by side, half the cores by default) |
| `make latency` | latency of a 4 KB one-track sector, prints the measured figure |
| `make throughput` | engine occupancy of 200 back-to-back 4 KB two-track sectors with one global iteration, with the decoder at the contract's bounds and with a random decoder, prints the measured figures (about 45 minutes of simulation a run at full size on a shared machine, and the model comparisons, outside CI) |
| `make robustness` | 500 three-track sectors with full-scale asperities, prints the share flagged within 8 bits, the BER outside the spans against clean sectors and the false alarms on clean sectors (outside CI) |
| `make accuracy` | fixed-point model against floating-point Max-Log-MAP on the study's channel, every mode, prints the SNR at BER 1e-3 and the gap |
| `make synth` | synthesizes the full-size design unit by unit on ASAP7, `SYNTH_JOBS` units at a time, redoing only units whose RTL digest changed, and times the top at 533 MHz through the unit models; the report fails on a unit or model of other RTL, a missing unit or a setup failure (outside CI, needs `FLOW_HOME`) |
| `make synth-unit UNIT=<module> FILELIST=<file> [SMALL=1 [LAYOUT=1]] [HIER=1] [DEFINES=...]` | synthesizes and times one module alone on ASAP7, at the layout set with `LAYOUT=1`, with further defines from `DEFINES` and with its modules kept with `HIER=1` (outside CI, needs `FLOW_HOME`) |
| `make pnr`, `make pnr-unit UNIT=<module>` | lays out units on ASAP7 from `syn/pnr_config.mk` and `syn/pnr.sdc`, then `syn/pnr_report.py` fails on a missing report section, an unrouted net, a DRC violation or negative slack at either corner (outside CI, needs `FLOW_HOME`) |
| `make gate` | synthesizes the reduced top (`make gate-netlist`), then runs the Icarus reset-from-X check and the one-track top-level test on the whole netlist, and the same test with the engines and with the register, AXI and timing units taken from it (outside CI, needs `FLOW_HOME`) |
| `bash .ci/run` | the test command CI runs: installs the Python packages, runs `make formal` first and alone, then lint, elab, mutants and coverage side by side; the test tier runs inside `make coverage`, so the suite runs once |

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible,
SymbiYosys with Yices and Bitwuzla, eqy, Icarus Verilog and the OpenROAD flow
scripts, as found on the project's machines, and Python 3 with NumPy, SciPy,
pytest and pytest-xdist, which `.ci/run` installs.

## Measured results

Every row names the make target that measured it and the RTL it ran on.
"Before its last mends" is this release's RTL before the mends of the capture's
step count, the neighbor read beat at a drain's start, the zone write at a
hardware reset and the a-priori port in a drain's first cycle. The long tier
was started again on the final RTL and stopped unfinished, with 128 of 165 runs passed and none failed (`doc/results.rst`).

### Performance

| Check | Make target | RTL | Result |
| --- | --- | --- | --- |
| Accuracy, one track | `make accuracy` | none, model alone | fixed point 23.31 dB, floating point 23.29 dB at BER 1e-3, gap 0.01 dB (limit 0.3) |
| Accuracy, two tracks | `make accuracy` | none, model alone | 23.61 dB and 23.65 dB, gap -0.04 dB |
| Accuracy, three tracks | `make accuracy` | none, model alone | 26.07 dB and 25.78 dB, gap 0.29 dB |
| Latency, 4 KB one-track sector | `make latency` | this release's | 1,011 cycles from the sample of the last data bit to the last first-pass LLR (limit 2,000), every beat equal to the model |
| Three-track latency and occupancy, three back-to-back 4 KB sectors | `make test-long` | this release's before its last mends | latency 1,321, 1,323 and 1,293 cycles (limit 2,000), 18.61 of 20 contexts busy on average over the middle sector (limit 19), no overflow, every beat equal to the model |
| Throughput, 200 4 KB two-track sectors with an iteration, decoder at the contract's bounds | `make throughput` | this release's | engine occupancy 92.2 % (target 85 %) with TREADY held low for 36 cycles after the 60th beat before the end of each first pass, no overflow or abort, 400 status records without abort or sync failure, every a-priori answer 7,000 cycles after the first pass, the last first-pass LLR 1,101 to 1,146 cycles after the last data sample, no bit error in either pass of any sector, the first ten sectors and sector 100 equal to the model (92,160 and 9,216 beats), a beat waiting through every cycle of all 200 holds |
| Throughput, the same with a random decoder inside the contract, up to four TREADY holds a sector after random first-pass beats | `make throughput` | this release's | engine occupancy 92.4 % (target 85 %), no overflow or abort, 400 status records without abort or sync failure, every a-priori answer taken when offered, 3,475 to 6,921 cycles after the first pass, the last first-pass LLR 1,065 to 1,199 cycles after the last data sample, no bit error in either pass of any sector, the first ten sectors and sector 100 equal to the model, a beat waiting through every cycle of all 572 holds (1 to 33 cycles each) |
| Robustness, 500 full-scale asperities at 26 dB | `make robustness` | this release's | 481 of 500 flagged within 8 bits (96.2 %, target 95 %), BER outside the spans 1.76e-3 against 1.56e-3 clean (1.13 times, limit 1.5), 19 false spans in 500 clean sectors (0.45 % of their data bits erased) |

### Decoder contract

| Check | Make target | RTL | Result |
| --- | --- | --- | --- |
| Decoder at every contract bound, three 4 KB two-track sectors with an iteration, TREADY low for the whole allowance (45 cycles) after the 60th beat before the end of each first pass | `make test-long` | this release's before its last mends | no overflow, a beat waiting through all 45 cycles of every hold, every beat and status record equal to the model |
| Decoder with TREADY low for the whole allowance (45 cycles) once a sector, after the 60th beat before the end of each first pass or after the middle beat of each iteration, every answer exactly 7,000 cycles after the first pass, the same sectors | `make test-long` | this release's before its last mends | both placements: no overflow, a beat waiting through every cycle of every hold, every beat, status record and AFE code equal to the model; the same with a hold of 46 cycles late in each first pass |
| A-priori margin, the same sectors, first sector's answer late | `make test-long` | this release's before its last mends | the third sector overflows from 434 cycles past the bound on, none at 433 (G 46 cycles, T 1,019 cycles, the derivation's 1,552 + 2G - T = 625 less P) |
| TREADY margin, the same sectors, hold late in every first pass | `make test-long` | this release's before its last mends | the third sector overflows from a hold of 183 cycles on, none at 182 (allowance 45) |
| Just past the a-priori margin, four 4 KB two-track sectors, first answer 450 cycles late | `make test-long` | this release's before its last mends | the third sector overflows at its third segment (end step 4,096), its record has the overflow bit alone, no iteration runs and its 4,608 a-priori beats are discarded; the other three finish both passes, and every beat and record of all four equal the model given the overflow (see `doc/known_issues.rst`) |
| Throughput, 10 4 KB two-track sectors with an iteration, at the contract's bounds and with a random decoder, every TREADY hold placed after a beat with another waiting | `make test-long` (`test_top_throughput_short`, `test_top_throughput_short_random`) | this release's before its last mends | engine occupancy 77.8 % and 80.9 % (no target for 10 sectors), no overflow or abort, a-priori 7,000 cycles and 4,256 to 6,533 cycles after the first pass, no bit error in either pass, every beat equal to the model, a beat waiting through every cycle of every hold |
| Context budget, a 4 KB two-track sector with an iteration then two 4 KB three-track sectors, decoder at the bounds (review row R14) | `make test-long` | this release's before its last mends | no overflow, the iteration's a-priori taken in 17,250 cycles against 9,216 offered, three-track latency 1,476 and 1,459 cycles, every pass equal to the model; two two-track sectors with iterations ahead of a three-track sector: the older iteration's a-priori taken in 16,123 cycles, latency 1,406 cycles, no overflow, every pass equal to the model |

### Detection

| Check | Make target | RTL | Result |
| --- | --- | --- | --- |
| RTL against the model at the accuracy run's SNR | `make test-long` | this release's before its last mends | one track 0 bit errors in 3,024, two tracks 3 in 6,048 (23.5 dB, `test_accuracy.py`), three tracks 13 in 9,072 (26 dB), every beat equal to the model |
| Noiseless sweep, 24 runs of back-to-back sectors up to 4 KB, every mode, 0 and ±300 ppm, K in time and K late (K late at ±300 ppm included, so every sector of those runs, the first after reset too, is read without K) | `make test-long` | this release's before its last mends | 24 runs without a bit error and equal to the model, each sector's status records in pass order |
| Constrained-random mixed back-to-back sectors, every LLR beat, AFE code and status record against the model | `make test`, `make test-long` | this release's (the 2 short seeds), before its last mends (the 8 long seeds) | 2 short seeds pass, and the 8 long seeds pass |
| First sector after reset, closed-loop model, -300 ppm, 16 seeds | `make test-long` (`test_first_sector_preamble`) | none, model alone | 16 of 16 marks at the right step with 224 and with 256 preamble bits, at 22 and 24 dB |
| Sync marks found at the right step, closed-loop model, 32 sectors a point | `make test-long` | none, model alone | soft search 30, 32, 32, 32 at 14, 18, 20, 24 dB (at 14 dB one mark missed and one found 4 steps off), the sliced-bit search 9, 24, 28, 32 |

### Formal proofs

| Property | Make target | RTL | Result |
| --- | --- | --- | --- |
| Scheduler window order, hand-over to retirement and issue progress | `make formal` | this release's | unbounded (k-induction, depth 3), passes |
| Buffer segment ownership with its invariants | `make formal` | this release's | unbounded (k-induction, depth 1, Bitwuzla), passes |
| LLR retirement order: windows leave the LLR stream whole, once and in hand-over order within their pass class | `make formal` | this release's | unbounded (k-induction, depth 1, Bitwuzla), passes |
| LLR retirement progress: with TREADY low for at most 36 of the counted cycles, a window whose last word is in leaves within 58 cycles (`SBR_SMALL`) | `make formal` | this release's | unbounded (k-induction, depth 1, Bitwuzla), passes |
| ACS metric spread: states whose paths can meet j steps back stay within j branch-metric limits, and the survivor is the modulo minimum, on a 4-state one-track and an 8-state two-track trellis with 6-bit metrics and 3-bit branch metrics | `make formal` | this release's | unbounded (k-induction, depth 2, Bitwuzla), passes |
| ACS metric spread at the full 16 states and 11-bit metrics | `make formal-open` | this release's | not closed, both induction steps reach the 10-minute limit (Bitwuzla, depth 2) |
| AXI manager: valid outputs and `RREADY`, `BREADY` low in reset and both ready outputs high from the second cycle after; `ARVALID` and the AR, AW and W payloads held until the handshake (`SBR_SMALL`) | `make formal` (`formal-axi-reset`, `-hold`) | this release's | unbounded (k-induction, depth 2, Bitwuzla), passes, 0.9 and 1.2 s of CPU |
| APB port: one wait state outside the zone table, `PSLVERR` only in the access phase and as the register map gives it | `make formal` (`formal-apb-wait-states`, `-slverr`) | this release's | unbounded (k-induction, depth 4, Bitwuzla), passes, 1.3 and 2.1 s of CPU |
| APB port: `PREADY` low from the first clock edge with `i_rst_n` low through the cycle after the last one | `make formal` (`formal-apb-reset`) | this release's | unbounded (k-induction, depth 4, Bitwuzla), passes |
| AXI manager, with `AXI_CFG` free in every cycle: burst ID, INCR, 16-byte beats, no lock, read and write cache and protection from the `AXI_CFG` of the cycle before the valid rose, `AWVALID` and `WVALID` held, no burst across 4 KB and write bursts of at most 16 beats, one AR every two cycles, `WLAST` against its AW, read bursts in flight against the limit of the cycle before `ARVALID` rose, write bursts in flight, nothing owed once drained (`SBR_SMALL`) | `make formal` (`formal-axi-attributes`, `-valid-hold`, `-write-cache`, `-boundary`, `-read-rate`, `-write-data`, `-read-limit`, `-write-limit`) | this release's | unbounded (k-induction, depth 2, Bitwuzla, with helper invariants on the unit's registers), passes, 1.8 to 30 s of CPU each |
| APB port: at most 161 wait states, and read data that does not depend on state left unset by reset (two copies, zone table left out) | `make formal` (`formal-apb-zone-wait`, `-read-defined`) | this release's | unbounded (k-induction, depth 2, Bitwuzla, with helper invariants), passes, 0.9 and 74 s of CPU |

### Gate level

| Check | Make target | RTL | Result |
| --- | --- | --- | --- |
| Synthesis of the reduced top | `make gate-netlist` | this release's | 1,084,622 cells with the hierarchy kept (304 RAM macros and 14 clock gates among them), 101,305 flip-flops, 2,961 s on a shared machine (mapping 2.43 GB at its peak) |
| Reset from X, reduced top | `make gate-reset` | this release's | passes: handshake outputs low under reset, every control output known in each of the 200 cycles after it (Icarus, on the simulation view of the netlist, 906 s to write the view, compile and run) |
| Two one-track sectors at 24 dB, SOVA engines from the netlist | `make gate-test-engine` | this release's | passes, every LLR beat, AFE code and status word equal to the model (325 s to build and run) |
| The same test with the register, AXI and timing units from the netlist | `make gate-test-ports` | this release's | passes, every LLR beat, AFE code and status word equal to the model (186 s to build and run) |
| The same test on the whole netlist | `make gate-test` | this release's | passes, every LLR beat, AFE code and status word equal to the model (Verilator, 13 modules as protected libraries and the testbench with the rest, 1,034 s to build and run beside other runs) |

### Regression

| Check | Make target | RTL | Result |
| --- | --- | --- | --- |
| Mutants, 51 rows, 30 drawn and 21 picked by hand, in the units the draw left with two rows or fewer and for the corner cases mended in this release | `make mutants` | this release's | 49 killed, 2 proved equivalent by eqy (waived with reasons in `doc/verification.rst`), 0 survived, 0 errors, 664 s in the CI run of `doc/results.rst` |
| Coverage of `rtl/` over the test tier | `make coverage` | this release's | line points 97.8 % (1,027 of 1,050), branch points 99.2 % (1,432 of 1,444), target 90 % each; 37 of 37 cover points hit |
| Unit and top-level tests | `make coverage` (the `make test` tier) | this release's | 472 passed in the CI run of `doc/results.rst`, every simulation from a random initial state, no known failure, long runs deselected |

The known issues are listed in [doc/known_issues.rst](doc/known_issues.rst),
and the synthesis and layout figures, with the notes on the tables above, in
[doc/results.rst](doc/results.rst).
