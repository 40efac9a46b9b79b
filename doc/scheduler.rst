Scheduler
=========

The scheduler keeps a table of the sectors that are in flight, cuts each
sector pass into windows and issues those windows to free engine contexts.
It hands out retirement slots, tracks which windows have been sent, releases
buffer segments behind the last pass of a sector and builds one status record
per completed pass. In three-track mode it also holds the final T0 decisions
that feed the upper sub-detector.

A sector lives in one of ``NUM_SLOTS`` = 4 slots from command preparation until
its last pass is done. Passes of one slot run one after the other, while
passes of different slots overlap freely.

Sector table
------------

``o_sector_cfg[slot]`` is the view of the sector that the BMU and LLR lanes
use. The sequencer never waits, so ``i_sector_start_valid`` and
``i_sector_end_valid`` are taken in any cycle, both in the same cycle if they
name different slots.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``valid``
     - 1 from the sector start until the slot is free again.
   * - ``tag``, ``epoch``, ``data_len``, ``nbr_enable``, ``iterations``
     - From ``i_sector_start`` (``cmd`` and ``epoch``).
   * - ``target_own``, ``target_iti``, ``var_sync``
     - From ``i_sector_start``.
   * - ``mode``, ``llr_scale``
     - From the command, replaced by the retry's values when a retry is
       accepted (see Retry).
   * - ``var_end``
     - From ``i_sector_end``.
   * - ``ended``
     - Set 8 cycles after ``i_sector_end_valid`` for the slot, or by a drain.
   * - ``aborted``
     - Set with ``ended`` if the end record has ``sync_fail`` or any abort bit,
       and by a drain.
   * - ``end_step``
     - ``STEP_BIAS + data_len + EDGE_STEPS`` until ``ended``. Then the same for
       a sector that was not aborted, and the lower of the recorded
       ``end_step`` and the buffer's ``o_written`` for an aborted one. 0 from
       the start of a drain.
   * - ``iterations_done``
     - Number of completed iteration passes.
   * - ``apr_pending``
     - 1 from the completion of the pass before an iteration pass until the
       completion of that iteration pass, and from the cycle after an
       a-priori retry is accepted until that retry pass completes.
   * - ``apr_retry``
     - n from the cycle after retry n is accepted, if it takes a-priori input,
       until that retry pass completes. 0 otherwise.

The 8-cycle delay before ``ended`` covers the buffer's flush of a partial word
after an abort, so ``end_step`` is final and never above what is in the buffer.
Lanes erase every step at or above ``end_step`` once ``ended`` is set, and they
never stall on such a step. The sequencer records as ``end_step`` the first
step that it did not write. Every end record must follow the start record of
its sector, also for a sync failure.

Slots
-----

The slot offered to the register block on ``o_slot_free`` is the lowest free
slot, with ``o_slot_free_valid`` high while any slot is free. A cycle with
``i_slot_take`` high marks it taken. A slot becomes free again when every pass
of its sector is done, the sector is not held for retry, its last status
record has been accepted and its segments are back in the buffer's free list.
For the last point the scheduler waits ``NUM_SEGMENTS`` + 4 cycles after it has
sent the final release.

Windows
-------

A sector of L data bits (a multiple of 16) is cut into windows over internal
step indices. Single, pair and lower windows start their cores at
``STEP_BIAS`` = 64, upper windows start with a longer core so that the rest of
their cores sit ``UPPER_OFFSET`` = 48 steps behind.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Window
     - Core, internal steps
     - Count
   * - Single, pair, lower w
     - 64 + 480w to min(64 + 480w + 479, 64 + L - 1)
     - ceil(L / 480)
   * - Upper 0
     - 64 to min(64 + 527, 64 + L - 1)
     - 1
   * - Upper w > 0
     - 64 + 480w + 48 to min(64 + 480w + 527, 64 + L - 1)
     - ceil((L - 528) / 480) when L > 528

