Diagnostic capture
==================

The capture copies a window of sample-path words into memory through the
write channels of the AXI4 manager, so that firmware can look at what a
sector's samples really looked like. One capture runs at a time. It is armed
by a sector whose command has ``capture`` set, starts at a programmed step
relative to that sector's sync mark, and writes ``CAPTURE_BEATS`` 128-bit
beats from ``CAPTURE_ADDR`` up. The sample path never waits for it. If memory
can't keep up, the capture stops and reports how far it got.

The capture sits in ``sbr_axi`` as ``sbr_capture``. Its registers are in
:doc:`interface` (``CTRL.capture_enable``, ``CAPTURE_ADDR_LO``/``HI``,
``CAPTURE_BEATS``, ``CAPTURE_CFG``, ``CAPTURE_STATUS`` and
``CAPTURE_WRITTEN``).

Sources
-------

``CAPTURE_CFG.source`` picks one of three word streams. Each cycle brings one
word, and a word is turned into a fixed number of bytes:

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 38 20

   * - Source
     - Word
     - Bytes
     - Layout
     - Beats a cycle
   * - 0
     - ADC word on ``i_adc_sample``
     - 12
     - Reader r, lane l in byte 4 r + l, sign-extended to 8 bits
     - 0.75
   * - 1
     - Front-end word (``sbr_frontend`` ``o_sample``)
     - 15
     - The 120 bits of the word as on the port, reader r, lane l in bits
       10 (4 r + l) + 9 to 10 (4 r + l)
     - 0.9375
   * - 2
     - Equalized word of track ``CAPTURE_CFG.track``
     - 8
     - Lane l in bytes 2 l and 2 l + 1, sign-extended to 16 bits
     - 0.5

Code 3 of ``source`` acts as 0, and ``track`` 3 acts as 2. All values are
little-endian: byte 0 is bits 7 to 0.

The words are concatenated in stream order into one byte stream, with no gap
and no padding, and beat k of the capture holds bytes 16 k to 16 k + 15 of
it, byte i in ``WDATA[8 i + 7 : 8 i]``. Beat k is written at
``CAPTURE_ADDR`` + 16 k (bits 3:0 of the address are ignored). A word can
straddle two beats. For example, with ADC words, beat 0 holds word 0 and the
first four bytes of word 1 (reader 0), and beat 2 ends exactly at the end of
word 3.

Window
------

We name a word by the step of its lane 0, using the sequencer's numbering
(data bit 0 is step 64, see :doc:`sync`):

* a front-end word carries the step that ``seq.step`` gives in the same
  cycle,
* an ADC word carries the step of the front-end word it becomes 7 cycles
  later (``FE_LATENCY``). This is nominal, because the reader delays of the
  interpolator move the samples by up to a few bits,
* an equalized word carries the step of its lanes as the sync unit counts
  them, that is the front-end word of 14 cycles earlier.

Steps run on before the sync mark and after the sector at 4 a cycle, so every
word has a step, negative ones included.

The window starts with the first word that holds step 64 + ``CAPTURE_CFG.start``
in any lane (``start`` is signed, in steps), and then takes every following
word of the stream, until ``CAPTURE_BEATS`` beats are full. Lanes before the
start step in that first word are captured too. Take the example of
:doc:`sample_path`, where the mark ends in lane 2 of eq word 1000. With the
equalized source and ``start`` = 0, the first word is eq word 1000, whose
lanes hold steps 61 to 64, so the capture begins with the last three bits of
the mark. A window that runs past the sector's end goes on with whatever the
stream carries.

The words pass through a delay line of 48 cycles, so a window can begin before
the sync mark is known. The earliest start that always works is:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Source
     - Smallest ``start``
     - Covers
   * - ADC
     - −72
     - The sync mark and at least 40 preamble bits (nominal)
   * - Front end
     - −100
     - The mark and at least 68 preamble bits
   * - Equalized
     - −156
     - The mark and at least 124 preamble bits

An earlier start is clamped to the oldest word still in the delay line, the
one that reached its port 47 cycles before the start record. A later start
has no limit, and the unit simply waits for its word. The start record keeps
its timing relative to the mark with the soft mark search (see :doc:`sync`),
so the smallest starts above hold for both searches.

Arming
------

The capture is armed by the sector start record (``i_sector_start_valid``,
sent 4 cycles after ``seq.sync_pulse``, or 2 cycles after it with the soft mark
search) when all of these hold:

* the command's ``capture`` bit is set,
* ``CTRL.capture_enable`` is set,
* no capture is busy (``CAPTURE_STATUS.busy`` is low),
* no soft reset is in progress.

Otherwise the sector is not captured, and nothing records that. The sync mark
of a sector that arrives while a capture is busy does not move that capture's
window, which stays tied to the steps of its own sector. Whether a capture is
busy is decided at the start record, so a sector whose sync pulse comes just
before the previous capture ends is still captured, from the steps of its own
sector. A sector whose mark is never found is never captured. ``CAPTURE_ADDR`` and ``CAPTURE_BEATS``
are sampled when the capture is armed. ``CAPTURE_CFG`` is used as it is in
every cycle, because it selects what enters the delay line, so firmware must
not change it between pushing a capture command and the end of its capture.
With ``CAPTURE_BEATS`` = 0 the capture ends at once without a write.

