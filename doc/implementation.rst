Implementation
==============

The full-size design is synthesized on ASAP7 and timed at 533 MHz (a period
of 1,876 ps) with ``make synth``. The block is expected to be about two
million cells, far more than one Yosys run or one timing run fits on the
shared machines, so the flow works unit by unit. Every distinct unit is synthesized once with the
stock OpenROAD flow, timed alone against port budgets and turned into a
timing model. The top level is then synthesized with its units as boxes and
timed through those models, which checks the paths that cross from one unit
into another.

Running it
----------

``make synth`` needs ``FLOW_HOME`` set to the OpenROAD flow directory. It runs
the units one after another, in the order of ``SYNTH_UNITS`` in
``syn/synth.mk``, and ends with the table of ``make synth-report``. The
report fails when a unit is missing, when a unit fails setup, or when a unit
was timed with a box that has no model. A unit can
be rerun alone with ``make synth-<module>`` (for example ``make
synth-sbr_axi``) and its timing alone with ``make synth-timing-<module>``.
A unit synthesized elsewhere, for example by its designer with ``make
synth-unit``, is brought in with ``make synth-import-<module>
SYNTH_NETLIST=<netlist>``, which times it and writes its models. The report
marks such a unit as imported and leaves it out of the run time. A
unit with boxes needs the timing models of its boxes, so ``sbr_bmu`` runs
after ``sbr_bmu_lane`` and ``sbr_top`` runs last. The work goes to
``build/synth/<module>/``, and the timing models and unit summaries to
``build/synth/models/``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``syn/synth.mk``
     - Unit list and order, boxes and keep threshold per unit, the targets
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

The units are the modules that ``sbr_top`` instantiates. A box is synthesized
once however many instances it has, and two units are split into boxes for
that reason.

* ``sbr_bmu`` is synthesized with its ten ``sbr_bmu_lane`` instances as boxes,
  and the lane is synthesized on its own.
* ``sbr_top`` is synthesized with every unit as a box, so its own netlist is
  only the glue between units. Its ten ``sbr_sova_engine`` instances share
  one engine run.

Inside a unit, the flow keeps the hierarchy of every submodule above 1,000
NAND2 equivalents (the platform default), so ABC maps one submodule at a time
and the memory of a run stays small. The engine uses a threshold of 200, so
every one of its 240 copies of ``sbr_sova_rel_update`` is kept whole.
Flattened into the path memory, they would make one ABC job of several
hundred thousand cells. Note that the slang front end gives every instance
its own module, so a kept submodule is still mapped once per instance.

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

The figures below were measured with ``make synth`` (one ``make
synth-<module>`` run per unit, full size). Cells are standard cells and
exclude the RAM macros, which are counted apart. Setup slack is the worst at
the slow corner and hold slack the worst at the fast corner, both before
placement. The run time is synthesis and timing of the unit on the shared
machine, which was heavily loaded, so it is an upper figure.

.. list-table::
   :header-rows: 1
   :widths: 22 10 13 9 14 14 10 8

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
     - 24,985
     - 8
     - +861.8
     - -18.7
     - 0
     - 157
   * - ``sbr_axi``
     - 1
     - 30,775
     - 36
     - -499.8
     - -7.9
     - 40
     - 779
   * - ``sbr_frontend``
     - 1
     - 66,771
     - 0
     - +238.6
     - +1.1
     - 0
     - 706
   * - ``sbr_timing``
     - 1
     - 17,628
     - 0
     - +558.2
     - +1.1
     - 0
     - 243
   * - ``sbr_sync``
     - 1
     - 55,483
     - 0
     - +809.5
     - +1.1
     - 0
     - 323
   * - ``sbr_equalizer``
     - 1
     - 364,619
     - 0
     - +165.3
     - +1.1
     - 0
     - 4,812
   * - ``sbr_sample_buffer``
     - 1
     - 194,641
     - 280
     - +734.5
     - +6.1
     - 0
     - 886
   * - ``sbr_scheduler``
     - 1
     - 68,078
     - 145
     - -5,758.5
     - +3.0
     - 3,488
     - 446
   * - ``sbr_llr``
     - 1
     - 273,337
     - 44
     - -256.5
     - -7.9
     - 29
     - 1,768

The units above add up to 1,096,317 standard cells and 513 macros, in
2 hours 49 minutes of run time.

Three units fail setup, and all are reported to their owners as RTL fixes
(pipelining), with the clock left at 533 MHz.

* ``sbr_axi``: from the burst queue read side through the slot selects of
  ``beats_r`` and ``len_r``, the subtract of ``beat_data_left`` and the
  compare into ``error_count_r`` (19 cells, one of them an AOI21x1 driving 41
  loads). This run is of the RTL before the fix to the burst head, which has
  since been made in ``sbr_axi`` and has not been rerun here.
* ``sbr_llr``: from the a-priori read request ``i_apr_rd_word`` through the
  request compare and grant of ``u_apr`` into ``grant_addr_r`` (36 cells,
  1,738 ps of logic after the 375 ps input budget).

* ``sbr_scheduler``: from the lane arbiter of ``u_decisions`` into the
  decision store. The logic is short (460 ps), but one INVx1 drives the
  enable of all 145 macros of the store (148 loads, 4,652 ps), because the
  RAM wrapper is kept as its own module and ABC never buffers its port. Layout
  would buffer this net, yet a path that fans out to 145 macros in one cycle
  needs a register near the macros, so it is counted as a failure.

The worst paths of the other units have at least 165 ps to spare. The worst
of them is in the equalizer, from the zone coefficients ``i_zone`` into the
noise variance accumulator of track 0 (28 cells). The negative hold slacks
are input ports that reach a flip-flop directly or through a single cell, with
a minimum input delay of zero.

Not run
-------

These parts of ``make synth`` have not run on the current RTL, because the
run was stopped for time and for the memory of the shared machine:

* ``sbr_defect``, ``sbr_bmu_lane`` and ``sbr_bmu``.
* ``sbr_sova_engine``. Its full-size figure comes from the engine's own
  ``make synth-unit`` run and is not repeated here.
* ``sbr_top``, so the paths between units have not been timed through the
  models, and no block total (cells times instances) has been measured. The
  steps that read the models (``sbr_bmu`` and ``sbr_top``) have not been
  exercised at all yet. The
  engine and BMU lane, ten instances each, are most of the block.
* ``sbr_regs`` and ``sbr_axi`` were run on older RTL, before the capture
  changes and the ``sbr_axi`` fix, and with the unit flattened whole.
* ``sbr_llr`` was run before the a-priori grant was changed to select an
  address formed ahead of the grant, the fix for its failing path.

No layout has been run on the full-size design. Wires, the clock tree and
the reset tree are therefore not in these figures.