Every window adds ``WIN_WARM`` = 32 warm-up steps on each side, so
``first_step = core_first - 32`` and ``last_step = core_last + 32``. For
L = 36,864 there are 77 windows of each kind. The lower cores are 76 of 480
steps and one of 384, and the upper cores are 528, then 75 of 480, then 336.
A sector of 1,008 bits has lower cores of 480, 480 and 48 and upper cores of
528 and 480. At ``SBR_SMALL`` the core is ``WIN_CORE`` = 96 and the first upper
core 144, with the same rules.

The hardware never divides. A window generator per slot and kind holds the
next core start, adds the core length after each issue and marks the last
window when the next start would reach ``64 + L``.

Window descriptor
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``slot``
     - Sector slot.
   * - ``pass``, ``iteration``
     - ``PASS_FIRST`` with 0, ``PASS_ITER`` with 1 to 3, ``PASS_RETRY`` with
       the retry number, 1 to 3.
   * - ``sub``
     - ``SUB_SINGLE`` (one track), ``SUB_PAIR`` (two tracks), ``SUB_LOWER`` and
       ``SUB_UPPER`` (three tracks).
   * - ``track_low``
     - Lower track of the trellis: 0, or 1 for ``SUB_UPPER``.
   * - ``out_tracks``
     - ``3'b001`` single and lower, ``3'b011`` pair, ``3'b110`` upper.
   * - ``iti``
     - ``ITI_DECIDED`` for upper windows. Otherwise ``ITI_KNOWN`` if the
       sector's ``nbr_enable`` is set and ``ITI_NONE`` if not.
   * - ``apriori``
     - 1 for iteration passes and for retry passes that take a-priori input.
   * - ``first_step``, ``core_first``, ``core_last``, ``last_step``
     - Internal step indices as above, inclusive.
   * - ``rslot``
     - Retirement slot.
   * - ``last_window``
     - The last window of its kind in the pass.

Issue
-----

At most one window is issued a cycle. ``o_issue_valid`` is one-hot over the
lanes, ``o_issue_ctx`` names the context and ``o_issue_desc`` the window. A
window is issued only when a context is free, a retirement slot is free and
its dependencies are met. The context is the lowest free one, counting lane 0
context 0, lane 0 context 1, lane 1 context 0 and so on. It is busy from issue
until ``i_ctx_done[lane][ctx]``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Window
     - Issued once
   * - First pass, single, pair or lower
     - ``i_buf_written[slot] > core_first``, so the buffer word that holds
       its first core step is written (and the warm-up words before it).
   * - Iteration pass, or retry pass with a-priori input
     - ``i_apr_avail[slot] >= min(last_step + 1, 64 + L)``, so the a-priori
       LLRs of every data step of its range are in the ring.
   * - Upper, any pass
     - Lower window w + 1 of the same pass has been issued, or every lower
       window has, and the decision words holding ``first_step - 2`` and
       ``first_step`` are complete in the decision store.
   * - Retry pass without a-priori input, lower or one kind
     - No further condition.

A first-pass window needs its first core word rather than its first word,
so that a window is never issued for a core that lies wholly past an abort.
The lane still stalls on any later step that is not yet written.

Among the windows that may go, the scheduler picks by class, then by sector
age (oldest start first), then lower or single before upper:

#. first passes, single, pair and lower windows,
#. first passes, upper windows,
#. iteration passes,
#. retry passes.

Dependency checks are registered, so a window kind that has just issued
waits one cycle before its next window can go. The upper decision check
visits one slot a cycle in turn. Neither matters at the rate needed, one
window every 55 cycles or so.

After an abort, every first-pass window whose core starts below
``end_step`` is still issued, and no other. Windows already in flight run to
their end. Every pass of an aborted sector follows the same rule, and its
segments are released as usual. A sector found aborted when a pass completes
starts no iteration pass.

Context budget
--------------

The engines have 20 contexts. A pass that keeps pace with the media takes
about 9.1 of them, because a window holds its context for 1,088 cycles and a
new one is needed every 120 cycles. One- and two-track sectors therefore run
their first pass and one iteration of an earlier sector side by side (18.1),
and a three-track first pass takes 18.1 on its own with its lower and upper
windows. When the iteration of a two-track sector falls in the time of
three-track first passes, the two need about 27 contexts, which is more than
the block has.

