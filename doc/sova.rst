SOVA engine
===========

The SOVA engine (``sbr_sova_engine``) is a 16-state soft-output Viterbi
detector with a nonbinary reliability update. It runs one track with 2
branches a state or two tracks jointly with 4 branches a state, and it
interleaves two independent windows (contexts) through a two-stage
add-compare-select loop, so it takes one trellis step a cycle and each context
one step every second cycle. Every state keeps a register-exchange path memory
with a reliability vector of 4 entries per symbol, updated as in the
shingled-recording study (Section II-B, equations 11 to 13). The engine emits
the decided symbol and its reliabilities for every core step of a window.

This document defines what the engine computes, bit for bit. The trellis
conventions (state encoding, predecessors, ``bm[s'][m]`` indexing and symbol
bits) are those of the block specification and are repeated here only where a
formula needs them.

Ports
-----

=============  =========  ==========================================================
Port           Direction  Meaning
=============  =========  ==========================================================
``i_clk``      in         533 MHz clock
``i_rst_n``    in         synchronous reset, active low
``i_clear``    in         synchronous clear of both contexts (see `Clear and reset`_)
``i_step``     in         one trellis step for one context (``eng_in_t``)
``o_step``     out        one decided core step of one context (``eng_out_t``)
=============  =========  ==========================================================

============  ===============================================================
Field         Meaning
============  ===============================================================
``valid``     the step is presented in this cycle
``ctx``       context (0 or 1)
``pair``      1 for the two-track trellis (4 branches), 0 for one track (2)
``start``     first step of a window
``core``      the step's decision is to be emitted
``last``      last step of the window
``bm``        ``bm[s'][m]``, 9-bit unsigned branch metric into to-state ``s'``
              for dropped symbol ``m`` (only ``m`` = 0 and 1 are read when
              ``pair`` is 0)
============  ===============================================================

============  ===============================================================
Field         Meaning
============  ===============================================================
``valid``     a decided step is output in this cycle
``ctx``       context of the step
``last``      last step of a run of core steps (the window's last core step)
``symbol``    decided symbol with bit 0 the lower trellis track, and
              ``{1'b0, a}`` in one-track mode
``rel``       ``rel[mu]`` for symbol values ``mu`` = 0 to 3, 7-bit unsigned
============  ===============================================================

The other fields of ``o_step`` have no meaning while ``valid`` is low.

Sizes
-----

=======================  =========  =============  =====================================
Name                     Full size  ``SBR_SMALL``  Meaning
=======================  =========  =============  =====================================
``PM_W``                 11         11             path metric width, modulo 2048
``REL_W``, ``REL_MAX``   7, 127     7, 127         reliability width and saturation value
``PATH_DEPTH``           32         16             decision delay in steps
``REL_DEPTH``            16         8              entries updated by equation 13
``E = PATH_DEPTH - 1``   31         15             path memory entries a state
=======================  =========  =============  =====================================

Step protocol
-------------

A step is presented by setting ``i_step.valid`` for one cycle. The two
contexts are independent. A context may receive a step at most every second
cycle, so two steps in consecutive cycles must belong to different contexts.
There is no other rule on the order. A context may idle for any number of
cycles and keeps its state while it does, and the two contexts need not
alternate.

A window is a run of steps of one context that begins with a step with
``start`` set and ends with a step with ``last`` set. The next step of that
context after ``last`` must have ``start`` set, and so must its first step after
reset or clear. ``core`` may be set on any step, normally on one contiguous run
in the middle of the window. The decision of a core step is emitted
``PATH_DEPTH`` steps of its context later, so a window must hold at least
``PATH_DEPTH`` steps after its last core step. A core step that is closer than
that to the end of its window is never emitted (an assertion fires).

``pair`` is normally the same for every step of a window. The engine uses the
flag of each step as given, so a window that changes it is still defined by the
rules below.

Per-context state
-----------------

For each context and each state ``s`` (0 to 15) the engine holds:

* ``pm[s]``, the 11-bit path metric,
* ``sym[s][e]``, the 2-bit symbol of path memory entry ``e`` (0 to ``E``-1),
* ``rel[s][e][mu]``, the 7-bit reliability of entry ``e`` for symbol ``mu``.

Entry ``e`` holds the symbol that left the state (the dropped symbol) ``e``
steps ago, so entry 0 is the symbol dropped by the newest step. Every step
sets entry 0 by equation 12 and entries 1 to ``REL_DEPTH``-1 by equation 13.
The older entries are frozen and only move along with the survivor path. The dropped symbol of a step
is ``a[k-4]`` in one-track mode and ``{b1[k-2], b0[k-2]}`` in two-track mode,
so the symbol of step ``k - PATH_DEPTH`` sits in entry ``D`` at step ``k``, with
``D = PATH_DEPTH - 4`` in one-track mode and ``D = PATH_DEPTH - 2`` in
two-track mode. In one-track mode the last two entries are carried but never
read.

The own symbol of a path entry is ``sym[s][e]``. The recursion keeps
``rel[s][e][sym[s][e]]`` at zero for every entry that was written since the
window started, so no separate own-symbol mark is stored.

Add-compare-select
------------------

A step of context ``c`` with branch metrics ``bm`` updates every to-state
``s'`` as follows. All sums and differences are taken modulo 2048 and give an
11-bit unsigned result.

1. The number of branches is ``M = 4`` when ``pair`` is set and ``M = 2``
   otherwise. The predecessor of ``s'`` for dropped symbol ``m`` is
   ``pred(s', m) = {s'[2], m[1], s'[0], m[0]}`` in two-track mode and
   ``{s'[2:0], m[0]}`` in one-track mode.
2. The predecessor metric is ``p[m] = pm[pred(s', m)]``, or 0 for every ``m``
   on a ``start`` step. This is how a window starts with all 16 metrics equal.
3. The candidates are ``cand[m] = p[m] + bm[s'][m]`` (modulo 2048) for
   ``m < M``.
4. The comparison is ``less(x, y) = bit 10 of (x - y)``, which is the true
   order whenever the two values are less than 1024 apart.
5. The survivor is chosen by a fixed tree. First ``low = 1 if less(cand[1],
   cand[0]) else 0``. In one-track mode the survivor is ``surv = low``. In
   two-track mode ``high = 3 if less(cand[3], cand[2]) else 2`` and
   ``surv = high if less(cand[high], cand[low]) else low``. On equal
   candidates the lower ``m`` therefore wins.
6. The new metric is ``pm[s'] = cand[surv]``.

The engine never normalizes metrics. Branch metrics within the BM_MAX of the
mode keep the spread of the 16 metrics of a context below 1024, so every
comparison above is exact.

Metric differences
------------------

For each to-state, equation 11 gives one difference per branch, taken from the
registered candidates of the same step:

``delta[m] = sat(cand[m] - cand[surv])`` for ``m < M``,

where the subtraction is modulo 2048 and ``sat(x) = min(x, REL_MAX)`` with
``x`` read as an 11-bit unsigned number. The survivor's own difference is 0.
In one-track mode ``delta[2] = delta[3] = REL_MAX``. With the spread bound
met, ``cand[m] - cand[surv]`` is the true difference (0 to 1023). Should the
bound be broken, a wrapped difference of 1024 or more also saturates to
``REL_MAX``.

Reliability update
------------------

Each step writes the new state of every ``s'`` from the old state of its
predecessors, with ``ps = pred(s', surv)`` the survivor's predecessor:

=========================================  ==========================================================
Entry                                      New value
=========================================  ==========================================================
``e = 0``                                  ``sym = surv``, ``rel[mu] = delta[mu]`` (equation 12)
``1 <= e < REL_DEPTH``                     ``sym = sym[ps][e-1]``,
                                           ``rel[mu] = min over m < 4 of
                                           min(rel[pred(s', m)][e-1][mu] + delta[m], REL_MAX)``
                                           (equation 13)
``REL_DEPTH <= e < E``                     ``sym = sym[ps][e-1]``, ``rel = rel[ps][e-1]`` (frozen)
=========================================  ==========================================================

The addition in equation 13 saturates at ``REL_MAX`` before the minimum is
taken. In one-track mode the terms for ``m`` = 2 and 3 are ``REL_MAX`` because
of their ``delta``, so the minimum is effectively over ``m`` = 0 and 1. The
entries of the path memory before a window starts are not cleared and are
unspecified. They only ever feed entries of symbols from before the window,
which are never emitted.

Best state and output
---------------------

After each step the engine finds the best state ``b`` of the new metrics with a
balanced tree over the states in index order. At every node the pair
``(i, j)``, ``i < j``, gives ``j`` if ``less(pm[j], pm[i])`` and ``i``
otherwise, and the tree has 8, 4, 2 and 1 nodes. On equal metrics the lower
state index wins.

Let step ``k`` be the ``n``-th step of its window, counted from 0 at the
``start`` step. The step emits an output if ``n >= PATH_DEPTH`` and step
``k - PATH_DEPTH`` of the same window had ``core`` set. The output is:

* ``symbol = sym[b][D]`` and ``rel = rel[b][D]``, read from the state after the
  update of step ``k``, with ``b`` the best state of step ``k``,
* in one-track mode, ``rel[2]`` and ``rel[3]`` replaced by ``REL_MAX``,
* ``last`` set if step ``k - PATH_DEPTH + 1`` had ``core`` clear,
* ``ctx``, the context of step ``k``.

The first ``PATH_DEPTH`` steps of a window therefore emit nothing. A window of
the block (32 warm-up steps, core steps, 32 warm-up steps) at full size emits
its last core step on its ``last`` step, with ``o_step.last`` set.

Timing
------

``o_step.valid`` is set exactly 5 cycles after the cycle in which the emitting
step was presented on ``i_step``, whatever the other context does. Outputs of
the two contexts keep their input order and never collide. In the example
below, context 0 has steps in cycles 10 and 12 and context 1 in cycle 11, and
the outputs of those steps (if they emit) come in cycles 15, 17 and 16.

=====  ==========  =======  =======  ==================  =============  ==========
Cycle  ``i_step``  Stage 1  Stage 2  Reliability update  Output select  ``o_step``
=====  ==========  =======  =======  ==================  =============  ==========
10     c0 k
11     c1 j        c0 k
12     c0 k+1      c1 j     c0 k
13                 c0 k+1   c1 j     c0 k
14                          c0 k+1   c1 j                c0 k
15                                   c0 k+1              c1 j           c0 k
16                                                       c0 k+1         c1 j
17                                                                      c0 k+1
=====  ==========  =======  =======  ==================  =============  ==========

The first two levels of the best-state tree run in the reliability update
cycle, and the last two levels select the output column in the next cycle.

Clear and reset
---------------

While ``i_rst_n`` is low, and in any cycle in which ``i_clear`` is high, the
engine drops the step on ``i_step`` and every step in its pipeline, clears the
core history of both contexts and marks both contexts as outside a window.
``o_step.valid`` is low in the cycles that follow until a new step reaches the
output. With ``i_clear`` high in cycle ``t``, an output due in cycle ``t`` still
appears, and no step presented in cycles ``t-4`` to ``t`` gives an output. Path
metrics, path memory and reliabilities keep their contents, which
is harmless because every context must then begin with a ``start`` step.

Assertions
----------

==========================================  ====================================================
Check                                       Fails when
==========================================  ====================================================
interleave                                  two steps of one context in consecutive cycles
window open                                 a step without ``start`` outside a window
core tail                                   ``last`` arrives with a core step among its own step
                                            and the ``PATH_DEPTH``-1 before it
survivor minimum                            a new metric is not ``less``-or-equal to every
                                            candidate of its state, or is none of them
metric spread                               the 16 metrics of a context do not fit in an arc of
                                            1023 (some metric is not within 1023 above another
                                            that is not ``less`` than any)
metric pairs                                in a window that keeps one trellis and branch
                                            metrics within its ``BM_MAX``, two states whose
                                            paths can meet j steps back have metrics more than
                                            j x ``BM_MAX`` apart (shorter way round)
candidate step                              in such a window, a candidate is not 0 to
                                            ``BM_MAX`` above the metric of its predecessor
                                            (above 0 on a ``start`` step)
outputs                                     ``o_step.valid`` differs from the emission rule,
                                            recomputed from a count of steps in the window
ring write apart                            the late ring write and the read address the same
                                            word in one cycle
ring column                                 a column read from the ring differs from a copy of
                                            the ring written in the step's own cycle (checked
                                            for words written since reset)
==========================================  ====================================================

Worked example
--------------

Take a two-track step for ``s' = 5`` (binary 0101). Its predecessors for
``m`` = 0 to 3 are states 10, 11, 14 and 15. With

* ``pm[10] = 2040``, ``pm[11] = 5``, ``pm[14] = 2047``, ``pm[15] = 100``,
* ``bm[5] = {20, 10, 30, 200}``,

the candidates are 12, 15, 29 and 300 (two of them wrapped). ``less(15, 12)``
is false, so ``low = 0``. ``less(300, 29)`` is false, so ``high = 2``.
``less(29, 12)`` is false, so ``surv = 0`` and ``pm[5]`` becomes 12. The
differences are 0, 3, 17 and 288, and after saturation ``delta = {0, 3, 17,
127}``. Entry 0 of state 5 becomes ``sym = 0`` and ``rel = {0, 3, 17, 127}``.

For entry 1, suppose entry 0 of the predecessors held these reliabilities for
``mu`` = 0 to 3:

=====  ===================
State  ``rel[.][0]``
=====  ===================
10     0, 40, 127, 5
11     12, 0, 60, 127
14     127, 2, 0, 9
15     30, 30, 0, 127
=====  ===================

Then for ``mu = 1`` the four terms are ``40 + 0``, ``0 + 3``, ``2 + 17`` and
``min(30 + 127, 127)``, so the new ``rel[5][1][1]`` is 3. The whole new entry
is ``{0, 3, 17, 5}`` with ``sym[5][1] = sym[10][0] = 0``, and its own entry
(``mu = 0``) is zero as it must be. Had the candidates of states 10 and 11 been
equal, ``m = 0`` would still have survived.

Implementation
--------------

The hardware computes exactly the recursion above, but it does not hold the
path memory in that form. The differences below save storage and logic and
change no output.

Own-symbol slots
~~~~~~~~~~~~~~~~

An entry holds its symbol and three reliabilities. Slot ``k`` (1 to 3) holds
``rel[sym ^ k]``, and the own entry ``rel[sym]`` is not stored because it is
zero. In one-track mode only slot 1 carries a value that is ever read. Entry 0
of the worked example below (``sym = 0``, ``rel = {0, 3, 17, 127}``) is stored
as slots ``{3, 17, 127}``.

Equation 13 is evaluated on the slots. For a new entry with own symbol ``o``
and a predecessor entry with own symbol ``p``, slot ``k`` of the new entry reads
slot ``k ^ o ^ p`` of the predecessor, or zero when that index is 0. The sum
with ``delta[m]`` is kept at 8 bits and saturated once after the minimum, which
gives the same value because saturation is monotonic.

One-track predecessors
~~~~~~~~~~~~~~~~~~~~~~

The one-track predecessor of ``s'`` for ``m`` is also a two-track predecessor,
``pred_single(s', m) = pred_pair(s', {s'[1], m})``. The path memory therefore
always reads the four two-track predecessors. For a to-state with ``s'[1] = 1``
in one-track mode, the deltas of branches 0 and 1 are moved to branches 2 and 3
and the survivor index gets bit 1 set, so branches 0 and 1 carry ``REL_MAX``
and drop out of the minimum.

Frozen entries
~~~~~~~~~~~~~~

A frozen entry only moves along the survivor. Entry ``D`` of the best state
``b`` at step ``k`` is therefore entry ``REL_DEPTH - 1`` of state ``a`` at step
``k - j``, where ``j = D - REL_DEPTH + 1`` and ``a`` is the state that ``b``
traces back to over the survivors of the last ``j`` steps. The engine uses this
as follows:

* every state holds entries 0 to ``REL_DEPTH - 2`` of its path,
* entry ``REL_DEPTH - 1`` of all 16 states (the column that freezes) is written
  into a delay line of the context,
* every state holds pointers to its ancestors 1 to ``j - 1`` steps back, which
  move along the survivor like a path (``anc[s'][1] = ps``, and
  ``anc[s'][i] = anc[ps][i-1]`` from the previous step),
* the output step reads the column of step ``k - j`` from the delay line, and
  the best state picks its entry through its ancestor pointer.

At full size ``j`` is 15 in two-track mode and 13 in one-track mode, and with
``SBR_SMALL`` it is 7 and 5.

The delay line is a ring of columns in a two-port RAM (``sbr_ram_1r1w``), with
16 columns a context at full size and 8 with ``SBR_SMALL``, and a write pointer
per context. A step reads the column written ``j`` steps earlier in its own
cycle, and the read data arrives one cycle later, which is when the output
stage needs it. Both addresses are formed a cycle earlier, from the step in
ACS stage two, and registered, because the path stage's context register
drives several thousand selects and its buffering leaves no time for the
pointer arithmetic. The step's new column is registered together with its
write address and written at the pointer in the following cycle, because the
reliability update that forms the column leaves no setup margin at the macro's
data pins after routing. That late write never meets a read of its word,
because the next step of the same context comes two cycles later at the
earliest and the other context reads the other half of the RAM. The output
therefore keeps its cycle and its values. At full size the RAM is
368 bits by 32 words, which the wrapper maps to eight ``fakeregfile_32x46``
macros in synthesis. The storage of one context is given below.

======================  =======================  ==========================
Array                   Full size (bits)         ``SBR_SMALL`` (bits)
======================  =======================  ==========================
path entries            16 x 15 x 23 = 5,520     16 x 7 x 23 = 2,576
ancestor pointers       16 x 14 x 4 = 896        16 x 6 x 4 = 384
frozen column ring      16 x 16 x 23 = 5,888     8 x 16 x 23 = 2,944
                        (RAM)                    (RAM)
path metrics            16 x 11 = 176            16 x 11 = 176
======================  =======================  ==========================

A register-exchange memory of all ``E`` entries with four reliabilities would
hold 16 x 30 x 30 = 14,400 bits a context at full size, besides the entry that
is output.

Clock gates
~~~~~~~~~~~

A per-context array is written only on a step of its own context, and a
pipeline register only when its stage holds a step. Rather than a hold mux on
every bit, these registers are clocked through a clock gate
(``sbr_clock_gate``) enabled by the step's valid and context:

* path entries and ancestor pointers, one gate per context,
* path metrics, one gate per context,
* the ACS stage one and stage two registers,
* the output registers of the path memory stage (context, mode and ancestor)
  and the ring's registered write column and address.

Every enable comes from a register of the engine. The input step register and
the output register keep ordinary enables, because their valid comes from a
port. In synthesis the wrapper is the ASAP7 integrated clock gate
(``ICGx1_ASAP7_75t_R``). In simulation it samples the enable on the falling
clock edge, which behaves like the cell's latch for enables that settle in the
first half of the cycle and keeps latches out of elaboration.

Synthesis
---------

The engine is synthesized alone with ``make synth-unit UNIT=sbr_sova_engine
FILELIST=rtl/sbr_sova_engine.f`` (OpenROAD flow, ASAP7, 533 MHz) and timed
before placement, so the figures hold gate delays and ABC's buffering but no
wires. The area includes the register-file macros. The three full-size runs
below are of earlier RTL, one for each step in the table, and the full-size
engine has not been synthesized alone on this release's RTL. The previous
release's engine is in the ``make synth`` table of :doc:`results`.

=======================================  =======  ==========  ===============  ==============
RTL                                      Cells    Area (um2)  Setup WNS, slow  Hold WNS, fast
=======================================  =======  ==========  ===============  ==============
frozen column in flip-flops, no gates    425,316  52,146      +336.5 ps        +1.6 ps
frozen column in RAM, clock gates        346,766  42,339      -213.6 ps        +6.8 ps
RAM addresses registered                 331,889  40,733      +347.2 ps        +15.6 ps
=======================================  =======  ==========  ===============  ==============

The second run has 13,842 flip-flops (25,242 in the first), 7 clock gates and 8
``fakeregfile_32x46`` macros. Its worst paths end at the read address of the
frozen-column RAM. They start at the path stage's context register, which ABC
buffers for its fanout as a chain of 17 cells (1.2 ns), and go on through the
pointer select and subtraction. The third run, with the RAM addresses formed
a cycle ahead and registered, meets timing with +347.2 ps. In the first run the worst path was the reliability
loop, from the context register through the context select, the own-symbol
offset and slot select, the 8-bit sum and the minimum back into the path
memory (1.53 ns of the 1.876 ns period).

The plan allows 200,000 cells an engine, and the engine does not meet it. Most
of the logic is the reliability update, which has 240 copies of
``sbr_sova_rel_update`` at full size (15 entries of 16 states), each with 12
sums and 9 minimum stages of 8 bits. That count is set by the update depth and
the trellis. The storage, the context selects and the ACS are small beside it,
so the figure can only come down much further with a narrower or coarser
reliability, which changes the LLRs, or with a shorter update. ``SBR_SMALL``
has not been synthesized with the current RTL.

At the layout size, ``make synth-unit`` with ``SMALL=1 LAYOUT=1`` shows what
the registered ring write port costs. On the RTL before that change, whose
engine files are those of the previous release, the engine has 41,890 cells
(3,287 flip-flops) and a setup WNS at the slow corner of +451.2 ps, at a data
pin of the ring. On this release's RTL, before the ACS got its trellis
parameters (Yosys finds the default build equivalent to the ACS before them),
it has 41,912 cells (3,660 flip-flops) and +485.4 ps, at the new data
register. The 368 data pins of the ring now fail hold at the fast corner by
up to 2.3 ps with ideal clocks. Each is driven by its own register against
the macro's 50 ps hold time, and the layout flow's hold repair has to pad
these paths.
