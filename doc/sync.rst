Sync and sector sequencer
=========================

``sbr_sync`` turns the read gate and the equalizer outputs into sectors. It pops
the prepared command when read gate rises, looks for the 2T preamble on the
tentative decisions of every detected track, and then for the sync mark, either
on those decisions or, in zones that set a soft threshold, on T0's equalized
samples. Once the mark is found it writes the sector's equalized samples into
the sample buffer, from 32 steps before the data to 32 steps after it. It also
produces the ``seq_t`` state that the other sample-path units follow, the
sector start and end records, and the error events.

Everything here works on eq words (see :doc:`sample_path`). The unit evaluates
eq word c in cycle c + 3, the *sequencer stage*, and a word's effect on
``o_seq`` and ``o_zone`` is visible in cycle c + 4. The gate values paired with
eq word c are ``i_servo_gate`` delayed by 21 cycles and ``i_read_gate`` delayed
by 22 cycles, and ``i_lock_lost`` is taken from cycle c. The servo gate marks
dropped samples, so it pairs with the ADC word that eq word c was computed
from. The read gate marks bits on the medium, and firmware places the FIR's
main tap up to four samples behind the newest one (see :doc:`equalizer`), so
the bits of ADC word c − 22 are the ones that reach eq word c at the latest.
With this pairing a sector whose read gate stays high through the ADC word
that holds its 32nd postamble bit ends normally. ``i_eq_valid`` is not used, because a
word can only be dropped under servo gate, which the delayed servo gate already
covers. The write stage handles eq word c in
cycle c + 15 and its outputs appear in cycle c + 16.

Sector flow
-----------

A sector goes through these phases.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - What happens
   * - Idle
     - Waiting for a read-gate rise, an eq word x whose delayed read gate is
       high after a word whose delayed read gate was low. The delay line is
       reset to low, so a gate that is already high after reset counts as a
       rise once it has passed the delay.
   * - Pop
     - In cycle x + 3, if ``i_ctrl.enable`` is high and ``i_drain`` is low,
       the rise pops the command. With ``i_cmd_valid`` high, ``o_cmd_pop`` is
       high in that cycle and the command, its zone, its slot and
       ``i_ctrl.epoch`` are captured. With ``i_cmd_valid`` low, the sector is
       ignored, ``o_ev_cmd_empty`` is high in cycle x + 4 and the unit stays
       idle. With ``enable`` low or during a drain the rise is ignored.
   * - Preamble search
     - From eq word x + 2 on, each detected track runs its preamble detector.
   * - Mark search
     - From the word after the first detection, each track whose own
       preamble has been detected looks for the mark, inside the window. A
       window that closes without a mark can start the preamble search
       again (see `Search window and retries`_).
   * - Data
     - Once the mark is found, steps are counted and the writer stores
       steps 32 to ``STEP_BIAS`` + L + 31.
   * - End
     - One end token per popped sector. The writer turns it into the end
       record.

The number of detected tracks is 1, 2 or 3 for ``MODE_ONE``, ``MODE_TWO`` and
``MODE_THREE`` (the unused code 3 counts as three). Only detected tracks take
part in detection, and the bits of the other tracks in ``sync_miss`` are 0.

Preamble detection
------------------

The preamble is the 2T pattern 1100 repeated, so every bit differs from the bit
two steps earlier. For each track t we check this on its decisions d[k]
(``i_eq_decision``, a step k being 4c + i for lane i of eq word c). Step k
*fails* when d[k] equals d[k − 2]. A slicer error in the preamble makes two
steps fail, so the detector allows two failures per tolerated bit error:

* F[k] is the number of failed steps among k − 31 to k.
* Steps before lane 0 of eq word x + 2 count as failed. Decisions of earlier
  words still serve as d[k − 1] and d[k − 2].
* The limit is 2 × min(``sync_tolerance``, 2). A larger limit would let random
  data pass for the preamble too often. Of the 2^32 outcomes of 32 fair
  checks, 33 have at most one failure and 41,449 at most four.

Track t is detected in the first word that has a lane with F ≤ limit. With
``sync_tolerance`` 0 this is a run of 32 clean steps. The first word in which
any detected track is detected is word d. ``seq.preamble`` rises in cycle
d + 4.

Mark search
-----------

The mark has ``sync_len`` bits (1 to 32). Its first bit on the medium is
``sync_pattern[sync_len − 1]`` and its last bit ``sync_pattern[0]``. Track t
*matches* at step k when

    sum over j = 0 .. sync_len − 1 of (d[k − j] XOR sync_pattern[j]) ≤ sync_tolerance

