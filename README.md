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
| `make throughput` | engine occupancy of 200 back-to-back 4 KB two-track sectors with one global iteration, with the decoder at the contract's bounds and with a random decoder, prints the measured figures (about 25 minutes a run at full size, outside CI) |
| `make robustness` | 500 three-track sectors with full-scale asperities, prints the share flagged within 8 bits and the BER outside the spans against clean sectors (outside CI) |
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
  command queue with command preparation and neighbor prefetch, status queue
  with per-sector statistics (MSE per track, erased steps, defect events, sync
  retries, LLR quality), error counters with saturation and clear, interrupts,
  datapath soft reset with drain.
* Reader front end: DC and baseline correction, AGC that acquires on the
  preamble against its own target and tracks on data, clip flags, 4-tap
  fractional-delay interpolator with integer delay.
* Timing loop: Mueller-Muller phase detector on target values, second-order
  loop with lower gains on data read without K, zero-phase start measured on
  the detected preamble run, hold, loss-of-lock detection.
* Sync and sequencer: per-track preamble detection with bit-error tolerance,
  sync-mark search on sliced bits or, where the zone sets a threshold, a soft
  search that correlates T0's equalized samples with the ideal preamble end and
  mark, preamble re-acquisition up to the zone's retry limit, sector
  sequencing, every abort of the error table.
* 2-D equalizer: three tracks of 3 readers by 7 taps, look-ahead slicer with
  decision feedback, LMS, noise variance and MSE, variance seeded from T0 when
  a track becomes detected, two-reader fallback seeds.
* Defect monitor: asperities, drop-outs, erasure spans with margins, loop
  hold applied to each word's own verdict (the front end's DC and AGC loops
  roll back a few cycles when the hold rises), reader failure with fallback.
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
  stale beats.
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
known-neighbor data arriving early, late or with an error response; sectors
with asperities, drop-outs and a failing reader; retries of held sectors; and
diagnostic captures of every source compared with the recorded ports. See
Known issues for what does not pass yet.

## Measured results

Synthesis figures are at 533 MHz on ASAP7 before placement (gate delays, no
wires), worst setup slack at the slow corner, from `make synth` (each unit
synthesized once, `doc/implementation.rst`) unless the table names
`make synth-unit`. Cells exclude the RAM macros. Most units were synthesized
on the RTL before the last sample-path, sync, scheduler and a-priori ring
changes of this release, and the last column says which changes a figure
predates.

| Unit | Instances | Cells | Setup slack | Measured on |
| --- | --- | --- | --- | --- |
| `sbr_regs` | 1 | 26,683 | +680.3 ps | RTL before the soft-search zone fields in the snapshot |
| `sbr_axi` with capture | 1 | 36,796 | +550.8 ps | RTL before the capture's arming on the soft search's start record |
| `sbr_frontend` | 1 | 138 + 3 x 22,671 | +141.5 ps | RTL before the loops' rollback at a hold (lanes synthesized once) |
| `sbr_timing` | 1 | 17,628 | +558.2 ps | RTL before the gains without K |
| `sbr_sync` | 1 | 75,674 | +459.4 ps | current RTL except the read-gate delay, `make synth-unit` |
| `sbr_equalizer` | 1 | 364,619 | +165.3 ps | earlier RTL (before the exact-match preamble substitution) |
| `sbr_defect` | 1 | 14,502 | +518.0 ps | current RTL |
| `sbr_sample_buffer` | 1 | 194,110 | +734.5 ps | current RTL |
| `sbr_scheduler` | 1 | 72,332 | -37.2 ps (3 endpoints) | RTL before the window generators' count register |
| `sbr_llr` | 1 | 281,288 | -76.8 ps (20 endpoints) | RTL before the a-priori ring's round-robin grant |
| `sbr_bmu_lane` | 10 | 44,270 | +585.0 ps | current RTL |
| `sbr_sova_engine` | 10 | 331,889 | +347.2 ps | current RTL, `make synth-unit` |
| `sbr_top` glue, timed through eleven unit models | 1 | 0 | +93.6 ps | the RTL of the rows above, without engine and equalizer models |

The block is therefore about 5 million cells, of which the ten engines are
3.3 million. The plan's figure for the whole block is about two million (see
Known issues).

