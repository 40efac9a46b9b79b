Results
=======

The block is synthesized and laid out unit by unit, so every synthesis and
layout figure here belongs to one unit, or to the top timed through the
models of its units. The sections after the layout give the conditions of
the README's simulation, proof and gate-level tables.

Synthesis
---------

Synthesis figures are from ``make synth`` at 533 MHz on ASAP7 before
placement (gate delays, no wires), with the worst setup slack at the slow
corner and the worst hold slack at the fast corner. Cells exclude the RAM
macros. The report checked every unit against the digest of its RTL. That
run is of the previous release's RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 10 13 13

   * - Unit
     - Instances
     - Cells
     - Macros
     - Setup slack
     - Hold slack
   * - ``sbr_regs``
     - 1
     - 27,207
     - 8
     - +689.0 ps
     - -8.0 ps
   * - ``sbr_axi`` with capture
     - 1
     - 36,770
     - 40
     - +635.3 ps
     - -7.9 ps
   * - ``sbr_frontend``
     - 1
     - 149 + 3 x 23,843
     - 0
     - +59.8 ps
     - +1.1 ps
   * - ``sbr_timing``
     - 1
     - 21,668
     - 0
     - +499.5 ps
     - +1.1 ps
   * - ``sbr_sync``
     - 1
     - 85,442
     - 0
     - +461.9 ps
     - -7.9 ps
   * - ``sbr_equalizer``
     - 1
     - 365,570
     - 0
     - +186.0 ps
     - +1.1 ps
   * - ``sbr_defect``
     - 1
     - 15,287
     - 0
     - +510.5 ps
     - +1.1 ps
   * - ``sbr_sample_buffer``
     - 1
     - 219,756
     - 280
     - +743.7 ps
     - +8.3 ps
   * - ``sbr_scheduler``
     - 1
     - 72,067
     - 144
     - +109.3 ps
     - +3.0 ps
   * - ``sbr_llr``
     - 1
     - 178,039
     - 54
     - +268.7 ps
     - -50.0 ps
   * - ``sbr_bmu_lane``
     - 10
     - 44,167
     - 0
     - +585.0 ps
     - +4.7 ps
   * - ``sbr_sova_engine``
     - 10
     - 331,881
     - 8
     - +347.2 ps
     - +15.6 ps
   * - ``sbr_top`` glue, timed through the models of all twelve units
     - 1
     - 0
     - 0
     - +213.9 ps
     - -8.0 ps

No unit fails setup, and the instance counts are those that the report
counted through the top. Five units fail hold at the fast corner. In the LLR
unit the worst is -50.0 ps. In the sync unit, the AXI manager, the register
block and the top it is -7.9 to -8.0 ps, where an input port reaches a
flip-flop with no cell between or, in the register block, ``i_paddr``
reaches the chip enable of a zone-table RAM macro through two cells, against
the macro's hold time. Before placement the clock is ideal and the minimum
input delay is zero, and hold buffers are added in layout.

This release registers the macro inputs of the register unit, the AXI
manager with capture, the LLR unit and the engine, and moves the front-end
lane's DC shift and tracking select behind the accumulators' adders, and
``make synth`` was not run again on it. The table below gives those units
from ``make synth-unit`` on this release's RTL, which puts a fifth of the
period of input delay on every port.

.. list-table::
   :header-rows: 1
   :widths: 22 38 12 12 16

   * - Unit, this release's RTL
     - Make target
     - Cells
     - Setup slack
     - Hold slack
   * - ``sbr_regs``
     - ``make synth-unit UNIT=sbr_regs FILELIST=rtl/sbr_regs.f``
     - 26,583
     - +875.6 ps
     - +5.3 ps
   * - ``sbr_axi`` with capture
     - ``make synth-unit UNIT=sbr_axi FILELIST=rtl/sbr_axi.f``
     - 38,113
     - +772.3 ps
     - -7.9 ps (``i_axi_rdata`` into ``r_data_r``, unchanged)
   * - ``sbr_frontend``, flat
     - ``make synth-unit UNIT=sbr_frontend FILELIST=rtl/sbr_frontend.f``
     - 75,751
     - +184.9 ps
     - -1.9 ps (``i_servo_gate`` into ``valid_r``, unchanged)
   * - ``sbr_sova_engine``, layout set
     - ``make synth-unit UNIT=sbr_sova_engine FILELIST=rtl/sbr_sova_engine.f SMALL=1 LAYOUT=1``
     - 41,912
     - +485.4 ps
     - -2.3 ps (frozen-ring write data into its macro)

