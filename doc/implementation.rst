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

``make synth`` needs ``FLOW_HOME`` set to the OpenROAD flow directory. It
runs the units side by side, ``SYNTH_JOBS`` at a time (4 by default), prints
its wall time and ends with the table of ``make synth-report``. The engine
and the equalizer are started first because they take longest, and the short
units share the other jobs. A unit is timed in the same job right after its
netlist, so the models come in as early as they can. The front end starts
once its lanes have their models, and the top starts last and is timed
through the models of every unit.

Every unit records a digest of the RTL it read. The digest covers the file of
the unit's module and, transitively, every file that declares a module or
package the unit names, together with the unit's boxes and whether it is
mapped flat. A rerun of ``make synth`` therefore synthesizes only the units
whose digest has changed, and times a unit again only when its netlist, the
netlist of one of its boxes or the timing set-up has changed. For example,
after a change to ``rtl/sbr_llr_apr.sv`` it synthesizes and times
``sbr_llr`` and the top, and takes every other unit as it is.
``SYNTH_FORCE=1`` redoes every step.

The report computes each unit's digest again from the checkout and fails
when a unit is missing, when its summary lacks a field or a worst path, when a
unit was synthesized from other RTL, when a unit was timed through a model of
other RTL or with a box that has no model, or when a unit fails setup. Hold
slack before placement is reported and does not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - What it does
   * - ``make synth``
     - Every unit that is not current, then the report
   * - ``make synth SYNTH_JOBS=6``
     - The same with six units at a time
   * - ``make -f syn/synth.mk synth-sbr_axi``
     - One unit, after its boxes, skipped where current
   * - ``make -f syn/synth.mk synth-timing-sbr_top``
     - Timing of a netlist against the models there are so far, for example
       the top during a long run
   * - ``make -f syn/synth.mk synth-import-sbr_llr SYNTH_NETLIST=<netlist> SYNTH_SOURCE_ROOT=<checkout>``
     - Times a netlist made elsewhere, for example by ``make synth-unit``,
       with the digest of the checkout it was made from. The report marks it
       as imported and leaves it out of the run time
   * - ``make -f syn/synth.mk synth-adopt-sbr_llr SYNTH_FROM=<work folder> SYNTH_SOURCE_ROOT=<checkout>``
     - Takes a unit's netlist, summary and models from another ``make synth``
       run of a clean checkout whose timing set-up is the same as this one's
   * - ``make -f syn/synth.mk synth-report``
     - The table alone

The work goes to ``build/synth/<module>/``, and the timing models and unit
summaries to ``build/synth/models/``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``syn/synth.mk``
     - Unit list and order, boxes and flat units, the targets
   * - ``syn/synth_digest.py``
     - Digest of the RTL files a unit reads
   * - ``syn/synth_config.mk``
     - Flow configuration of ``make synth-unit`` with the boxes and the kept
       hierarchy added
   * - ``syn/synth_unit.sdc``
     - The constraints of ``make synth-unit`` plus the reset exception
   * - ``syn/synth_timing.tcl``
     - OpenSTA script: both corners, cell count, worst paths, timing models
   * - ``syn/synth_report.tcl``
     - Table of all units, the block total and the checks above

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
  than its synthesis, in a ``make synth`` run on earlier RTL.
* ``sbr_frontend`` is synthesized with its three ``sbr_frontend_lane``
  instances as boxes. In a ``make synth`` run on earlier RTL the lane took
  217 s and the front end around it 44 s, where the whole front end had
  taken about 700 s.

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
context select in front of it. We tried the update as a box in ``make synth``
on earlier RTL. The engine then failed setup by 335.8 ps on the loop from the
context register through the update into the path memory, where the flat
netlist of the same RTL met timing with +347.2 ps. Boxing the LLR lanes was
tried as well, on the same earlier RTL, and dropped, because it saved no time
and the flattened a-priori ring around them lost 68 ps.

ABC maps a kept submodule alone and takes every input of it as arriving at
the clock edge. A signal that arrives late from another submodule can
therefore end up at the start of a long chain. The scheduler's window
generator did this with the issue pick, which it folded into the start of its
count's carry chain, and in ``make synth`` on earlier RTL the scheduler
failed by 2.7 ps until the count's successor was taken from the count every
cycle instead of under the issue.
Where a late signal enters a kept submodule, we keep it out of arithmetic in
the RTL and let it select only.