Arming clears ``CAPTURE_STATUS`` and ``CAPTURE_WRITTEN``, and sets ``busy``,
``valid``, the tag and the epoch of the sector.

Writes
------

Packed beats go into a FIFO of 64 beats (a RAM). A burst is issued only once
all of its beats are in the FIFO, so ``WVALID`` never waits for data once a
burst has started. The FIFO decides each RAM read one cycle before the RAM
does it and reads ahead into three output registers, which is one more than
the read latency alone needs, because the decision cannot see the pop of the
cycle in which the RAM reads. Bursts have these attributes:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Value
   * - ``AWID``
     - 1 (neighbor reads use ID 0)
   * - ``AWBURST``, ``AWSIZE``, ``AWLOCK``
     - INCR, 4 (16-byte beats), 0
   * - ``AWLEN``
     - 16 beats, or the beats left to the next 4 KB boundary if fewer, minus
       1. At the end of the window the rest goes out as a shorter burst.
   * - ``AWCACHE``, ``AWPROT``
     - ``AXI_CFG.cache`` and ``AXI_CFG.prot`` as the register holds them in
       the cycle before ``AWVALID`` rises
   * - ``WSTRB``
     - All ones, except in a soft reset (below)

So the bursts of a window follow from its address and length alone. A window
of 50 beats at an address 0xFA0 into a 4 KB page goes out as bursts of 6, 16,
16 and 12 beats. At most 4 bursts are in flight, counted from ``AWVALID`` to
the B handshake. ``BREADY`` is high in every cycle outside reset. The write
data of a burst can start before its AW handshake.

A write response other than OKAY is counted in ``CAPTURE_STATUS.errors``,
which saturates at 255. The capture goes on, and the beats of that burst
count as written.

The capture is done when the last beat has been written and every response
has come back. ``busy`` then falls and ``done`` rises.

Backpressure and overrun
------------------------

The write side can send one beat a cycle, so with a memory that keeps up
every source has room to spare. A stall of the W channel fills the FIFO at the
source's rate, and the FIFO absorbs a stall of about 85 cycles with ADC words,
68 with front-end words and 128 with equalized words.

When a packed beat finds the FIFO full, the capture stops. That beat and every
later word are dropped, the beats already in the FIFO are written as usual,
and ``CAPTURE_STATUS.overrun`` is set along with ``done``. Note that one more
beat than the FIFO holds can be waiting at that point, because a burst is
issued on AW as soon as its beats are packed and its first beat then moves
into the W output register, whatever AWREADY and WREADY do. A capture whose W
channel stalls from the arming on therefore keeps exactly 65 beats (64 in the
FIFO and one on W). What is in memory
is then the first ``CAPTURE_WRITTEN`` beats of the window, in place, and
nothing after them was written. The sample path is never stalled, since the
capture only observes it.

Status
------

``CAPTURE_STATUS`` and ``CAPTURE_WRITTEN`` describe the latest capture and
keep their values through a soft reset until the next capture is armed. When
a status record enters the status queue and its tag and epoch are those of
the latest capture, the register block adds the capture's state at that
moment to the record (``capture_done``, ``capture_error``,
``capture_overrun`` and ``capture_errors``, see :doc:`interface`). The
first-pass record often enters the queue while a long capture is still
running, which ``capture_done`` = 0 shows. ``CAPTURE_STATUS`` has the final
values.

Soft reset
----------

During the drain of a datapath soft reset the capture takes no more words and
issues no new burst. An AW that is already presented stays valid until its
handshake. Every beat still owed to a burst already issued goes out with
``WSTRB`` zero and ``WDATA`` zero. A beat that was presented before the
drain began keeps its data and strobes, as AXI requires, and so does a beat
loaded in the cycle before the drain, whose ``WVALID`` rises in the drain's
first cycle. The capture
reports drained once every issued burst has had its response, and the beats
left in the FIFO without a burst are dropped by the clear. ``aborted`` and
``done`` are set if the capture had not finished.

Verification
------------

``dv/tests/test_capture.py`` runs ``sbr_capture`` alone against an AXI memory
in ``dv/units/axi/sbr_capture_tb.sv``, with random words on all three sources
and one triggering sector, or two when a capture is armed just as the one
before it ends. The expected bytes are computed in Python from the
recorded stimulus by the rules above, and every strobed beat in memory is
compared with them. The tests cover each source and track, starts at the
smallest values above and beyond them, a 4 KB crossing, a W stall that the
FIFO absorbs and one that overruns it, an error response, a soft reset with a
burst open, and the cases that must not arm. They run in ``make test``.

At the top level ``dv/tests/test_top_capture.py`` captures each source
during a sector and compares the bytes in the testbench's memory with the
recorded ports. It also covers a window across 4 KB boundaries, the
outstanding limit, write backpressure with and without overrun, a write
error response, a soft reset in mid-burst and arming. One source (T0's
equalized samples) runs in ``make test`` and the rest in ``make test-long``.
``dv/tests/test_top_capture_rearm.py`` (in ``make test``) reads pairs of
capturing sectors with the first capture's write response held so that it
comes from 9 cycles after to 8 cycles before the second sector's sync pulse,
with the mark ending in every lane. The second sector must be captured from
its own window or not at all, and not captured once the response comes at or
after its start record.