The front end's unit run failed setup by 36.7 ps on the previous release's
RTL, from the zone's DC shift into ``dc_acc_r``. The lane now forms the DC
update for all 16 shifts and the AGC update for both tracking states, and
the ports only pick one in front of each register, which costs 7.9 % more
cells in the flat front end (70,207 before). The ACS's new trellis
parameters leave the product build as it was (Yosys ``equiv_simple`` on the
default build against the previous ACS).

The block is 4,853,964 cells and 606 macros, of which the ten engines are
3.3 million cells. The plan's figure for the whole block is about two million
(see :doc:`known_issues`). A full run on the RTL before the a-priori read
skid and the preamble frequency estimate took 5,398 s of wall time with two
units at a time (``SYNTH_JOBS=2``) on an 8-core machine, while a layout and
simulations shared it, and 10,722 s of synthesis and timing summed over the
units. The run after those two changes redid only the LLR unit, the timing
unit and the top, whose RTL digests had changed, in 524 s, and its report
found every unit's netlist of the current RTL. The front end's worst path in
that run was the AGC's tracking select into ``gain_acc_r``, which now only
picks one of two finished updates in front of the register. The LLR unit was
281,389 cells before its lanes' side queues moved into register-file macros
(``make synth-unit``).

Layout
------

Layout runs unit by unit from one config and SDC (``make pnr``). Units over
about 40,000 cells are laid out at the reduced size set (``SBR_SMALL``) with
the layout set of ``SBR_LAYOUT`` on top of it. The cell counts below are from
``make synth-unit`` with ``SMALL=1 LAYOUT=1`` (for the LLR unit also
``DEFINES="-D SBR_LAYOUT_LLR"``), except the engine's, which is from the
layout flow's own synthesis.

.. list-table::
   :header-rows: 1
   :widths: 22 28 22 28

   * - Unit
     - Layout size
     - Cells
     - What the reduction keeps
   * - ``sbr_sova_engine``
     - path depth 8, reliability depth 2
     - 41,890
     - one reliability update a state, the 11-bit ACS loop, the reliability
       update and the best-state tree
   * - ``sbr_scheduler``
     - window core 480 steps, sectors of up to 9,216 data steps
     - 32,593
     - 20 windows a slot, the issue stage, the retirement-slot free list and
       the sector table of ``SBR_SMALL``
   * - ``sbr_llr``
     - a-priori ring of 256 words, one lane (``SBR_LAYOUT_LLR``)
     - 28,637
     - one whole conversion lane, the retirement and the ring in register-file
       macros as at full size
   * - ``sbr_equalizer_track``
     - one tap a reader (``FIR_TAPS`` 1)
     - 27,699
     - the full-width FIR and LMS multiplies and the three-input adder of the
       sum tree

The sample buffer is laid out at ``SBR_SMALL`` (``NUM_SEGMENTS`` 8,
``SEG_WORDS`` 32, 45,790 cells and 88 macros). The sync unit (85,442 cells)
is laid out module by module, each whole: the soft mark search
``sbr_sync_soft``, the sequencer, the writer, the preamble detector and the
sector start FIFO (``sbr_fifo`` at 8 entries of 365 bits). One whole BMU
lane and the defect, timing, front-end lane, register and AXI units are laid
out whole. At ``SBR_SMALL`` the scheduler is 84,141 cells, the LLR unit
85,514 and an equalizer track 57,496, and :doc:`implementation` says where
those cells go.

Sign-off report
~~~~~~~~~~~~~~~