where j stops at 31. A ``sync_len`` above 32 acts as 32 here and in the known
bits below, and a ``sync_len`` of 0 matches everywhere. Track t is searched in
eq word c when t was detected in a word before c and d < c ≤ d + N, with
N = (``preamble_len`` + ``sync_window``) >> 2.

With ``sync_threshold`` 0 this hard search sets the position. The mark is
found in the first searched word s that has a match. The position comes from
the lowest track with a match in word s, at its lowest matching lane l. A
track of the mode is flagged in ``sync_miss`` unless it is searched and matches
at lane l of word s. Matches after word s are ignored.

We call s the *found word* and the word holding the mark's last bit the *mark
word* s\ :sub:`m`. The hard search has s\ :sub:`m` = s, the soft search below
s\ :sub:`m` = s − 2. The mark's last bit is step 63 (``STEP_BIAS`` − 1), so
lane i of eq word c carries step 63 − l + 4 (c − s\ :sub:`m`) + i.
``sync_offset`` is 4 (s\ :sub:`m` − d) + l, saturating at 4095.

For example, with ``sync_len`` 16 and tolerance 2 in two-track mode, if T1
matches at lane 1 and T0 at lane 3 of the same word, then T0 sets the position
at lane 3, and T1 is flagged as a miss because it does not match at lane 3.

Soft mark search
----------------

At 14 dB the tentative decisions are wrong too often for a 16-bit mark with a
tolerance of one or two, while the equalized samples still carry the mark
clearly. With ``sync_threshold`` above 0 the position therefore comes from a
correlation of T0's equalized samples with the ideal values of the known bits
that end with the mark. Only T0 is used, because it is in every mode and its
neighbor K carries the same known bits, so the ITI of K adds to the known
signal instead of disturbing it.

The known bits are x(i) for i = 0 to Q − 1, the known bit at step 63 − i (see
`Start record`_) taken as +1 for a 1 and −1 for a 0, with
Q = min(``sync_len``, 32) + 8. They are the mark and the 8 preamble bits before
it. The taps of T0's ideal value, with K's bits equal to T0's, are

* g0 = 64 + ``target_iti[0][0]``,
* g1 = ``target_own[0][0]`` + ``target_iti[0][1]``,
* g2 = ``target_own[0][1]`` + ``target_iti[0][2]``,
* g3 = ``target_own[0][2]`` and g4 = ``target_own[0][3]``.

Let z(k) be T0's ``i_eq_sample`` at step k, lane k mod 4 of eq word k div 4.
The unit filters the samples with the taps and correlates the result with the
known bits:

    u(k) = clip((g0 z(k) + g1 z(k + 1) + g2 z(k + 2) + g3 z(k + 3) + g4 z(k + 4)) >> 6, −512, 511)

    C(k) = sum over i = 0 .. Q − 1 of x(i) u(k − i)

where >> is an arithmetic shift (it rounds down). Up to the rounding, C(k) is
the correlation of T0's samples with the ideal values that the Q known bits
would give if the mark ended at step k. Step k is a *candidate* when
C(k) ≥ ``sync_threshold``.

u(k) needs the samples of the next word, so the candidates of eq word c are
known in the sequencer stage of word c + 2. Word s is searched when
d + 2 < s ≤ d + N and s ≥ x + 15, and the mark is found in the first searched
word s whose mark word s − 2 has a candidate, at the lowest candidate lane l of
word s − 2. The bound on x is there because the correlation of word s − 2
reaches back eleven words, all of which must be filtered with the zone loaded
at the pop. It never binds for a preamble of 60 bits or more.
A track of the mode is flagged in ``sync_miss`` unless the hard rule above
matches on it at lane l of word s − 2, whether or not its preamble was
detected.

The sequencer acts on the found word as it does with the hard search, so
``seq.sync_pulse`` is high in cycle s + 4. Because the mark word is two words
older, ``seq.step`` is 143 − l in that cycle instead of 135 − l, and the
buffer writes and the start record keep their timing relative to the mark
word (see `Buffer writes`_).

