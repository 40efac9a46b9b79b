Registers
---------

Firmware drives the block through 32-bit registers on the APB4 port. It
writes the zone table once per zone, then for every sector fills the four
command words and pushes them into the command queue. The block takes the
command at the head of the queue as soon as the scheduler has a free sector
slot, loads the named zone into a private snapshot, starts the neighbor fetch
and hands the command to the sequencer, which starts the sector at the next
read gate. When a sector ends, its status record joins the status queue, where
firmware reads it as six words and pops it.

APB transfers
~~~~~~~~~~~~~

Addresses are byte addresses of 32-bit words, and ``PADDR[1:0]`` is ignored.
``PPROT`` is ignored. Every transfer has one wait state, so ``PREADY`` is
low in the first cycle of the access phase and high in the second. The only
exception is an access to the zone table while a zone is being loaded for a
command (see below), which waits until the load is finished, with at most 161
wait states. ``PREADY`` is low from the first clock edge with ``i_rst_n``
low until ``i_rst_n`` rises (see the reset section below).

A write takes effect at the end of the cycle in which ``PREADY`` is high. The
read data, and any decision that depends on the state of the block (a full
command queue, an empty status queue, a pending retry, a soft reset in
progress), are taken in the first cycle of the access phase.

``PSTRB`` masks bytes of the storage registers and of zone-table words. The
trigger and clear registers (``CMD_PUSH``, ``RETRY``, ``STATUS_POP``,
``IRQ_CLEAR``, ``READER_FAIL``, the counters) act on any write and take the
whole of ``PWDATA``, whatever ``PSTRB`` is.

``PSLVERR`` is asserted, and the write has no effect, for:

* an address that is not in the map below (the read data is then 0),
* a write to a read-only register (``BLOCK_STATUS``, ``IRQ_STATUS``,
  ``CAPTURE_STATUS``, ``CAPTURE_WRITTEN``, the status words),
* a write to ``CMD_PUSH`` while the command queue is full or a soft reset is
  in progress, or when the staged command has a field out of range (see
  sector commands below),
* a write to ``RETRY`` while an earlier retry is still waiting for the
  scheduler or a soft reset is in progress, or with ``mode`` 3,
* a write to ``STATUS_POP`` while the status queue is empty.

Reads of write-only registers return 0 without an error. Bits not named in the
tables read as 0 and ignore writes, except in the zone table, where every bit
is stored and read back.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 58

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x0000
     - ``CTRL``
     - RW
     - Block enable, soft reset, capture enable
   * - 0x0004
     - ``AXI_CFG``
     - RW
     - AXI cache and protection attributes, neighbor-read outstanding limit
   * - 0x0008
     - ``CAPTURE_ADDR_LO``
     - RW
     - Capture address bits 31:0
   * - 0x000C
     - ``CAPTURE_ADDR_HI``
     - RW
     - Capture address bits 39:32
   * - 0x0010
     - ``CAPTURE_BEATS``
     - RW
     - Capture length in 128-bit beats
   * - 0x0014
     - ``READER_FAIL``
     - R, W1C
     - Failed readers
   * - 0x0018
     - ``BLOCK_STATUS``
     - RO
     - Queue levels, epoch, soft reset busy
   * - 0x0020
     - ``IRQ_STATUS``
     - RO
     - Interrupt sources
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x0028
     - ``IRQ_CLEAR``
     - WO, W1C
     - Clears sticky interrupt sources
   * - 0x0030
     - ``CAPTURE_CFG``
     - RW
     - Capture source, track and start step
   * - 0x0034
     - ``CAPTURE_STATUS``
     - RO
     - State of the latest capture
   * - 0x0038
     - ``CAPTURE_WRITTEN``
     - RO
     - Beats written by the latest capture
   * - 0x0040 to 0x004C
     - ``CMD_WORD0`` to ``CMD_WORD3``
     - RW
     - Staged sector command
   * - 0x0050
     - ``CMD_PUSH``
     - WO
     - Pushes the staged command
   * - 0x0054
     - ``CMD_DROPPED``
     - R, clear on write
     - Commands refused by ``CMD_PUSH``
   * - 0x0060
     - ``RETRY``
     - WO
     - Retry command
   * - 0x0080 to 0x0094
     - ``STATUS_WORD0`` to ``STATUS_WORD5``
     - RO
     - Status record at the head of the status queue
   * - 0x0098
     - ``STATUS_POP``
     - WO
     - Pops the status record
   * - 0x00C0 to 0x00DC
     - ``ERR_COUNT0`` to ``ERR_COUNT7``
     - R, clear on write
     - Error event counters
   * - 0x2000 to 0x3FFF
     - ``ZONE``
     - RW
     - Zone table, 8 zones of 256 words