After sign-off, ``syn/pnr_report.py`` prints one row a unit with these
columns:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Column
     - Contents
   * - ``cells``
     - instances other than fillers, tap cells and end caps, macros included
   * - ``macros``
     - RAM and register-file macros in the flow's synthesis statistics
   * - ``util %``
     - the core's utilization in the final report (``6_report.log``)
   * - ``nets``, ``routed``
     - signal nets with two or more pins, and those of them that carry a
       routed wire
   * - ``drc``
     - violations left in the router's final list (``5_route_drc.rpt``)
   * - ``setup WC``, ``hold WC``, ``setup BC``, ``hold BC``
     - worst slack in ps at the slow and the fast corner, with extracted
       parasitics
   * - ``flow s``
     - wall time of the flow, summed over its stage logs from synthesis to the
       final report
   * - ``route s``, ``route MB``
     - wall time and peak memory of the detailed routing stage (``5_2_route``)

The times come from the ``Elapsed time`` line that the flow writes into each
stage log, and memory is in MB of 1,024 KB, as in the flow's own table.
Because the sum runs over the stage logs, a layout resumed after a kill (the
same ``make pnr-unit`` again, which continues after the last finished stage)
is counted whole, but not the part of a stage that was killed. A missing
stage log, or one without exactly one elapsed time line, fails the report
for that unit.

Layout results
~~~~~~~~~~~~~~

Each row is from ``make pnr-unit UNIT=<module>`` and its
``syn/pnr_report.py`` line. Setup and hold are the worst slacks in ps at the
slow (WC) and the fast (BC) corner with extracted parasitics, each corner
against its own port clock latency, or against the reference pin's arrival
at that corner. The flow column says which CTS hook and
hold repair the layout was made with:

* earlier: one port clock latency for both corners at the repair
* early/late: the early latency of the fast corner and the late one of the
  slow corner
* early/late, 50 ps: the same, with the early latency 50 ps before the
  unrouted tree's
* current: that, and hold repaired to 20 ps of slack (``syn/pnr_config.mk``)
* reference pin: after CTS the ports refer to the clock pin of the unit's
  flip-flop nearest the mean arrival at both corners, with minimum delays of
  20 ps on inputs and none on outputs (``syn/pnr_cts_post.tcl``), and hold
  repaired to 20 ps of slack

