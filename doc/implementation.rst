Implementation
==============

The full-size design is synthesized on ASAP7 and timed at 533 MHz (a period
of 1,876 ps) with ``make synth``. The block is several million cells, far
more than one Yosys run or one timing run fits on the shared machines, so
the flow works unit by unit. Every distinct unit is synthesized once with the
stock OpenROAD flow, timed alone against port budgets and turned into a
timing model. The top level is then synthesized with its units as boxes and
timed through those models, which checks the paths that cross from one unit
into another.

Running it
----------

``make synth`` needs ``FLOW_HOME`` set to the OpenROAD flow directory, and on
the shared machines it runs under the synthesis lock (``flock
/tmp/sbr-synth.lock make synth``). It runs the units one after another, in
the order of ``SYNTH_UNITS`` in ``syn/synth.mk``, prints its wall time and
ends with the table of ``make synth-report``. The report fails when a unit is
missing, when a unit fails setup, or when a unit was timed with a box that
has no model, and ``make synth`` fails with it. A unit can be rerun alone with
``make synth-<module>`` (for example ``make synth-sbr_axi``) and its timing
alone with ``make synth-timing-<module>``. A unit synthesized elsewhere, for
example by its designer with ``make synth-unit``, is brought in with ``make
synth-import-<module> SYNTH_NETLIST=<netlist>``, which times it and writes its
models. The report marks such a unit as imported and leaves it out of the run
time. A unit with boxes needs the timing models of its boxes, so
``sbr_frontend_lane`` runs before ``sbr_frontend``. The top's netlist needs no
models and is made first, and the top is timed again at the end, once every
unit has its models. During a long run, ``make synth-timing-sbr_top`` times
the top through the models that exist so far. The engine and the equalizer
take most of the time, so they run last. The work goes to ``build/synth/<module>/``, and the timing models and
unit summaries to ``build/synth/models/``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``syn/synth.mk``
     - Unit list and order, boxes and flat units, the targets
   * - ``syn/synth_config.mk``
     - Flow configuration of ``make synth-unit`` with the boxes and the kept
       hierarchy added
   * - ``syn/synth_unit.sdc``
     - The constraints of ``make synth-unit`` plus the reset exception
   * - ``syn/synth_timing.tcl``
     - OpenSTA script: both corners, cell count, worst paths, timing models
   * - ``syn/synth_report.tcl``
     - Table of all units and the block total

Hierarchy
---------

The units are the modules that ``sbr_top`` instantiates. A module that is
repeated without parameter overrides can be a box instead, which is
synthesized once however many instances it has.

* ``sbr_top`` is synthesized with every unit as a box, so its own netlist is
  only the glue between units. Its ten ``sbr_sova_engine`` instances share
  one engine run.
* ``sbr_bmu`` is only wiring around its ten lanes, so it is not a unit of its
  own. The top boxes the ten ``sbr_bmu_lane`` instances directly and
  flattens the wiring. We dropped the separate BMU level because writing a
  timing model of it through ten lane models took 16 minutes, far longer
  than its synthesis.
* ``sbr_frontend`` is synthesized with its three ``sbr_frontend_lane``
  instances as boxes. The lane takes 217 s and the front end around it 44 s,
  where the whole front end took about 700 s.

A unit with boxes is flattened, because the keep pass of the flow needs a
size for every box. Its netlist gives each box instance the box's local
parameters, which OpenSTA cannot read, so the timing script drops them from a
copy. The RTL overrides no parameter of a box, and it must not, because a box
is synthesized once with its defaults.

Inside any other unit, the flow keeps the hierarchy of every submodule above
1,000 NAND2 equivalents (the platform default), so ABC maps one submodule at
a time and the memory of a run stays small. Note that the slang front end
gives every instance its own module, so a kept submodule is still mapped once
per instance. The engine is the exception and is mapped flat, as ``make
synth-unit`` maps it. Its 240 copies of ``sbr_sova_rel_update`` are over the
keep threshold, and an update mapped on its own cannot be merged with the
context select in front of it. We tried the update as a box: the engine then
failed setup by 335.8 ps on the loop from the context register through the
update into the path memory, where the flat netlist of the same RTL met
timing with +347.2 ps. Boxing the LLR lanes was tried as well and dropped,
because it saved no time and the flattened a-priori ring around them lost
68 ps.