Control and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 8 54

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``CTRL``
     - 0
     - enable
     - 0
     - ``ctrl_t.enable``. Commands are taken from the queue only while it is set.
   * - ``CTRL``
     - 1
     - soft_reset
     - 0
     - Writing 1 starts the datapath soft reset. Reads 1 until it is done.
       Writing 1 while it is in progress has no effect.
   * - ``CTRL``
     - 2
     - capture_enable
     - 0
     - ``ctrl_t.capture_enable``. A sector with ``capture`` set is captured
       only while it is set (see :doc:`capture`).
   * - ``AXI_CFG``
     - 3:0
     - cache
     - 0x3
     - ``ctrl_t.axi_cache``, driven on ARCACHE and AWCACHE
   * - ``AXI_CFG``
     - 6:4
     - prot
     - 0x0
     - ``ctrl_t.axi_prot``, driven on ARPROT and AWPROT
   * - ``AXI_CFG``
     - 11:8
     - outstanding
     - 0x4
     - ``ctrl_t.nbr_outstanding``, the most neighbor-read bursts in flight.
       The value 0 acts as 1. Each burst counts against the value it was
       issued under (see the AXI4 manager section).
   * - ``CAPTURE_ADDR_LO``
     - 31:0
     - addr
     - 0
     - ``ctrl_t.capture_addr[31:0]``
   * - ``CAPTURE_ADDR_HI``
     - 7:0
     - addr
     - 0
     - ``ctrl_t.capture_addr[39:32]``
   * - ``CAPTURE_BEATS``
     - 15:0
     - beats
     - 0
     - ``ctrl_t.capture_beats``, the window length in 128-bit beats
   * - ``CAPTURE_CFG``
     - 1:0
     - source
     - 0
     - 0 ADC words, 1 front-end words, 2 equalized words of ``track``. 3 acts
       as 0.
   * - ``CAPTURE_CFG``
     - 5:4
     - track
     - 0
     - Track of the equalized source. 3 acts as 2.
   * - ``CAPTURE_CFG``
     - 31:16
     - start
     - 0
     - First step of the window relative to data bit 0, signed
   * - ``CAPTURE_STATUS``
     - 0
     - busy
     - 0
     - A capture is armed or running
   * - ``CAPTURE_STATUS``
     - 1
     - done
     - 0
     - The latest capture has ended (normally, by overrun or by a soft reset)
       and every write response is in
   * - ``CAPTURE_STATUS``
     - 2
     - overrun
     - 0
     - The latest capture stopped because its FIFO was full
   * - ``CAPTURE_STATUS``
     - 3
     - aborted
     - 0
     - The latest capture was cut short by a soft reset
   * - ``CAPTURE_STATUS``
     - 4
     - valid
     - 0
     - A capture has been armed since the hardware reset
   * - ``CAPTURE_STATUS``
     - 15:8
     - errors
     - 0
     - Write responses other than OKAY, saturating at 255
   * - ``CAPTURE_STATUS``
     - 23:16
     - tag
     - 0
     - Tag of the captured sector
   * - ``CAPTURE_STATUS``
     - 25:24
     - epoch
     - 0
     - Epoch of the captured sector
   * - ``CAPTURE_WRITTEN``
     - 15:0
     - beats
     - 0
     - Beats written with data. After an overrun these are the first beats of
       the window.
   * - ``READER_FAIL``
     - 2:0
     - failed
     - 0
     - Bit r reads the failed state of reader r. Writing 1 to bit r drives
       ``ctrl_t.reader_fail_clear[r]`` high for one cycle, which clears it.
   * - ``BLOCK_STATUS``
     - 0
     - busy
     - 0
     - Soft reset in progress, the same as ``CTRL.soft_reset``
   * - ``BLOCK_STATUS``
     - 3:2
     - epoch
     - 0
     - ``ctrl_t.epoch``
   * - ``BLOCK_STATUS``
     - 7:4
     - cmd_level
     - 0
     - Commands in the command queue (0 to 8), not counting a command that has
       been taken for a slot
   * - ``BLOCK_STATUS``
     - 11:8
     - status_level
     - 0
     - Records in the status queue (0 to 8)
   * - ``BLOCK_STATUS``
     - 12
     - prepared
     - 0
     - A prepared command is waiting for the sequencer
   * - ``BLOCK_STATUS``
     - 13
     - preparing
     - 0
     - A command has taken a slot and has not yet been popped by the sequencer
       (set also while ``prepared`` is set)
   * - ``BLOCK_STATUS``
     - 14
     - retry_pending
     - 0
     - A retry command is waiting for the scheduler