.. list-table::
   :header-rows: 1
   :widths: 14 8 9 8 7 6 5 6 6 6 6 4 7 9 12

   * - Unit
     - Size
     - RTL
     - Flow
     - Cells
     - Macros
     - Util.
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Flow time
     - Detailed routing
     - Result
   * - ``sbr_sova_engine``
     - layout set
     - this release's
     - current
     - 48,483
     - 8
     - 49 %
     - +32.2
     - +48.5
     - +935.6
     - +6.1
     - 0
     - 7,812 s
     - 5,433 s, 13.8 GB
     - passes
   * - ``sbr_fifo`` (sync start FIFO, 8 x 365 bits)
     - whole
     - this release's
     - current
     - 20,336
     - 0
     - 53 %
     - +333.1
     - +84.1
     - +833.0
     - +31.6
     - 0
     - 3,696 s
     - 2,537 s, 5.8 GB
     - passes
   * - ``sbr_sync_detect``
     - whole
     - this release's
     - early/late, 50 ps
     - 4,628
     - 0
     - not recorded
     - +629.9
     - not recorded
     - not recorded
     - +25.4
     - 0
     - 575 s
     - not recorded
     - passes
   * - ``sbr_sync_writer``
     - whole
     - this release's
     - early/late, 50 ps
     - 13,068
     - 0
     - not recorded
     - +368.1
     - not recorded
     - not recorded
     - +17.5
     - 0
     - 2,608 s
     - 7.9 GB
     - passes
   * - ``sbr_defect``
     - whole
     - this release's
     - early/late
     - 12,864
     - 0
     - not recorded
     - +221.1
     - +44.8
     - +884.4
     - +3.8
     - 0
     - 2,914 s
     - not recorded
     - passes
   * - ``sbr_timing``
     - whole
     - this release's
     - early/late
     - 19,884
     - 0
     - not recorded
     - +194.5
     - +51.4
     - +846.4
     - +15.2
     - 0
     - 2,960 s
     - not recorded
     - passes
   * - ``sbr_frontend_lane``
     - whole
     - this release's
     - current
     - 24,810
     - 0
     - 46 %
     - +124.2
     - +63.8
     - +967.4
     - +19.5
     - 0
     - 5,793 s
     - 4,518 s, 7.4 GB
     - passes
   * - ``sbr_sync_soft``
     - whole
     - this release's
     - current
     - 28,589
     - 0
     - 46 %
     - +113.4
     - +69.3
     - +799.7
     - +19.6
     - 0
     - 7,454 s
     - 5,434 s, 8.2 GB
     - passes
   * - ``sbr_bmu_lane``
     - whole
     - unchanged since the previous release
     - earlier
     - 43,758
     - 0
     - not recorded
     - +51.9
     - not recorded
     - not recorded
     - +9.4
     - 0
     - not recorded
     - 7,664 s, 13.5 GB
     - passes
   * - ``sbr_equalizer_track``
     - layout set (``FIR_TAPS`` 1)
     - unchanged since the previous release
     - earlier
     - 27,287
     - 0
     - not recorded
     - +147.1
     - not recorded
     - not recorded
     - +14.0
     - 0
     - 4,219 s
     - 1,380 s, 9.2 GB
     - passes
   * - ``sbr_regs``
     - whole
     - this release's
     - current
     - —
     - —
     - 30 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - fails: detailed placement after the CTS hold repair, at 45 % and at 30 % utilization
   * - ``sbr_regs``
     - whole
     - this release's before the clear-cycle mends
     - reference pin
     - 30,425
     - 8
     - 33 %
     - +445.0
     - +47.2
     - +777.7
     - +22.7
     - 0
     - 4,982 s
     - 2,089 s, 14.2 GB
     - passes
   * - ``sbr_regs``
     - whole
     - this release's before the zone write mend
     - reference pin
     - 30,066
     - 8
     - 32 %
     - +442.5
     - +43.5
     - +775.4
     - +10.8
     - 0
     - 3,633 s
     - 2,071 s, 13.9 GB
     - passes
   * - ``sbr_regs``
     - whole
     - this release's
     - reference pin
     - 30,548
     - 8
     - 32 %
     - +360.5
     - +39.7
     - +687.8
     - +19.2
     - 0
     - 7,292 s
     - 4,439 s, 13.8 GB
     - passes
   * - ``sbr_scheduler``
     - layout set
     - this release's
     - current
     - —
     - —
     - 35 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - fails: detailed placement after the CTS hold repair (4,804 endpoints from -150.4 ps, 62 buffers unplaced), as at 45 % before
   * - ``sbr_scheduler``
     - layout set
     - this release's
     - reference pin
     - 34,589
     - 37
     - 37 %
     - +17.9
     - +36.3
     - +679.8
     - +17.3
     - 0
     - 5,338 s
     - 2,272 s, 12.6 GB
     - passes
   * - ``sbr_sync_seq``
     - whole
     - this release's
     - current
     - —
     - —
     - 7 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - fails: the CTS hold repair reaches its buffer limit (8,103 endpoints from -208.5 ps, 6,398 buffers), after pin placement failed at 8 %
   * - ``sbr_sync_seq``
     - whole
     - this release's
     - reference pin
     - —
     - —
     - 7 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - not finished: CTS repair 3,873 hold buffers and detailed placement passes, global routing +79.7 ps of setup; detailed routing stopped at 20.6 GB in its first iteration
   * - ``sbr_sample_buffer``
     - reduced
     - this release's
     - current
     - —
     - —
     - 45 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - fails: detailed placement after the CTS hold repair (4,097 endpoints, 675 buffers)
   * - ``sbr_sample_buffer``
     - reduced
     - this release's
     - reference pin
     - —
     - —
     - 45 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - not finished: CTS repair 1,676 hold buffers and detailed placement passes, global routing adds 815 and leaves +428.0 ps of setup; detailed routing not run
   * - ``sbr_axi``
     - whole
     - earlier
     - current
     - —
     - —
     - 45 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - stopped in the repair after global routing (1,703 hold endpoints from -127.0 ps at a neighbor-buffer macro's write enable)
   * - ``sbr_axi``
     - whole
     - earlier
     - reference pin
     - —
     - —
     - 45 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - not finished: CTS repair 6,685 hold buffers and detailed placement passes, global routing leaves +186.0 ps of setup and +10.4 ps of hold at that macro pin; detailed routing not run
   * - ``sbr_axi``
     - whole
     - this release's
     - reference pin
     - —
     - —
     - 45 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - fails: detailed placement after the CTS hold repair (5,218 buffers for 1,684 endpoints, 9 unplaced)
   * - ``sbr_axi``
     - whole
     - this release's before the capture and read-beat mends
     - reference pin
     - 46,581
     - 40
     - 37 %
     - +196.2
     - +45.0
     - +700.5
     - +7.4
     - 0
     - 4,807 s
     - 3,061 s, 21.1 GB
     - passes
   * - ``sbr_axi``
     - whole
     - this release's
     - reference pin
     - —
     - —
     - 35 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - fails: detailed placement after global routing's repair (2 of 212 wire buffers unplaced)
   * - ``sbr_axi``
     - whole
     - this release's
     - reference pin
     - —
     - —
     - 33 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - fails: power grid (a channel on M2 left unrepaired)
   * - ``sbr_axi``
     - whole
     - this release's
     - reference pin
     - 46,158
     - 40
     - 36 %
     - +106.1
     - +35.8
     - +631.5
     - +12.0
     - 0
     - 8,227 s
     - 5,381 s, 20.5 GB
     - passes
   * - ``sbr_llr``
     - layout set, one lane
     - earlier
     - current
     - —
     - —
     - 45 %
     - —
     - —
     - —
     - —
     - —
     - —
     - —
     - stopped in global routing after its repair added 3,460 hold buffers (CTS 576)

The rows of the AXI manager and the LLR unit marked earlier are of the RTL
before this release's changes of those units (the AXI manager's fetch
progress, the LLR unit's a-priori holds). The register unit's layouts before
the clear-cycle mends and before the zone write mend are kept for
comparison. The clear-cycle mends add one flip-flop, which drops a status
pop or a soft reset start whose first access cycle is the clear cycle. Its
detailed routing was killed once by the machine's out-of-memory killer, at
12.6 GB beside two simulations, and the flow resumed from global routing,
so its flow time leaves the killed part out. The zone write mend lets the
zone RAM's two request flops take a completed write in the first cycle of a
hardware reset. The unit was laid out again on the final RTL with the same
configuration, beside simulations and another unit's layout, which is why
its detailed routing took 4,439 s against 2,071 s before.

The AXI manager was laid out again on the final RTL, which numbers a
capture's words from the latest sector's step count (16 flip-flops) and
registers the drain with each read beat (one flip-flop). At the committed
35 % the placement after global routing's repair failed on 2 of its 212
wire buffers, and at 33 % the power grid could not repair a channel on M2.
Floorplans at 30, 34 and 36 % all passed the power grid, and the unit
signs off at 34 %, now its entry in ``syn/pnr.mk``. Its flow was run in
parts (to global routing beside simulations, then detailed routing alone),
and its detailed routing peaked at 20.5 GB.

Every unit of the layout list has a row. A unit whose layout did not finish
has a dash for the figures of the report and says in its last column how far
it came, with the flow's own figures. The times of the rows made before the
current flow are from the ``run_time`` file of the earlier report, and a
detail that report did not give is marked not recorded. Those runs shared
the machine at a load of 7 to 30, so their times are long. The RAM
wrappers' simulation-only checks (inside ```ifndef SYNTHESIS``), the
register block's command range check, the AXI manager's renamed burst head
register and the new assertions changed after some of these layouts. The
flow reads the RTL with ``SYNTHESIS`` defined and assertions ignored, and
the range check changes only the register unit, whose reference-pin row is
of the RTL with it.

The register unit's reference-pin row is its third attempt, on the RTL with
the command range check. Its first detailed routing was stopped by the out-
of-memory killer at 14.2 GB when the sequencer's grew beside it, and the
same ``make pnr-unit`` then resumed from global routing, so its flow time
counts the second detailed routing only. The units with a "current" row that
failed were laid out again with the reference pin, which took their hold
repair after CTS from thousands of port paths to a few hundred (register
unit 5,839 endpoints under 20 ps before, 1,081 after; scheduler 4,804 and
1,061; sequencer 8,103 and 1,681; sample buffer 4,097 and 1,167). Detailed
routing took 14.2 GB on the register unit and 12.6 GB on the scheduler, so
on this 24 GB machine only one of them can route at a time. The sequencer's
die at 7 % utilization is about 790 um on a side for its 8,210 port bits,
and its detailed routing passed 20 GB in its first iteration, so it was
stopped. The AXI manager's repair after CTS added 6,685 hold buffers for
1,878 endpoints in its earlier reference-pin layout, and the worst hold
endpoint in both of its earlier layouts is a neighbor-buffer macro's write
enable. Where those buffers went was not analysed. On this release's RTL
the repair added 5,218 buffers for 1,684 endpoints at 45 %, and detailed
placement failed. At 35 % it added 3,499 buffers for 1,668 endpoints after
CTS and 16 after global routing, and the unit signs off. Its detailed
routing peaked at 21.1 GB, nearly the whole machine, and a gate-level
build beside it was stopped to leave it room.

The engine's row is its fifth attempt and the first with the 20 ps hold
margin. The earlier four are described under `Earlier layouts`_.

The defect and timing units were laid out with the hook's early and late
port clock latencies, before the 50 ps early margin. On the defect unit the
hook found 144 ps early and 234 ps late and added 539 hold buffers, while the
routed tree has means of 98 ps at the fast corner and 181 ps at the slow one.
That gap is what the margin was added for. The defect unit's detailed
routing peaked at 6.0 GB. The timing unit is laid out at 25 % utilization
for its 3,900 port bits, and its hook found 135 ps early and 222 ps late.

The sync unit's preamble detector and writer were laid out with the 50 ps
early margin. The detector's hook found 80 ps early (30 ps after the margin)
and 155 ps late, and its routed tree has 66 ps at the fast corner and 141 ps
at the slow one. The writer's hook found 110 ps early (60 ps after the
margin) and 190 ps late, against 85 ps and 163 ps routed.

