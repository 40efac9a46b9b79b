AXI4 manager
------------

The AXI4 manager fetches the data of the neighbor track K, which an earlier
read has already decoded, into the neighbor buffer. The lanes read K's bits
from there for the causal ITI of the lowest track, and the equalizer gets them
as a stream for T0's slicer. The write channels carry the diagnostic capture
(see :doc:`capture`).

Neighbor fetch
~~~~~~~~~~~~~~

When a command with ``nbr_enable`` set takes a sector slot, the register block
sends a fetch request (slot, ``nbr_addr``, ``data_len``) to the AXI manager.
The fetch reads ``ceil(data_len / 128)`` beats from ``nbr_addr`` up. Data bit
i of K is bit ``i mod 8`` of byte ``nbr_addr + i / 8``, so beat b carries data
bits 128 b to 128 b + 127 in ``RDATA[127:0]`` in that order. The manager
ignores bits 3:0 of ``nbr_addr``, which are 0 in every command that the
register block accepts.

Fetch requests wait in a queue of four, one per slot, and are served in
order. Each fetch is cut into bursts with these attributes:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Value
   * - ``ARID``
     - 0 for every burst, so data returns in request order
   * - ``ARBURST``
     - INCR
   * - ``ARSIZE``
     - 4 (16-byte beats)
   * - ``ARLEN``
     - The beats left in the fetch, or the beats left to the next 4 KB
       boundary if that is fewer, minus 1. A burst never crosses a 4 KB
       boundary and holds at most 256 beats.
   * - ``ARLOCK``
     - 0
   * - ``ARCACHE``, ``ARPROT``
     - ``AXI_CFG.cache`` and ``AXI_CFG.prot``, sampled when the burst is
       issued

A 4 KB sector at an aligned address (288 beats) thus goes out as one burst
of 256 beats and one of 32. The manager issues at most one AR every two
cycles. ``RREADY`` is high in every cycle outside reset, so the manager never
stalls read data.

A burst is issued in the cycle before its ``ARVALID`` rises. It takes its
attributes and its limit from ``AXI_CFG`` as the register holds it in that
cycle, and it is issued only while fewer bursts than that limit are in flight.
The limit is ``AXI_CFG.outstanding``, where 0 counts as 1, and a burst is in
flight from its AR handshake to its last R beat. Because a burst on AR is
never withdrawn, it counts against the limit it was issued under, so after the
limit is lowered more bursts than the new limit can be in flight until the
older ones finish. For example, a write of ``AXI_CFG`` with ``PREADY`` high in
cycle A applies to the bursts whose ``ARVALID`` rises in cycle A + 2 or later.

A response other than OKAY on a beat marks every K bit of that beat with the
error flag. Such bits still count as arrived, and the BMU leaves them out of
the ITI. For each such beat ``o_ev_nbr_error`` pulses once (counted in
``ERR_COUNT4``), and the slot's error count grows by the number of data bits
in the beat, which is 128, or ``data_len - 128 b`` for a last beat b that is
only partly data. The sector's status record carries the count as
``nbr_error_bits``.

When a slot is taken again while an old fetch for it is still in the queue
or in flight, the old fetch is dropped. Its queued bursts are not issued, and
its returning beats are accepted and thrown away, and their errors are not
counted. Only the newest fetch of a slot writes the buffer.

Write channels
~~~~~~~~~~~~~~

Only the diagnostic capture writes, on ``AWID`` 1, in INCR bursts of at most
16 beats that never cross a 4 KB boundary, with at most 4 bursts in flight.
``BREADY`` is high outside reset. Burst attributes, data layout and
responses are given in :doc:`capture`. Reads and writes are independent, and
the manager makes no ordering promise between them.

Neighbor buffer
~~~~~~~~~~~~~~~

The buffer holds K for each of the four slots in 16-step words, addressed by
internal step (word w holds steps 16 w to 16 w + 15). Each step has a K bit and
an error flag (``nbr_word_t``, bit j of ``bits`` and ``error`` is step
16 w + j). Words are filled from three sources:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Words
     - Contents
   * - 1 to 3 (steps 16 to 63)
     - ``edge_bits.pre[i]`` at step 30 + i, loaded at the sector start. Steps
       16 to 29 read as 0.
   * - 4 to 3 + ``data_len``/16
     - Fetched data bits, data bit i at step 64 + i, with the beat's error
       flag
   * - the next two words
     - ``edge_bits.post[i]`` at step 64 + ``data_len`` + i, loaded at the
       sector start
   * - any other word
     - 0, no error

Edge bits never carry the error flag. They are loaded when
``i_sector_start_valid`` names the slot, also in a sector without a fetch.
``data_len`` in the table is that of the slot's latest fetch.