We resolve this with the priorities above, not with an abort. First passes
always go first, so they keep pace with the media and meet the latency
target, and the iteration runs in the contexts they leave. Its windows wait
for a context with their a-priori data in the ring. Once the ring is full,
``o_apr_tready`` stays low and the decoder is held back to the rate at which
the iteration runs. Nothing is lost, and the values do not change, because no
input of a window depends on when it is issued.

For example, take a 4 KB two-track sector with one iteration followed by two
4 KB three-track sectors, with the decoder at the bounds of its contract
(``test_top_context_limit.py`` in ``make test-long``, on this release's
RTL). The decoder offers the 4,608 a-priori beats in 9,216 cycles, and the block takes
them in 17,250 cycles while every context is busy in 11,944 of the 18,494
cycles of the three-track data. The three-track first passes end 1,476 and
1,459 cycles after their last samples.

The cost of a slow iteration is buffer space, because its sector keeps all 19
segments until the iteration windows that read them are sent. A three-track
sector releases its own segments behind its first pass, so the three-track
sectors after a slowed iteration need few segments at a time. An overflow
is reported only when a writing sector finds no free segment
(:doc:`sample_buffer`), never because the contexts are short. In both
cases that the test plan runs with the decoder at its bounds, one or two
two-track sectors with an iteration ahead of three-track sectors, no sector
overflows.

Retirement
----------

Retirement slots come from a free list of ``RETIRE_SLOTS`` (24) entries, handed
out in issue order. The descriptor of every issued window, with its slot, is
repeated on ``o_retire_valid`` / ``o_retire_desc`` one cycle after the issue,
so the LLR unit queues windows per track and pass in issue order. A slot comes
back with ``i_rslot_free_valid``. A slot is never handed out again while it is
held.

``i_window_sent_valid`` reports that every packet of a window has left, with
the window's descriptor and its quality count. Windows of one kind and pass of
a slot must be sent in issue order, each exactly once, which the scheduler
checks. A pass is complete when every window of every kind in it has been
issued and sent and, for the first pass, the sector has ended.

Release
-------

Segments are released only during the last commanded pass of a sector that is
not held (the first pass if ``iterations`` is 0 or the sector is aborted, the
last iteration otherwise), during the retry pass after which the hold ends, and
by a retry command that releases the hold. After each window is sent,
the release step of its kind becomes the ``first_step`` of the next window of
that kind, and ``o_release_step`` for the slot is the lower of the kinds in
use. When the pass is complete the release step is 65,535. One release leaves
a cycle, the lowest slot first, and only when the step has moved.

For example, in a two-track sector with no iteration the release after window
3 is sent is step 1,952, which frees nothing at full size, and the one after
window 4 is 2,432, which frees segment 0.

Status
------

One ``status_t`` record is made for every completed pass.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``tag``, ``epoch``, ``nbr_in_time``
     - From the sector start.
   * - ``pass``, ``iteration``
     - The completed pass, as in its window descriptors.
   * - ``sync_fail``, ``abort_*``, ``sync_miss``, ``reader_failed``
     - From the sector end.
   * - ``sync_offset``, ``erased_steps``, ``defect_events``, ``mse``
     - From the sector end.
   * - ``end_step``
     - The sector table's ``end_step``.
   * - ``nbr_error_bits``
     - ``i_nbr_error_bits[slot]`` when the record is made, or 0 if the
       sector's ``nbr_enable`` is clear, because the AXI manager keeps the
       count of the slot's previous fetch until a new fetch starts.
   * - ``quality``
     - Sum of ``i_window_quality`` over the windows of the pass, saturating
       at 65,535.

Records leave one at a time on ``o_status_valid`` / ``o_status`` and stay until
``i_status_ready``. Slots waiting to send a record are served lowest first. If
the status queue is full, the record is held, its slot is kept, and the next
pass of that sector does not start. A-priori data for the next iteration can
still arrive, because ``apr_pending`` is set when the pass completes.

Iterations
----------

