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
| `dv/formal/` | SymbiYosys set-ups at reduced size |
| `dv/mutants/` | mutant table and its draw and run scripts |
| `dv/macros/` | simulation models of the ASAP7 fakeram and fakeregfile macros |
| `doc/` | specification in reStructuredText |
| `syn/` | elaboration checks and the single-unit synthesis set-up |
| `sw/` | register header `sbr_regs.h` |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on the full-size and reduced builds, Verible format check |
| `make test` | self-checking unit and top-level tests (pytest) |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops, undriven and multiply driven nets |
| `make formal` | bounded SymbiYosys checks of the scheduler order and the buffer segments (outside CI) |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of `rtl/` and runs its test (outside CI) |
| `make synth-unit UNIT=<module> FILELIST=<file> [SMALL=1]` | synthesizes and times one module alone on ASAP7 (outside CI, needs `FLOW_HOME`) |
| `bash .ci/run` | the test command CI runs: installs the Python packages, then lint, elab and test |

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible,
SymbiYosys and the OpenROAD flow scripts, as found on the project's machines,
and Python 3 with NumPy, SciPy and pytest, which `.ci/run` installs.

## Features

These are built and pass their own tests:

* Register block: APB4 with PSTRB and PSLVERR, zone table in a RAM, sector
  command queue with command preparation and neighbor prefetch, status queue,
  error counters, interrupts, datapath soft reset with drain.
* Reader front end: DC and baseline correction, AGC, clip flags, 4-tap
  fractional-delay interpolator with integer delay.
* Timing loop: Mueller-Muller phase detector on target values, second-order
  loop, zero-phase start, hold, loss-of-lock detection.
* Sync and sequencer: per-track preamble and sync-mark search with bit-error
  tolerance, sector sequencing, every abort of the error table.
* 2-D equalizer: three tracks of 3 readers by 7 taps, look-ahead slicer with
  decision feedback, LMS, noise variance and MSE, two-reader fallback seeds.
* Defect monitor: asperities, drop-outs, erasure spans with margins, loop
  hold, reader failure with fallback.
* Sample buffer: banked one-port macros, segments with free list and per-sector
  maps, in-order release, overflow without overwrite, 20 lane read ports.
* Scheduler: window tiling for every mode, issue with priorities and
  dependencies, retirement order, decision store, status records, retry.
* BMU lanes: ITI subtraction, ideal-value tables, variance weights, separately
  clipped channel and a-priori terms, erasure, stalls, both trellises.
* SOVA engine: two contexts through a two-stage ACS, 11-bit modulo metrics,
  4-ary reliability update over 16 steps, 32-deep register-exchange path
  memory, best-state output.
* LLR unit: bit LLRs from symbol reliabilities, tie rule, extrinsic, scaling
  and saturation, retirement slots, LLR stream, a-priori ring with discard of
  stale beats.
* AXI manager: neighbor fetch with bursts inside 4 KB, outstanding limit,
  error marking, lane read ports and the equalizer's K stream.

One-track sectors run through the whole block, and the reference model
matches the block bit for bit on the recorded top-level runs it was checked
against (see Known issues for the cases that do not yet pass).

## Measured results

Synthesis figures are from `make synth-unit` at 533 MHz on ASAP7 before
placement (gate delays, no wires), worst setup slack at the slow corner.

| Unit | Build | Cells | Setup slack |
| --- | --- | --- | --- |
| `sbr_sova_engine` | reduced (`SMALL=1`) | 259,334 | +588.9 ps |
| `sbr_sova_acs` alone | either | 24,842 | +652.5 ps |
| `sbr_bmu_lane` | full | 141,577 | +203.4 ps |
| `sbr_equalizer` | reduced (`SMALL=1`) | 174,608 | +238 ps |
| `sbr_timing` | full | | +422 ps |
| `sbr_frontend` | full | | +63.8 ps |
| `sbr_sync` | full | | +823 ps |
| `sbr_defect` | full | | +485 ps |

| Check | Make target | Result |
| --- | --- | --- |
| Scheduler issue and retirement order | `make formal` | bounded to 14 cycles, passes |
| Buffer segment ownership | `make formal` | bounded to 9 cycles, passes |
| Mutants, 29 rows | `make mutants` | 27 killed, 2 equivalent (waived with reasons in `doc/verification.rst`) |
| Unit and top-level tests | `make test` | 156 passed, 13 expected failures (known issues), 5 long runs deselected |

One run of `bash .ci/run` on an 8-core machine took 131 s for `make lint`,
323 s for `make elab` and 1,693 s for `make test`, of which about 7 minutes
build the full-size top level. That is well over the ten-minute aim.

## Known issues

* One-track sectors are not yet detected error-free at the top level at full
  size. Most test sectors end in a sync failure or in single bit errors while
  the loops settle, so the one-track tests in `dv/tests/test_top_onetrack.py`
  and the latency test are marked expected-to-fail. The zero-phase start
  measures the front-end words that follow the preamble's detection, so it
  needs a preamble of about 212 bits plus the AGC's settling, and the tests
  use 320 bits. The noisy sector at 14 dB
  (`test_top_onetrack_noisy_bitexact[14]`) passes, with every LLR beat, AFE
  code and status word equal to the model's.
* The latency target (last first-pass LLR within 2,000 cycles of the last
  sample) is not measured yet.
* `test_top_regs_back_to_back` fails: APB transfers back to back with PSEL held
  high get no PREADY. It is marked expected-to-fail.
* Top-level runs of many cycles (`test_top_onetrack_llr_backpressure`,
  `test_top_onetrack_neighbor_timing`, `test_top_onetrack_soft_reset_mid_traffic`
  and the latency test) carry the `long` mark and run in `make test-long`,
  outside the CI tier. The full-size top-level build alone takes about 7
  minutes.
* `make elab` checks the full-size build for latches only. The loop, undriven
  and multiple-driver check runs on the reduced build, because on the
  full-size netlist it had not finished after 25 minutes.
* Not yet built: diagnostic capture (the AXI write channels stay idle).
* Not yet tested at the top level: two- and three-track modes, global
  iterations, retry, asperities, drop-outs and reader failure (the units are
  tested alone), and the throughput, accuracy and robustness targets.
* The 7,000-cycle decoder bound holds only while the sector's last first-pass
  LLR time plus the retirement latency stays within 1,552 cycles plus twice the
  gap between sectors (`doc/sample_buffer.rst`). No test runs at the decoder
  bounds yet.
* The front-end DC and AGC loops are blind (not decision-directed), and LMS
  updates from one lane in four.
* Size: the reduced engine is 259,000 cells, so ten full engines would exceed
  the plan's figure for the whole block. One BMU lane is 142,000 cells, against
  40,000 to 50,000 in the plan. Neither the full-size engine nor the full-size
  equalizer has been synthesized, and `make synth` and `make pnr` do not exist
  yet.
* Formal proofs are bounded only: the unbounded PDR runs did not finish in 30
  minutes. The deadlock and metric-spread proofs are not written yet.
* The coverage target is not set up yet.
* The reference model's sector-level run covers the first pass of one-track
  sectors. It takes about 2.5 ms a cycle.