Interrupts
~~~~~~~~~~

``o_irq`` is a level output, high while any bit of ``IRQ_STATUS`` and the same
bit of ``IRQ_ENABLE`` are both set. It is combinational from the two
registers, so it follows a change in the same cycle as ``IRQ_STATUS``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Source
     - Set and cleared
   * - 0
     - status available
     - Level, high while the status queue is not empty. Not affected by
       ``IRQ_CLEAR``.
   * - 1 + e
     - event e (e = 0 to 7)
     - Set in the cycle after ``i_events[e]`` is high. Cleared by writing 1 to
       the same bit of ``IRQ_CLEAR``.
   * - 9
     - soft reset done
     - Set when a soft reset finishes. Cleared through ``IRQ_CLEAR``.
   * - 10
     - command out of range
     - Set when a ``CMD_PUSH`` write is refused because the staged command has
       a field out of range. Cleared through ``IRQ_CLEAR``.
   * - 11
     - retry out of range
     - Set when a ``RETRY`` write is refused because its ``mode`` is 3.
       Cleared through ``IRQ_CLEAR``.

Bits 10 and 11 are set at the end of the cycle in which the refused write
completes, so the next access sees them. ``IRQ_ENABLE`` holds the same twelve
bits and resets to 0. When an event arrives in the cycle in which
``IRQ_CLEAR`` clears its bit, the bit stays set.

Error counters
~~~~~~~~~~~~~~

``ERR_COUNTe`` counts the cycles in which ``i_events[e]`` is high, in bits
15:0, and saturates at 0xFFFF. Any write clears it. An event in the cycle of
the clearing write is counted, so the counter then reads 1. ``CMD_DROPPED`` is
built the same way and counts refused ``CMD_PUSH`` writes.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Counter
     - Event
     - Raised by
   * - ``ERR_COUNT0``
     - ``EV_CMD_EMPTY``
     - Read gate with an empty command queue
   * - ``ERR_COUNT1``
     - ``EV_SYNC_FAIL``
     - Sync mark not found
   * - ``ERR_COUNT2``
     - ``EV_ABORT``
     - Sector aborted (loss of lock, servo gate)
   * - ``ERR_COUNT3``
     - ``EV_OVERFLOW``
     - Sample buffer overflow
   * - ``ERR_COUNT4``
     - ``EV_NBR_ERROR``
     - Neighbor read beat with a response other than OKAY
   * - ``ERR_COUNT5``
     - ``EV_APR_DISCARD``
     - A-priori beat discarded
   * - ``ERR_COUNT6``
     - ``EV_RETRY_REJECT``
     - Retry for a sector that is not held or has no retry left
   * - ``ERR_COUNT7``
     - ``EV_READER_FAIL``
     - Reader declared failed