An iteration pass starts after the previous pass of the sector has completed
and its record has been accepted. Like every pass, it also waits until no
decision word of its slot is still being assembled, queued or counted, and its
windows are held back for 4 cycles after it starts. The LLR unit must bring
``i_apr_avail[slot]`` to ``STEP_BIAS`` or below within 2 cycles of a change of
``iterations_done`` or a fall of ``apr_pending``, so the ring's pointer of the
previous pass is never taken for the new one. Retry passes start under the same rules.

Decision store
--------------

The decision store holds one bit per step of T0 for every slot, in 16-bit
words of sector words 0 to 2,309 (steps 0 to 36,959). Store address
``slot * 2,310 + word`` (9,240 words in all) is split into banks of 1,024
words, each its own ``sbr_ram_sp``, so there are ten banks and the last one
holds 24 words. At full size a bank of 1,024 words is 16 macros and the last
bank is small enough to be built of flops, 144 macros in all. In the layout
set (``SBR_LAYOUT``) there are three banks, and the last one holds 280 words
in five macros (37 in all).

Every bank has its own copy of the enable, write enable, address and write
data, registered one cycle after the write or read is chosen. We added this
stage because synthesis keeps the RAM wrapper as a module and does not buffer
its ports, so a single enable or address net cannot reach all 144 macros
within a cycle. These registers drive the RAM wrapper's inputs directly, and
only its row select (the enable ANDed with a compare of the high address bits)
lies between them and a macro pin. The stage makes a read one cycle longer. A
read chosen in cycle t is in the bank in cycle t + 1 and its word is pushed
into the requester's response FIFO in cycle t + 2.

Every three-track pass starts by clearing the completion state of its slot and
writing the known words. Bit ``i`` of ``edge_bits.pre`` is step ``30 + i``
(sector words 1 to 3, steps 16 to 29 read as 0), and bit ``i`` of
``edge_bits.post`` is step ``64 + L + i`` (two words).

The LLR lanes write the final T0 decision of every core step of every lower
window on ``i_dec_write_*``, one bit a lane and cycle, in step order within a
window. A lane keeps one word being filled per context and writes it when its
step 15 arrives. Lower cores start on word boundaries, so every core word
belongs to exactly one lower window, and a window's words reach the RAM in
order.

Completion is therefore kept per window rather than per word. Each lower
window w of a slot has a fill count, the number of its core words written so
far, and the five edge words have a flag each. A core word is complete when its
offset in its window is below the window's fill count. For example, sector word
40 at full size is offset 6 of window 1 (words 34 to 63), and it is complete
once window 1 has written 7 words. The counts and flags are updated two cycles
after the write is chosen (one cycle after the bank writes it), which keeps
the word-to-window step off the write path. A read can only be chosen after
the count has moved, so it always comes after the write in the bank.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - State
     - Full size
     - ``SBR_SMALL``
     - Flops
   * - Fill count per slot and window
     - 77 windows, 5 bits
     - 384 windows, 3 bits
     - 1,540 (full), 4,608 (small)
   * - Edge word flags per slot
     - 5
     - 5
     - 20

The window of a word ``n`` is ``(n - 4) / 30`` at full size (``/ 6`` at
``SBR_SMALL``). The hardware takes it as ``(n - 4) * 2185 >> 16`` (``10923`` at
``SBR_SMALL``), which is exact for every 12-bit word index. Each read request
has its window and offset worked out in the cycle after it is accepted, before
it can be probed, so the completion test is a lookup of one count and a compare.

The check for the next upper window w uses the window index from its window
generator. Its words ``first_step - 2`` and ``first_step`` are offsets 0 and 1
of lower window w, so it needs a fill count of 2, and for w = 0 they are the
edge words 1 and 2.

A lane reads the store through the ``dec_rd`` ports, which work like the
buffer's read ports with a two-entry response FIFO per requester. A request
for a word that is not complete waits until the word is written, without
blocking the other requesters. Waiting requests are probed in turn, one a
cycle. A probe looks up whether its word is complete and registers the
answer, and the read is made from that answer in the next cycle, so the
lookup and the bank registers are never in the same cycle. Writes have
priority over reads. Once an
aborted sector has ended, a request for a word whose first step is at or
above ``end_step`` is answered without waiting, and its bits are undefined.
The lane erases those steps anyway, and this way a request made before the
abort never hangs.

Retry
-----