| Check | Make target | Result |
| --- | --- | --- |
| Accuracy, one track | `make accuracy` | fixed point 23.31 dB, floating point 23.29 dB at BER 1e-3, gap 0.01 dB (limit 0.3) |
| Accuracy, two tracks | `make accuracy` | 23.61 dB and 23.65 dB, gap -0.04 dB |
| Accuracy, three tracks | `make accuracy` | 26.07 dB and 25.78 dB, gap 0.29 dB |
| RTL against the model at the accuracy run's SNR | `make test-long` | one track 1 bit error in 3,024, two tracks 11 in 6,048 (23.5 dB), three tracks 45 in 9,072 (26 dB), every beat equal to the model |
| Scheduler issue and retirement order | `make formal` | bounded to 14 cycles, passes |
| Scheduler issue never stalls | `make formal` | bounded to 14 cycles, passes |
| Buffer segment ownership | `make formal` | bounded to 9 cycles, passes |
| Latency, 4 KB one-track sector | `make latency` | 1,011 cycles from the sample of the last data bit to the last first-pass LLR (limit 2,000), every beat equal to the model |
| Decoder at every contract bound, three 4 KB two-track sectors with an iteration | `make test-long` | no overflow, every beat and status record equal to the model |
| Throughput, 200 4 KB two-track sectors with an iteration, decoder at the contract's bounds | `make throughput` | engine occupancy 92.3 % (target 85 %), no overflow or abort, every sector's LLRs and status records complete, every a-priori packet 7,000 cycles after its first pass; one bit error (see Known issues) |
| Robustness, 500 full-scale asperities at 26 dB | `make robustness` | 441 of 500 flagged within 8 bits (88.2 %, target 95 %), BER outside the spans 2.96e-3 against 2.36e-3 clean (1.25 times, limit 1.5) |
| Sync marks found at the right step, closed-loop model, 32 sectors a point | `make test-long` | soft search 30, 32, 32, 32 at 14, 18, 20, 24 dB, the sliced-bit search 10, 24, 27, 31 |
| Mutants, 30 rows | `make mutants` | 28 killed, 2 equivalent (waived with reasons in `doc/verification.rst`); the 13 rows on the scheduler, LLR unit, sync unit and equalizer were rerun after this release's retry, soft-search and variance-seed changes, and not after the last loop-hold changes |
| Unit and top-level tests | `make test` | 245 passed, 2 known failures (`test_top_onetrack_frequency_offset[300]`, `test_top_defect_asperity`), long runs deselected |

The accuracy figures are for the detector with ideal timing and fixed gain
and taps; `doc/verification.rst` says what the comparison leaves out.

One run of `bash .ci/run` on a fresh checkout of an 8-core machine took 500 s
in all (lint 500 s, elab 360 s and test 405 s side by side), while a
200-sector throughput simulation and two syntheses ran on the same machine.
The long tier (the `long` mark that `make test-long` selects) was run at full
size on this release's RTL with pytest, file by file: every test passes except
the known failures below. The random-decoder and short throughput runs were
not run on it, and the accuracy sweep was not rerun, because no detector model
changed.

## Known issues