Sector commands
~~~~~~~~~~~~~~~

A command is staged in ``CMD_WORD0`` to ``CMD_WORD3`` and pushed by any write
to ``CMD_PUSH``. The staging words keep their contents after a push, so
firmware needs to rewrite only the fields that change (usually the tag). The
queue holds 8 commands. The command that has taken a slot has left the queue.

.. list-table::
   :header-rows: 1
   :widths: 18 10 18 8 46

   * - Word
     - Bits
     - ``cmd_t`` field
     - Reset
     - Meaning
   * - ``CMD_WORD0``
     - 7:0
     - tag
     - 0
     - Sector tag, returned in the status record and the stream sideband
   * - ``CMD_WORD0``
     - 10:8
     - zone
     - 0
     - Zone table entry
   * - ``CMD_WORD0``
     - 13:12
     - mode
     - 0
     - 0 one track, 1 two tracks, 2 three tracks
   * - ``CMD_WORD0``
     - 17:16
     - iterations
     - 0
     - Global iterations after the first pass
   * - ``CMD_WORD0``
     - 20
     - hold
     - 0
     - Hold the sector for retry after its last pass
   * - ``CMD_WORD0``
     - 21
     - nbr_enable
     - 0
     - Fetch the neighbor track K
   * - ``CMD_WORD0``
     - 22
     - capture
     - 0
     - Diagnostic capture of this sector
   * - ``CMD_WORD0``
     - 27:24
     - llr_scale
     - 0
     - LLR scale
   * - ``CMD_WORD1``
     - 15:0
     - data_len
     - 0
     - Data bits a track, a multiple of 16 from 16 to 36,864
   * - ``CMD_WORD2``
     - 31:0
     - nbr_addr[31:0]
     - 0
     - Byte address of K's data bit 0, a multiple of 16 when ``nbr_enable``
       is set
   * - ``CMD_WORD3``
     - 7:0
     - nbr_addr[39:32]
     - 0
     -

The register block checks the staged command when ``CMD_PUSH`` is written.
If ``data_len`` or ``nbr_addr`` is outside the range in the table, or
``mode`` is 3, the write ends with ``PSLVERR`` and the command is dropped.
The queue and the staging words are unchanged, ``CMD_DROPPED`` counts the
push and ``IRQ_STATUS`` bit 10 is set. The check is made whatever the queue's
state, so a command out of range sets the bit also when the queue is full or a
soft reset is in progress. Every value of the other fields is in range.

We refuse such a command because the rest of the block relies on these
ranges. For example, a fetch of 65,409 bits (``data_len`` 0xFF81) at byte
address 0x10 would go out as a first burst of 256 beats, which crosses a
4 KB boundary.

A command is prepared when it is at the head of the queue, ``CTRL.enable`` is
set, no soft reset is in progress, no other command is being prepared or
waiting, and the scheduler offers a free slot. The block then takes the slot,
removes the command from the queue, loads its zone (160 cycles), requests the
neighbor fetch if ``nbr_enable`` is set, and offers the command to the
sequencer once the load is done and the fetch has been accepted by the AXI
manager. The next command is prepared after the sequencer has taken this one.
Because the fetch is requested before read gate, the 288 beats of a 4 KB
neighbor sector can be in before the sync mark.

Retry commands
~~~~~~~~~~~~~~

