Sample buffer
=============

The sample buffer keeps the equalized samples and erasure flags of every
buffered sector until the last pass that needs them is done. It is a store of
single-port macros behind ``sbr_ram_sp``, split into fixed segments that a
sector takes from a free list as it writes and gives back in order as the
scheduler releases them. Ten BMU lanes with two contexts each (20 requesters)
read it one 16-step word at a time.

Store
-----

A buffer word holds ``WORD_STEPS`` = 16 steps. Each step carries the three
tracks' equalized samples (``EQ_W`` = 9 bits each) and one erasure flag, so a
word is a ``buf_word_t`` of 448 bits. The erasure flag of a step applies to
all three tracks. Words are always written whole, because the macros have no
write mask.

The physical words are spread over ``NUM_BANKS`` = 4 banks by the two low bits
of the physical word address, so the consecutive words of a segment sit in
consecutive banks. Each bank is one ``sbr_ram_sp`` of
``NUM_SEGMENTS * SEG_WORDS / 4`` words.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Full size
     - ``SBR_SMALL``
   * - ``SEG_WORDS`` (words a segment)
     - 128 (2,048 steps)
     - 32 (512 steps)
   * - ``NUM_SEGMENTS``
     - 40
     - 8
   * - Words in the store
     - 5,120
     - 256
   * - Words a bank
     - 1,280
     - 64
   * - Map entries a slot (``MAP_DEPTH``)
     - 32
     - 8

A bank serves one access a cycle. A write always wins its bank, and reads to
the other banks go ahead in the same cycle.

The choice of each bank is registered before the RAM. Every bank has its own
enable, write enable and address register, and the four banks share one write
data register. These registers drive the inputs of ``sbr_ram_sp`` directly, so
at ``SBR_SMALL`` every macro pin comes straight from a flop, and at full size
(five rows of macros a bank) only the wrapper's row select lies between the
enable register and a macro.

Segments and the segment map
----------------------------

Step s of a sector lives in sector word ``s / 16`` and in segment index
``s / (16 * SEG_WORDS)`` of that sector. Every slot has its own segment map,
indexed by the segment index modulo ``MAP_DEPTH``, that gives the physical
segment and a valid bit. A lane addresses the buffer with its slot and the
sector word, and the map turns that into
``physical segment * SEG_WORDS + word mod SEG_WORDS``.

A sector takes a segment from the free list when it writes the first word of a
segment index that has no map entry. The free list is a FIFO of segment
numbers that holds 0 to ``NUM_SEGMENTS`` - 1 in that order after reset or
``i_clear``. Released segments go to its tail. A segment is on at most one map
at any time, and it is on the free list exactly when it is on no map.

A full-size sector of 36,864 data bits occupies steps 32 to 36,959, which are
sector words 2 to 2,309 and segment indices 0 to 18, so it takes 19 segments.
Two such sectors take 38, and the remaining two are the spares that the
decoder contract relies on (see below). The live segments of one slot always
form a run of consecutive segment indices, never more than ``NUM_SEGMENTS``
long, so ``MAP_DEPTH`` only has to cover the smaller of ``NUM_SEGMENTS`` and the
19 segments of a sector.

Writing
-------

The sequencer sends four steps a beat on ``i_write`` (``buf_write_t``). The
``step`` field is the internal step index of lane 0 and is a multiple of 4.
A sector's beats arrive in step order with no gaps, from step 32 up to its
last buffered step. The write assembler collects four beats into one word and
hands the finished word to a four-entry write FIFO. The FIFO head is written
in the cycle after it reaches the head, since writes have priority. Because a
word arrives at most every four cycles, the FIFO never holds more than two
words.

A beat that belongs to another slot or another word than the one being
assembled closes the current word, which is written with its missing steps
set to zero. ``i_sector_end_valid`` closes the partial word of that slot in
the same way. This only happens after an abort, because a complete sector
ends on a word boundary (L is a multiple of 16).

``o_written[slot]`` is the first step of the slot that is not yet in the store.
It is 0 after reset, ``i_clear`` and ``i_sector_start_valid`` for the slot.
``o_written`` moves to the step after the last step that a word carries at
the clock edge where that word is written into its bank, so a lane can
request any word below ``o_written`` in the cycle it sees it. For a full word
this is ``16 * (word + 1)``. For a word closed early it is the step after the
last beat it received.

Release and hold
----------------

