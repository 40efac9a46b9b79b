LLR unit
========

``sbr_llr`` turns the engines' decided symbols and reliabilities into 8-bit
extrinsic bit LLRs, keeps them in retirement slots until the scheduler lets
their window go, and sends them on the LLR stream. It also takes the
decoder's a-priori LLRs from the a-priori stream into a ring that the BMU
lanes read. Ten conversion lanes sit behind the ten engines, one retirement
store and one output stream are shared, and the ring is shared too.

Conversion lane
---------------

When the scheduler issues a window to an engine context, the LLR lane of that
engine latches the descriptor for the context. Each ``eng_out_t`` step of the
context is one core step, in order from ``core_first`` to ``core_last``
(``last`` marks ``core_last``). The lane pairs it with the oldest queued
``side_t`` entry of the same context. The BMU sends ``side_t`` for every step
from ``first_step`` to ``last_step``. The lane counts them, queues those of
core steps per context (``2 * PATH_DEPTH`` entries), and so pairs them without
depending on the engine's latency.

Both queues of a lane live in one ``sbr_ram_1r1w`` with the context as the top
address bit. This works because a lane receives at most one ``side_t`` and
sends at most one step a cycle. The RAM is only 1,920 bits, but it is mapped
to a register-file macro anyway, since the ten lanes would otherwise hold
19,200 bits of queue in flops. Both RAM ports are registered, so a
``side_t`` is written one cycle after it arrives and an engine step's read is
issued one cycle after the step. The entry is still written at least a cycle
before it is read, and the sideband leaves the RAM alongside the stage B
registers, where the extrinsic first needs it, so the lane's latency is
unchanged.

Bit LLRs
^^^^^^^^

With ``rel[mu]`` the reliability of symbol value ``mu = {bit1, bit0}`` (bit 0
is the lower trellis track), the a-posteriori LLR of bit ``b`` is

.. math::

   L_b = \min_{\mu:\,\mu_b = 1} rel[\mu] - \min_{\mu:\,\mu_b = 0} rel[\mu]

so ``L_0 = min(rel[1], rel[3]) - min(rel[0], rel[2])`` and
``L_1 = min(rel[2], rel[3]) - min(rel[0], rel[1])`` in a two-track window.
A one-track window uses ``L_0 = rel[1] - rel[0]`` only. ``L_b`` lies in -127
to 127. The survivor's own entry is zero, so a nonzero ``L_b`` already has
the sign of the decided bit ``symbol[b]``. A zero ``L_b`` (a metric tie) is
replaced by +1 when ``symbol[b]`` is 0 and by -1 when it is 1, which makes
the sign of every a-posteriori LLR equal the hard decision.

The study's two-track example (shingled-recording study, section II-B) with
reliabilities 40, 0, 32 and 24 for symbols 00, 01, 10 and 11 and decision 01
gives ``L_1 = min(32, 24) - min(40, 0) = 24`` and
``L_0 = min(0, 24) - min(40, 32) = -32``, that is 0.6 and -0.8 at 40 LSBs a
unit.

Extrinsic, scaling and saturation
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. math::

   E_b = L_b - Lc_b

where ``Lc_b`` is ``side.apriori[b]``, the clipped a-priori the BMU added
(zero on first passes and outside the data). ``E_b`` fits 9 bits signed. With
``S`` the sector's 4-bit ``llr_scale`` (8 is a gain of one), the product
``P = E_b * S`` is rounded half away from zero and saturated:

.. math::

   \mathrm{out}_b = \mathrm{sign}(P) \cdot
   \min\left(\lfloor (|P| + 4) / 8 \rfloor,\ 127\right)

so -128 never leaves the block. On an erased step (``side.erase``) both
outputs are zero. For example ``L = 24``, ``Lc = -48`` and ``S = 8`` give
``E = 72`` and an output of 72, and ``S = 5`` gives ``|P| = 360`` and 45.

Bit ``b`` belongs to track ``track_low + b``. Only tracks set in the
descriptor's ``out_tracks`` are sent.

Decision store writes
^^^^^^^^^^^^^^^^^^^^^