* The 160-bit minimum preamble is not met at 14 dB. With the soft mark search
  (a zone's `sync_threshold` set) the closed-loop model finds the mark at the
  right step in 30 of 32 sectors at 14 dB and in every sector at 18, 20 and
  24 dB; the search on sliced bits, which zones with a threshold of 0 still
  use, finds 10, 24, 27 and 31 (`test_sync.py::test_soft_search_closed_loop`,
  `make test-long`). The two misses at 14 dB are marks taken one step late
  and four steps early (on a side lobe of the preamble). The first sector after
  a reset or clear needs 256 preamble bits.
* The throughput run at the decoder's bounds (`make throughput`) meets the
  occupancy target but is a known failure: one sector's first pass has one bit
  error on T1 in a noiseless run, and the comparison of the first three
  sectors with the model finds no iteration pass in the recording it cuts for
  the model. In a 10-sector run block and model part in LLR magnitudes in
  sector 2's first pass, with every sign right and every sample-path unit
  boundary equal, which is not yet narrowed to a unit. The 200-sector run with
  a random decoder inside the contract has not been run.
* The robustness target is missed: 88.2 % of asperities are flagged within 8
  bits against 95 % (`make robustness`, known failure; 87.4 % before the loops
  took their hold per word, when the BER outside the spans was also 2.5 times
  the clean figure). Short asperities on one or two readers decay before the
  ADC clips and keep the sum of eight samples under the threshold, so a
  second, shorter statistic is needed. The BER outside the spans meets its
  limit.
* `test_top_onetrack_frequency_offset[300]` (known failure): the noiseless
  8,192-bit sector at +300 ppm has 3 bit errors with K in use, in block and
  model alike. It passed before this release's loop-hold changes and the
  testbench's K beat-rate change moved the media, and the cause is not found.
  In the model's closed loop a first one-track sector at -300 ppm settles with
  its phase up to 0.35 bit late and can slip (`test_timing.py`, known
  failures), while the top-level -300 ppm test passes on its seed.
* `test_top_defect_asperity` (known failure): with the loop hold applied to
  each word's own verdict, the test's asperity holds the loops for 7 cycles,
  shorter than the margins of its check that the AFE codes stay put, so the
  check covers no cycle. Block and model agree.
* `test_top_threetrack_back_to_back` (known failure): the noiseless 528-bit
  sector has 2 bit errors on T1, in block and model alike. Like the +300 ppm
  case it passed before the loop-hold changes and the testbench's K beat rate
  moved the media.
* A sector is read without K unless its whole neighbor fetch is in by sync, so
  a 4 KB sector's fetch must start about 1,700 cycles before its sync. The
  lower gains on data without K keep most sectors locked in the model's closed
  loop, but not every one, so sectors should be read with K.
* Size: the full-size SOVA engine is 331,889 cells after a second attempt
  against 200,000 (`make synth-unit`). The 240 reliability-update units are
  about 304,000 of them, and narrowing the reliability to 4 bits would still
  leave about 221,000, so the width was kept. The block is about 5 million
  cells against the plan's two million.
* Timing: the scheduler (-37.2 ps, window generator through the issue pick)
  and the LLR unit (-76.8 ps, the a-priori ring's read grant) failed on the RTL
  before their fixes, and the fixes (a register for each generator's next
  count, a one-hot round-robin grant) have not been synthesized. The front
  end, timing loop, sync unit and equalizer changed after their figures. The
  top was timed through eleven unit models (+93.6 ps, worst from a BMU lane
  through the LLR unit's a-priori grant into another lane, and the former sync
  to front end failure now passes) without the engine and equalizer models.
  `make synth` runs longer than the two hours allowed on this project's
  machines, because the flat engine and the equalizer alone take about two
  hours of single-threaded ABC, and `make synth-report` fails while units are
  missing or fail.
* Not covered at the top level: three-track context occupancy (review row
  R2), the 27-context case of review row R14, and a retry after a
  re-acquired sync mark.
* `rtl/sbr_sync.sv` is about 780 lines with its assertions, past the house
  limit for one module; the soft search is a module of its own, the sequencer
  is not split yet.
* The accuracy margin in three-track mode is thin (0.29 dB of 0.3 with 100
  errors a point, 0.20 dB with 500), because T2's reader also sees T3, which
  is neither detected nor known. The comparison assumes ideal timing and fixed
  gain and taps.
* The 7,000-cycle decoder bound holds only while the sector's last first-pass
  LLR time plus the retirement latency stays within 1,552 cycles plus twice the
  gap between sectors (`doc/sample_buffer.rst`). The test at every bound
  measured 1,019 cycles at a 65-cycle gap, before the loop-hold changes.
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
* A full-size top-level build takes about 1,100 s of CPU (Verilator about
  240 s of it, mostly on one thread), and took 28 to 47 minutes of wall time
  on a heavily loaded machine. Its run-time code is compiled at -O1 with
  functions split at 2,000 statements and simulates about 1,860 cycles a CPU
  second.
* The coverage target and `make pnr` are not set up yet.
* The reference model's sample path replays a recorded run about three times;
  the detection side of a 4 KB two-track sector with one iteration takes a few
  seconds (`dv/tests/test_model_speed.py` asserts under 60 s). Slot
  assignment (push index mod 4) and the zone snapshot (taken at the command
  push) are simplified in the model, and slots are left out of the
  comparison.