``i_release_valid`` with ``i_release_slot`` and ``i_release_step`` tells the
buffer that no step of that slot below ``i_release_step`` is needed again. The
buffer returns every allocated segment index k of the slot with
``2048 * (k + 1) <= i_release_step`` (512 at ``SBR_SMALL``) to the free list,
oldest first, one segment a cycle. A release step lower than an earlier one of
the same sector has no effect, and a step of 65,535 frees the whole sector.
The scheduler sends releases in order and never for a sector that is held for
retry, so a held sector simply keeps its segments while other sectors take
and return theirs. All segments of a slot are back on the free list within
``NUM_SEGMENTS`` + 4 cycles of its last release, and the scheduler waits that
long before it offers the slot again.

Overflow
--------

If a sector needs a new segment and the free list is empty, ``o_overflow``
pulses for one cycle and the slot drops the word that needed the segment and
every later write until its next ``i_sector_start_valid``. Nothing already in
the store is touched, and ``o_written`` for the slot stops where it was. The
sequencer reacts by aborting the sector, and the scheduler treats the sector's
end step as the lower of the recorded end step and ``o_written``.

Lane read ports
---------------

Each of the 20 requesters (lane ``i / 2``, context ``i % 2``) has a request
port and an in-order response FIFO of two words.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``i_rd_valid[i]``
     - in
     - Request of one word. Held with its fields until ``o_rd_ready[i]``.
   * - ``i_rd_slot[i]``, ``i_rd_word[i]``
     - in
     - Slot and sector word (internal step index divided by 16).
   * - ``o_rd_ready[i]``
     - out
     - The request is accepted in a cycle where valid and ready are both high.
       Ready is high while the requester has fewer than two words accepted and
       not yet popped, and no earlier request of its own is waiting for a bank.
   * - ``o_rdata_valid[i]``, ``o_rdata[i]``
     - out
     - Head of the response FIFO, answers in request order.
   * - ``i_rdata_pop[i]``
     - in
     - Removes the head. Only allowed while ``o_rdata_valid[i]`` is high.

An accepted request passes through the map lookup (cycle 1), bank arbitration
(cycle 2), the RAM access (cycle 3) and lands in the response FIFO at the end
of cycle 4, so the earliest answer is visible four cycles after the request.
The bank that answers each requester is decoded in cycle 3 from the
arbitration result, so a response is a single 4:1 pick of the four bank
outputs.
Every bank has its own round-robin arbiter over the 20 requesters. Consecutive
words of a sector lie in different banks and a bank sees a write at most once
every 16 cycles, so a request whose FIFO has room is answered within 28 cycles.

The load stays well below the bank capacity. Two passes in line keep about
18.1 contexts busy, each reading one word every 32 cycles, which is 0.57 reads
a cycle, and the sample path adds one write every four cycles. That is about
0.82 accesses a cycle spread over four banks.

A lane may rely on the following:

* A word whose steps are all below ``o_written[slot]`` when the request is
  made returns the samples written for that slot. The last word of an aborted
  sector may be partial, and its steps from ``o_written`` on read as zero.
* The words of a slot stay unchanged until the scheduler releases them, which
  it does only after every window that reads them is done.
* A lane must never request a word that is not yet written, that belongs to a
  released segment, or that lies past the end of an overflowed sector. The
  buffer asserts all three in simulation.

Soft reset and clear
--------------------

During ``i_drain`` the buffer keeps writing and serving reads, so lanes that are
finishing aborted windows are not held up. ``o_drained`` is high when no
assembled word or flush is waiting for the write FIFO, the write FIFO is empty
and no read is between request and response FIFO. A word the assembler still
holds open does not count. After its sector's flush it holds only steps past
the written range (at full size the last word of a sector is often partly
filled), which no lane reads, and the clear drops it. ``i_clear`` returns the buffer to its reset state in one
cycle: the free list is full, every map and response FIFO is empty and every
``o_written`` is 0. The RAM contents are not cleared, because every read is
checked against ``o_written``.

While ``i_rst_n`` is low, and in the first cycle after it rises, every
``o_rd_ready`` is low. The response FIFOs are empty from the first reset edge
on.

Buffer size and the decoder contract
------------------------------------

The first a-priori bound of the decoder contract comes from the two spare
segments. Take a two-track sector n with one iteration, followed back to back
by sectors n + 1 and n + 2. Let cycle 0 be the write of the last sample of
sector n, and G the cycles between the last buffered step of one sector and
the first buffered step of the next (G >= 0).

#. Sector n + 1 writes 36,928 steps, 9,232 cycles at four steps a cycle, so
   sector n + 2 starts writing at 9,232 + 2G at the earliest.