A sector whose command has ``hold`` set is held once all its commanded passes
are done and their records accepted. It keeps its slot and its buffer
segments, and firmware runs retry passes on it with ``RETRY`` commands until
the hold ends. Other sectors start, run and release as usual meanwhile, and a
sector that finds no free segment is aborted with an overflow rather than
taking one from a held sector (see :doc:`sample_buffer`).

What the retries do is set by the retry policy of the sector's zone
(``zone_cfg_t.retry``, words 8 and 9 of the zone table). The scheduler copies
the policy into the slot while the register block offers the prepared command
(``i_policy_valid``), so a zone write after that does not change it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Policy field
     - Meaning
   * - ``retries``
     - Retry passes the sector may run, 1 to 3. The value 0 acts as 1.
   * - ``keep``
     - 0: the hold ends when the last retry pass completes. 1: the sector
       stays held after its last retry until a retry command releases it.
   * - ``action[n]``
     - What retry n + 1 runs, from the table below.
   * - ``scale``
     - LLR scale of a ``RETRY_SCALE`` retry.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Action
     - Mode
     - LLR scale
     - A-priori input
   * - ``RETRY_COMMANDED`` (0)
     - ``retry_t.mode``
     - ``retry_t.llr_scale``
     - ``retry_t.apriori``
   * - ``RETRY_THREE`` (1)
     - Three tracks
     - The command's
     - No
   * - ``RETRY_SCALE`` (2)
     - The command's
     - ``scale``
     - No
   * - ``RETRY_APRIORI`` (3)
     - The command's
     - The command's
     - Yes

"The command's" means the value from the sector's own command, whatever an
earlier retry used. A zone whose words 8 and 9 have zeros in these fields
allows one retry as commanded, after which the hold ends.

A retry command names the sector by its tag and is accepted in any cycle
outside reset and drain. If a held sector has the tag, one of three things
happens:

* With ``release_hold`` set, no pass runs and no record is made. The sector
  is released (one release of step 65,535) and its slot freed. This works
  whether or not retries are left.
* With ``release_hold`` clear and fewer than ``retries`` retries run so far,
  retry n (counting from 1) starts at once. Its descriptors, LLR packets and
  status record carry ``PASS_RETRY`` and iteration n. When its record is
  accepted, the sector is held again if n is below ``retries`` or ``keep``
  is set, and otherwise it is released and its slot freed.
* With ``release_hold`` clear and every retry used (only possible with
  ``keep`` set), the command is rejected.

A retry command with no held sector of its tag is rejected too. This includes
a sector whose retry pass is still running, so firmware waits for the retry's
status record before it sends the next one. A rejected command changes
nothing, and ``o_ev_retry_reject`` pulses for one cycle in the cycle after the
command is accepted.

A retry pass with a-priori input works like an iteration pass. From the cycle
after the command is accepted, ``apr_pending`` is set and ``apr_retry`` is n,
so the LLR unit takes the decoder's beats for this sector that carry retry
number n in their sideband, and the windows wait for them as in the issue
table. A retry of an aborted sector follows the abort rule and never takes
a-priori input, because an aborted sector is not decoded, so a
``RETRY_APRIORI`` retry of it runs without one.

For example, take a zone with ``retries`` = 2, ``keep`` = 0, ``action[0]`` =
``RETRY_APRIORI`` and ``action[1]`` = ``RETRY_THREE``, and a two-track sector
with ``hold`` and one iteration. It makes the records of pass 0 and of
iteration 1 and is then held. The first ``RETRY`` for its tag runs a two-track
pass with a-priori input, whose beats carry retry number 1, and makes a record
with pass 2 and iteration 1. The sector is held again. The second ``RETRY``
runs a three-track pass with the command's scale (pass 2, iteration 2), which
releases the segments as its windows are sent, and the slot is freed after
its record. A third ``RETRY`` for the tag is rejected.

Soft reset and clear
--------------------

During ``i_drain`` no window is issued and no retry is accepted, while sector
records, sent windows and decision writes are still taken. ``o_drained`` is
high when no context is busy and no decision word is waiting to be written.