The BMU lane and the equalizer track were laid out with the earlier hook,
which gave the port clock one latency for both corners (200 ps on the BMU
lane, 149 ps on the equalizer track), and sign-off times each corner
against its own latency. After global routing the flow reported +32.2 ps of
setup and +5.9 ps of hold on the BMU lane, and +167.7 ps and +15.5 ps on the
equalizer track. The BMU lane's detailed routing was resumed from the global
route after an earlier run stopped at an 8 GB limit, and closed in seven
iterations (12,904 violations after the first). On the BMU lane, with each
corner against its own latency (238 ps slow, 134 ps fast), the worst hold
path is inside the metric stage (``flags_r``). With the hook's single
latency at both corners the worst would be an output port at -9.8 ps. The
equalizer track's detailed routing closed in four iterations (5,544
violations after the first), and its worst setup path runs from the
``i_var_shift`` port into the variance accumulator.

Earlier layouts
~~~~~~~~~~~~~~~

These runs are of earlier RTL or of an earlier flow.

The engine needed five attempts. The first three were of the RTL before the
ring's inputs were registered and ended at or before global routing. The
first placed 42,999 standard cells and 8 macros at 45 % utilization, with
+36.0 ps of setup after detailed placement from ``u_acs.o_ctx`` to a
frozen-ring macro (flow metrics), and then stopped in clock tree synthesis
on hold at the inputs, with the port delays against the ideal clock. The
second, with the CTS hook, synthesized 41,890 cells, placed 42,999 at the
same +36.0 ps and passed clock tree synthesis. Its hook set the port clock's
latency to 237 ps (the mean of 3,295 clock pins), found hold violations at
618 endpoints and no setup violation, and closed hold with 1,894 buffers.
After global routing the flow's repair left +0.4 ps of setup at a
write-data pin of a frozen-ring macro and no hold violation, and the run was
stopped in the antenna repair of global routing. The third reached global
routing at -1.0 ps of setup and +1.7 ps of hold, and its detailed routing
stopped in the first iteration at an 8 GB limit.

