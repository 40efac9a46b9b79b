Defect monitor
==============

``sbr_defect`` watches the front-end samples of every reader for thermal
asperities, drop-outs and clipping. Each of them opens an erasure span that is
widened by programmable margins and applied to every detected track. The span
is delivered to the buffer writer aligned with the samples it erases, and the
loops are held while it is open. A reader that stays dead or stuck for long
enough is declared failed, the equalizer falls back to the zone's two-reader
seeds for it, and from then on the reader is masked from detection.

Steps here are front-end steps: lane i of the front-end word of cycle f is step
n = 4f + i, and y[n] is ``i_fe_sample`` of one reader.

Detectors
---------

Per reader and step:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Flag
     - Rule
   * - asperity
     - S[n] = y[n] + y[n − 1] + ... + y[n − 7] (the last eight samples), and
       the flag is \|S[n]\| > ``ta_threshold``. A large unipolar shift of the
       baseline shows up here within a few steps, while DC-free data sums to
       little.
   * - clip
     - ``i_fe_clip`` of the lane, or \|x\| ≥ ``ta_adc_threshold`` for the ADC
       sample x of the step (see below).
   * - quiet
     - Q[n] = \|y[n] − y[n − 1]\| + ... + \|y[n − 7] − y[n − 8]\| (the last eight
       absolute differences), and the flag is Q[n] < 8 × ``dropout_threshold``.
       A collapsed envelope and a stuck reader both give small differences.
   * - run
     - run[n] = run[n − 1] + 1 (saturating at 65535) if quiet, else 0.
   * - drop-out
     - run[n] ≥ ``dropout_len``.
   * - failure
     - run[n] ≥ ``fail_len``.

The monitor registers its zone fields, so a new zone takes effect one cycle
after ``i_zone`` changes. A threshold or length of zero disables its detector. Samples presented in or
before the cycle of the last reset or clear count as 0 in the sums, and their
words never count.

A word *counts* when ``i_fe_valid`` was high with it and ``seq.active`` is high
in cycle f + 5. In a word that does not count, every flag is 0 and run is 0 at
all four lanes. The same holds for a reader's own flags and run while the
reader is failed and while its bit of ``i_ctrl.reader_fail_clear`` is high in
cycle f + 5.

Events and failure
------------------

The event flag of step n is ev[n] = 1 if, for some reader that is not failed in
cycle f + 5, asperity, clip or drop-out is set, or if n is the step at which a
reader's run first reaches ``fail_len``. That reader's bit of
``o_reader_failed`` rises in cycle f + 6, and ``o_fallback`` and
``o_ev_reader_fail`` are high in that cycle only. A failed reader stays failed
until ``i_ctrl.reader_fail_clear`` of its bit is high, which clears it in the
next cycle and wins over a failure found in the same cycle. Its flags still
count for the rest of the word in which it fails and are masked from the next
word on. ``i_clear`` does not clear the failed state, because firmware owns it.

If a second reader fails while one is already failed, it is flagged and masked
in the same way, but the equalizer keeps the seed set of the lowest failed
reader, so the block cannot recover such a sector.

Erasure span
------------

With pre = min(``erase_pre``, 63) and post = ``erase_post``, step n is erased
when an event lies within pre steps after it or post steps before it:

    er[n] = OR of ev[j] for n − post ≤ j ≤ n + pre

``o_erase`` lane i in cycle f + 29 is er[4f + i], which lines it up with eq
word f + 14 at the buffer writer (see :doc:`sample_path`). The 63-step cap on
the pre-margin sets this delay. ``o_defect_event`` is high in cycle f + 29 when
a span starts in that word, that is when er[n] = 1 and er[n − 1] = 0 for some
lane, so the writer counts spans. A span never reaches a word presented in or
before the cycle of the last reset or clear: such a word has ``o_erase`` and
``o_defect_event`` 0, and it counts as unerased for the span start of the next
word.

For example, with pre = 8 and post = 16, an asperity flagged at steps 1000 to
1040 erases steps 992 to 1056, and a second one flagged from step 1060 opens a
new span at step 1052, which merges with the first, so only one span is
counted.

Loop hold
---------

The loops cannot wait for the pre-margin, so they hold from the first event on:
hold[n] = OR of ev[j] for n − post ≤ j ≤ n, and ``o_loop_hold`` in cycle f + 7
is the OR of hold over the four lanes of word f.

The loops treat it as the verdict on word f itself. The equalizer and the
timing loop apply it to their updates for that word, which come later anyway,
and the front end, whose DC and AGC loops have already used the word, rolls
both back when the hold rises (see :doc:`equalizer`, :doc:`timing` and
:doc:`frontend`).

ADC level
---------

The monitor also takes the block's ADC port (``i_adc_sample``). A sample x
with \|x\| ≥ ``ta_adc_threshold`` (in ADC codes, 0 for off) is treated as
clipped. The flag is formed in the cycle the ADC word arrives and delayed by
the front end's latency, so ADC word a joins front-end word a + 7 like the
front end's own clip flag. A reset or clear flushes the delay line. The
threshold is the registered zone field of the cycle the ADC word arrives.

We need this because the front end saturates at ±512 LSBs, which is about 42
ADC codes at ``agc_target`` 160, and random data peaks reach that too. A short
asperity that decays within a few bits leaves the eight-sample sum small and
its saturated front-end samples look like data. On the ADC side data stay
below about 46 codes at the accuracy run's SNR, while the first samples of a
full-scale asperity sit well above. Firmware should set the level a few codes
above the data's peak for the zone's gain and SNR (46 in the robustness run),
and set ``ta_threshold`` high enough (3,400 there) that data rarely cross it.

Reader failure example
----------------------

Take ``dropout_len`` 16 and ``fail_len`` 2000. A reader that dies at step
10,000 becomes quiet within a few steps, the drop-out flag opens a span about
16 steps later, and the loops hold. At step about 12,000 the run reaches
``fail_len``, the reader is failed and the equalizer loads its two-reader
seeds. From the next word the dead reader no longer raises events, so the span
closes ``erase_post`` steps after the failure step and the loops run again with
the new seeds.
