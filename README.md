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
| `syn/` | elaboration checks and the unit and full-size synthesis set-ups |
| `sw/` | register header `sbr_regs.h` |

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (warnings as errors) on the full-size and reduced builds, Verible format check |
| `make test` | self-checking unit and top-level tests (pytest on xdist workers, the full-size top built once and shared) |
| `make test-long` | the long top-level runs and the full accuracy sweep (outside CI) |
| `make elab` | Yosys elaboration of the full-size design unit by unit with the hierarchy kept, and of the reduced build flat, failing on latches, loops, undriven and multiply driven nets |
| `make latency` | latency of a 4 KB one-track sector, prints the measured figure |
| `make throughput` | engine occupancy of 200 back-to-back 4 KB two-track sectors with one global iteration, prints the measured figure (several hours at full size, outside CI) |
| `make accuracy` | fixed-point model against floating-point Max-Log-MAP on the study's channel, every mode, prints the SNR at BER 1e-3 and the gap |
| `make formal` | bounded SymbiYosys checks of the scheduler order and the buffer segments (outside CI) |
| `make formal-prove` | unbounded (PDR) runs of the same properties, which do not finish in 30 minutes yet (outside CI) |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the committed `rtl/` and runs its test (outside CI) |
| `make synth` | synthesizes the full-size design unit by unit on ASAP7 and times it at 533 MHz through unit timing models (outside CI, needs `FLOW_HOME`; not yet run to the end, see Known issues) |
| `make synth-unit UNIT=<module> FILELIST=<file> [SMALL=1]` | synthesizes and times one module alone on ASAP7 (outside CI, needs `FLOW_HOME`) |
| `bash .ci/run` | the test command CI runs: installs the Python packages, then lint, elab and test side by side |

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible,
SymbiYosys and the OpenROAD flow scripts, as found on the project's machines,
and Python 3 with NumPy, SciPy, pytest and pytest-xdist, which `.ci/run`
installs.

## Features

These are built and pass their own tests:

* Register block: APB4 with PSTRB and PSLVERR, zone table in a RAM, sector
  command queue with command preparation and neighbor prefetch, status queue,
  error counters, interrupts, datapath soft reset with drain.
* Reader front end: DC and baseline correction, AGC, clip flags, 4-tap
  fractional-delay interpolator with integer delay.
* Timing loop: Mueller-Muller phase detector on target values, second-order
  loop, zero-phase start measured on the detected preamble run, hold,
  loss-of-lock detection.
* Sync and sequencer: per-track preamble detection and sync-mark search, both
  with bit-error tolerance, sector sequencing, every abort of the error table.
* 2-D equalizer: three tracks of 3 readers by 7 taps, look-ahead slicer with
  decision feedback, LMS, noise variance and MSE, two-reader fallback seeds.
* Defect monitor: asperities, drop-outs, erasure spans with margins, loop
  hold, reader failure with fallback.
* Sample buffer: banked one-port macros, segments with free list and per-sector
  maps, in-order release, overflow without overwrite, 20 lane read ports.
* Scheduler: window tiling for every mode, issue with priorities and
  dependencies, retirement order, decision store with completion per window,
  status records, retry.
* BMU lanes: ITI subtraction, ideal-value tables scaled once a window,
  variance scale folded into the residual, separately clipped channel and
  a-priori terms, erasure, stalls, both trellises.
* SOVA engine: two contexts through a two-stage ACS, 11-bit modulo metrics,
  4-ary reliability update over 16 steps with three stored reliabilities an
  entry, 32-deep path memory (register exchange for the updated entries, a
  column delay line with ancestor pointers for the frozen ones), best-state
  output.
* LLR unit: bit LLRs from symbol reliabilities, tie rule, extrinsic, scaling
  and saturation, retirement slots, LLR stream, a-priori ring with discard of
  stale beats.
* AXI manager: neighbor fetch with bursts inside 4 KB, outstanding limit,
  error marking, lane read ports and the equalizer's K stream, and diagnostic
  capture of ADC, front-end or equalized samples in 128-bit bursts inside
  4 KB, with overrun, error and soft-reset handling.