The fourth attempt was of this release's RTL, with the ring's inputs
registered, and used the early and late latencies with the 50 ps margin but
no hold margin. The hook found 214 ps early (after the margin) and 425 ps
late and added 168 hold buffers, and after global routing the flow reported
+2.8 ps of setup and -5.4 ps of hold. Detailed routing ran at about 13.4 GB
and was stopped by the out-of-memory killer in its third iteration (1,315
violations left) when an Icarus compile started beside it. Resumed from the
global route, it closed in 45 minutes with no violation left, at a peak of
13.9 GB. With extracted parasitics the engine (46,987 cells, all 47,704 nets
routed, no DRC violation) met setup at +55.6 ps (slow corner, from
``u_acs.o_ctx``) but failed hold at the fast corner by 11.3 ps, from
``ring_wdata_r`` into the write data of a frozen-ring macro. The macro's
clock pin sits 38 ps later on the tree (205 ps) than the register's
(167 ps), and the three hold buffers that the repair after global routing
put on the path were not enough once the wires were extracted. The routed
tree had means of 331 ps at the slow corner and 182 ps at the fast one. The
flow took 4,052 s over its stage logs, of which the resumed detailed routing
stage took 2,995 s. The 20 ps hold margin of the current flow was added
after this miss.

The register unit's earlier layout was of the RTL before its macro inputs
were registered, made with the earlier hook's single latency (237 ps). It
routed all 30,865 nets of its 30,614 cells without a DRC violation and met
setup at +403.9 ps, but failed hold at the fast corner by 15.5 ps, from
``i_pwdata`` into a zone RAM macro whose clock arrives 70 ps after the mean,
a path that this release's RTL no longer has. Its detailed routing resumed
from the global route, took 1,890 s and peaked at 11.6 GB.