Take the 16-bit mark 0xA3B5 behind a 160-bit preamble and the one-track zone
that the testbench designs at 20 dB (g = 88, 59, 11, 0, 0). On ideal samples
C is 1,517 at the mark, its largest side lobe in the preamble is 602 (four
steps early), and random data reach about 1,100. We set ``sync_threshold`` to
0.55 of the noiseless peak, 830 in that zone. A lower threshold lets the side
lobe pass at low SNR, and a higher one loses marks. Some marks look more like
the preamble (0x5A3C9D has a side lobe of 1,325 eight steps early against a
peak of 2,529), and for them the threshold goes midway between side lobe and
peak. Because the first candidate is taken, a mark that is missed can still be
replaced by a false candidate in the data, which the sector then reports as a
normal sync.

With the soft search, ``sync_tolerance`` only sets the preamble detector's
limit and the hard rule behind ``sync_miss``. At 14 dB a tolerance of 2 lets
the detector find more 160-bit preambles than 1 does, and it no longer risks a
false mark.

Search window and retries
-------------------------

The window of a detection d ends with word d + N,
N = (``preamble_len`` + ``sync_window``) >> 2. When no mark is found in words up
to d + N, the unit looks at ``sync_retry_limit``. If fewer re-acquisitions than
that have been made in the sector, word w = d + N + 1 starts a
*re-acquisition*: every track's detection is cleared, steps before lane 0 of eq
word w + 4 count as failed, and the next word in which a track of the mode is
detected becomes the new d, with a new window. ``seq.preamble`` stays high
through a re-acquisition, so the timing loop does not start again. Otherwise
word d + N + 1 ends the sector with ``sync_fail``. A word that ends the sector
for another reason (see `Sector end`_) starts no re-acquisition.

``sync_retries`` in the end record is the number of re-acquisitions made in the
sector, 0 to 15. A retry helps when the first detection was premature or a
defect hides the mark while a later stretch of 2T pattern and a mark still
follow under the same read gate.

Start record
------------

The start record is sent in cycle s\ :sub:`m` + 8, the cycle before the first
write. With the soft search this is cycle s + 6.
Every end record follows the start record of its sector, so a sector that
never found its mark still gets one, in cycle z + 15 (z is its end word, see
below), with ``var_sync``, ``nbr_in_time`` and ``edge_bits`` zero.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``slot``, ``cmd``, ``epoch``
     - As captured at the pop.
   * - ``target_own``, ``target_iti``
     - From the captured zone.
   * - ``var_sync``
     - ``i_eq_var[t]`` in cycle s, or 64 times the zone's ``var_floor[t]``
       where that is larger.
   * - ``nbr_in_time``
     - ``cmd.nbr_enable`` AND ``i_nbr_complete[slot]``, sampled in cycle
       s + 3.
   * - ``edge_bits.pre[i]``
     - The known bit at step 30 + i, i = 0 to 33.
   * - ``edge_bits.post[i]``
     - The known bit at step ``STEP_BIAS`` + L + i, i = 0 to 31.

The known bits come from the sector format. Step 63 − j holds
``sync_pattern[j]`` for j < ``sync_len``. Every other step outside the data
holds the 2T pattern continued from the first preamble bit through the mark and
the data: with p = (step + ``sync_len`` + ``preamble_len``) mod 4, the bit is 1
for p = 0 or 1 and 0 for p = 2 or 3. For example, with ``preamble_len`` 160
and ``sync_len`` 16, step 47 (the bit just before the mark) has p = 3 and is 0,
and the first postamble bit has p = 0 and is 1.

Buffer writes
-------------

The writer stores four steps a cycle, step numbers 32 + 4m for
m = 0 to (L + 64)/4 − 1, with no gap. Write m is sent in cycle s\ :sub:`m` + 9 + m and
takes its samples from eq words s\ :sub:`m` − 8 + m and s\ :sub:`m` − 7 + m.
Lane j of the write is step 32 + 4m + j, which is lane (j + 1 + l) mod 4 of eq
word s\ :sub:`m` − 8 + m + ((j + 1 + l) div 4). ``erase`` bits are rotated the same way from
``i_erase``, whose lane i in cycle y belongs to eq word y − 15. Samples of all
three tracks are written in every mode.

Sector end
----------

Every popped sector ends with exactly one end token at an eq word z, and the end
record is sent in cycle z + 16. The end word is the first of these:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Condition in eq word c (from word x + 1 on)
     - End word
     - Status
   * - Mark found and c is the word after the one holding step
       ``STEP_BIAS`` + L + 31
     - c
     - Normal end
   * - Delayed servo gate high
     - c
     - ``abort_servo``
   * - ``i_lock_lost`` high
     - c
     - ``abort_lock``
   * - Delayed read gate low, mark found
     - c
     - ``abort_read_gate``
   * - Delayed read gate low, mark not found
     - c
     - ``sync_fail``
   * - Mark not found in words up to d + N, no re-acquisition left
     - d + N + 1
     - ``sync_fail``

