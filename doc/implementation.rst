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

These two are flattened, because they are only glue and the keep pass of the
flow needs a size for every box. Their netlists give each box instance the
box's local parameters, which OpenSTA cannot read, so the timing script
drops them from a copy. The RTL overrides no parameter of a box, and it must
not, because a box is synthesized once with its defaults.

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

The figures below were measured with ``make synth`` on the full-size design,
one ``make synth-<module>`` run per unit. Cells are standard cells and exclude
the RAM macros, which are counted apart. Setup slack is the worst at the slow
corner and hold slack the worst at the fast corner, both before placement.
The run time is synthesis and timing of the unit on the shared machine. Every
unit in this table was run on the RTL of the current design, except the
engine (see below).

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
     - 26,621
     - 8
     - +698.3
     - -8.0
     - 0
     - 127
   * - ``sbr_axi``
     - 1
     - 36,796
     - 40
     - +550.8
     - -7.9
     - 0
     - 187
   * - ``sbr_timing``
     - 1
     - 17,628
     - 0
     - +558.2
     - +1.1
     - 0
     - 136
   * - ``sbr_sync``
     - 1
     - 55,196
     - 0
     - +835.1
     - +1.1
     - 0
     - 217
   * - ``sbr_defect``
     - 1
     - 14,502
     - 0
     - +518.0
     - +1.1
     - 0
     - 120
   * - ``sbr_sample_buffer``
     - 1
     - 194,641
     - 280
     - +734.5
     - +6.1
     - 0
     - 641
   * - ``sbr_bmu_lane``
     - 10
     - 44,166
     - 0
     - +558.6
     - +4.7
     - 0
     - 353
   * - ``sbr_bmu``
     - 1
     - 0
     - 0
     - +558.6
     - +4.7
     - 0
     - see below
   * - ``sbr_sova_engine``
     - 10
     - 346,758
     - 8
     - -213.6
     - +15.6
     - 16
     - imported
   * - ``sbr_frontend``
     - 1
     - 68,263
     - 0
     - +34.2
     - -1.9
     - 0
     - imported

``sbr_bmu`` has no cells of its own once its ten lanes are boxes, because it
only wires the lanes to its ports. Its worst path is the lane's own input to
output path (``i_sector_cfg`` to ``o_buf_rd_valid``), seen through the lane
model. Its synthesis takes seconds, but timing it and writing its models took
16 minutes, because every lane model is large.

The engine row is not a ``make synth`` run. It is the netlist of the engine
designer's ``make synth-unit`` run, brought in with ``make
synth-import-sbr_sova_engine`` and timed here. That netlist is of the engine
RTL just before the frozen-column RAM addresses were registered, and all 16
failing endpoints are that RAM's read address (from ``u_acs.o_ctx`` through
26 cells). The registered addresses remove this path in the current RTL, which
has not been synthesized.

Block total
-----------

The units measured above add up to 4,322,887 standard cells and 408 macros
(cells times instances, the engine and the front end from imported
netlists). The ten engines are 3,467,580 of those cells and the ten BMU lanes
441,660. Three units are missing from the total, so it is a lower figure.
With their figures from the earlier runs below (706,034 cells) it comes to
about 5.0 million cells. The run time of the units run here is 1,781 s (30 minutes).

The top has no cells of its own either. It was timed with ``make
synth-timing-sbr_top`` through the models of nine of its units: ``sbr_regs``,
``sbr_axi``, ``sbr_timing``, ``sbr_sync``, ``sbr_defect``,
``sbr_sample_buffer``, ``sbr_bmu``, the ten engines and the front end. The
front end model is from its designer's ``make synth-unit`` netlist of the
current RTL (68,263 cells, +34.2 ps), brought in with ``make
synth-import-sbr_frontend``. One path between units fails setup.

.. list-table::
   :header-rows: 1
   :widths: 30 30 14 26

   * - Startpoint
     - Endpoint
     - Slack (ps)
     - Split
   * - ``u_sync/o_seq[21]``
     - ``u_frontend/i_seq[21]``
     - -122.1
     - 553.5 ps in the sync unit, 1,444.6 ps in the front end
   * - ``u_sync/o_zone[3312]``
     - ``u_frontend/i_zone[3312]``
     - +319.5
     -
   * - ``u_axi/o_nbr_written[55]``
     - ``u_bmu/i_nbr_written[55]``
     - +647.2
     -

Each of the two units meets its own 375 ps port budget, but together they
need 1,998 ps, which is what this check is for. The equalizer, the scheduler
and the LLR unit have no models yet, so they are black boxes at the top and
the paths into and out of them are not timed.

Worst paths
-----------

The worst setup path of each unit at the slow corner, with its depth in
cells. Only the engine fails.

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - Unit
     - Slack (ps)
     - Depth
     - Path
   * - ``sbr_sova_engine``
     - -213.6
     - 26
     - ``u_acs.o_ctx`` to the frozen-column RAM ``raddr_in[3]``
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
     - ``i_zone[3098]`` to ``ideal_table_r[6][9]``
   * - ``sbr_bmu_lane``
     - +558.6
     - 13
     - ``i_sector_cfg[652]`` to ``o_buf_rd_valid[0]``
   * - ``sbr_regs``
     - +698.3
     - 9
     - ``i_paddr[14]`` to the zone RAM ``addr_in[0]``
   * - ``sbr_sample_buffer``
     - +734.5
     - 16
     - ``u_write/o_word_slot[0]`` to ``o_overflow``
   * - ``sbr_sync``
     - +835.1
     - 7
     - ``i_ctrl[73]`` to ``o_cmd_pop``

The negative hold slacks are input ports that reach a flip-flop directly or
through a single cell, with a minimum input delay of zero.

Earlier runs
------------

These units were not run again on the current RTL. Their figures are from
``make synth`` on older RTL. The scheduler (banked decision store) and the
LLR unit (a-priori ring release) have changed since.

.. list-table::
   :header-rows: 1
   :widths: 24 14 10 16 16 20

   * - Unit
     - Cells
     - Macros
     - Setup WNS (ps)
     - Hold WNS (ps)
     - Failing endpoints
   * - ``sbr_equalizer``
     - 364,619
     - 0
     - +165.3
     - +1.1
     - 0
   * - ``sbr_scheduler``
     - 68,078
     - 145
     - -5,758.5
     - +3.0
     - 3,488
   * - ``sbr_llr``
     - 273,337
     - 44
     - -256.5
     - -7.9
     - 29

The scheduler and LLR failures were reported to their designer, and both
units have been reworked for them. Their reruns are not in this table.

Not run
-------

* ``sbr_frontend`` in ``make synth`` (its model comes from an imported
  netlist), and ``sbr_equalizer``, ``sbr_scheduler`` and ``sbr_llr`` on the
  current RTL. The synthesis lock of the shared machine was taken by
  other runs for most of the time available, and the equalizer alone takes
  about 80 minutes.
* ``sbr_sova_engine`` on the current RTL, in ``make synth`` or otherwise.
* The paths from and into the equalizer, the scheduler and the LLR unit are
  not timed at the top, because they have no models.

No layout has been run on the full-size design. Wires, the clock tree and
the reset tree are therefore not in these figures.