For a window of sub-detector ``SUB_LOWER`` the lane writes the decided T0 bit
``symbol[0]`` of every core step through ``o_dec_write_*`` (slot, internal
step index, bit), at most one write a cycle a lane. Other windows write
nothing.

Window quality
^^^^^^^^^^^^^^

The lane counts the LLRs of the window that are sent (tracks in
``out_tracks``), are not erased and have ``|L_b| < 8`` (two nats at four
metric units a nat). The count is reported in ``o_window_quality`` with
``o_window_sent_valid``.

Retirement slots
----------------

A window's LLRs wait in retirement slot ``desc.rslot``. There are
``RETIRE_SLOTS`` (24) slots, more than the 20 contexts, so a context never
waits for its own window to drain. A slot holds ``SLOT_WORDS`` = 33 words of
16 steps of two tracks (528 steps, the longest core), and all slots live in
one ``sbr_ram_1r1w`` of 256-bit words at address ``rslot * 33 + word``.

A lane gathers 16 steps of a context in a word register and then offers the
word for writing. One word a cycle is written, chosen round robin among the
20 contexts. A context fills a word in no less than 32 cycles, so its offered
word is always written before the next one is complete. The slot is marked
complete when the word that holds ``core_last`` has been written.
``o_ctx_done[lane][ctx]`` pulses for one cycle once that word is written and
the BMU lane has sent the window's ``last_step``, whichever comes later. With
``PATH_DEPTH`` shorter than the warm-up (the reduced build) the BMU lane is
still sending warm-up steps when the last core step leaves the engine, and
the context must not be reissued before it is done.

LLR stream
----------

The scheduler repeats every issued descriptor on ``i_retire_valid`` one cycle
after the issue. The unit keeps two queues of retirement slots in issue order,
one for first passes and one for later passes, each as deep as there are
slots. A window is started when its slot is complete. The first-pass queue
goes first whenever its oldest window is complete, so windows of one kind and
pass of a sector always leave in issue order.

A started window sends one packet per track of ``out_tracks``, lowest track
first, each of ``(core_last - core_first + 1) / 16`` beats in step order. The
next window is chosen in the cycle of the last read, so beats of one packet,
of the next packet and of the next window follow each other with no idle
cycle whenever the next slot is complete. The output runs through a
four-entry FIFO, so TREADY low holds TVALID and TDATA steady and the read
pipeline keeps its place.

The store's pins are driven by flops. Write addresses are formed for every
requester before the round-robin grant, which only selects one. On the read
side a register follows the sender's current word, and the store is read at
that address in every cycle the sender is busy. A read that the output FIFO
has no room for, or that a drain stops, only refreshes the RAM's read
register and pushes no beat.

When the last beat of a window has been accepted, ``o_window_sent_valid``
pulses with the window's descriptor and ``o_window_quality``, and in the same
cycle ``o_rslot_free_valid`` returns ``o_rslot_free = rslot``.

A window's packets are final when the descriptor has ``last_window`` set, or
when the sector is aborted and ``end_step <= core_last + 1`` (the last window
issued after an abort). ``final_packet`` is set on every beat of a final
window's packets, and the abort flag as well when the sector is aborted. Both
are decided from ``i_sector_cfg[slot]`` when the window starts. Field
positions are in :doc:`interface`.

A-priori ring
-------------

Beats on the a-priori stream are matched to a sector by TUSER tag, epoch and
retry number against every slot with ``valid`` and ``apr_pending`` set. The
retry number must equal the slot's ``apr_retry``, which is 0 except while a
retry pass with a-priori input waits or runs. A sector's beats
must arrive in step order with its tracks' beats for the same 16 steps next to
each other, lowest track first, and one sector must end before the next one
begins. A beat with no matching sector, a beat out of that order, and a beat
for a second sector while another is incomplete are accepted, dropped and
counted with a one-cycle pulse of ``o_ev_apr_discard``. The epoch changes at
every datapath soft reset, so beats sent before it can never match a sector
that reuses the tag.

