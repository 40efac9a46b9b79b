Interface
=========

Saraburi-TDMR has one clock and one reset. The AFE, the APB4 registers, both
AXI4-Streams and the AXI4 manager all run on ``i_clk`` (533 MHz), and
``i_rst_n`` is a synchronous active-low reset. Widths below name the package
parameters of ``rtl/sbr_pkg.sv`` with their full-size values.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock, also the AFE sample clock.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous active-low reset.
   * - ``i_adc_sample``
     - in
     - 3 x 4 x 7
     - Reader r, lane l in bits ``[(r*4+l)*7 +: 7]``, two's complement. Lane 0 is
       the earliest sample of the cycle.
   * - ``i_read_gate``
     - in
     - 1
     - Rises at the start of a sector read, falls after the postamble.
   * - ``i_servo_gate``
     - in
     - 1
     - High while the head is over a servo field. Samples are dropped and every
       loop holds.
   * - ``o_afe_phase``
     - out
     - 6
     - Sampling phase code to the AFE, in 1/64 of a bit.
   * - ``o_afe_freq``
     - out
     - 10
     - Sampling frequency code to the AFE, two's complement.
   * - ``i_apb_*``, ``o_apb_*``
     - 
     - 16-bit address, 32-bit data
     - APB4 completer with PSTRB, PPROT (ignored) and PSLVERR.
   * - ``o_llr_*``, ``i_llr_tready``
     - out
     - 128 data, 35 user
     - LLR stream to the decoder, see the stream formats below.
   * - ``i_apr_*``, ``o_apr_tready``
     - in
     - 128 data, 30 user
     - A-priori stream from the decoder.
   * - ``o_axi_*``, ``i_axi_*``
     - 
     - 40-bit address, 128-bit data, 4-bit ID
     - AXI4 manager, all five channels.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt.

The AFE phase and frequency codes, their latency and the AFE's contract are
given in :doc:`timing`.

.. include:: interface_registers.rst

.. include:: interface_streams.rst

.. include:: interface_axi.rst

Decoder contract
----------------

The throughput target holds only if the LDPC decoder keeps to four bounds.
The block reports a sector that overflows when a bound is broken, and data
already buffered is never overwritten.

* The first a-priori beat of a sector arrives at most 7,000 cycles after the
  sector's last first-pass LLR beat has left.
* From then on a-priori data arrives at no less than 8 LLRs a cycle, sustained.
* ``i_llr_tready`` is low for fewer cycles a sector than the sector's
  non-data time less a margin of 16 cycles. The non-data time is
  (``preamble_len`` + ``sync_len`` + ``postamble_len``) / 4 cycles plus the
  cycles of low read gate before the next sector. At the minimum format
  (160, 16 and 32 bits) with one low ADC word between sectors this allows
  fewer than 37 cycles a sector.
* ``i_llr_tready`` never waits on ``o_apr_tready``.

The bounds are on what the decoder offers. The block can take a-priori data
more slowly than 8 LLRs a cycle, and then holds ``o_apr_tready`` low while
its a-priori ring is full. This happens when the iteration of a two-track
sector meets three-track first passes, which together need more engine
contexts than the block has. The first passes keep their pace and the
iteration runs behind them (see :doc:`scheduler`, context budget). The decoder
must still keep ``i_llr_tready`` to its own bound meanwhile.

The 7,000-cycle bound follows from the sample buffer's two spare segments. A
two-track sector with an iteration releases its first segment only after the
iteration windows that read it have run, and those need the a-priori data of
their whole range. The derivation, with the conditions under which it holds,
is in :doc:`sample_buffer`.

Reset
-----

The reset is synchronous, so it takes hold at the first rising clock edge
with ``i_rst_n`` low. From that edge until ``i_rst_n`` rises no port accepts
a transfer: ``o_apb_pready``, ``o_apr_tready`` and every AXI ready output are
low, and ``o_llr_tvalid`` and every AXI valid output are low. In the cycle
before that first edge after power-up the registered outputs have no defined
value. The first APB access may start in the first
cycle after ``i_rst_n`` rises and completes normally. Every register returns
to its reset value, the queues are empty and the epoch is 0.

The datapath soft reset is started by a register write (see the register
map). It aborts every sector, clears the buffer, the queues and the engine
contexts, and keeps the register and zone-table contents. The block drains
before it clears, because an AXI transaction can't be cancelled and a stream
can't drop TVALID:

#. No new AXI requests are issued. Outstanding read data is accepted and
   discarded. Write bursts in progress finish with WSTRB zero.
#. A held LLR beat is sent unchanged, because AXI4-Stream does not allow a
   beat under TVALID to change. If that beat did not end its packet, one more
   beat follows with zero data, TLAST, the abort flag and the final-packet
   flag set.
#. An a-priori packet in progress is accepted and discarded up to its
   TLAST, and ``o_apr_tready`` then stays low for the rest of the soft reset.
   With no packet in progress, ``o_apr_tready`` is low from the cycle after
   the write that starts the soft reset completes.
#. The datapath clears, the epoch increments and the done bit is set.

A-priori beats that arrive after the soft reset carry the old epoch in TUSER
and are accepted and discarded, so a decoder that was not reset can't block
the a-priori ring or feed a sector that reuses its tag. APB accesses are served
throughout the soft reset.