The reference model covers every mode, first passes, global iterations fed
from the recorded a-priori stream, and retry passes. At the top level,
one-track sectors run through the whole block at full size, and the noisy
sectors at 14 and 24 dB match the model bit for bit. See Known issues for the
one-track cases that do not yet pass.

## Measured results

Synthesis figures are from `make synth-unit` at 533 MHz on ASAP7 before
placement (gate delays, no wires), worst setup slack at the slow corner.

| Unit | Build | Cells | Setup slack |
| --- | --- | --- | --- |
| `sbr_sova_engine` | full | 425,316 | +336.5 ps |
| `sbr_bmu_lane` | full | 43,934 | +430.2 ps |
| `sbr_axi` with capture | full | | +786.1 ps |
| `sbr_capture` | full | 6,443 | +903.5 ps |
| `sbr_equalizer` | reduced (`SMALL=1`) | 174,608 | +238 ps |
| `sbr_timing` | full | | +556 ps |
| `sbr_frontend` | full | | +63.8 ps |
| `sbr_sync` | full | | +737 ps |
| `sbr_defect` | full | | +485 ps |

`make synth` (unit by unit, same corners, `doc/implementation.rst`) has run
on nine units so far: `sbr_regs` 24,985 cells, `sbr_axi` 30,775, `sbr_frontend`
66,771, `sbr_timing` 17,628, `sbr_sync` 55,483, `sbr_equalizer` 364,619
(+165.3 ps, its first full-size run), `sbr_sample_buffer` 194,641, `sbr_scheduler`
68,078 and `sbr_llr` 273,337 (see Known issues for the three with negative
slack).

| Check | Make target | Result |
| --- | --- | --- |
| Accuracy, one track | `make accuracy` | fixed point 23.31 dB, floating point 23.29 dB at BER 1e-3, gap 0.01 dB (limit 0.3) |
| Accuracy, two tracks | `make accuracy` | 23.61 dB and 23.65 dB, gap -0.04 dB |
| Accuracy, three tracks | `make accuracy` | 26.07 dB and 25.78 dB, gap 0.29 dB |
| Scheduler issue and retirement order | `make formal` | bounded to 14 cycles, passes |
| Buffer segment ownership | `make formal` | bounded to 9 cycles, passes |
| Mutants, 30 rows | `make mutants` | 28 killed, 2 equivalent (waived with reasons in `doc/verification.rst`) |
| Unit and top-level tests | `make test` | 199 passed, 5 expected failures (known issues), long runs deselected |

The accuracy figures are for the detector with ideal timing and fixed gain
and taps; `doc/verification.rst` says what the comparison leaves out.

One run of `bash .ci/run` on an 8-core machine took 686 s in all, with lint
(198 s), elab (64 s) and test (686 s) side by side. The full-size top level
builds in about 6 minutes while the unit tests run, and its one-track tests
take about 5 minutes each on their workers. A second run with the top-level
build unchanged, which the test set-up then reuses, took 386 s.

## Known issues

* One-track sectors are not yet error-free at the top level at full size in
  every test. The zero-phase start now measures the detected preamble run, and
  the specification's minimum preamble is 160 bits (224 for the first sector
  after a reset or a datapath clear, whose equalizer has no coefficients before
  the sector starts). With it, `test_top_onetrack_noisy_bitexact[14]` and
  `[24]` pass, bit-exact with the model. The noiseless, back-to-back and
  frequency-offset tests sync but end with 1 or 2 bit errors in the first 14
  data bits, and `test_top_onetrack_noisy_bitexact[18]` fails (not analysed
  yet), so these carry the known-failure mark, as do the long-tier one-track
  tests, which have not been run at full size with the new preamble.
  Suspected causes of the early errors: the AGC acquires on the preamble with
  the data's target, so its gain at the mark is about 0.6 of what data needs,
  and T0's slicer runs without K for the first 80 or so data bits. The
  160-bit minimum at 14 dB and ±300 ppm is therefore not demonstrated.
* The latency target (last first-pass LLR within 2,000 cycles of the last
  sample of a 4 KB sector) is not measured: `make latency` prints "latency not
  measured" until the 4 KB run comes through.
