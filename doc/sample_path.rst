Sample path timing
==================

The sample path never stalls. Every cycle the front end takes one word of four
ADC samples per reader, and every unit after it passes exactly one word a cycle
down a fixed pipeline. A position in the stream is therefore a cycle number,
and the whole path can be described by a handful of fixed latencies. The
arithmetic inside each unit is in its own document.

A *word* is the four samples of one cycle, lane 0 the earliest. Lanes are
preserved along the whole path: lane i of a word stays lane i until the buffer
writer rotates words onto step boundaries.

Latencies
---------

Cycle numbers below are the cycles in which a value is present on a port. A
word presented on ``i_adc_sample`` in cycle a is called ADC word a.

.. list-table::
   :header-rows: 1
   :widths: 38 22 40

   * - Signal
     - Cycle of word a
     - Notes
   * - ``i_adc_sample``, ``i_read_gate``, ``i_servo_gate``
     - a
     - The gates are sampled with the word.
   * - ``o_sample``, ``o_clip``, ``o_valid`` (front end)
     - a + 7
     - ``FE_LATENCY`` = 7. The interpolator adds its own delay in bits (see
       :doc:`frontend`), which is not a cycle latency.
   * - ``o_eq_sample``, ``o_eq_decision``, ``o_eq_error``, ``o_var``,
       ``o_mse`` (equalizer)
     - a + 21
     - ``EQ_LATENCY`` = 14 after the front end, lane for lane.
   * - ``o_fallback``, rise of ``o_reader_failed`` for a failure found in
       the word (defect monitor)
     - a + 13
     - Front-end word f in cycle f + 6.
   * - ``o_loop_hold`` covering the word (defect monitor)
     - a + 14
     - Front-end word f in cycle f + 7.
   * - Sequencer stage (sync)
     - a + 24
     - The sync unit evaluates eq word c in cycle c + 3.
   * - ``o_seq`` change caused by that word
     - a + 25
     - Registered.
   * - ``o_erase``, ``i_defect_event`` as used by the writer
     - a + 36
     - Lines up with the write stage, eq word c in cycle c + 15.
   * - ``o_buf_write`` whose newest word is word a
     - a + 37
     - ``WRITE_LAG`` = 16 after the equalizer output.

We call the word on the equalizer output in cycle c *eq word c*. It is front-end
word c − 14 and ADC word c − 21. The sync unit delays ``i_servo_gate`` by 21
cycles and ``i_read_gate`` by 22, so it pairs eq word c with the servo gate of
ADC word c − 21 and the read gate of ADC word c − 22 (see :doc:`sync`). The
extra cycle on the read gate is there because the FIR's main tap puts a bit up
to one word later on the equalizer output than its ADC word.

The ``seq_t`` fields
--------------------