A write to ``RETRY`` sends one ``retry_t`` to the scheduler. It is held until
the scheduler accepts it (``BLOCK_STATUS.retry_pending``). A held sector runs
the retries that its zone's retry policy allows (zone words 8 and 9), and the
policy's action for the retry decides its mode, LLR scale and a-priori input.
The ``mode``, ``llr_scale`` and ``apriori`` fields below are used only when
that action is ``RETRY_COMMANDED``. A ``RETRY`` write with ``mode`` 3 is
refused all the same, with ``PSLVERR`` and ``IRQ_STATUS`` bit 11, whatever the
zone's policy, because the register block does not know which action the
retry will take. The scheduler rejects a retry for a tag that is not held, or
for a held sector with no retry left, and raises ``EV_RETRY_REJECT``. The
rules are in :doc:`scheduler`.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - ``retry_t`` field
     - Meaning
   * - 7:0
     - tag
     - Tag of the held sector
   * - 9:8
     - mode
     - Mode of the retry pass, 0 to 2 as in the sector command
   * - 15:12
     - llr_scale
     - LLR scale of the retry pass
   * - 16
     - release_hold
     - Release the held sector and free its slot without running a pass
   * - 17
     - apriori
     - The retry pass takes a-priori LLRs from the decoder

Status records
~~~~~~~~~~~~~~

The scheduler makes one record for every completed pass of a sector: the
first pass, each global iteration and each retry. The status queue holds 8
records. ``STATUS_WORD0`` to ``STATUS_WORD5`` show the record at the head and
read as 0 while the queue is empty. A write to ``STATUS_POP`` removes it. When
the queue is full the scheduler holds its next record, and the sector's next
pass does not start until the record is in.

Records join the queue in the order in which their passes complete. The
records of one sector are always in pass order, because a sector's next pass
starts only after the record of the pass before it is in the queue. Between
sectors the order is free. A sector can complete its first pass before an
older sector does, for example when the older sector's lanes wait for
neighbor data that arrives late, or when a short sector follows a long one.
When records of several sectors are ready in the same cycle, the lowest slot
goes first. Firmware finds a record's sector by its tag and epoch, and its
pass by ``pass`` and ``iteration``.

Most statistics belong to the sector's sample phase. The sequencer measures
them once, in its end record, and every record of the sector repeats them.
Only ``pass``, ``iteration``, ``quality`` and ``nbr_error_bits`` can differ
between the records of one sector, and ``quality`` is the one figure measured
per pass. A figure that can exceed its field saturates at the field's maximum
and never wraps.