A normal sector's conditions are checked through the word holding its last
postamble step (``STEP_BIAS`` + L + 31), eq word w. Its read gate is that of ADC
word w − 22, so read gate must stay high through the ADC word that carries
the 32nd postamble bit, and the word after it may already be low. When several conditions hold in one word, all their status bits are
set. A mark found in the same word as an abort condition is not taken.

No write is made in or after cycle z + 16, so an abort keeps every write sent
before it, and a write is never split. A sector that never found its mark
makes no write.

A buffer overflow ends a sector that found its mark from the writer. If
``i_buf_overflow`` is high in a cycle y from the start record's cycle up to the
cycle before the end record, no write is sent after cycle y, the end record is sent in cycle y + 1
with ``abort_overflow``, and the sector's later end token is dropped. The
sequencer has not finished the sector at that point, so such a record carries
only ``abort_overflow`` of the status bits, and ``var_end`` and ``mse`` are
zero. If the overflow falls in the cycle before the end token's own record, the
record is the token's with ``abort_overflow`` added.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - End field
     - Value
   * - ``slot``
     - The captured slot.
   * - ``end_step``
     - 32 + 4 × (number of writes), one past the last step written. A normal
       sector ends at ``STEP_BIAS`` + L + 32, a sector without writes at 32.
   * - ``sync_fail``, ``abort_*``
     - As above.
   * - ``var_end``, ``mse``
     - ``i_eq_var`` and ``i_eq_mse`` in the cycle of the eq word holding step
       ``STEP_BIAS`` + L − 1, or in the cycle of the end word if the sector
       ends before it.
   * - ``sync_miss``, ``sync_offset``
     - As found, 0 if the mark was not found.
   * - ``sync_retries``
     - The re-acquisitions made in the sector, also in a record that ends on
       ``sync_fail`` or on an overflow.
   * - ``reader_failed``
     - ``i_reader_failed`` in the cycle before the end record.
   * - ``erased_steps``
     - The number of written steps with their erase bit set, saturating at
       65535.
   * - ``defect_events``
     - The number of cycles from the start record's cycle up to the cycle
       before the end record with ``i_defect_event`` high, saturating at 255.
       It is 0 for a sector that never found its mark, and
       ``i_buf_overflow`` is ignored for such a sector.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Pulse
   * - ``o_ev_cmd_empty``
     - Cycle x + 4 of a rise that found no command.
   * - ``o_ev_sync_fail``
     - With an end record that has ``sync_fail``.
   * - ``o_ev_abort``
     - With an end record that has any ``abort_*`` bit (overflow included).
   * - ``o_ev_overflow``
     - With an end record that has ``abort_overflow``.

Modules
-------

The unit is four modules under ``sbr_sync``, which connects them and holds the
two token FIFOs. End tokens wait there, with the start records of sectors that
never found the mark, until the writer reaches the sector's end word.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``sbr_sync_seq``
     - Gate and word alignment, the sector phases, search window and retries,
       command capture, ``o_seq``, the start and end records and the timing of
       the end token.
   * - ``sbr_sync_detect``
     - Preamble detection and the mark match on the tentative decisions.
   * - ``sbr_sync_soft``
     - The soft mark search on T0's samples.
   * - ``sbr_sync_writer``
     - The sample delay line, the buffer writes and the records sent to the
       buffer and the status path.

Drain and clear
---------------

From the cycle after ``i_drain`` is first seen high, the unit sends no pop,
write, record or event, drops the sector in progress without an end record and
holds ``o_drained`` high. ``o_seq`` then shows no sector: ``active``,
``preamble``, ``data``, ``sync_pulse``, ``end_pulse``, ``nbr_use`` and ``step``
are low (no end pulse is sent for the dropped sector), ``mode`` and ``slot``
keep their values, and ``seed_set`` follows ``i_reader_failed`` as in every
cycle. The loops of the sample path therefore hold from that cycle on. Every consumer of the records is cleared by the
``i_clear`` that follows, so nothing waits for the dropped record. ``i_clear``
returns the unit to its reset state. Reset values are zero throughout, including
``o_zone``.