Accepted beats are written in arrival order into the ring, ``APR_RING_WORDS``
(1,024) words of one beat each, in two banks of even and odd addresses. The
beat of data word ``d`` (steps ``16d`` to ``16d + 15`` of the data) and track
``t`` of a sector with ``n`` detected tracks is at
``base + n * d + t`` modulo the ring size, where ``base`` is where the
sector's first beat went. ``o_apr_tready`` is low while the ring is full.

``o_apr_tready`` is also low for ``APR_HOLD`` (3) cycles after the handshake
of every LLR beat with TLAST and ``final_packet`` set. The decoder can answer
a pass in the cycle after its last LLR beat, but the slot does not match that
early. ``o_window_sent_valid`` follows the beat by one cycle, the scheduler
counts the sent window in the next one and shows the completed pass on
``i_sector_cfg`` (``apr_pending`` set, ``iterations_done`` changed) in the
third, and a change of ``iterations_done`` restarts the slot at the end of
that cycle. A beat presented during the hold waits and is matched against
the new state in the fourth cycle. ``sbr_top`` asserts that a completed pass
reaches ``i_sector_cfg`` within the hold. A sector aborted by a drain takes no
a-priori data, and the pass it completes during the drain follows no final
beat, so the check leaves aborted sectors out. The hold costs at most three cycles
of a-priori input for each final packet, which is a few cycles a pass, while
the ring takes 16 LLRs a cycle and the decoder contract asks for 8.

A retry has the same gap, one cycle long. The decoder can answer a retry with
a-priori input from the cycle in which the scheduler takes the ``RETRY``
command (``i_retry_accept``, the handshake of ``retry_valid`` and
``retry_ready`` in ``sbr_top``), but the scheduler shows ``apr_pending`` and
``apr_retry`` only in the next cycle. So ``o_apr_tready`` is low in the
handshake cycle, and a beat presented then waits and is matched in the next
one. We take ``i_retry_accept`` to ``o_apr_tready`` through one gate and no
register, because a registered hold would come a cycle late.
``sbr_top`` asserts that every retry with a-priori input reaches
``i_sector_cfg`` in the cycle after its handshake. The scheduler takes no
retry during a drain, so the drain behaves as before.

``o_apr_avail[slot]`` is ``STEP_BIAS + 16 * D`` when the beats of ``D``
complete data words (all tracks) are in, and becomes
``STEP_BIAS + data_len + EDGE_STEPS`` when the sector's last beat is in, so
an iteration window can be issued once its ``last_step`` is below it. It is 0
for a slot with no a-priori in the ring, and it returns to 0 within two
cycles when the slot's ``iterations_done`` changes, its ``apr_pending``
falls or the slot is not valid.

Ring reads
^^^^^^^^^^

The BMU lanes read the ring through 20 requesters (requester ``2 * lane +
ctx``), each with a request port and an in-order response FIFO of two words.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``i_apr_rd_valid[i]``
     - in
     - Request of one word. Held with its fields until ``o_apr_rd_ready[i]``.
   * - ``i_apr_rd_slot[i]``, ``i_apr_rd_track[i]``, ``i_apr_rd_word[i]``
     - in
     - Slot, lower track ``t`` and sector word ``w`` (internal step index
       divided by 16).
   * - ``o_apr_rd_ready[i]``
     - out
     - Registered. High while the requester's skid is empty. The request is
       taken in a cycle where valid and ready are both high.
   * - ``o_apr_rdata_valid[i]``, ``o_apr_rdata[i]``
     - out
     - Head of the response FIFO, answers in request order.
   * - ``i_apr_rdata_pop[i]``
     - in
     - Removes the head. Only allowed while ``o_apr_rdata_valid[i]`` is high.

A read for word ``w`` and track ``t`` returns ``[0]`` from data word
``w - STEP_BIAS/16`` of track ``t`` and ``[1]`` from track ``t + 1`` (zero when
the sector has no track ``t + 1``). The ring grants one read a cycle, round
robin among the requests whose word is in the ring and whose requester has
fewer than two words in flight or queued in its response FIFO. The word
reaches the head of the response FIFO three cycles after the grant.