The four capture fields come from the register block, not from the
scheduler. They hold the state of the latest capture, taken in the cycle the
record enters the queue, if its tag and epoch match the record's, and are 0
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 10 24 48

   * - Word
     - Bits
     - ``status_t`` field
     - Meaning
   * - ``STATUS_WORD0``
     - 7:0
     - tag
     -
   * - ``STATUS_WORD0``
     - 9:8
     - epoch
     - Epoch of the sector
   * - ``STATUS_WORD0``
     - 11:10
     - pass
     - 0 first pass, 1 iteration, 2 retry
   * - ``STATUS_WORD0``
     - 13:12
     - iteration
     - Iteration number of an iteration pass, retry number (1 to 3) of a
       retry pass, 0 for the first pass
   * - ``STATUS_WORD0``
     - 16
     - sync_fail
     -
   * - ``STATUS_WORD0``
     - 17
     - abort_lock
     -
   * - ``STATUS_WORD0``
     - 18
     - abort_servo
     -
   * - ``STATUS_WORD0``
     - 19
     - abort_overflow
     -
   * - ``STATUS_WORD0``
     - 20
     - abort_read_gate
     -
   * - ``STATUS_WORD0``
     - 21
     - nbr_in_time
     - The whole neighbor fetch was in before sync
   * - ``STATUS_WORD0``
     - 22
     - capture_done
     - The sector's capture had ended when the record was queued
   * - ``STATUS_WORD0``
     - 23
     - capture_error
     - The sector's capture had a write response other than OKAY
   * - ``STATUS_WORD0``
     - 26:24
     - sync_miss
     - Bit t for track t
   * - ``STATUS_WORD0``
     - 27
     - capture_overrun
     - The sector's capture stopped on a full FIFO
   * - ``STATUS_WORD0``
     - 30:28
     - reader_failed
     - Bit r for reader r
   * - ``STATUS_WORD1``
     - 15:0
     - end_step
     - The scheduler's ``end_step`` of the sector (see :doc:`scheduler`)
   * - ``STATUS_WORD1``
     - 27:16
     - sync_offset
     - Saturates at 4095
   * - ``STATUS_WORD2``
     - 15:0
     - erased_steps
     - Written steps with their erase bit set, saturating at 65,535
   * - ``STATUS_WORD2``
     - 23:16
     - defect_events
     - Cycles with a defect flag during the sector, saturating at 255
   * - ``STATUS_WORD2``
     - 31:24
     - sync_retries
     - Preamble re-acquisitions before the mark was found or the sector failed
   * - ``STATUS_WORD3``
     - 15:0
     - nbr_error_bits
     - Data bits of the neighbor fetch that came in beats with an error
       response, taken when the record is made. 0 if ``nbr_enable`` is clear.
       It cannot exceed 36,864.
   * - ``STATUS_WORD3``
     - 31:16
     - quality
     - Bit LLRs of this pass with a-posteriori ``|L| < 8`` (before the
       a-priori is taken off and before scaling) that were sent and not
       erased, summed over the pass's windows and tracks, saturating at 65,535
   * - ``STATUS_WORD4``
     - 15:0
     - mse[0]
     - Track T0, saturating at 65,535
   * - ``STATUS_WORD4``
     - 31:16
     - mse[1]
     - Track T1
   * - ``STATUS_WORD5``
     - 15:0
     - mse[2]
     - Track T2
   * - ``STATUS_WORD5``
     - 23:16
     - capture_errors
     - ``CAPTURE_STATUS.errors`` of the sector's capture

The exact rules for the sample-phase figures are in :doc:`sync` (the end
record), :doc:`equalizer` (MSE, in units of 2^-16 of a squared level) and
:doc:`llr` (window quality). The MSE of a track that the mode does not detect
is 0.

Zone table
~~~~~~~~~~

Each of the 8 zones has 256 words, and word w of zone z is at
0x2000 + 1024 z + 4 w. Words 0 to 159 map to the fields of ``zone_cfg_t``
below, and words 160 to 255 are stored but unused. The table sits in a RAM
that is not reset, so firmware must write every word of a zone before a
command names it. Signed fields are two's complement.

