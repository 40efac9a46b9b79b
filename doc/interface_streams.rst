Streams
-------

Both streams are AXI4-Stream with 128-bit TDATA and no TKEEP or TSTRB. A beat
carries 16 LLRs of one track: LLR ``i`` is in ``tdata[8i+7:8i]``, two's
complement, positive meaning bit 0, and belongs to data bit ``step + i``,
where ``step`` is the plain data bit index in TUSER (no bias, always a
multiple of 16). TVALID, TDATA, TLAST and TUSER hold steady from the cycle
TVALID rises until TREADY is seen high.

LLR stream
~~~~~~~~~~

The block sends one packet per window and output track. A packet covers the
window's core steps in step order, 30 beats for a 480-step core, and ends with
TLAST. Packets of one track and pass leave in step order, and the scheduler
puts first passes first. Between packets of different tracks, passes or
sectors the order is otherwise free, because it follows the order in which
windows complete, so the decoder must sort them by ``tag``, ``epoch``,
``track`` and ``pass``. Packets follow each other with no idle cycle when
their data is ready. LLRs are in -127 to 127 and are zero on erased steps.

.. list-table:: ``o_llr_tuser`` (``llr_user_t``, 35 bits)
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - [34:27]
     - Sector tag from the command.
   * - ``epoch``
     - [26:25]
     - Datapath epoch, incremented at every datapath soft reset.
   * - ``track``
     - [24:23]
     - Detected track, 0 to 2 for T0 to T2.
   * - ``pass``
     - [22:21]
     - 0 first pass, 1 global iteration, 2 retry.
   * - ``iteration``
     - [20:19]
     - Iteration number of an iteration pass, retry number (1 to 3) of a
       retry pass.
   * - ``step``
     - [18:3]
     - Data bit index of LLR 0 of the beat.
   * - ``first``
     - [2]
     - First beat of the packet.
   * - ``abort``
     - [1]
     - Set on the packets of the last window of each track of an aborted
       sector, and on the closing beat of a soft reset.
   * - ``final_packet``
     - [0]
     - Set on the last packet of a track and pass.

A soft reset never changes a beat that is waiting for TREADY. If the last
beat sent before it did not end its packet, one extra beat with zero data,
TLAST, ``abort`` and ``final_packet`` set closes the packet.

A-priori stream
~~~~~~~~~~~~~~~

The decoder sends the a-priori LLRs for one sector pass at a time, either a
global iteration or a retry pass that takes a-priori input (see
:doc:`scheduler`). Beats go
in step order, and the beats of all detected tracks for the same 16 steps
are next to each other, lowest track first (for two tracks: step 0 T0, step 0
T1, step 16 T0, and so on). The data steps of every detected track are sent,
and TLAST is set on the sector's last beat. TREADY is low while the a-priori
ring is full, in the three cycles after the handshake of every LLR beat with
TLAST and ``final_packet`` set, in the cycle in which the scheduler takes a
``RETRY`` command, and during a hardware reset.

.. list-table:: ``i_apr_tuser`` (``apr_user_t``, 30 bits)
   :header-rows: 1
   :widths: 16 12 72

   * - Field
     - Bits
     - Meaning
   * - ``retry``
     - [29:28]
     - 0 for the a-priori LLRs of a global iteration, n for those of retry
       pass n of the sector.
   * - ``tag``
     - [27:20]
     - Sector tag of the LLR packets being answered.
   * - ``epoch``
     - [19:18]
     - Epoch of those packets.
   * - ``track``
     - [17:16]
     - Detected track, 0 to 2.
   * - ``step``
     - [15:0]
     - Data bit index of LLR 0 of the beat.

A sector waits for the a-priori data of a global iteration from the cycle
after the handshake of the last LLR beat of the pass before it. A held sector
waits for the data of a retry pass with a-priori input from the cycle after
the one in which ``o_apb_pready`` completes the ``RETRY`` write that starts
the pass. For example, if the last LLR beat of the first pass is taken in
cycle T, the decoder can present the first a-priori beat in cycle T + 1.
TREADY is low from T + 1 to T + 3, and the beat is taken in T + 4 if the
ring has room. In the same way, if the ``RETRY`` write completes in cycle W,
the scheduler takes the command in W + 1 and the decoder can present the
first beat of the retry's answer in that cycle. TREADY is low in W + 1, and
the beat is taken in W + 2.

A beat is accepted and dropped, and the a-priori discard counter advances,
when no sector with that tag and epoch is waiting for a-priori data for the
pass that ``retry`` names, which includes a beat whose handshake comes before
the sector starts waiting, when it is out of the order above, or when it
belongs to another sector while one is incomplete. Once the first beat of a
sector's answer has been dropped, the rest of the answer is out of order and
is dropped too.