``o_seq`` is a register of the sync unit. Two kinds of fields are in it. The
step fields (``step`` and ``data``) describe the front-end word present in the
same cycle, because the sync unit knows the step of every word once the mark
is found and can look ahead. The event fields follow the eq word that caused
them by 4 cycles (evaluated in cycle c + 3, visible in c + 4), because they are
decided from the equalizer outputs. When a unit sees an event field change in
cycle y, the front-end word on its input in cycle y is eq word y + 14, so it is
18 words younger than the word that caused the event.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning and timing
   * - ``active``
     - High from cycle x + 4 through cycle z + 3, where eq word x carries the
       read-gate rise that popped the command and eq word z is the sector's end
       word (defined in :doc:`sync`). A sector without a command never raises
       it. It is low in the ``end_pulse`` cycle, so it falls for at least one
       cycle between two sectors, also back to back.
   * - ``mode``, ``slot``
     - The popped command's mode and slot, loaded in cycle x + 4 and held
       until the next pop. Reset value 0.
   * - ``preamble``
     - Rises in cycle d + 4, where eq word d is the word in which the preamble
       was first detected, and falls in the cycle ``sync_pulse`` rises or
       ``active`` falls, whichever comes first. The rise is the
       zero-phase start of the timing loop. It marks a phase of the sequencer,
       not the preamble words themselves, and stays high through a preamble
       re-acquisition (see :doc:`sync`), so it can last longer than one search
       window without rising again.
   * - ``sync_pulse``
     - High for the one cycle s + 4, where eq word s is the word in which the
       sync unit finds the mark. With the hard search that word holds the
       mark's last bit, and with the soft search the last bit is in eq word
       s − 2.
   * - ``step``
     - From cycle s + 4 through the last ``active`` cycle, the step of lane 0 of
       the front-end word of the same cycle (lane i carries ``step`` + i). With
       l the lane of the mark's last bit, it is 135 − l in cycle s + 4 with the
       hard search and 143 − l with the soft search, and grows by 4 each cycle.
       Zero in every other cycle.
   * - ``data``
     - High in the cycles from s + 4 on in which ``active`` is high and
       ``step`` ≤ ``STEP_BIAS`` + L − 1 (L the command's ``data_len``), that
       is while the front-end word holds at least one data step.
   * - ``end_pulse``
     - High for the one cycle z + 4, the cycle after the last ``active``
       cycle. Every popped command gets exactly one, whatever the outcome.
       ``mode`` and ``slot`` still name the ending sector in that cycle.
   * - ``nbr_use``
     - From cycle s + 4 to the last ``active`` cycle: the command's ``nbr_enable``
       AND ``i_nbr_complete[slot]`` as sampled in cycle s + 3. Low before
       sync and outside sectors.
   * - ``seed_set``
     - 0 while no reader is failed, otherwise 1 + the index of the lowest
       failed reader, registered from ``i_reader_failed`` of the previous cycle
       in every cycle.

``o_zone`` is loaded in the same cycle as ``seq.mode`` and is stable over the
whole active interval and until the next pop.

A servo gate inside a sector ends the sector, so ``step`` never has to count
around a gap. Words with ``o_valid`` low (servo gate) are still passed down
every pipeline.

Samples, decisions and erasures
-------------------------------

Eq word c carries the equalized sample, the tentative decision and the error of
every track for the same four steps, and ``o_var`` and ``o_mse`` in cycle c are
the estimates that include that word's contribution as the equalizer document
defines it. The sync unit searches for the mark on ``o_eq_decision``, which
is always the slicer's own decision. The 2T pattern that the loops use during
the preamble never appears on that port.

The buffer writer takes eq words 15 and 16 cycles old and rotates them so that
every write starts on a step that is a multiple of four. The erasure flags
reach the writer already aligned: ``o_erase`` lane i in cycle y belongs to lane
i of eq word y − 15, that is front-end word y − 29. The defect monitor builds
its spans on front-end words and delays them by 29 cycles in all, so a
pre-margin of up to 63 steps is applied without any look-ahead. The writer
rotates the flags with the samples, so ``buf_write_t.erase`` bit j always
belongs to the step ``step`` + j of the same write.

Example
~~~~~~~

Take a sector whose mark ends in lane 2 of eq word 1000 with L = 4096. Data
bit 0 (step 64) is lane 3 of eq word 1000 and step 32 is lane 3 of eq word 992.
``sync_pulse`` is high in cycle 1004, when ``step`` is 133, since the front-end
word in that cycle is eq word 1018, whose lane 0 holds step
63 − 2 + 4 × 18 = 133. The first write (steps 32 to 35, newest word 993)
appears in cycle 1009, and the start record in cycle 1008. The last data bit,
step 4159, is in lane 2 of eq word 2024, the last postamble step 4191 in lane 2
of eq word 2032, the last write in cycle 2048 and the end record in cycle 2049.

Pipeline state across sectors
-----------------------------

The front-end loops, the timing loop and the defect spans keep their state from
one sector to the next. A datapath clear (``i_clear``) returns every unit of the
sample path to its reset state, in the same cycle for all of them. The one
exception is the failed-reader state of the defect monitor, which only firmware
clears.
