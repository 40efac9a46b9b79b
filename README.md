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
* Reader front end: DC and baseline correction, AGC that acquires on the
  preamble against its own target and tracks on data, clip flags, 4-tap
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
  column delay line in a register file with ancestor pointers for the frozen
  ones), clock gates on the per-context arrays, best-state output.
* LLR unit: bit LLRs from symbol reliabilities, tie rule, extrinsic, scaling
  and saturation, retirement slots, LLR stream, a-priori ring with discard of
  stale beats.
* AXI manager: neighbor fetch with bursts inside 4 KB, outstanding limit,
  error marking, lane read ports and the equalizer's K stream, and diagnostic
  capture of ADC, front-end or equalized samples in 128-bit bursts inside
  4 KB, with overrun, error and soft-reset handling.

The reference model covers every mode, first passes, global iterations fed
from the recorded a-priori stream, and retry passes. At the top level and at
full size, one-track sectors come through the whole block error-free when
noiseless and at 24 dB, and match the model bit for bit on every LLR beat,
AFE code and status word at 14, 18 and 24 dB, back to back, at a frequency
offset of ±300 ppm, under LLR backpressure, with early and late neighbor
data, and across both resets in mid-traffic. Two-track sectors and global
iterations of one- and two-track sectors match the model bit for bit too.
Three-track mode, retry and defects are tested by unit only. See Known issues
for what does not pass yet.

## Measured results

Synthesis figures are at 533 MHz on ASAP7 before placement (gate delays, no
wires), worst setup slack at the slow corner, from `make synth` (each unit
synthesized once, `doc/implementation.rst`) unless the table names
`make synth-unit`. Cells exclude the RAM macros.

| Unit | Instances | Cells | Setup slack | Measured on |
| --- | --- | --- | --- | --- |
| `sbr_regs` | 1 | 26,621 | +698.3 ps | current RTL |
| `sbr_axi` with capture | 1 | 36,796 | +550.8 ps | current RTL |
| `sbr_frontend` | 1 | 68,263 | +34.2 ps | current RTL, `make synth-unit` |
| `sbr_timing` | 1 | 17,628 | +558.2 ps | current RTL |
| `sbr_sync` | 1 | 55,196 | +835.1 ps | RTL before the data flag from a flop |
| `sbr_equalizer` | 1 | 364,619 | +165.3 ps | RTL before the exact-match preamble substitution |
| `sbr_defect` | 1 | 14,502 | +518.0 ps | current RTL |
| `sbr_sample_buffer` | 1 | 194,641 | +734.5 ps | current RTL |
| `sbr_scheduler` | 1 | 71,400 | +37.2 ps | current RTL |
| `sbr_llr` | 1 | 283,763 | +10.6 ps | current RTL |
| `sbr_bmu_lane` | 10 | 44,166 | +558.6 ps | current RTL |
| `sbr_sova_engine` | 10 | 331,889 | +347.2 ps | current RTL, `make synth-unit` |
| `sbr_top` glue, timed through nine unit models | 1 | 0 | -122.1 ps | RTL before the data flag from a flop |

The block is therefore about 4.9 million cells, of which the ten engines are
3.3 million. The plan's figure for the whole block is about two million (see
Known issues).

| Check | Make target | Result |
| --- | --- | --- |
| Accuracy, one track | `make accuracy` | fixed point 23.31 dB, floating point 23.29 dB at BER 1e-3, gap 0.01 dB (limit 0.3) |
| Accuracy, two tracks | `make accuracy` | 23.61 dB and 23.65 dB, gap -0.04 dB |
| Accuracy, three tracks | `make accuracy` | 26.07 dB and 25.78 dB, gap 0.29 dB |
| Scheduler issue and retirement order | `make formal` | bounded to 14 cycles, passes |
| Scheduler issue never stalls | `make formal` | bounded to 14 cycles, passes |
| Buffer segment ownership | `make formal` | bounded to 9 cycles, passes |
| Latency, 4 KB one-track sector | `make latency` | 994 cycles from the sample of the last data bit to the last first-pass LLR (limit 2,000), every beat equal to the model |
| Throughput, 200 4 KB two-track sectors | `make throughput` | not measured (see Known issues) |
| Mutants, 30 rows | `make mutants` | 28 killed, 2 equivalent (waived with reasons in `doc/verification.rst`) |
| Unit and top-level tests | `make test` | 214 passed, no expected failures, long runs deselected |

The accuracy figures are for the detector with ideal timing and fixed gain
and taps; `doc/verification.rst` says what the comparison leaves out.