An earlier layout of the defect unit, made and timed at both corners against
the earlier hook's single latency, passed at +217.8 ps of setup and
+11.4 ps of hold.

Before their full layouts, the layout builds of the scheduler, the LLR unit
and the equalizer track were synthesized and floorplanned on the previous
release's RTL (``make -f syn/pnr.mk pnr-unit UNIT=<module>
PNR_TARGET=floorplan PNR_CORES=1``). The slacks below are the flow's
floorplan report, with an ideal clock and no placement, on a square die at
45 % utilization. The pins were checked by running ``place_pins`` on each
floorplan alone, as the flow does after global placement.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 12 11 11 16 10

   * - Unit
     - Cells
     - Macros
     - Die (um)
     - Setup (ps)
     - Hold (ps)
     - Ports, slots
     - Time (s)
   * - ``sbr_scheduler``
     - 32,593
     - 37
     - 122.7
     - +299.9
     - -9.5
     - 2,778 of 5,052
     - 1,337
   * - ``sbr_llr``
     - 28,637
     - 13
     - 130.7
     - +332.0
     - -50.0
     - 2,663, not rechecked
     - 1,232
   * - ``sbr_equalizer_track``
     - 27,699
     - 0
     - 92.1
     - +293.6
     - +1.1
     - 913 of 3,776
     - 167

The hold figures of the scheduler and the LLR unit are paths into macros,
from a bank address register and from ``i_engine_out`` into a side-queue
macro. The floorplan does not repair hold, which is repaired from CTS on,
once the port clock has its latency. The LLR row is of the RTL with the
a-priori read skid, before this release registered the unit's macro inputs,
and the pins of its slightly larger die were not placed again. Before the
skid the LLR floorplan failed setup by 32.4 ps after the floorplan's repair
and by 89.2 ps before it, on the path from ``i_apr_rd_word`` through the
a-priori read grant to ``o_apr_rd_ready``. That path ran from port to port
without a register, and the layout's constraints leave such a path 918 ps (a
quarter period at each end and 20 ps of uncertainty).

Top-level comparison
--------------------

At the top level and at full size, every mode comes through the whole block
and matches the model bit for bit on every LLR beat, AFE code and status
word in these cases:

* one-track sectors noiseless and at 14, 18 and 24 dB, back to back, at a
  frequency offset of ±300 ppm, under LLR backpressure, with early and late
  neighbor data and across both resets in mid-traffic
* two-track sectors of up to 4 KB with global iterations, with the decoder
  stand-in at and past every bound of its contract and across mode changes
* three-track sectors with known-neighbor data arriving early, late or with
  an error response, and three back-to-back 4 KB sectors within the latency
  limit
* sectors with asperities (also over the sync mark), drop-outs and a failing
  reader
* retries of held sectors, also after a re-acquired sync mark
* diagnostic captures of every source compared with the recorded ports

:doc:`known_issues` lists what does not pass yet.

Accuracy
--------

The accuracy figures are for the detector with ideal timing and fixed gain
and taps, and :doc:`verification` says what the comparison leaves out. They
were rerun after the variance floor rose from 512 to 2048 and did not
change. The sweep sets the variances itself, so the zone's per-track floor
does not enter it.

CI run
------

The last run of ``bash .ci/run`` on the final RTL and tests, from a fresh
clone with an empty HOME on all 8 cores, took 1,655 s and ended with 476
passed and 0 failed. It shared the machine with the long tier on two
workers. ``make formal`` ran first and alone in 423 s, and then side by side
``make coverage`` took 1,229 s (472 tests passed), lint 1,200 s,
elaboration 764 s and mutants 664 s. Later commits change documents only.
This release was not timed on two cores. The release two before it took
1,640 s for its checks under ``taskset -c 0,1`` (limit 100 minutes), and
the test tier has grown by 16 short top-level runs in the previous release
and 101 short runs in this one.

Long runs
---------

On the final RTL, ``pytest -m long`` on two workers, beside the CI run for
its first half hour, was stopped after 85 minutes because the time set
aside for it ran out. By then 128 of its 165 runs had passed and none had
failed, but the runs were not named and their figures were not collected,
so the README's long-tier rows are of the RTL
before this release's last mends (the capture's step count, the neighbor
read beat at a drain's start, the zone write at a hardware reset and the
a-priori port in a drain's first cycle). The long-tier runs that use those
paths (the random soft reset test's long seeds among them) are not checked
on the final RTL beyond the CI tier. The paragraph below is of that earlier
RTL.

On this release's RTL before those mends, ``pytest -m long`` on four workers
passed all 165 long runs but the two 200-sector throughput runs and the
robustness target in 1,131 s, the six long seeds of the random soft reset
test and the model-alone runs (``test_timing.py``,
``test_timing_first_sector.py``, ``test_sync.py``) among them. ``make
latency`` ran as well. Together they printed the latency, three-track,
context budget, decoder margin, accuracy-SNR, sync mark and 10-sector
throughput figures of the README, each the same as recorded before. Every simulation started from a random initial state
drawn from the test's fixed seed.

The two 200-sector runs of ``make throughput`` and ``make robustness`` ran
on the final RTL and model. The two 200-sector tests ran as two pytest
processes side by side (69.8 and 67.2 minutes, beside gate-level runs and a
layout's early stages), and the robustness run took 200 s. Their figures are
the same as on the RTL before this release's last mends.

This release changes the reference model (``dv/model``) in two places. The
sample-path model now hands neighbor beats to a command by the address its
fetch reads, so a command that a soft reset drops before its fetch gets no
beats, and it ignores a ``CTRL.soft_reset`` write whose first access cycle
falls in a soft reset. The a-priori stream of the model now gives no sector
a beat taken in a soft reset's drain, and a sector takes no beat after the
clear or hardware reset that ends it. The model's earlier changes came in the previous
release: the preamble frequency estimate,
which a first sector after reset or clear loads only when its data start
without K, and the replay memory fix, which keeps the timing model's tracking
flags for the last cycles only and leaves every record unchanged (checked
byte for byte on a 40,056-cycle cut). The long runs that use the model alone
passed on the final model in the long tier above, and ``test_sync.py`` gave
the README's sync mark counts again. ``make accuracy`` was last run before
the frequency estimate and the memory fix, which it does not enter, because
it uses ideal timing and a fixed gain.