A drain stops the data that busy contexts may be waiting for. The buffer stops
writing samples, the AXI manager throws away neighbor beats still on their way,
and the a-priori stream is dropped. So from the cycle after ``i_drain`` rises,
every valid slot is ``ended`` and ``aborted`` with ``end_step`` = 0, as after
an abort, and a sector that starts during the drain is treated the same way.
The lanes then erase every step of every sector in flight and wait for
nothing, so each busy context runs to its ``last_step`` and ``o_drained``
rises. An end record that arrives during the drain changes none of the three
fields. Passes can complete during the drain and make status records, which
the clear throws away with the status queue. An iteration pass that waits
for its a-priori data when the drain starts issues no further window, so it
completes during the drain and moves ``iterations_done`` without a final
LLR packet.
``i_clear`` returns every slot, context, retirement slot and flag to its reset
state in one cycle. While ``i_rst_n`` is low, and in the first cycle after it
rises, ``o_slot_free_valid``, ``o_retry_ready``, ``o_dec_rd_ready`` and every
valid output are low.

Synthesis
---------

``make synth-sbr_scheduler`` (full size, ASAP7 slow corner, before placement)
gave 71,400 cells and 144 macros with a worst setup slack of +37.2 ps before
the retry policy, and 72,332 cells with -37.2 ps on 3 endpoints after it. The
worst path ran from a window generator's core start through the issue choice
into a generator's count, and about 300 ps of it was the count's increment.
With the count's successor in a register that was incremented under the
issue, the scheduler failed by 2.7 ps on one endpoint, because ABC maps the
generator alone and started the successor's carry chain at the late issue
input. The successor is now the count plus one on every cycle, and the issue
only selects it. The successor is stale in the cycle after an issue, when the
issue stage cannot pick the same generator again (its ready bit is cleared for
that cycle). This version gives 72,067 cells and 144 macros with +109.3 ps,
and its worst path ends at the issue stage's ready register. Before the store
was banked the worst slack was -5,758.5 ps, almost all of it in the one enable
net into every macro.

Verification
------------

The unit testbench (``dv/units/scheduler``, run by
``dv/tests/test_scheduler.py`` at full size and at ``SBR_SMALL``) surrounds the
scheduler with stand-ins for the sequencer, the buffer's written pointers, the
decoder's a-priori pointer, the engine contexts (one step every two cycles,
stalling on samples and on decisions) and the LLR unit's sending. It checks
every issued window against the tiling above, the descriptor fields, the issue
rules of the table above, context and retirement-slot reuse, every status
record, every release (never below an unsent window, never for a held sector or
a pass that is not the last) and the decision words read by upper windows. The
tests are ``one``, ``two`` and ``three`` (one mode each), ``mix`` (random
modes, lengths, iterations, holds, retry policies and aborts, some with the
buffer stopping short as after an overflow), ``retry`` (held sectors under
random retry policies, retried with every action or let go, and commands that
must be rejected: unknown tags, sectors still running and sectors with no retry
left) and ``drain``. A retry's mode, LLR scale, a-priori flag, ``apr_retry``
and retry number are checked on every window it issues and in its record. The
``drain`` test starts a drain while a window runs in a sector that is still
being written, and stops the buffer, the a-priori source and the sender with
it. The drain must end with every stand-in context idle, and the clear must
free every slot.

``dv/formal/sbr_scheduler_order.sby`` checks at ``SBR_SMALL`` that the window
generators and the issue stage hand out the windows of every slot and kind
once each and in step order, that retirement repeats the issue order, and
that no busy context or held retirement slot is given out. The same harness
checks that the issue cannot stall. When a window of a running pass has its
inputs (buffer words, a-priori or decision words as in the issue table), a
context and a retirement slot are free and no drain is on, some window appears
on ``o_issue_valid`` within 3 cycles, and it is repeated on ``o_retire_valid``
a cycle later. A bound of 2 fails, because the dependency and the issue are
both registered. The inputs are free apart from the rules stated in the
harness, one of which is that a pass keeps running while a window of it is
pending. The proof is by k-induction at depth 3 with Yices
(``make formal-window-order``) and closes, so it holds in every reachable
state. :doc:`verification` gives its result and run time.