A read starting at an odd ring address takes its second word from the next
row of the even bank. That row is summed for every request from a copy of the
stream base plus one, beside the request's address, and registered with the
grant, so the banks' address pins come straight from flops.

A request that is taken but not granted in the same cycle waits in a
one-entry skid, and ready is low from the next cycle until the waiting
request is granted. Ready is a flop output, so no combinational path runs
from the request ports to it. We used to drive ready straight from the
grant, and that port-to-port path through the grant was the unit's longest.
Note that ready only means the skid is free. A request for a word that is not
yet in the ring is taken and then waits in the skid, so a requester can have
three words owed to it (one in the skid and two in flight or queued), within
the four credits of a BMU context.

The skid does not slow a requester down. A request granted in the cycle it
is presented never enters the skid, and after a grant from the skid, ready
rises in the next cycle and the following request can be granted in that
cycle. Grants thus come in the same cycles as when ready followed the grant.
We ran ``test_apriori_ring``, ``test_apriori_retry_pass`` and both cases of
``test_apriori_release_three_tracks`` (``dv/tests/test_llr_unit.py``) on this
release's RTL and on the RTL just before the skid, and compared the output
files of the testbench. Every line but the request takes was the same, cycle
for cycle. Of the 1,124 takes, 27 came 2 cycles earlier with the skid and 98
(all in the full-size release case) 1 cycle earlier. What a BMU context can
see is that its request is taken earlier, so it presents the next word
earlier. If its sector is aborted meanwhile, it may fetch one word past
``end_step`` that it would otherwise have skipped. The word is in the ring,
because the window was issued with its whole range available, and the lane
pops it without using it (see :doc:`bmu`, aborted sectors). During reset and in the first
cycle after ``i_rst_n`` rises or ``i_clear`` is released, every
``o_apr_rd_ready`` is low.

Ring release
^^^^^^^^^^^^

Ring space is freed behind the lowest word that is still needed. Two kinds of
bound hold the release back:

* every running a-priori window holds its first data word,
  ``(first_step - STEP_BIAS) / 16`` (word 0 when ``first_step`` is below
  ``STEP_BIAS``), from its issue until its ``o_ctx_done``,
* every sector with a stream in the ring holds the first word of the next
  window of each kind it has not issued yet, lower (or the one kind of one- and
  two-track mode) and, in three-track mode, upper. After a kind's
  ``last_window`` that bound is the end of the sector.

The release pointer moves to the lowest bound every cycle, two cycles after the
bounds change, and never moves back. A sector's bounds go when its pass
completes (``iterations_done`` changes or ``apr_pending`` falls) or its slot
is freed. A held sector therefore holds no ring space after an a-priori retry.

We can't free in issue order because a three-track pass issues its lower and
upper windows interleaved, and upper window w starts below lower window
w + 1. At ``SBR_SMALL`` with L = 576, upper window 0 reads data words 0 to 10
and is issued after lower window 1, which reads words 4 to 13. If lower
window 1 finishes first, the ring still keeps word 0 onwards until upper
window 0 is done. The bounds are kept per window, so a-priori windows of
different sectors need not be issued in the order of their streams.

A lower window w + 1 needs its whole range in the ring while upper window w,
issued after it, still holds its first word. That is 61 words of three tracks
(183 beats) at full size and 13 words (39 beats) at ``SBR_SMALL``, so the ring
never waits on a window that has not been issued.

The ring holds at least ten window ranges of the widest mode (a three-track
window reads 34 words of three tracks, 102 beats).

Synthesis
---------

Figures are from ``make synth-unit UNIT=sbr_llr FILELIST=rtl/sbr_llr.f`` at
full size, ASAP7 slow corner, before placement. Cells exclude the macros.
The first two runs are of earlier RTL, and the third, with the skid, is of
the previous release's RTL. This release registers the macro inputs, and the
whole unit has not been synthesized alone on it.

.. list-table::
   :header-rows: 1
   :widths: 46 14 10 30

   * - RTL
     - Cells
     - Macros
     - Worst setup slack
   * - One-hot read grant, side queues in flops
     - 281,389
     - 44
     - +252.6 ps
   * - Side queues in register-file macros
     - 174,163
     - 54
     - +213.7 ps
   * - Request skid on the a-priori read port
     - 174,033
     - 54
     - +247.7 ps