The progress outputs of a slot describe its latest fetch, and a sector start
without a fetch leaves them as they are, even while that fetch is still in
flight:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Meaning
   * - ``o_nbr_complete[s]``
     - High once every beat of the slot's latest fetch has arrived (OKAY or
       not). Low after reset, after a soft reset, and from the cycle after a
       new fetch for the slot is accepted.
   * - ``o_nbr_written[s]``
     - Every step below this bound is in the buffer. It is 30 until the edge
       bits are loaded, then 64 + 128 n after n beats, and 96 + ``data_len``
       once the fetch is complete. Within one fetch it only moves up. A new
       fetch for the slot sets it back to 30.
   * - ``o_nbr_error_bits[s]``
     - Data bits of the latest fetch that came in beats with an error
       response

A beat is counted in ``o_nbr_written`` and ``o_nbr_complete`` in the second
cycle after its R handshake, and it can be read from then on. Its error bits
reach ``o_nbr_error_bits`` one cycle later. Because the banks' inputs are
registered, the beat is written to its bank only in the cycle it is counted,
and a read request taken in that cycle reaches the bank two cycles later.
For a sector without a fetch the outputs belong to an earlier sector, or mean
nothing if the slot has never had a fetch. So every user qualifies them with
the command's ``nbr_enable``: the sequencer, the BMU lanes (which read K only
with it) and the status record.

Lane reads
~~~~~~~~~~

There are 20 requesters, one per lane and context (requester ``2 l + c``).
A requester offers a slot and a word on ``i_rd_valid``, ``i_rd_slot`` and
``i_rd_word``, and the request is taken in a cycle with ``o_rd_ready`` high.
Answers come back in request order through the requester's own queue of four
words. ``o_rdata`` is valid while ``o_rdata_valid`` is high, and
``i_rdata_pop`` removes it. ``o_rd_ready`` is low while the requester already
has a request waiting for a bank, or while four answers are owed to it
(waiting, in flight or queued), so a requester can have several reads in
flight and the queue never overflows. The answer to a request taken in cycle
a can be popped from cycle a + 4 on.

A requester asks only for words already in the buffer. A data or pre-data
edge word w may be requested once ``16 (w + 1) <= o_nbr_written[slot]``, and a
post-data edge word at any time after the sector start. The buffer does not
check this.

The data sit in four banks, each holding two of the eight words of a beat, so
that each bank can answer one read a cycle. Word w of the data lies in bank
``((w - 4) / 2) mod 4``. Edge and zero words take a bank slot in the same way,
which keeps the latency fixed. Each bank serves the stream first and then the
waiting lane requests in round-robin order, starting after the requester it
served last.

Equalizer stream
~~~~~~~~~~~~~~~~

``i_stream_start`` starts a stream of K bits for slot ``i_stream_slot`` from
step ``i_stream_step``. With the start in cycle t, ``o_stream_bits`` carries
steps ``i_stream_step + 4 k`` to ``i_stream_step + 4 k + 3`` in cycle
t + 6 + k, lane 0 the earliest step, for every k from 0 on. Before cycle
t + 6 it is 0. The stream runs until the next start or a soft reset, and a
new start may come in any cycle and replaces the old stream. The first step
may be any step, not only a multiple of 4 or 16.

The stream reads one word every four cycles with priority over the lanes,
so it never stalls or runs dry. Its bits are correct only for words that are
in the buffer when they are read, about three cycles before they leave. This
holds for every word when the fetch was complete and the edge bits loaded
before the start. The stream does not stop for gaps in the sample stream, so
after a gap the equalizer must start it again.

Drain and reset
~~~~~~~~~~~~~~~

While ``o_drain`` from the register block is high the manager accepts no fetch
request and issues no new burst. An AR or AW already presented stays valid
until its handshake. Returning beats are accepted and thrown away uncounted,
and write bursts already issued finish with ``WSTRB`` zero. A beat is judged
by the drain of the cycle of its handshake, so a beat taken in the cycle
before ``o_drain`` rises is still kept and its error counted. The manager
reports drained (``o_drained`` high) once no AR is pending, every read burst
has returned its last beat and every write burst has had its response. The
clear that follows empties the fetch queue, the lane queues and the stream,
and sets every slot back to no fetch, with ``o_nbr_complete`` low,
``o_nbr_written`` 30 and ``o_nbr_error_bits`` 0.

While ``i_rst_n`` is low, ``ARVALID``, ``AWVALID`` and ``WVALID`` are low and
``RREADY``, ``BREADY``, ``o_fetch_ready`` and ``o_rd_ready`` are low. Ready
outputs rise in the second cycle after reset ends.