One run of `bash .ci/run` on a fresh checkout of an 8-core machine took 432 s
in all (lint 429 s, elab 309 s and test 349 s side by side), with a synthesis
job running on the same machine. The full-size top level builds while the
unit tests run, and its top-level tests take 1 to 4 minutes each on their
workers. The long top-level tests (the `long` mark that `make test-long`
selects) were run at full size on this landing with pytest on the one-track,
control, two-track, iteration and latency test files: all pass except the two
two-track known failures below. The throughput test, also in the long tier,
was not run.

## Known issues

* The sync-mark search runs on T0's sliced bits, and at low SNR those carry
  enough errors that a 16-bit mark with a tolerance of one is lost on some
  sectors. At 14 dB both sectors of `test_top_onetrack_noisy_bitexact[14]`
  end in sync failure and at 18 dB the second one does, in block and model
  alike, so these tests pass on bit-exactness and check error-free detection
  only at 24 dB. In the closed-loop model every one of 32 sectors found its
  mark at 22 and 24 dB, 4 of 32 missed at 20 dB, 7 at 18 dB and more than half
  at 14 dB. So the 160-bit minimum preamble (256 bits for the first sector
  after a reset or clear) holds from 22 dB up, and is not met at 14 dB. A
  search on the equalized samples against the known preamble end and mark
  found the mark in 24, 29 and 30 of 32 sectors at 14, 18 and 20 dB in a
  trial outside the model, and is the next change of the specification.
* A 4 KB two-track sector does not decode at full size: with no frequency
  offset on the media the timing loop's frequency code drifts to about -512
  within the sector and about half the data from bit 2,967 on is wrong, in
  block and model alike (`test_top_twotrack_4k_noiseless`, known failure). The
  throughput test (`make throughput`, 200 such sectors, about four hours at
  the full-size build's speed) has therefore not been run, and the throughput
  target is not measured.
* A one-track, two-track, one-track mode change leaves bit errors in the
  noiseless two-track sector (`test_top_twotrack_mode_change`, known
  failure). T1's noise variance is held at zero while T1 is not detected, so
  at sync it is about a tenth of T0's and the first pass weighs T1 too
  heavily. The equalizer's specification must seed the variance of a track
  that becomes detected.
* `test_top_onetrack_frequency_offset` now runs an 8,192-bit sector so that
  the frequency code settles, and it settles unevenly: -88 at +300 ppm and +70
  at -300 ppm against ±79. The timing document gives no settling figure for
  the frequency path, so the test's 40 % bound is its own.
* Size: the full-size SOVA engine is 331,889 cells after a second attempt
  (clock gates on the per-context arrays, the frozen-entry delay line in a
  register file), against 200,000 (`make synth-unit`). The 240 reliability-update units of
  equation 13 are about 304,000 of them, and narrowing the reliability to 4
  bits would still leave about 221,000 in all, so the width was kept. The
  block is about 4.9 million cells against the plan's two million.
* Timing: timed through the unit models (with the engine's model of its
  earlier RTL, which failed at its delay line's RAM address), the top failed
  setup by 122.1 ps from `sbr_sync`'s sequencer data flag into the front
  end's AGC gating (553.5 ps clock-to-output, a compare after the flop, plus
  1,444.6 ps inside the front end), although each unit met its own port
  budget. The flag now comes straight from a flop, and the sync unit and the
  top have not been timed again. The equalizer, scheduler and LLR unit have no
  timing models at the top yet, and the equalizer figure above is of earlier
  RTL.
* Not yet tested at the top level: three-track mode, retry, asperities,
  drop-outs, reader failure and diagnostic capture (each unit is tested
  alone), and the robustness target is not measured. The testbench does not
  record the front-end or equalized words for capture, and its AXI memory has
  no error-response option for writes.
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
* The front-end DC and AGC loops are blind (not decision-directed), and LMS
  updates from one lane in four.
* The BMU's table set-up takes 17 or 18 cycles after issue, about 1% of a
  window's context time, which the scheduler's budget does not count.
* Formal proofs are bounded only: the unbounded PDR runs (`make formal-prove`)
  did not finish in 30 minutes. The deadlock and metric-spread proofs are not
  written yet.
* The full-size top-level testbench compiles its run-time code at -O0,
  because gcc did not finish one engine's clocked logic (one C++ function of
  about 2 MB) in 20 minutes at -O1. It simulates about 125 to 140 cycles a
  second on a loaded machine.
* The coverage target and `make pnr` are not set up yet.
* The reference model's sample path replays a recorded run about three times;
  the detection side of a 4 KB two-track sector with one iteration takes a few
  seconds (`dv/tests/test_model_speed.py` asserts under 60 s). Slot
  assignment (push index mod 4) and the zone snapshot (taken at the command
  push) are simplified in the model, and slots are left out of the
  comparison.