* Size: the full-size SOVA engine is 425,316 cells (`make synth-unit`, +336.5
  ps), against 200,000. The 240 reliability-update units of equation 13 are
  about 304,000 of them, and narrowing the reliability to 4 bits would still
  leave them near 179,000, so the width was kept. Clock gates on the
  per-context arrays and a macro for the frozen-entry delay line are the next
  savings (about 24,000 and 22,000 cells). The block estimate is therefore
  about 5.8 million cells: the nine units of `make synth` (1,096,317 cells),
  ten BMU lanes (439,340) and ten engines (4,253,160), without the defect
  monitor and the glue, which `make synth` has not reached. The plan's figure
  for the whole block is about two million.
* `make synth` has not completed: the defect monitor, BMU, engine and top
  level have not run in it, so the paths between units are not timed and no
  measured block total exists (`doc/implementation.rst`). `sbr_scheduler`
  fails setup by 5,758.5 ps: one inverter drives the enables of all 145
  decision-store macros, and ABC does not buffer a net across the kept RAM
  wrapper, so the enable needs a register tree in the RTL. `sbr_llr`
  failed setup by 256.5 ps in the a-priori grant; the RTL now forms each
  request's address before the grant, and has not been synthesized again.
  `sbr_axi` failed by 499.8 ps in that run; its fix measured +786.1 ps with
  `make synth-unit` but has not been rerun in `make synth`.
* A three-track sector with a pass that takes a-priori LLRs (a global
  iteration, or a retry with the decoder's a-priori) trips the a-priori ring's
  release assertions in `sbr_llr_apr`. Lower and upper windows are issued
  interleaved, and their release targets are not in step order, so the ring
  could free words an upper window still reads. The release must follow the
  first step of the oldest window still running.
* Not yet tested at the top level by the project's tests: two- and
  three-track modes, global iterations, retry, asperities, drop-outs and
  reader failure (each unit is tested alone), and the throughput and
  robustness targets are not measured.
* The accuracy margin in three-track mode is thin (0.29 dB of 0.3 with 100
  errors a point, 0.20 dB with 500), because T2's reader also sees T3, which
  is neither detected nor known. The comparison assumes ideal timing and fixed
  gain and taps.
* The 7,000-cycle decoder bound holds only while the sector's last first-pass
  LLR time plus the retirement latency stays within 1,552 cycles plus twice the
  gap between sectors (`doc/sample_buffer.rst`). No test runs at the decoder
  bounds yet.
* `make elab` checks each module of the full-size design separately, so a
  combinational loop that closes through the ports of two modules is found only
  in the reduced build, which is checked flat.
* The front-end DC and AGC loops are blind (not decision-directed), LMS
  updates from one lane in four, and the AGC has no preamble target of its own.
* The BMU's table set-up now takes 17 or 18 cycles after issue (was 5 or 6),
  about 1% of a window's context time, which the scheduler's budget does not
  count.
* The sync, timing, equalizer and defect mutant rows ran on RTL from before the
  latest sample-path changes and must be run again.
* Formal proofs are bounded only: the unbounded PDR runs did not finish in 30
  minutes. The deadlock and metric-spread proofs are not written yet.
* The full-size top-level testbench compiles its run-time code at -O0,
  because gcc did not finish one engine's clocked logic (one C++ function of
  about 2 MB) in 20 minutes at -O1. Its simulations are slower for that, and
  the engine's code size in Verilator grew with the new path memory.
* The coverage target and `make pnr` are not set up yet.
* `make synth-unit` does not pass the RAM macros to the flow, so a unit with a
  macro needs `ADDITIONAL_LEFS` and `ADDITIONAL_LIBS` on the command line
  (`make synth` lists them itself).
* Diagnostic capture has no top-level test yet. The testbench does not record
  the front-end or equalized words for it, and its AXI memory has no
  error-response option for writes.
* The reference model's sample path replays a recorded run about three times;
  the detection side of a 4 KB two-track sector with one iteration takes a few
  seconds (`dv/tests/test_model_speed.py` asserts under 60 s). Status-record
  order, slot assignment (push index mod 4) and the zone snapshot (taken at the
  command push) are simplified in the model.