.. list-table::
   :header-rows: 1
   :widths: 14 14 28 44

   * - Word
     - Bits
     - ``zone_cfg_t`` field
     - Notes
   * - 0
     - 11:0
     - preamble_len
     -
   * - 0
     - 27:16
     - sync_threshold
     - Soft mark search threshold, 0 for the hard search (see :doc:`sync`)
   * - 0
     - 31:28
     - sync_retry_limit
     - Re-acquisitions allowed in a sector
   * - 1
     - 31:0
     - sync_pattern
     -
   * - 2
     - 5:0
     - sync_len
     -
   * - 2
     - 11:8
     - sync_tolerance
     -
   * - 2
     - 27:16
     - sync_window
     -
   * - 3
     - 7:0
     - postamble_len
     -
   * - 3
     - 11:8
     - dc_shift
     -
   * - 3
     - 15:12
     - agc_shift
     -
   * - 3
     - 25:16
     - agc_target
     -
   * - 4
     - 4r+3:4r
     - delay_int[r]
     - Reader r = 0 to 2
   * - 4
     - 4r+19:4r+16
     - delay_frac[r]
     - Reader r = 0 to 2
   * - 5
     - 3:0
     - timing_kp_shift
     -
   * - 5
     - 7:4
     - timing_ki_shift
     -
   * - 5
     - 11:8
     - lms_shift
     -
   * - 5
     - 15:12
     - var_shift
     -
   * - 5
     - 25:16
     - agc_pre_target
     - AGC target on the preamble (see :doc:`frontend`)
   * - 6
     - 11:0
     - lol_threshold
     -
   * - 6
     - 23:16
     - lol_count
     -
   * - 7
     - 11:0
     - ta_threshold
     -
   * - 7
     - 25:16
     - dropout_threshold
     -
   * - 7
     - 31:26
     - ta_adc_threshold
     - ADC level in codes that counts as clipped, 0 for off (see :doc:`defect`)
   * - 8
     - 7:0
     - dropout_len
     -
   * - 8
     - 15:8
     - erase_pre
     -
   * - 8
     - 23:16
     - erase_post
     -
   * - 8
     - 25:24
     - retry.retries
     - Retry passes a held sector may run, 0 acts as 1
   * - 8
     - 26
     - retry.keep
     - Hold after the last retry until released
   * - 9
     - 15:0
     - fail_len
     -
   * - 9
     - 2n+17:2n+16
     - retry.action[n]
     - Action of retry n + 1, n = 0 to 2: 0 ``RETRY_COMMANDED``, 1
       ``RETRY_THREE``, 2 ``RETRY_SCALE``, 3 ``RETRY_APRIORI``
   * - 9
     - 27:24
     - retry.scale
     - LLR scale of a ``RETRY_SCALE`` retry
   * - 10 + t
     - 8j+7:8j
     - target_own[t][j]
     - Track t = 0 to 2, tap j = 0 to 3
   * - 13 + t
     - 8j+7:8j
     - target_iti[t][j]
     - Track t = 0 to 2, tap j = 0 to 2
   * - 13 + t
     - 31:24
     - var_floor[t]
     - Least noise variance of track t at sync, in units of 64 (see :doc:`sync`)
   * - 16 + 4 n + k/2
     - 11:0 for even k, 27:16 for odd k
     - seed[s][t][r][k]
     - n = 9 s + 3 t + r, seed set s = 0 to 3, track t, reader r, tap k = 0
       to 6 (k/2 rounds down)

For example, the coefficient for seed set 1, track 2, reader 0, tap 5 is in
word 16 + 4 x 15 + 2 = 78, bits 27:16, which is offset 0x2138 in zone 0.

Zone loads and APB accesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The zone table is a single-port RAM shared by APB and the command preparer.
A zone load reads words 0 to 159 in 160 consecutive cycles into a snapshot,
and the sector uses only that snapshot. While a load is running, an APB
access to the zone table waits, so a load sees either all or none of an APB
write. Any zone write completed before the load starts reading is part of the
snapshot. A write after that goes to the RAM only. A prepared or active sector
keeps the snapshot it loaded, and commands prepared later see the new
contents.

A zone-table write reads the word in the first access cycle and merges it
with ``PWDATA`` under ``PSTRB`` in the second, so ``PSTRB`` works on the table
like on any register.