The RAM wrappers pick ASAP7 fakeram and fakeregfile macros under
``SYNTHESIS`` for every array over 4,096 bits, because the flow refuses
larger memories. Every macro the wrappers can pick is listed in
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` by ``syn/unit_config.mk``, so
``make synth-unit`` handles a unit with RAMs the same way as ``make synth``.

Budgets and corners
-------------------

Each unit is timed with the constraints of ``make synth-unit``. The clock is
on ``i_clk``, and every data input and output gets a fifth of the period
(375 ps) as its input or output delay, with a minimum of zero. The reset is
left out with a false path from ``i_rst_n``. Before placement the reset is
one unbuffered net to every flip-flop of the unit, so its delay says nothing
about the layout, where the reset tree is built and timed.

The timing is taken before placement. It holds gate delays with the buffering
that ABC adds, no wires, and an ideal clock. ABC buffers only within one
module, so a net that fans out to many pins inside a kept submodule can show a
delay that layout would partly remove. Setup is checked at the slow
corner (``WC``: SS, 0.63 V, 100 C) and hold at the fast corner (``BC``: FF,
0.77 V, 25 C). Before clock tree synthesis, hold only fails where an input
port reaches a flip-flop with almost no logic, and hold buffers are added in
layout.

After a unit is timed, OpenSTA writes a timing model of it for each corner
(``write_timing_model``). The model holds the setup and hold arcs of every
input against the clock, the clock-to-output arcs and the combinational
input-to-output arcs, so the next level up sees the unit as one cell. The top
is timed through these models with the same budgets on the block ports. A
path from a register of one unit through its output logic into the input
logic of another unit is therefore checked whole at the top, and not only
against the two budgets.

Results
-------

The figures below were measured with one ``make synth`` run on the
full-size design, with the RTL as of main ``73fa998`` (the zone retry policy,
before the soft mark search and the equalizer's variance seed). Cells are
standard cells and exclude the RAM macros, which are counted apart. Setup
slack is the worst at the slow corner and hold slack the worst at the fast
corner, both before placement. The run time is synthesis and timing of the
unit on the shared machine, which was at a load of 20 to 50 during the run.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 9 13 13 10 9

   * - Unit
     - Instances
     - Cells
     - Macros
     - Setup WNS (ps)
     - Hold WNS (ps)
     - Failing endpoints
     - Run time (s)
   * - ``sbr_regs``
     - 1
     - 26,683
     - 8
     - +680.3
     - -8.0
     - 0
     - 179
   * - ``sbr_axi``
     - 1
     - 36,796
     - 40
     - +550.8
     - -7.9
     - 0
     - 222
   * - ``sbr_frontend_lane``
     - 3
     - 22,671
     - 0
     - +141.5
     - +1.1
     - 0
     - 160
   * - ``sbr_frontend``
     - 1
     - 138
     - 0
     - +141.5
     - +1.1
     - 0
     - 35
   * - ``sbr_timing``
     - 1
     - 17,628
     - 0
     - +558.2
     - +1.1
     - 0
     - 174
   * - ``sbr_sync``
     - 1
     - 55,532
     - 0
     - +716.9
     - +1.1
     - 0
     - 274
   * - ``sbr_defect``
     - 1
     - 14,502
     - 0
     - +518.0
     - +1.1
     - 0
     - 102
   * - ``sbr_sample_buffer``
     - 1
     - 194,110
     - 280
     - +734.5
     - +6.1
     - 0
     - 1,174
   * - ``sbr_scheduler``
     - 1
     - 72,332
     - 144
     - -37.2
     - +3.0
     - 3
     - 688
   * - ``sbr_llr``
     - 1
     - 281,288
     - 44
     - -76.8
     - -7.9
     - 20
     - 2,293
   * - ``sbr_bmu_lane``
     - 10
     - 44,270
     - 0
     - +585.0
     - +4.7
     - 0
     - 416

``sbr_frontend`` has 138 cells of its own around its three lane boxes, and its
worst path is the lane's own, seen through the lane model. The run had not
reached the report when these figures were taken. The units missing from the
table (``sbr_sova_engine``, ``sbr_equalizer``) therefore have no figure of this RTL here, and the block
total and the top-level timing with every unit are not given.

Top level
---------

The top has no cells of its own. It was timed with ``make -f syn/synth.mk
synth-timing-sbr_top`` through the models of the units in the table, with the
engines and the equalizer still black boxes. Every path between the modelled
units meets timing, and the worst is +93.6 ps.

.. list-table::
   :header-rows: 1
   :widths: 34 34 12 20

   * - Startpoint
     - Endpoint
     - Slack (ps)
     - Through
   * - ``u_bmu.g_lane[5].u_lane/o_apr_rd_valid[1]``
     - ``u_bmu.g_lane[4].u_lane/i_apr_rd_ready[0]``
     - +93.6
     - ``u_llr``
   * - ``u_bmu.g_lane[4].u_lane/o_apr_rd_valid[1]``
     - ``u_llr/i_apr_rd_valid[9]``
     - +233.8
     -
   * - ``u_sync/o_seq[21]``
     - ``u_frontend/i_seq[21]``
     - +306.8
     -

The first path is the LLR unit's failing path seen from the top. The BMU
lanes launch the a-priori request sooner and capture the ready with less
logic than the two 375 ps budgets assume, so the whole path meets timing
although the unit alone does not. The sync unit's data flag into the front end failed by
122.1 ps before the flag came from a flop.

Worst paths
-----------

The worst setup path of each unit at the slow corner, with its depth in
cells. The scheduler and the LLR unit fail.

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - Unit
     - Slack (ps)
     - Depth
     - Path
   * - ``sbr_llr``
     - -76.8
     - 28
     - ``i_apr_rd_word[231]`` to ``o_apr_rd_ready[13]``
   * - ``sbr_scheduler``
     - -37.2
     - 38
     - ``g_slot[0].g_kind[0].u_tiler/o_core_first[5]`` to ``g_slot[0].g_kind[1].u_tiler/o_issued[9]``
   * - ``sbr_frontend_lane``
     - +141.5
     - 30
     - ``i_dc_shift[1]`` to ``dc_acc_r[0]``
   * - ``sbr_defect``
     - +518.0
     - 30
     - ``pre_margin_r[2]`` to ``u_erase_span/remaining_r[0]``
   * - ``sbr_axi``
     - +550.8
     - 23
     - ``i_stream_start`` to ``u_buffer/read_b_r[17]``
   * - ``sbr_timing``
     - +558.2
     - 20
     - ``i_zone[3111]`` to ``ideal_table_r[6][9]``
   * - ``sbr_bmu_lane``
     - +585.0
     - 13
     - ``i_sector_cfg[669]`` to ``o_nbr_rd_valid[0]``
   * - ``sbr_regs``
     - +680.3
     - 7
     - ``i_penable`` to ``u_prep/u_zone_ram/g_macro.g_row[0].g_col[0].g_256x32.u_ram/addr_in[0]``
   * - ``sbr_sync``
     - +716.9
     - 9
     - ``i_ctrl[73]`` to ``o_cmd_pop``
   * - ``sbr_sample_buffer``
     - +734.5
     - 16
     - ``u_write/o_word_slot[0]`` to ``o_overflow``

The scheduler's path runs from the window generator of one kind through the
generator's compare chain (490 ps), the issue stage's ready, pick and grant
(997 ps) and the other generator's issued count (301 ps). It met timing with
+37.2 ps before the retry policy was added.

The LLR unit's path is combinational from the a-priori read word to its
ready, through the a-priori ring's header compare and grant (1,202 ps between
the two 375 ps port budgets). It met timing with +10.6 ps before the retry
field was added to the a-priori sideband. The AXI side drives the word and
takes the ready, so the path also crosses units at the top. Both paths have
gone to their designer with the places where they can be cut.

The negative hold slacks are input ports that reach a flip-flop directly or
through a single cell, with a minimum input delay of zero.

Not run
-------

* The units missing from the table above, on the RTL of ``73fa998``.
* Every unit on the RTL merged after ``73fa998``: the soft mark search in
  the sync unit, the equalizer's variance seed, the capture change, the zone
  fields of the soft search and the scheduler's and LLR unit's later
  changes. The zone and status record types grew again with them, so every
  unit with a zone or status port needs a new run for the top-level timing.

No layout has been run on the full-size design. Wires, the clock tree and
the reset tree are therefore not in these figures. The layout of single
units is described below.

Layout
------

We lay out single units with the stock OpenROAD flow on ASAP7 (``make
pnr``), from placement to detailed routing and extraction. One layout of
about 30,000 cells routes in an hour on our machines, and 60,000 cells need
18 GB, so the block is never laid out whole. A unit is laid out whole when it
is under about 40,000 cells. The SOVA engine is over that even at the
reduced size of ``SBR_SMALL``, where it still has 112 reliability updates of
about 1,270 cells each, so it is laid out with ``SBR_LAYOUT`` defined on top
of ``SBR_SMALL``. That sets ``PATH_DEPTH`` to 8 and ``REL_DEPTH`` to 2, which
leaves one reliability update per state and a shorter frozen-column ring in
the same RTL, 41,890 cells after synthesis. The
two-stage ACS with its 11-bit metric loop, the reliability update and the
best-state tree are those of the full-size engine, so its critical paths are
all there, and the ring still sits in register-file macros. ``SBR_LAYOUT`` is
for this layout only and is never simulated.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Unit
     - Size
     - Note
   * - ``sbr_sova_engine``
     - ``SBR_SMALL`` and ``SBR_LAYOUT``
     - One reliability update per state, 8 ``fakeregfile_32x46`` macros
   * - ``sbr_bmu_lane``
     - full size
     - One whole lane of the ten
   * - ``sbr_defect``
     - full size
     - Whole, at 20 % utilization because its 3,694 port bits need the die edge
   * - ``sbr_timing``, ``sbr_frontend_lane``, ``sbr_regs``, ``sbr_axi``
     - full size
     - Whole

The equalizer, sample buffer, scheduler, LLR unit, sync unit and the top are
over the limit at full size and are not laid out. Their reduced sizes have
not been synthesized.

Running the layout
------------------

``make pnr`` needs ``FLOW_HOME`` and lays out the units of ``PNR_UNITS`` in
``syn/pnr.mk`` one after another, in the order of the table, and then prints
the sign-off table of ``make pnr-report``. A unit alone is run with ``make
pnr-unit UNIT=<module>``. Only one layout should run at a time on a shared
machine, because of its memory. Each unit works in ``build/pnr/<module>/``,
with four threads (``PNR_CORES``). Every unit reads the same flow
configuration (``syn/pnr_config.mk``) and the same constraints
(``syn/pnr.sdc``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``syn/pnr.mk``
     - Unit list, sizes and file lists, the targets
   * - ``syn/pnr_config.mk``
     - Flow configuration, on top of that of ``make synth-unit``
   * - ``syn/pnr.sdc``
     - Clock, port delays and uncertainty
   * - ``syn/pnr_floorplan_pre.tcl``, ``syn/pnr_floorplan_post.tcl``
     - The reset's exception during the floorplan
   * - ``syn/pnr_signoff.tcl``
     - Timing of the routed unit with extracted parasitics, cell and net counts
   * - ``syn/pnr_report.py``
     - Sign-off table, fails on any violation or missing figure

The clock is 1,876 ps with 20 ps of uncertainty. Every input and output,
the reset included, has a maximum delay of a quarter of the period (469 ps)
and a minimum delay of 20 ps. These delays refer to a virtual clock
(``io_clock``) with a latency of 300 ps, which stands for the clock tree in
front of a neighboring unit's flip-flops. Against the ideal clock, every input
flip-flop of the engine failed hold by its whole insertion delay after clock
tree synthesis (-329 ps), which was more than the hold repair could buffer.
The 300 ps is an assumption that the block-level layout has to confirm.

The flow's floorplan repairs setup before anything is placed, when the reset
is still one unbuffered net to every flip-flop. The reset is therefore given a
false path for that step only, and the exception is removed before the
floorplan writes its constraints. From placement on, the reset tree is built
and timed like any other input.

After the flow, ``syn/pnr_signoff.tcl`` loads the final database with the
parasitics that OpenRCX extracted, propagates the clocks and reports the
worst setup and hold slack at the slow corner (``WC``) and the fast corner
(``BC``). It also counts the signal nets with two or more pins and those of
them that carry a routed wire. The report reads these figures and the
router's final violation list (``5_route_drc.rpt``), and a unit passes only
with every net routed, no DRC violation, and no negative setup or hold slack
at either corner. A missing file or figure is a failure.

Layout results
--------------

The runs below were made on the shared machine at a load of 30 to 60, so
their times are long. No unit has passed sign-off yet.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Result
   * - ``sbr_sova_engine``
     - 42,999 standard cells and 8 macros placed at 45 % utilization. After
       detailed placement the worst setup slack at the slow corner was
       +36.0 ps, from ``u_acs.o_ctx`` to a frozen-ring macro (``make pnr-unit
       UNIT=sbr_sova_engine``, flow metrics). Clock tree synthesis then
       stopped on hold at the inputs, with port delays still against the
       ideal clock. It has not been rerun with the virtual I/O clock.
   * - ``sbr_defect``
     - 12,085 cells after synthesis, 15,081 after clock tree synthesis with
       2,065 hold buffers. After clock tree synthesis the worst setup slack
       was +184.8 ps at the slow corner and the worst hold slack +0.01 ps at
       the fast corner, from ``i_clear`` (``make pnr-unit UNIT=sbr_defect``,
       flow reports). After global routing, with parasitics estimated from
       the global routes, setup was +121.5 ps and hold +14.4 ps, the worst of
       both corners. Detailed routing was still running at the deadline and
       was stopped, so the unit has no routed or extracted figures.

Gate-level netlist
------------------

``make gate`` runs the synthesized reduced top (``SBR_SMALL``), which the
flow's Yosys maps to ASAP7 cells with every module kept, so that a module
repeated many times is mapped only once. The netlist goes to ``build/gate/``
and is never committed. Two runs use it.

``make gate-reset`` simulates the netlist in Icarus on the platform's cell
models, whose flip-flops and clock-gate latches are UDPs and start at X. The
RAM macros use the project's models in ``dv/macros/``. The testbench
(``dv/gate/tb_gate_reset.sv``) holds every input at zero, asserts the reset
for 16 cycles and then checks for 200 cycles that every control output is
known: the APB ready and error, the LLR stream's valid, the a-priori stream's
ready, the five AXI valids and readies, the interrupt and the AFE phase and
frequency codes. It also reports in how many cycles a data output still holds
an X, which is allowed.

``make gate-test`` builds the top-level testbench in Verilator with the
netlist in place of the RTL (``dv/gate/test_gate.py``). Verilator takes no
UDPs, so the platform's own Verilator flip-flop models (``dff.v``) are used,
with the combinational cell models stripped of their UDP tables and the
clock gate and RAM models of ``dv/macros/``. ``SBR_GATE`` leaves out the
testbench's trace of internal signals. The test runs the script of
``test_top_onetrack_noisy_bitexact`` at 24 dB, two 512-bit one-track sectors,
and compares every LLR beat, AFE code and status word with the model.

Neither run has been made, because the netlist of the reduced top has not
been made yet. Its synthesis (``make gate-netlist``) was killed with signal
9 after 70 minutes in Yosys's coarse and fine passes, before it wrote a
netlist. It had used 750 s of CPU and 3.9 GB at its peak, on a machine at a
load of about 50 with little free memory. The Icarus
setup with the platform's cell models and the macro models was tried on the
engine's layout netlist with a small testbench of the same kind, and the
engine's output valid was known in every one of 200 cycles after reset.