Before the side-queue change the worst path ran from ``i_apr_rd_word`` through
the a-priori read grant to ``o_apr_rd_ready``, with the 375 ps port budget at
each end. That path failed by 76.8 ps before the grant was formed one-hot (the
lowest eligible requester at or above the round-robin pointer, or else the
lowest of all). After the side-queue change the worst path ran from
``i_sector_cfg`` into the first register stage of the ring's release tree.
With the skid it runs from ``i_apr_rd_word[75]`` into the grant's address
register. Hold at the fast corner is -50.0 ps before and after the skid.

The layout's constraints (``syn/pnr.sdc``) give a port a quarter period and
add 20 ps of uncertainty. Timed against them with OpenSTA, before placement,
the full-size netlist of the earlier RTL before the skid had +6.9 ps on the
port-to-port path into ``o_apr_rd_ready``, and every request, slot and valid
bit of the 20 requesters and ``i_sector_cfg`` reached ready without a
register. With the skid (the previous release's RTL) the only paths from an
input port to an output port are those from ``i_rst_n`` to ``o_apr_tready``
and ``o_llr_tvalid``, which hold the stream handshakes low in reset, and the
worst slack of the unit is +133.9 ps, from
``i_apr_rd_word`` into ``grant_addr_r``. The request ports reached the grant
registers with +131.3 ps before the skid, so the skid leaves the request side
of the grant as it was. The retry gate on ``o_apr_tready`` adds a third such
path, from ``i_retry_accept`` through one gate, which has not been timed.

Registering the macro inputs adds the even bank's row to the grant registers.
The ring alone (``make synth-unit UNIT=sbr_llr_apr FILELIST=rtl/sbr_llr.f``),
timed with OpenSTA against ``syn/pnr.sdc`` before placement, has +168.3 ps
from ``i_apr_rd_word`` into the grant registers on this release's RTL,
against +136.6 ps on the previous release's. The generic-gate split below is
of earlier RTL, before the skid, and was not measured again.

A generic-gate count with the hierarchy kept (Yosys ``synth -noabc``, macros as
black boxes) shows where the cells go. The side queues were the largest single
structure, and they are state rather than logic.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Part
     - Before
     - After
   * - Side queues of the ten lanes
     - 43,960
     - 0
   * - Rest of the ten lanes
     - 47,240
     - 49,010
   * - A-priori ring logic
     - 20,070
     - 20,070
   * - A-priori response FIFOs, 20 of two words
     - 15,980
     - 15,980
   * - Retirement, write arbiter and sender
     - 14,909
     - 14,909
   * - RAM wrappers, output FIFO and window queues
     - 4,738
     - 4,792
   * - Total
     - 146,897
     - 104,761

The rest is mostly function. Each lane holds a gather word and a pending word
per context (1,024 bits of LLRs), the response FIFOs hold the twenty heads
that the BMU lanes see on their ports, and the ring logic is the address and
eligibility arithmetic of twenty requesters and the release tree.

Soft reset
----------

``i_drain`` starts the drain of a datapath soft reset. No new beat enters the
output FIFO, and the beats already in it are sent. If the last beat sent did
not close its packet, one more beat follows with zero LLRs, TLAST, the abort
flag and ``final_packet`` set, ``first`` clear, the step 16 past the last beat
and its other fields copied. Every packet thus ends with TLAST and no beat
changes while TVALID is high. On the a-priori stream, a packet in progress is
accepted and dropped up to its TLAST without being counted, and TREADY then
stays low. With no packet in progress TREADY is low from the first cycle of
``i_drain``. The registered TREADY for that cycle was decided before the
drain, so ``i_drain`` gates it, and a beat of a packet in progress taken in
that cycle is dropped like the rest of the drain. ``o_drained`` is set once both are done and holds until
``i_clear``, which empties the lanes, the slots, the queues and the ring.

During a hardware reset ``o_llr_tvalid`` and ``o_apr_tready`` are low.