The RAM's inputs come from flops, so we request each RAM access one cycle
before the RAM serves it. A read still reaches the RAM in the first access
cycle, and a write with all four strobes set in the second. A write with a
strobe clear must merge first, so it reaches the RAM in the cycle after
``PREADY``, which is still before the next APB access can read the table.
It is written even when that cycle is the first of a hardware reset, because
the write completed on APB. A write whose ``PREADY`` never comes, because the
reset takes hold in its first access cycle, writes nothing.
When a command is taken in the second access cycle of such a write, its load
waits one cycle for the RAM and the command is offered one cycle later. A
load that read the written word in the cycle before takes the merged word
into its snapshot.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``CMD_PUSH`` while the command queue holds 8 commands
     - ``PSLVERR``, the command is dropped and ``CMD_DROPPED`` counts it. The
       queue and the staging words are unchanged.
   * - ``CMD_PUSH`` with a staged field out of range
     - As for a full queue, and ``IRQ_STATUS`` bit 10 is set.
   * - ``STATUS_POP`` in the cycle the sequencer pushes a record
     - Both happen and the level is unchanged. A full queue refuses the push
       (``o_status_ready`` is low) even in the cycle of a pop, so the record
       enters one cycle later.
   * - ``STATUS_POP`` on an empty queue
     - ``PSLVERR``, nothing changes.
   * - ``STATUS_POP`` whose first access cycle is the clear cycle of a soft
       reset, with a record queued
     - No ``PSLVERR``, and nothing is popped because the clear has emptied
       the queue. One cycle earlier the pop and the clear happen together,
       and one cycle later the queue is empty and the write ends with
       ``PSLVERR``.
   * - ``CTRL`` write with ``soft_reset`` set whose first access cycle is the
       clear cycle
     - The soft reset in progress makes the bit have no effect, although the
       write's ``PREADY`` cycle comes after the clear. The other fields are
       written.
   * - ``RETRY`` for a sector that is not held, that is running a retry
       pass, or that has used every retry of its policy
     - Accepted by the register block, rejected by the scheduler, counted in
       ``ERR_COUNT6``.
   * - ``RETRY`` while an earlier retry is pending
     - ``PSLVERR``, the new retry is dropped and not counted.
   * - ``RETRY`` with ``mode`` 3
     - ``PSLVERR``, the retry is dropped and ``IRQ_STATUS`` bit 11 is set.
   * - Zone write while a sector that uses the zone is prepared or active
     - The RAM is written, and the sector keeps its snapshot.
   * - Zone access during a zone load
     - Waits for the end of the load (see above).
   * - ``IRQ_CLEAR`` or a counter clear in the cycle of an event
     - The event wins. The bit stays set and the counter reads 1.
   * - ``CAPTURE_ADDR_LO``/``HI``, ``CAPTURE_BEATS`` or ``CTRL.capture_enable``
       written while a capture is busy
     - The running capture is unaffected. The values apply from the next
       arming.
   * - ``CAPTURE_CFG`` written after the push of a command with ``capture``
       set and before the end of its capture
     - The window's start and the bytes written after the change are
       undefined. Its length, addresses and status are not affected.
   * - A sector with ``capture`` set while a capture is busy
     - The sector is not captured (see :doc:`capture`).

Datapath soft reset
~~~~~~~~~~~~~~~~~~~

Writing 1 to ``CTRL.soft_reset`` starts the soft reset, which runs as follows,
counting from the cycle in which the write completes (cycle 0):

#. From cycle 1 ``o_drain`` is high. The register block takes no new command
   for a slot, and each datapath unit finishes what it must. The scheduler
   ends every sector in flight as aborted at step 0, so engine contexts that
   wait for samples, neighbor words or a-priori stopped by the drain run out
   (see :doc:`scheduler`).
#. In the cycle after the first cycle in which every bit of ``i_drained`` is
   high, ``o_clear`` is high for one cycle.
#. At the end of that cycle the command and status queues are emptied, a
   prepared command and a pending retry are dropped, the epoch increments
   (modulo 4), ``IRQ_STATUS`` bit 9 is set, and ``o_drain`` falls.

Registers, counters, interrupt bits, the staging words and the zone table keep
their contents. APB transfers are served throughout. ``CMD_PUSH`` and ``RETRY``
writes during the soft reset end with ``PSLVERR`` (a refused push is counted in
``CMD_DROPPED``), because the queue and the retry would be cleared anyway.
Status records pushed during the drain are accepted and then cleared with the
queue. A transfer in progress when the soft reset starts or ends completes
normally. Its read data and every decision are taken in its first access
cycle, so a transfer whose first access cycle is the clear cycle still sees
the soft reset in progress and the queues before the clear (see the table
above). An access in the first cycle after the clear cycle sees the cleared
queues and the new epoch.

After a hardware reset every register holds its reset value, the queues are
empty, the epoch is 0 and no soft reset is in progress. The zone table RAM
keeps whatever it held.