The flow's ``SYNTH_ARGS = -noabc`` leaves out the generic ABC pass inside
Yosys' ``synth``, but the mapping onto ASAP7 cells is ABC as well, and it runs
on one thread for each unit. The flat engine is the largest single mapping,
so it sets the length of the run, and the units are run side by side to fit
the rest around it.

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

The synthesis figures of every unit, from ``make synth`` on the previous
release's RTL and from ``make synth-unit`` on the units that this release
changed, are in the tables of :doc:`results`. The sections below add the
timing of the top level, the worst path of each unit and where the engine's
cells go.

Top level
---------

The top has no cells of its own. It is timed through the models of all twelve
units, the ten engines and the equalizer included, and every path between
them meets timing. The worst path (+213.9 ps) runs from the sync unit's
sequencer flags (``u_sync/o_seq[21]``) into the front end's AGC gating,
the path that failed by 122.1 ps before the flag came from a flop.

Worst paths
-----------

The worst setup path of each unit at the slow corner, with its depth in
cells. Every unit meets timing. The paths of the LLR unit, the timing unit
and the front-end lane are not in the table, because they were not recorded
in the run that gave their slacks. The front-end lane's worst path runs from
the AGC's tracking select into ``gain_acc_r``.

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 30 30

   * - Unit
     - Slack (ps)
     - Depth
     - Startpoint
     - Endpoint
   * - ``sbr_sova_engine``
     - +347.2
     - 31
     - ``u_acs.o_ctx``
     - ``u_path.u_frozen ... u_ram/wdata_in[26]``
   * - ``sbr_equalizer``
     - +186.0
     - 30
     - ``i_zone[3294]``
     - ``g_track[2].u_track/o_var_acc[30]``
   * - ``sbr_sample_buffer``
     - +743.7
     - 7
     - ``u_banks/bank_we_r[2]``
     - ``u_banks/resp_bank_r[2]``
   * - ``sbr_scheduler``
     - +109.3
     - 36
     - ``g_slot[3].g_kind[1].u_tiler/o_issued[5]``
     - ``u_issue/ready_r[7]``
   * - ``sbr_bmu_lane``
     - +585.0
     - 13
     - ``i_sector_cfg[669]``
     - ``o_nbr_rd_valid[0]``
   * - ``sbr_sync``
     - +461.9
     - 22
     - ``i_eq_sample[1]``
     - ``u_soft/product_r[244]``
   * - ``sbr_axi``
     - +635.3
     - 21
     - ``i_stream_start``
     - ``u_buffer/read_b_r[75]``
   * - ``sbr_regs``
     - +689.0
     - 8
     - ``i_penable``
     - ``u_prep/u_zone_ram ... u_ram/addr_in[0]``
   * - ``sbr_defect``
     - +510.5
     - 31
     - ``pre_margin_r[2]``
     - ``u_erase_span/remaining_r[0]``

In ``make synth-unit`` at full size, on the RTL with the skid, the LLR unit
has +247.7 ps from ``i_apr_rd_word[75]`` into the grant's address register
``grant_addr_r`` (see :doc:`llr`).

Engine cells
------------