#. Sector n + 2 takes a spare for its segment index 0 (sector words 2 to 127,
   504 cycles of samples) and the second spare at 9,736 + 2G. It needs a third
   segment at 10,248 + 2G.
#. Sector n releases nothing until its iteration, because its first pass is
   not its last. Its segment 0 (steps 0 to 2,047) is released once iteration
   windows 0 to 4 have been sent, since window 4 reads steps 1,952 to 2,495.
#. Let the last first-pass LLR of sector n leave at cycle T, and the first
   a-priori beat arrive 7,000 cycles later. At 8 LLRs a cycle the a-priori
   data of window 4 (data bits up to 2,431) is complete 608 cycles after that.
   The window then runs 544 steps at one step every two cycles (1,088 cycles),
   and its packets are sent P cycles after its last core step.
#. No overflow needs T + 7,000 + 608 + 1,088 + P <= 10,248 + 2G, that is
   T + P <= 1,552 + 2G.

The last first-pass window of a full sector (core 384 steps, 448 steps with
warm-up) is issued about 108 cycles before cycle 0 and runs 896 cycles, so T
is about 790 cycles plus its retirement latency. We first put T + P near
1,000, which gave a margin of about 550 cycles at G = 0. The margin test
(``test_top_decoder_apriori_margin``) shows less. In ``make test-long`` on
this release's RTL, with G of 46 cycles and T of 1,019, it overflows the
third sector once the first answer is 434 cycles late, so P is about 191
cycles, T + P about 1,210, and the margin at G = 0 about 340 cycles. After
segment 0, sector n frees a segment every 512 cycles, as fast as sector n + 2
takes them, because the a-priori data arrives at the media rate. Note that the bound does
not hold if sector n uses the whole 2,000-cycle latency allowance and G is
below about 320 cycles. The throughput test prints T, counted from the ADC
word that carries the sector's last data bit, so it errs long by the
latency of the front end and equalizer. P is internal and is not measured.

Synthesis
---------

The figures of this section are of earlier RTL and were not measured again.
The buffer of the previous release's RTL is in the ``make synth`` table of
:doc:`results`.

``make synth`` gave 194,110 cells outside the macros with a worst setup slack
of +734.5 ps at 533 MHz, on the RTL before the response pick. A generic-gate
count with the hierarchy kept (Yosys ``synth -noabc``, macros as black boxes)
put 41,287 of 112,767 gates in the bank module. 37,720 of them were two-input
multiplexers, nearly all in the response network that routes four 448-bit bank
outputs to 20 requesters. With the bank decoded a cycle ahead the bank module
has 32,407 gates and the buffer 103,887.
``make synth-unit UNIT=sbr_sample_buffer FILELIST=rtl/sbr_top.f`` on the
first RTL with the response pick gave 205,000 cells outside 280 macros and
+598.6 ps. There is no run of that target on the old RTL, so this figure
can't be set against the 194,110 of ``make synth``, which uses its own
set-up.

Verification
------------

The unit testbench (``dv/units/buffer``, run by ``dv/tests/test_sample_buffer.py``
at full size and at ``SBR_SMALL``) writes sectors whose samples are a hash of
sector, track and step, reads random written words from all 20 requesters
with random pops, and compares every word with the hash. A stand-in for the
scheduler releases ended sectors in pieces behind the oldest outstanding
read, so segments are reused many times. The tests are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``stream``
     - Data, response order, ``o_written`` after each sector end, release
       and reuse of segments, drained when idle, latency at most 28 cycles.
   * - ``overflow``
     - Three full sectors with no release. The pulses of ``o_overflow``, the
       written pointer of the overflowing slot (stopped at a segment
       boundary) and the intact data of every earlier word.
   * - ``abort``
     - Every second sector ends mid-word. The flushed partial word reads back
       with zeros past ``o_written``.
   * - ``reset``
     - Reset (even seeds) or ``i_clear`` (odd seeds) in mid-traffic, ready low
       in reset and in the first cycle after it, then traffic again.

Segment ownership, the free-list count, reads of written and mapped words
only, and the handshakes are checked by assertions in the RTL during every
run. On this release's RTL the highest latency in ``test_sample_buffer.py``
was 24 cycles, in the full-size ``reset`` run with seed 1 (23 in both
``stream`` runs, 10 at ``SBR_SMALL``).

``dv/formal/sbr_sample_buffer_segments.sby`` proves the segment bookkeeping
at ``SBR_SMALL`` by k-induction: a segment is never allocated while on a map,
never returned while on none, and the free list and the maps together always
hold every segment once (``make formal-segment-ownership``, see
:doc:`verification` for the invariants and figures).