Most of the engine is its reliability update. One ``sbr_sova_rel_update``
mapped alone (``make -f syn/synth.mk synth-netlist-sbr_sova_rel_update``, on
earlier RTL) is 1,209 cells, so the 240 copies in the full-size engine
account for about 290,000 of its 331,881 cells (``make synth``, previous
release's RTL). The other 42,000 or so are the register-exchange path memory
and pipeline flip-flops, the two-stage ACS, the context selects and the
best-state search, while the frozen columns are held in eight
``fakeregfile_32x46`` macros.

Reruns
------

A later change reruns only the units whose digest it changes. A change to
``rtl/sbr_pkg.sv`` makes every unit stale, and ``sbr_top`` reads every file.
The command below takes every unit that is still current from the work folder
of another run and synthesizes the rest.

.. code-block:: sh

   make synth SYNTH_FROM=<work folder of another run>

No layout has been run on the full-size design. Wires, the clock tree and
the reset tree are therefore not in these figures. The layout of single
units is described below.

Layout
------

We lay out single units with the stock OpenROAD flow on ASAP7 (``make
pnr``), from placement to detailed routing and extraction. One layout of
about 30,000 cells routes in an hour on our machines, and 60,000 cells need
18 GB, so the block is never laid out whole. A unit is laid out whole when it
is under about 40,000 cells. The SOVA engine, scheduler, LLR unit and one
equalizer track are over that even at the reduced size of ``SBR_SMALL``, so
they are laid out with ``SBR_LAYOUT`` defined on top of it. That define
selects a layout set of sizes in ``sbr_pkg`` for the same RTL. Each size of
the set removes copies of a repeated structure or moves a store out of
flip-flops, and leaves the paths that set the unit's timing as they are.
``SBR_LAYOUT`` is for layout only and is never simulated. ``SBR_SMALL`` is a
reduced configuration for simulation, proofs and layout, and the stated
targets are for the full size.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14 48

   * - Parameter
     - ``SBR_SMALL``
     - Layout set
     - Unit it is set for
   * - ``PATH_DEPTH``, ``REL_DEPTH``
     - 16, 8
     - 8, 2
     - SOVA engine
   * - ``WIN_CORE``
     - 96
     - 480
     - Scheduler (the full-size window core)
   * - ``MAX_DATA_STEPS``
     - 36,864
     - 9,216
     - Scheduler
   * - ``APR_RING_WORDS``
     - 64
     - 256
     - LLR unit
   * - ``NUM_ENGINES``
     - 2
     - 1 (``SBR_LAYOUT_LLR``)
     - LLR unit
   * - ``FIR_TAPS``
     - 3
     - 1
     - Equalizer track

The cell counts below are from ``make synth-unit UNIT=<module> FILELIST=<file
list> SMALL=1``, with ``LAYOUT=1`` for the layout set and, for the LLR unit,
``DEFINES="-D SBR_LAYOUT_LLR"``. The slack is the worst setup slack at the
slow corner of the same run. The split by module below is from a second run
with the hierarchy kept (``HIER=1``), whose totals differ by about 1 %.

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 16 28

   * - Module
     - ``SBR_SMALL``
     - Layout set
     - Setup slack
     - Macros of the layout set
   * - ``sbr_scheduler``
     - 84,141
     - 32,593
     - +349.9 ps
     - 37 ``fakeram7_64x21``
   * - ``sbr_llr``
     - 85,514
     - 28,637
     - +445.8 ps
     - 12 ``fakeregfile_128x64``, 1 ``fakeregfile_32x46``
   * - ``sbr_equalizer_track``
     - 57,496
     - 27,699
     - +407.4 ps
     - none

Macro inputs
~~~~~~~~~~~~

Every RAM macro's address, data, write-enable and chip-enable pins are
driven straight from flip-flops, so no macro input depends on a port or on
deep logic and the macro's setup and hold times meet a short, known path.
The one exception is a RAM tiled from more than one row of macros, where
the wrapper ANDs the registered enable with a compare of the registered high
address bits to pick the row. The table lists the 606 macros of the full
size by instance.

.. list-table::
   :header-rows: 1
   :widths: 18 30 16 36

   * - Unit
     - Instance
     - Macros
     - Flip-flops on the pins
   * - ``sbr_regs``
     - ``u_prep.u_zone_ram``
     - 8 ``fakeram7_256x32``
     - ``ram_enable_r``, ``ram_write_r``, ``ram_addr_r``, ``ram_wdata_r``
   * - ``sbr_axi``
     - ``u_buffer.g_bank[0..3].u_ram``
     - 36 ``fakeregfile_128x64``
     - ``write_valid_r``, ``write_addr_r``, ``write_error_r`` with
       ``write_data_r``, ``read_enable_r``, ``read_b_r``
   * - ``sbr_axi``
     - ``u_capture.u_ring``
     - 2 ``fakeregfile_64x64``
     - ``ring_addr_r``, ``ring_read_addr_r``, ``source_word_r``, both
       enables tied high
   * - ``sbr_axi``
     - ``u_capture.u_write.u_fifo.u_ram``
     - 2 ``fakeregfile_64x64``
     - ``beat_push_r``, ``write_addr_r``, ``beat_r``, ``read_enable_r``,
       ``read_addr_r``
   * - ``sbr_sample_buffer``
     - ``u_banks.g_bank[0..3].u_ram``
     - 280 ``fakeram7_256x32``
     - ``bank_en_r``, ``bank_we_r``, ``bank_addr_r``, ``wdata_r``
   * - ``sbr_scheduler``
     - ``u_decisions.g_bank[0..8].u_ram``
     - 144 ``fakeram7_64x21``
     - ``bank_en_r``, ``bank_we_r``, ``bank_addr_r``, ``bank_wdata_r``
   * - ``sbr_llr``
     - ``g_lane[0..9].u_lane.u_side``
     - 10 ``fakeregfile_128x64``
     - ``side_write_r``, ``side_write_addr_r``, ``side_write_data_r``,
       ``side_read_r``, ``side_read_addr_r``
   * - ``sbr_llr``
     - ``u_retire.u_store``
     - 28 ``fakeregfile_128x64``
     - ``write_r``, ``write_addr_r``, ``write_word_r``, ``busy_r``,
       ``read_addr_r``
   * - ``sbr_llr``
     - ``u_apr.g_bank[0..1].u_bank``
     - 16 ``fakeregfile_128x64``
     - ``bank_write_r``, ``write_row_r``, ``write_data_r``, ``grant_r``,
       ``grant_even_row_r`` or ``grant_addr_r``
   * - ``sbr_sova_engine`` (each of ten)
     - ``u_path.u_frozen``
     - 8 ``fakeregfile_32x46``
     - ``ring_we_r``, ``ring_waddr_r``, ``ring_wdata_r``, the ACS's
       ``stage2_valid_r``, ``frozen_raddr_r``

The sample buffer and the scheduler already drove their macros from
flip-flops. Elsewhere a stage was added and absorbed inside the unit. The
engine writes a frozen column a cycle after its step, the register unit
hands its zone-table requests over a cycle early (a byte-masked write then
reaches the RAM in the cycle after PREADY), the neighbor buffer writes a
beat a cycle after it is kept, the capture FIFO decides its reads a cycle
ahead, and the LLR lane reads its side queue a stage earlier. The unit
chapters give the details. No port's timing changed except in one case in
the register unit, where a command taken in the second access cycle of a
byte-masked zone write is offered to the sequencer a cycle later.

SOVA engine
~~~~~~~~~~~

At ``SBR_SMALL`` the engine still has 112 reliability updates of about 1,270
cells each. ``PATH_DEPTH`` 8 and ``REL_DEPTH`` 2 leave one reliability update
per state and a shorter frozen-column ring, 41,890 cells after the layout
flow's synthesis. The two-stage ACS with its 11-bit metric loop, the
reliability update and the best-state tree are those of the full-size engine,
so its critical paths are all there, and the ring still sits in eight
``fakeregfile_32x46`` macros.

Scheduler
~~~~~~~~~

The scheduler is larger at ``SBR_SMALL`` than at full size (72,067 cells in
``make synth``), because its decision store keeps a fill count for every
lower window of a slot, and the 96-step core of the reduced size gives 384
windows a slot against 77. With the hierarchy kept, the decision store is 52,910 of the
83,059 cells, the sector table 12,949, the store's RAM wrappers 6,835, the
eight tilers 4,265 and the issue stage 4,100.

The layout set takes the full-size core of 480 steps and sectors of up to
9,216 data steps, a quarter of the longest. That leaves 20 windows a slot
(400 fill bits against 4,608) and a store of 2,328 words in three banks,
all in macros. We did not go shorter because under 2,049 words the store's
address no longer covers the 12-bit word index. The issue stage, the
retirement-slot free list, the sector table and the tilers are those of
``SBR_SMALL``. The worst path after synthesis runs from a tiler's issue count
through the issue stage's dependency check into ``ready_r``, which is also
the worst path of the full-size scheduler alone (+217.7 ps, 69,540 cells in
``make synth-unit`` without ``SMALL``).

LLR unit
~~~~~~~~

At ``SBR_SMALL`` the two a-priori ring banks are 32 by 128 bits, exactly
4,096 bits each, and the RAM wrapper only maps larger arrays to macros, so
the ring sits in flip-flops. With the hierarchy kept, on the RTL before the
read skid, the banks are 44,572 of the unit's 85,372 cells. The rest is two conversion lanes of about 7,100
cells, four a-priori response FIFOs of 2,280, the ring logic (6,723), the
retirement (6,712) and its output FIFO (3,608).

The layout set gives the ring 256 words, which puts it into
``fakeregfile_128x64`` macros as at full size and holds the 183 beats of a
three-track window range with the 480-step core. With two lanes that is
still 41,542 cells. ``SBR_LAYOUT_LLR`` then takes one engine lane, which
leaves 28,637 cells: one whole conversion lane, the retirement with its write
arbiter and sender, and the ring with two requesters and their request skids.
Its worst path after synthesis runs from ``i_sector_cfg`` into the first
register stage of the ring's release tree (+445.8 ps). Before the skid it ran
from ``i_apr_rd_word`` through the a-priori read grant to ``o_apr_rd_ready``
(28,187 cells, +118.4 ps). The scheduler's decision store has no one-lane
form (its lane index would have no bits), which is why this is a define of
its own and only the LLR unit's entry sets it.

As a check, the three parts of the two-lane layout set, before the skid,
synthesize alone to 16,883 cells (``sbr_llr_apr``), 11,267 (``sbr_llr_retire``) and 7,038
(``sbr_llr_lane``).

Equalizer track
~~~~~~~~~~~~~~~

One track (``TRACK`` 0) is 57,496 cells at three taps a reader and 43,397 at
two. Almost all of a tap is its twelve FIR products of 12 by 10 bits (four
lanes by three readers) and its three LMS gradient products, about 14,100
cells a tap. The layout set has one tap a reader, 27,699 cells. Every
product is full width, and the first stage of the sum tree still adds three
products at the full 27 bits, as every stage does at full size. The second
and third stages pass a single sum on. The worst path after synthesis runs
from ``i_window`` into a product register. Note that the LMS error and the
step size fan out to three gradient products here against 21 at full size.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Unit
     - Size
     - Note
   * - ``sbr_sova_engine``
     - Layout set
     - One reliability update per state
   * - ``sbr_bmu_lane``
     - full size
     - One whole lane of the ten
   * - ``sbr_defect``
     - full size
     - Whole, at 20 % utilization because its 3,694 port bits need the die edge
   * - ``sbr_timing``, ``sbr_frontend_lane``, ``sbr_regs``, ``sbr_axi``
     - full size
     - Whole
   * - ``sbr_sample_buffer``
     - ``SBR_SMALL``
     - 8 segments of 32 words, 45,790 cells and 88 ``fakeram7_64x21`` macros
       after synthesis, with the banks and the response pick of the full size
   * - ``sbr_sync_soft``, ``sbr_sync_seq``, ``sbr_sync_writer``, ``sbr_sync_detect``, ``sbr_fifo``
     - full size
     - The sync unit is 85,442 cells whole, so each of its modules is laid
       out whole: the soft mark search (28,961 cells after synthesis with the
       hierarchy kept), the sequencer (20,304), the writer (8,440), the
       preamble detector (4,590) and the sector start FIFO (15,875, an
       ``sbr_fifo`` of 8 entries of 365 bits, which also stands for the
       unit's smaller end-token FIFO)
   * - ``sbr_scheduler``
     - Layout set
     - 20 windows a slot and three decision-store banks
   * - ``sbr_llr``
     - Layout set and ``SBR_LAYOUT_LLR``
     - One lane, the a-priori ring in macros
   * - ``sbr_equalizer_track``
     - Layout set
     - Track 0 with one tap a reader

Running the layout
------------------

``make pnr`` needs ``FLOW_HOME`` and lays out the units of ``PNR_UNITS`` in
``syn/pnr.mk`` one after another, in the order of the table, and then prints
the sign-off table of ``make pnr-report``. A unit alone is run with ``make
pnr-unit UNIT=<module>``, and ``PNR_TARGET=floorplan`` stops it after the
floorplan, where the sign-off step that follows fails for want of a routed
database. Only one layout should run at a time on a shared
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
     - Clocks and uncertainty, port delays until CTS
   * - ``syn/pnr_floorplan_pre.tcl``, ``syn/pnr_floorplan_post.tcl``
     - The reset's exception during the floorplan
   * - ``syn/pnr_cts_post.tcl``
     - Port delays onto a flip-flop's clock pin after CTS, then the timing
       repair of CTS
   * - ``syn/pnr_signoff.tcl``
     - Timing of the routed unit with extracted parasitics, cell and net counts
   * - ``syn/pnr_clock.tcl``
     - Port delays, mean clock arrival and the reference pin, for the
       constraints, the CTS hook and sign-off
   * - ``syn/pnr_report.py``
     - Sign-off table, fails on any violation or missing figure

The clock is 1,876 ps with 20 ps of uncertainty. Every data port, the reset
included, has the delays below. They stand for the logic of the neighboring
unit on the other side of the port.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Delay
     - Inputs
     - Outputs
   * - Maximum
     - 469 ps (a quarter period)
     - 469 ps
   * - Minimum
     - 20 ps
     - 0 ps

The minimum delays count the hold uncertainty once across a port, where the
flow lays out both units. An output has no minimum delay, so its hold check
asks for data that holds until 20 ps after the clock edge. The input on the
other side may therefore take its data as changing 20 ps after the edge, and
its own check adds the uncertainty of the capturing flip-flop. The driving
unit pays for its share with a flip-flop's clock-to-Q, 47 ps at the fast
corner for the register unit's ``DFFHQx4``. Before this split both minimum
delays were 20 ps, which left the uncertainty out of the port altogether.

Until the clock tree is built the delays refer to a virtual clock
(``io_clock``) that stands for the neighbors' flip-flops, ideal like the
core clock. The neighbors hang on the same block clock tree as the unit, so
their clock is taken to arrive when the unit's own does on average. After
CTS, ``syn/pnr_cts_post.tcl`` picks the flip-flop whose clock arrival is
nearest the mean of the unit's registers at both corners, moves the port
delays onto its clock pin with ``-reference_pin`` and removes the virtual
clock. On the register unit this is the clock pin of
``u_prep.o_fetch_valid``, which the tree at CTS reaches at 265.1 ps at the
fast corner and 422.4 ps at the slow one, against means of 268 ps and
421 ps. OpenSTA times a port against the pin's propagated arrival at the
corner of each check, so the neighbor moves with the tree from corner to
corner and from the tree at CTS to the routed one. Sign-off reads the same
pin from the final constraints.

The earlier hooks gave the virtual clock a source latency instead, and a
latency is one figure for every corner. The last of them took the fast
corner's mean less 50 ps as the early latency and the slow corner's mean as
the late one. On the register unit these were 218 ps and 421 ps, so at the
slow corner an input's hold check launched 203 ps before the neighbor would,
and at the fast corner an output's hold check captured 153 ps after it. The
repair of ``make -f syn/pnr.mk pnr-unit UNIT=sbr_regs PNR_TARGET=cts`` found
5,839 endpoints under 20 ps of hold slack. We sorted them with OpenSTA on
the tree before the repair, which the flow keeps with ``CTS_SNAPSHOTS=1``.
They were all 3,765 outputs (worst -103.4 ps at the fast corner), 1,875
flip-flops behind inputs (worst -182.4 ps at the slow corner, into the
status queue) and 199 zone RAM macro pins behind their registers. With the
same port delays against each corner's own mean, no output and no input at
the slow corner was under 20 ps, and 695 flip-flops behind inputs were at
the fast corner (worst -15.7 ps). The 50 ps was there because the tree at
CTS arrives about 50 ps later than the routed one, which the reference pin
follows by itself.

OpenSTA does not remove the common clock path between the reference pin and
a capturing flip-flop. The early and late arrivals of a clock pin differ
within one corner (265.1 ps and 280.4 ps at the register unit's reference
pin at the fast corner, 400.0 ps and 422.4 ps at the slow one), so an
input's hold check is pessimistic by the part of that difference that lies
on the branch the two pins share.

The flow's own repair in the CTS step runs before the hook, against the
virtual clock without latency, where every input flip-flop fails hold by
its whole insertion delay (on the defect unit a repair in that state gave
up after 2,715 buffers). It is therefore switched off (``SKIP_CTS_REPAIR_TIMING``)
and run in the hook, once the ports have their reference. Note that the
flow's own CTS metrics are taken before the hook, so they show that state.
That a neighbor's clock arrives with ours is an assumption that the
block-level layout has to confirm.

Hold is repaired to 20 ps of slack rather than to zero, at CTS and after
global routing (``HOLD_SLACK_MARGIN`` in ``syn/pnr_config.mk``), because
extraction after detailed routing takes several picoseconds of hold from
paths into RAM macro pins. Setup is still repaired to zero, and the
floorplan's repair uses no hold margin.

The flow's floorplan repairs setup before anything is placed, when the reset
is still one unbuffered net to every flip-flop. The reset is therefore given a
false path for that step only, and the exception is removed before the
floorplan writes its constraints. From placement on, the reset tree is built
and timed like any other input.

After the flow, ``syn/pnr_signoff.tcl`` loads the final database with the
parasitics that OpenRCX extracted, propagates the clocks and reports the
worst setup and hold slack at the slow corner (``WC``) and the fast corner
(``BC``). The ports are timed against the reference pin named in the final
constraints, and the log gives that pin's arrival and the mean of the
unit's registers at each corner, so a gap between them on the routed tree
can be seen. It also counts the signal nets with two or more pins and those
of them that carry a routed wire. The report reads these figures and the
router's final violation list (``5_route_drc.rpt``), and a unit passes only
with every net routed, no DRC violation, and no negative setup or hold slack
at either corner. A missing file or figure is a failure. The unit's time is
the sum of the elapsed time lines of the flow's stage logs, so a layout that
was resumed after a kill is counted from synthesis on, and the detailed
routing stage's time and peak memory are given apart. The results of every
unit's layout are in :doc:`results`.

Gate-level netlist
------------------

``make gate`` checks the synthesized netlist of the reduced top
(``SBR_SMALL``). ``make gate-netlist`` maps it to ASAP7 cells with the flow's
Yosys and keeps every module. The slang frontend gives each instance its own
copy of its module, so the reduced top arrives as 381 modules, 224 of them
reliability updates. Before synthesis a canonicalize hook
(``syn/gate_canonicalize.tcl``) passes the design through
``syn/gate_dedup.py``, which merges copies that are equal once their internal
names are renumbered. That leaves 80 modules and 29,471 of the 69,574 coarse
cells to map. Yosys runs under an address-space limit (``GATE_MEMORY_KB``,
8,000,000 KB by default), so on a crowded machine it fails on its own instead
of drawing the out-of-memory killer. The netlist goes to ``build/gate/`` and
is never committed.

Both simulations run on a simulation view of the netlist
(``build/gate/sbr_top_sim.v``) rather than on the cell instances. Yosys reads
the standard cells from the Liberty files the netlist was mapped with,
replaces every instance with the cell's function and flattens it into the
module that holds it. The modules, the flip-flops (one ``always`` block each,
which starts at X in Icarus), the RAM macros and the clock gate cell stay as
they are. No optimization is run, and the step fails if any other standard
cell is left. We made the view because Verilator does not read the UDPs of
the platform's cell models. Icarus on the cell instances passed 7 GB within
three minutes of compiling, when the machine ran out of free memory, and we
stopped it. On the view it finished (see below).

``make gate-reset`` simulates the view in Icarus. The clock gate is the
platform's cell model, whose latch is a UDP, and the RAM macros are the
models in ``dv/macros/``, whose arrays start at X. The testbench
(``dv/gate/tb_gate_reset.sv``) holds every input at zero and asserts the reset
for 16 cycles. From the second edge under reset it checks the rule of the
interface document that the APB, stream and AXI handshake outputs are low.
After the reset it checks for 200 cycles that every control output is known:
the APB ready and error, the LLR stream's valid, the a-priori stream's ready,
the five AXI valids and readies, the interrupt and the AFE phase and
frequency codes. It also counts the cycles in which a data output still
holds an X, which is allowed.

``make gate-test`` builds the top-level testbench in Verilator with the view
in place of the RTL (``dv/gate/test_gate.py``), with the clock gate and RAM
models of ``dv/macros/``. ``SBR_GATE`` leaves out the testbench's trace of
internal signals. The test runs the script of
``test_top_onetrack_noisy_bitexact`` at 24 dB, two 512-bit one-track sectors
(about 4,500 cycles), and compares every LLR beat, AFE code and status word
with the model.

Verilator cannot build the whole view in one verilation on the shared
machine. An earlier try passed 10.4 GB before it had written any C++. On one
engine alone (547,000 assignments once its 112 reliability updates are
expanded) it peaked at 2.23 GB, of which about 650 MB went to the scope pass
and 800 MB to the DFG optimizer, so the whole view would need about 11.5 GB.
Verilator's own ``--hierarchical`` mode did not help, because its first run
parses the whole view before it splits it off, and it passed 6.5 GB doing
that. We therefore split the build ourselves:

* ``dv/gate/gate_library.py`` writes each module of the view to a file of
  its own under ``build/gate/sbr_top_sim/``, named ``<module>_gate<n>``
  because the view's own names carry the instance path and pass the 127
  characters within which Verilator looks a module file up. Only module names
  change.
* Each module of a unit in ``BLOCKS`` (the reliability update, the engine,
  the BMU lane, the equalizer tracks, the front-end lanes, the scheduler's
  decisions, the soft mark search, the timing unit and the LLR a-priori
  block) is verilated alone with ``--lib-create`` into a protected library,
  once for all its instances, reading only the module files under it. The
  engine's library instantiates the reliability update's.
* The testbench is then verilated with the libraries' wrappers and the rest
  of the view, which Verilator reads from the directory with ``-y``.

This is the scheme that ``--hierarchical`` uses internally, and the netlist
simulated is the same. A block's flip-flops are updated
through the wrapper at the clock edge, and its combinational paths through
the wrapper's own evaluation.

Two more targets run the same test on the RTL top with some units taken
from the view, which Verilator builds in far less memory.
``dv/gate/gate_unit.py`` cuts the units and their submodules out of the view
and gives each unit its RTL name, so the RTL top instantiates it in place of
the unit's RTL file.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Units from the netlist
   * - ``make gate-test-engine``
     - ``sbr_sova_engine``, both engines, which share one module in the
       netlist
   * - ``make gate-test-ports``
     - ``sbr_regs``, ``sbr_axi`` and ``sbr_timing``, which drive every
       control output but those of the LLR unit

The LLR unit cannot be swapped this way, because the synthesis flattened its
top module into ``sbr_top``.

Results
~~~~~~~

The figures below are from one run of each target on this release's final
RTL, on the shared 8-core machine. Times are wall-clock.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Step
     - Target
     - Result
   * - Synthesis
     - ``make gate-netlist``
     - 2,961 s in all beside layouts and long simulations, with the
       mapping at 2.43 GB at its peak.
   * - Netlist
     - ``make gate-netlist``
     - Through the hierarchy the reduced top is 1,084,622 cells, of them
       304 RAM macros and 14 clock gates, with 101,305 flip-flops.
   * - Simulation view
     - ``make gate-reset``
     - Yosys wrote it in 192 s in the run before the command range check. It needs about 6.7 GB.
   * - Reset from X
     - ``make gate-reset``
     - Passes. The handshake outputs are low from the second edge under
       reset, and every control output is known in each of the 200 cycles
       after it. The target took 906 s in all, writing the view, compiling
       it in Icarus and running the test, beside layouts and simulations. In an earlier run the compile
       needed 7.35 GB, so it is not run beside a layout in detailed routing.
   * - One-track test, whole netlist
     - ``make gate-test``
     - Passes. Both sectors sync, and all 64 LLR beats, every AFE code and
       every status word equal the model's. The build and run took 1,034 s
       beside a layout and long simulations. On
       the previous release's RTL the 13 block libraries took at most 947 MB
       each in Verilator, built two at a time, and the testbench's
       verilation 2.41 GB.
   * - One-track test, engines from the netlist
     - ``make gate-test-engine``
     - Passes, with the same comparison. The build and run took 325 s.
   * - One-track test, port units from the netlist
     - ``make gate-test-ports``
     - Passes, with the same comparison. The build and run took 186 s.
