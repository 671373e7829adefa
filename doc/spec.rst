Block specification
===================

Jaworzno-RXDSP is a PAM4 receive DSP for one 53.125 GBd lane. It runs on one
368.9 MHz clock (``clk``, 2.71 ns) and takes a word of ``N_LANES`` six-bit ADC
samples every cycle. After a fixed latency it returns a word of ``2*N_LANES``
Gray-decoded bits every cycle. The data path never stalls and has no
backpressure. ``N_LANES`` is 144 in the product and a multiple of 16 in
reduced builds.

This page defines the arithmetic and the timing of every unit exactly enough
to build a cycle-accurate model from it. The ports, the register map and the
reset rules are in :doc:`interface`.

Data path
---------

.. code-block:: text

   adc_data -> jw_adc_front -> jw_agc_baseline -> jw_ffe -> jw_dfe -+-> jw_mlse -> jw_output -> out_data
               (S1, S2)        (S3)               (S7)      (S10)   |   (MLSE_EN)   (+2)
                                  ^  sum of e  <-------------------+
                                                                    +-> jw_cdr -> pi_code (S16)
               x from S3, delayed 7 cycles to meet d and e of its word ----^
               jw_level_est turns the threshold bank into the tables of jw_dfe, jw_cdr, jw_mlse

Lane 0 of a word is the earliest symbol and lane ``N_LANES-1`` the latest.
Symbol ``n`` of the stream is lane ``n mod N_LANES`` of word
``floor(n / N_LANES)``.

Build options
-------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``N_LANES``
     - 144
     - Lanes per word, a multiple of 16
   * - ``MLSE_EN``
     - 1
     - 1 builds the windowed MLSE as the data detector, 0 sends the DFE
       decisions to the output unit
   * - ``MON_EN``
     - 0
     - 1 builds the monitors (see Monitors), 0 leaves them out

Timing convention
-----------------

Word ``m`` is the word on ``adc_data`` in cycle ``t_m``. A unit at stage
``Sk`` holds word ``m`` in its output register during cycle ``t_m + k``. A
value "used in cycle c" is the value of a register during cycle ``c``, and a
register written "at the end of cycle c" shows its new value from cycle
``c+1``. Configuration fields are used as they are in the cycle in which a
unit uses them. An APB write whose access phase completes in cycle ``c``
updates its register at the end of cycle ``c``.

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Unit
     - Contents
   * - S1
     - ``jw_adc_front``
     - input register: samples, valid, swap marks
   * - S2
     - ``jw_adc_front``
     - corrected sample ``xc``, the saturated flag and the full-scale bits
   * - S3
     - ``jw_agc_baseline``
     - ``x`` after the baseline subtract
   * - S7
     - ``jw_ffe``
     - ``y``
   * - S10
     - ``jw_dfe``
     - ``d``, ``e``, ``y`` and ``d_prev``
   * - S11 to S13
     - ``jw_front_est``
     - estimator terms, lane sums and the update of word ``m``, applied at
       the end of ``t_m + 13``
   * - S14
     - ``jw_cdr``
     - detector output ``P``, ``NTR``, ``NE`` and the form flag; loop update
       at the end of ``t_m + 14``
   * - S16
     - ``jw_cdr``
     - phase accumulator and ``pi_code``
   * - S15
     - ``jw_ffe_adapt``
     - tap accumulators and the update presented to the FFE
   * - S10 + MLSE_LAT
     - ``jw_mlse``
     - MLSE decisions (``MLSE_LAT`` = W + 16 + T + 3 = 45)
   * - Sdet + 2
     - ``jw_output``
     - ``out_valid``, ``out_data``; Sdet is S10 or S10 + MLSE_LAT

Every word carries the flags of ``jw_flags_t``: ``valid``, ``sat`` (a sample
of the word was at full scale), ``tap_mark`` and ``thr_mark`` (the swap marks
of the two banks), and ``upd_mark`` (a table update from the level
adaptation, placed at S7). Flags travel with the word unchanged except
``valid``, which each unit forms as stated below, and ``upd_mark``, which is
0 before S7.
A per-lane saturation mark travels beside the flags (see Saturated lanes).

Number formats
--------------

``sat_N(v)`` clips ``v`` to the ``N``-bit two's-complement range. ``>>>`` is
an arithmetic right shift (rounds toward minus infinity). All other arithmetic
is exact integer arithmetic.

.. list-table::
   :header-rows: 1

   * - Signal
     - Format
   * - ADC sample ``s``
     - 6-bit signed, -32 and +31 are full scale
   * - Per-lane offset ``off``
     - 7-bit signed, eighth-LSB units
   * - Per-lane gain ``g``
     - 9-bit unsigned, 256 is 1.0
   * - Corrected sample ``xc``
     - 9-bit signed, half-LSB units
   * - Equalizer input ``x``
     - 7-bit signed, half-LSB units
   * - FFE tap ``c[k]``
     - 9-bit signed, 128 is 1.0, ``k`` = 0 to 23, main cursor ``k`` = 4
   * - FFE output ``y``
     - 8-bit signed, ``x`` units
   * - Level ``L[a]``, threshold offset ``toff[j]``
     - 8-bit signed, ``y`` units, ``a`` = 0 to 3 from the lowest level, ``j`` = 0 to 2
   * - Target ``alpha``
     - 6-bit unsigned, ``alpha/64``
   * - Offset of the tracking zero ``tau``
     - 8-bit signed, ``tau/64``
   * - References and speculative thresholds
     - 9-bit signed
   * - Decision ``d``
     - 2-bit level index
   * - Error ``e``
     - 8-bit signed
   * - Phase accumulator
     - 23-bit unsigned, 7 integer bits (the code) and 16 fraction bits
   * - Frequency integrator ``freq``
     - 24-bit signed, 2^-16 interpolator steps per cycle

ADC front (jw_adc_front)
------------------------

S1 is the input register. While the data path is out of reset, the samples
of ``adc_data`` are loaded when ``adc_valid`` is high and held otherwise, and
``valid`` is loaded from ``adc_valid``. ``tap_mark`` and ``thr_mark`` are
loaded from the swap pulses of the register block (see Banks and swaps).

S2 corrects each lane ``i`` with its own offset and gain, as they are in the
cycle of S1:

.. code-block:: text

   v     = 8*s[i] + off[i]
   xc[i] = (v * g[i] + 512) >>> 10

The offset is finer than ``xc``. Where ``g`` differs from 256, the rounding of
``xc`` moves with the sample, so on average a lane is corrected to about an
eighth of an LSB and not only to the nearest half LSB.

The full-scale bit ``fs[i]`` of a lane is set when its sample is -32 or +31,
and the word's ``sat`` flag is the OR of the ``fs`` bits. Both are formed on
every word, valid or not, and travel beside the data (see Saturated lanes).
The ADC saturation counter adds the number of full-scale samples
of every valid word ``m`` at the end of cycle ``t_m + 3``. The S1 samples,
``xc``, ``x`` and the ``fs`` bits reset to 0, so the words that follow a reset
are known. The skew estimates are not applied (see ADC-front estimators).

Per-lane offsets, gains and skews are data-path state. They are written and
read over APB, a write taking effect from the cycle after its access phase,
and ``rst_n`` returns them to 0, 256 and 0. A lane index of ``N_LANES`` or
more reads 0 and ignores writes. The background estimators below also update
them.

ADC-front estimators
~~~~~~~~~~~~~~~~~~~~

``jw_front_est`` estimates the offset, the gain and the timing skew of every
sub-ADC from the decisions and errors at S10. The offset and the gain are
applied by S2. The skew is not applied in the block. It leaves on
``adc_skew_est`` for the ADC's own trim, which is expected to integrate it.
The per-lane state is held in ``jw_adc_front``:

.. list-table::
   :header-rows: 1

   * - State
     - Format
     - Reset
     - Use
   * - ``off_acc[i]``
     - 19-bit signed, 12 fraction bits, from -64 * 2^12 to 63 * 2^12
     - 0
     - ``OFFSET[i] = rnd_12(off_acc[i])``, used by S2
   * - ``gain_acc[i]``
     - 21-bit unsigned, 12 fraction bits, from 0 to 511 * 2^12
     - 256 * 2^12
     - ``GAIN[i] = rnd_12(gain_acc[i])``, used by S2
   * - ``skew_sum[i]``
     - 20-bit signed
     - 0
     - sum of the skew updates of the current window
   * - ``SKEW[i]``
     - 8-bit signed
     - 0
     - estimate of the last closed window
   * - ``live[i]``
     - 1 bit
     - 0
     - ``adc_skew_est[i] = live[i] ? SKEW[i] : 0``

The applied values are rounded half away from zero, so a sum that is zero on
average gives a correction that is zero on average:

.. code-block:: text

   rnd_k(v) = (v + 2**(k-1) - (v < 0 ? 1 : 0)) >>> k

APB reads of ``OFFSET`` and ``GAIN`` return the rounded values. The fraction
bits cannot be read.

For word ``m`` at S10 and lane ``i``, the terms of the three estimators are

.. code-block:: text

   sgn(v)    = +1 if v > 0, 0 if v = 0, -1 if v < 0
   lv[i]     = (d[i] >= 2) ? +1 : -1
   t_off[i]  = -sgn(e[i])
   t_gain[i] = -sgn(e[i]) * lv[i]
   t_skew[i] = sgn(e[i]) * sgn(d[i+1] - d[i-1])

``e[i]`` and ``d[i]`` are the error and decision of lane ``i`` of word ``m``,
which belong to the sample of sub-ADC ``i`` in word ``m``. Lane -1 is the last
lane of word ``m-1`` and lane ``N_LANES`` is lane 0 of word ``m+1``, taken from
the S10 words of the cycles before and after, whatever their validity. Until
the first word after a data-path reset has passed S10, the word before reads
as invalid, with ``d`` = 0 and no saturation marks. A positive ``t_skew`` means
that the sub-ADC sampled late, so a positive ``SKEW[i]`` asks the ADC to
move sub-ADC ``i`` earlier.

For the offset and gain estimators, lane ``i`` contributes (``c[i]`` = 1)
when its saturation mark ``sat[i]`` (input ``sat_lane_i``, aligned with ``e``
at S10) and the mark ``sat[i-1]`` of the lane before it are both clear,
because ``e[i]`` is formed with ``d[i-1]``. For the skew estimator, lane ``i``
contributes only when ``sat[i-1]``, ``sat[i]`` and ``sat[i+1]`` are all clear.
The neighbours are taken across word edges as above. Each estimator removes
the mean over its contributing lanes from its terms, scaled by their number:

.. code-block:: text

   Nc   = sum over i of c[i]
   T    = sum over i of c[i] * t[i]
   u[i] = c[i] ? Nc * t[i] - T : 0

so the ``u[i]`` of a word add up to exactly 0, and a change common to every
lane is left to the baseline loop, the AGC and level estimator, and the CDR.

Each estimator has the fields ``enable``, ``freeze``, ``step`` (0 to 7) and
``dec`` (0 to 15) from ``EST_CTRL`` and its own ``EST_*_CFG`` register (see
:doc:`interface`). All of them, ``captured`` from the CDR and the saturation
lane limit are used as they are in cycle ``t_m + 11``. ``NSAT`` is the number
of lanes of word ``m`` with ``sat`` set, and ``sat_limit`` is the saturation
lane limit (``SAT_LANE_LIMIT``). The word is eligible for an estimator
when

.. code-block:: text

   eligible = enable && !freeze && captured && NSAT <= sat_limit && words_valid && Nc >= 2
   words_valid = valid(m)                             offset and gain
   words_valid = valid(m-1) && valid(m) && valid(m+1)   skew

``Nc`` is the contributing lane count of the estimator itself. With fewer
than two contributing lanes every ``u[i]`` is 0, so such a word is not
eligible and does not count as one of the ``2**dec`` words.

Each estimator keeps a 15-bit counter ``k`` of eligible words that ``rst_n``
clears. At the end of cycle ``t_m + 12``:

.. code-block:: text

   apply = eligible && (k mod 2**dec) == 0                 offset and gain
   close = eligible && (k mod 2**dec) == 2**dec - 1        skew
   k     = !enable ? 0 : eligible ? (k + 1) mod 2**15 : k

Offset and gain
^^^^^^^^^^^^^^^

The offset and gain estimators use one eligible word in ``2**dec``. At the end
of cycle ``t_m + 13`` every lane ``i`` updates its accumulator:

.. code-block:: text

   if (software write of this value completes in t_m + 13)  acc = value * 2**12
   else if (!enable)  acc = rnd_12(acc) * 2**12      (fraction cleared)
   else if (apply)    acc = clamp(acc + u[i] * 2**step)
   else               acc unchanged

``clamp`` limits the result to the range in the table above, so the rounded
value never leaves the field. The rounded values change in cycle ``t_m + 14``,
so word ``m + 13`` is the first word that S2 corrects with the update from
word ``m``. An estimator with ``enable`` clear adds nothing and keeps every
value as software wrote it. A clamped lane breaks the zero sum of that update.

Because ``u[i]`` grows with ``Nc``, the same ``step`` moves the values about
nine times faster at 144 lanes than at 16, so a reduced build needs a
``step`` about 3 higher for the same loop gain. At 144 lanes, ``step`` 6
moves a value by up to 4.5 units per word, which lets the corrections wander
far enough to close the eye. The CDR then loses capture, which stops every
estimator.

Skew
^^^^

The skew estimator adds every eligible word to a window of ``2**dec`` eligible
words. When the window closes, its estimate is the window sum divided by the
window length and rounded down, and the remainder of the division stays in
``skew_sum`` as the start of the next window. At the end of cycle ``t_m + 13``
every lane ``i`` updates:

.. code-block:: text

   w = sat_20(skew_sum + u[i] * 2**step)
   if (!enable)         skew_sum = 0
   else if (!eligible)  skew_sum unchanged
   else if (close)      SKEW = sat_8(w >>> dec), skew_sum = w - (w >>> dec) * 2**dec
   else                 skew_sum = w
   live = enable && eligible

The remainder lies in 0 to ``2**dec - 1``. Dividing by the window length
keeps the gain of a trim loop independent of ``dec``. Carrying the remainder
makes the rounding error of one window part of the next, so over any number
of windows the exported estimates of a lane add up to the sum of its updates
divided by ``2**dec``, less at most one LSB. The rounding is therefore not
biased, and the lane updates, which add up to zero, leave no common part in
the exported estimates that could random-walk the common trim. A clamped
``w`` or ``SKEW`` breaks that for the window in which it occurs. ``rst_n`` and
a clear ``enable`` zero the remainders.

A software write of ``SKEW[i]`` that completes in cycle ``t_m + 13`` wins over
the estimate of a closing window, and the window sum still takes the
remainder. A write changes neither ``skew_sum`` nor ``live``.
``adc_skew_est`` changes in cycle ``t_m + 14``. It carries the estimate of the last closed window after every
word that the estimator took, and 0 after every word that it did not take, so
an integrating trim holds while the CDR has not captured, across gaps in
``adc_valid``, on saturated words and while the estimator is frozen or
disabled. ``SKEW`` keeps its value through all of these, and software reads
the last estimate there.

The exported value is an estimate of the present timing error, not a running
integral, because the trim integrates it. A trim that integrates an integral
forms a double integrator without damping, and the spread of the sub-ADC
timing then grows instead of settling.

Skew trim loop
^^^^^^^^^^^^^^

For a residual timing error ``r[i]`` of sub-ADC ``i`` (in UI, with the mean
over the sub-ADCs removed), the mean of ``SKEW[i]`` is

.. code-block:: text

   E[SKEW[i]] = K * r[i],   K = kappa * Nc * 2**step

``kappa`` is the slope of the mean of ``t_skew`` against the timing error. It
depends on the channel and the noise. On the testbench channel at the SNR
where the floating-point receiver gives a BER of 1e-4 (23.1 dB) it is about 5.2
per UI. A trim that moves sub-ADC ``i`` earlier by ``g * adc_skew_est[i]`` UI
every cycle closes a first-order loop with a time constant of ``1 / (g * K)``
cycles. The loop is stable when that time constant is long against its delay
(the window of ``2**dec`` cycles, the 14 cycles from ``adc_data`` to
``adc_skew_est`` and the trim's own delay). The sign noise then leaves a
residual timing error of about ``0.6 / (kappa * sqrt(1 / (g * K)))`` UI rms on
every sub-ADC, whatever ``step`` and ``dec`` are. The defaults (``step`` 0,
``dec`` 6) with ``g`` = 2^-21 UI per LSB per cycle give ``K`` of about 750 per
UI at 144 lanes, a time constant of about 2,800 cycles and about 0.002 UI rms.
A longer window leaves ``K`` alone and adds only its own delay, so ``dec`` up
to 10 (1,024 cycles) keeps the default loop stable. At 16 lanes ``K`` is nine
times smaller, and ``step`` 3 brings it close again. The window sum saturates
when ``2**(step + dec)`` times the mean ``|u[i]|`` reaches 2^19, which the
defaults are far from.

Convergence
^^^^^^^^^^^

The gain estimate of lane ``i+1`` is pulled by the timing error of sub-ADC
``i``. The error of that sample reaches ``e`` of lane ``i+1`` through the first
postcursor tap, and it is correlated with the symbol of lane ``i+1`` through the
rising edge of the channel pulse. On the testbench channel 0.03 UI of skew
on one sub-ADC moves the gain of the next lane by about 1.3 %. The offset and
gain corrections therefore reach their bounds only with the skew trimmed,
and the skew is trimmed only by the ADC. With the ADC trim open, skews of up to
0.03 UI leave gain errors of about 2 %.

With the ADC trim closed as above, the register defaults, and sub-ADC
mismatches of up to 3 LSB of offset, 5 % of gain and 0.03 UI of timing, the
estimators converge within 12,000 cycles after CDR lock on the testbench
channel to these bounds, each taken over every sub-ADC with the mean over the
sub-ADCs removed:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
   * - offset left after ``OFFSET``
     - 1 LSB
   * - relative gain left after ``GAIN``
     - 1.67 %
   * - timing error left after the trim
     - 0.01 UI
   * - mean of ``adc_skew_est`` over the lanes
     - 1 LSB

Writes and resets
^^^^^^^^^^^^^^^^^

When a software write of a lane value and an estimator update of the same
value fall in the same cycle, the write wins. ``off_acc`` and ``gain_acc``
restart from the written value with a zero fraction, and ``SKEW`` takes the
written value while the window sum keeps only its remainder. The other lanes, and the other two
values of the same lane, update as usual.

``rst_n`` clears the estimator pipeline, the counters and every per-lane
value to its reset value. A reset of the register block alone returns
``EST_CTRL`` to 0, so from two cycles after it the fractions are cleared, the
skew window sums are zero, ``adc_skew_est`` is zero from the cycle after,
and ``OFFSET``, ``GAIN`` and ``SKEW`` hold their values.

AGC and baseline (jw_agc_baseline)
----------------------------------

S3 subtracts the baseline from every lane:

.. code-block:: text

   bl   = bl_enable ? (B >>> 12) : 0
   x[i] = sat_7(xc[i] - bl)

``B`` is the 20-bit signed baseline accumulator, with 12 fraction bits. The
S3 word of ``m`` uses ``B`` as it is in cycle ``t_m + 2``.

Baseline loop
~~~~~~~~~~~~~

The baseline loop takes the error word that leaves the DFE at S10. For word
``m`` at S10, ``E_m`` is the sum of the errors of the lanes ``i`` with both
``sat_lane[i]`` and ``sat_lane[i-1]`` clear, because ``e[i]`` is formed with
``d[i-1]``. Lane -1 is the last lane of the S10 word of the cycle before,
whatever its validity, and reads as unmarked until the first word after a
data-path reset has passed S10. The word is considered when it is valid,
``bl_enable`` is set, ``bl_freeze`` is clear, and not both ``bl_hold_sat`` and
``sat_over`` are set. At the end of cycle ``t_m + 12``:

.. code-block:: text

   if (!bl_enable)      B = 0
   else if (considered) B = sat_20(B + (E_m >>> bl_shift))

AGC
~~~

The AGC measures ``x`` at S3. For word ``m``, ``A_m`` is the sum of ``|x[i]|``
over all lanes, and ``NFS_m`` is the number of its full-scale samples (lanes
with ``fs[i]`` set). The word is considered when it is valid, ``agc_enable``
is set, ``agc_freeze`` is clear, and not both ``agc_hold_sat`` is set and
``NFS_m > sat_lane_limit``, with ``sat_lane_limit`` as it is in cycle
``t_m + 5``. Clipped lanes stay in ``A_m``, because a clipped sample still
reads large and leaving it out would pull the gain up into the clipping. The
AGC has an accumulator ``acc`` and a word count ``cnt``. At the end of cycle
``t_m + 5``:

.. code-block:: text

   if (!agc_enable) { acc = 0; cnt = 0 }
   else if (considered) {
     acc1 = acc + A_m; cnt1 = cnt + 1
     if (cnt1 >= 2**agc_window) {
       mean = acc1 >> agc_window
       hi   = (agc_target + agc_tolerance) * N_LANES
       lo   = (agc_target - agc_tolerance) * N_LANES      (signed)
       if (mean > hi)      code = max(code - agc_step, 0)
       else if (mean < lo) code = min(code + agc_step, 63)
       acc = 0; cnt = 0
     } else { acc = acc1; cnt = cnt1 }
   }

A word that the full-scale rule alone holds is clipped: it is valid,
``agc_enable`` and ``agc_hold_sat`` are set, ``agc_freeze`` is clear, and
``NFS_m > sat_lane_limit``. Clipped words in a row step the gain down, so that
neither a start-up gain nor a lasting overload that clips every word can hold
the AGC for ever. The AGC counts them in ``run`` (16 bits) and keeps a flag
``settled``, which the first complete window sets. Until then a run of
``2**agc_window`` clipped words steps the gain. After it only a run longer than
``overload_run`` (register ``AGC_OVERLOAD``) does, so a burst shorter than
that leaves ``code`` alone. At the end of cycle ``t_m + 5``, with
``overload_run`` as it is in that cycle:

.. code-block:: text

   if (!agc_enable)      { run = 0; settled = 0 }
   else if (considered)  { run = 0; if (cnt1 >= 2**agc_window) settled = 1 }
   else if (clipped) {
     run1  = run + 1
     limit = settled ? overload_run + 1 : 2**agc_window
     if (run1 >= limit) {
       code = max(code - agc_step, 0); run = 0
       if (settled) overload = 1
     } else run = run1
   }

An invalid or frozen word leaves ``run`` and ``settled`` where they are, so
only a word within the limit breaks a run. With ``agc_hold_sat`` clear no
word is clipped, and the window itself pulls the gain down. An APB write of
``AGC_CODE`` clears ``run`` and ``settled`` at the end of its cycle, and this
wins over a window that closes and a run that ends in the same cycle. After a
write the AGC therefore steps once every ``2**agc_window`` clipped words again
until its next complete window.

``overload`` marks the step that ends an overload run. It is 0 after every
other cycle, so it is a pulse in cycle ``t_m + 6``. The pulse sets
``IRQ_STATUS`` bit 3 (``AGC_OVERLOAD``) at the end of that cycle, so the bit
reads 1 and ``irq`` is high (with ``IRQ_ENABLE`` bit 3 set) from cycle
``t_m + 7``. The pulse also comes when ``code`` is already 0
and when a write of ``AGC_CODE`` overrides the step, so the bit tells software
that the input stayed over the lane limit. A step of the start-up rule sets no
status.

While every valid word clips after the first window, ``code`` steps down by
``agc_step`` exactly once every ``overload_run + 1`` valid words, until the
words fall within the lane limit. The first word within the limit is
considered, the run restarts, and the window rule takes the gain the rest of
the way. After the first window a burst of ``k`` clipped words that starts
with ``run`` at 0 steps the gain ``floor(k / (overload_run + 1))`` times.
At the reset value of 2,048 a burst of 160 words leaves ``code`` alone, and
any ``overload_run`` of 80 or more keeps it to one step.

``code`` drives ``afe_gain_code`` and resets to 32. A higher code asks the
analog front end for more gain. An APB write of ``AGC_CODE`` completing in a
cycle sets ``code`` at the end of that cycle and overrides an AGC step in the
same cycle, whether the step comes from the window or from ``run``.

FFE (jw_ffe)
------------

For every lane of word ``m`` the FFE computes

.. code-block:: text

   acc  = sum over k = 0..23 of c[k] * x[n + 4 - k]
   y[n] = sat_8((acc + 64) >>> 7)

where ``n`` = ``m*N_LANES + i`` and ``x`` is taken at S3, so ``y`` of word
``m`` needs the S3 words ``m-1``, ``m`` and ``m+1`` and leaves at S7. The
valid flag of the ``y`` word is the AND of the valid flags of those three S3
words (of every S3 word that it reaches, which is four below 19 lanes), and
the other flags are those of word ``m``. The FFE saturation counter adds the
number of lanes of every valid ``y`` word ``m`` in which the saturation
clipped, at the end of cycle ``t_m + 8``.

Every lane of a word uses the same tap set: the active set as it is in cycle
``t_m + 4``. The active set is loaded from the staging tap bank at the end of
cycle ``t_m + 3`` when the S3 word ``m`` carries ``tap_mark``, so word ``m``
is the first one equalized with the staged taps, whether it is valid or not.
Each load toggles the tap epoch. An adaptive update (a full tap set with an epoch bit) presented in a
cycle replaces the active set at the end of that cycle if its epoch equals the
current epoch and no marked load happens in the same cycle; otherwise it is
dropped. The updates come from ``jw_ffe_adapt`` (see FFE adaptation). After reset the active set is ``c[4]`` = 128 and all other taps 0, with
epoch 0, until the release load described in Banks and swaps.

FFE adaptation (jw_ffe_adapt)
-----------------------------

The adaptation runs sign-sign LMS on the FFE taps. It pairs the error word
that leaves the DFE at S10 with the samples ``x`` that the FFE took at S3,
sums the sign products of every tap over a programmed set of lanes, and keeps
one accumulator per tap. After every period of ``2**D`` counted words it
updates the accumulators and sends the FFE a complete tap set in one cycle.
You set it up in ``ADAPT_CTRL``, ``ADAPT_FREEZE``, ``ADAPT_LANES`` and
``ADAPT_ANCHOR`` (see :doc:`interface`).

.. list-table:: Adaptation fields
   :header-rows: 1

   * - Field
     - Register bits
     - Meaning
   * - ``ffe_adapt``
     - ``ADAPT_CTRL[0]``
     - adaptation enable
   * - ``s``
     - ``ADAPT_CTRL[11:8]``
     - step shift, one product moves a tap by ``2**-s`` LSB
   * - ``D``
     - ``ADAPT_CTRL[15:12]``
     - decimation shift, ``2**D`` counted words per update
   * - ``L``
     - ``ADAPT_CTRL[23:16]``
     - leakage shift, 0 turns leakage off
   * - ``freeze[k]``
     - ``ADAPT_FREEZE[k]``
     - holds tap ``k``
   * - ``first``, ``stride``
     - ``ADAPT_LANES[7:0]``, ``[15:8]``
     - lane set
   * - ``anchor``
     - ``ADAPT_ANCHOR[8:0]``
     - value of ``c[4]``, signed

Sign products
~~~~~~~~~~~~~

For ``v`` = ``e`` or ``x``, ``sgn(v)`` is +1 for ``v > 0``, 0 for ``v = 0``
and -1 for ``v < 0``. For lane ``i`` of word ``m`` at S10, with
``n = m*N_LANES + i``, and for tap ``k`` = 0 to 23:

.. code-block:: text

   ok[i]      = in_set[i] && !sat_lane[i] && !sat_lane[i-1]
   prod[k][i] = ok[i] ? sgn(e[n]) * sgn(x[n + 4 - k]) : 0
   T[k]       = sum over i of prod[k][i]

``x[j]`` is the S3 sample of symbol ``j``. The products of word ``m``
therefore use the last 19 samples before the word (from earlier words, across
the word edge) and the first 4 samples of word ``m+1``, exactly the samples
from which the FFE formed ``y[n]``. ``sat_lane[i]`` is the per-lane
saturation mark of lane ``i`` at S10. A lane adds no product to any tap when
it or the lane before it is marked, because ``e[n]`` depends on ``d[n-1]``.
``sat_lane[-1]`` is the mark of the last lane of the previous S10 word, which
the unit keeps in every cycle whether that word is valid or not, and
``rst_n`` clears it.

``in_set`` is the lane set of ``ADAPT_LANES`` (see Adaptation lane sets),
formed from ``ADAPT_LANES`` as it is in cycle ``t_m + 9``. An empty set still counts the word, with every ``T[k]`` = 0.

Adaptation lane sets
~~~~~~~~~~~~~~~~~~~~

``ADAPT_LANES`` for the taps and ``LEVEL_LANES`` for the levels and ``alpha``
have one format, ``first`` in bits 7:0 and ``stride`` in bits 15:8, and one
rule. Lane ``i`` is in the set when ``i >= first`` and ``i - first`` is a
multiple of ``stride``, where a stride of 0 acts as 1. The reset value 0
therefore selects every lane. A stride of ``N_LANES`` or more selects
``first`` alone, and a ``first`` of ``N_LANES`` or more gives an empty set.
Each unit registers its set one cycle ahead of the S10 word (``jw_lane_set``).

Counted words
~~~~~~~~~~~~~

Word ``m`` is counted when all of the following hold in cycle ``t_m + 10``:

* the S10 word is valid,
* ``ffe_adapt`` is set,
* ``cdr_enable`` is clear or the CDR reports ``captured``,
* ``NSAT <= sat_lane_limit``, where ``NSAT`` is the number of marked lanes of
  the whole word, whatever the lane set, and ``sat_lane_limit`` is
  ``SAT_LANE_LIMIT``.

A word that is not counted leaves the partial
sums, the count and the accumulators as they are, so the taps never adapt on
invalid words or on slipping data while the CDR acquires. A word with
``ffe_adapt`` clear also restarts the period.

Periods
~~~~~~~

Each tap has a partial sum ``P[k]`` and the unit has one word count ``cnt``.
At the end of cycle ``t_m + 12``, with ``D`` as it is in that cycle:

.. code-block:: text

   if (tap_mark || !ffe_adapt) { P[k] = 0; cnt = 0 }       (before word m is added)
   done = 0
   if (counted) {
     P[k] = P[k] + T[k]; cnt = cnt + 1
     if (cnt >= 2**D) { S[k] = P[k]; done = 1; P[k] = 0; cnt = 0 }
   }

``tap_mark`` and ``ffe_adapt`` are those of word ``m`` (the flag at S10 and
the field in cycle ``t_m + 10``). Word ``m`` completes a period when
``done`` is set. A smaller ``D`` written in mid-period ends the period on the
next counted word. ``P`` and ``S`` are exact (24 bits at 144 lanes).

Accumulators
~~~~~~~~~~~~

Tap ``k`` has a 25-bit signed accumulator ``A[k]`` with 16 fraction bits,
and ``c[k] = A[k] >>> 16`` is its top 9 bits. At the end of cycle
``t_m + 14``, for every tap:

.. code-block:: text

   base = tap_mark ? stage[k] * 2**16 : A[k]
   if (!done)                      A[k] = base
   else if (k == 4)                A[k] = anchor * 2**16
   else if (freeze[k])             A[k] = base
   else if (k == 5 && alpha_on)    A[k] = base
   else {
     delta = S[k] * 2**(16 - s)
     leak  = (L == 0) ? 0 : floor(base / 2**L)
     A[k]  = sat_25(base - delta - leak)
   }
   if (k == 5 && step pulse && !tap_mark && !freeze[5])
     A[5] = sat_25(A[5] + s * anchor * 2**10)          (A[5] as set above)
   if (tap_mark) epoch = !epoch

``tap_mark`` and ``done`` are those of word ``m``. ``s`` is used as it is in
cycle ``t_m + 13``. ``stage`` (the staging tap bank), ``anchor``,
``freeze``, ``alpha_on`` and ``L`` are used as they are in
cycle ``t_m + 14``. ``alpha_on`` is set when ``alpha`` adapts by its
sign-sign rule, that is when ``ADAPT_CTRL`` bit 2 is set, ``alpha_freeze`` is
clear and the alpha search is in PRE (see Alpha search), all as in cycle
``t_m + 14``. The first postcursor then belongs to ``alpha`` and ``c[5]``
holds. In RUN and HELD, and with ``alpha`` off or frozen, ``c[5]`` adapts
like any other tap. The step pulse and its sign ``s`` come from the alpha
search in the same cycle (see Alpha search), so ``c[5]`` moves with every
step of ``alpha`` by the first postcursor that one step of 1/64 takes from
the main cursor, two tap LSBs with the anchor at 128. A reload from a tap
mark wins over the pulse, and a frozen ``c[5]`` ignores it. The pulse
changes ``A[5]`` in a cycle without ``done`` as well, and the next update
carries the new ``c[5]``. The step is subtracted
because ``e = y - ref``, so a positive correlation of ``e`` with
``x[n + 4 - k]`` must lower ``c[k]``. The leakage
pulls every adapted tap toward zero, because ``base - leak`` lies between
``base`` and 0. ``c[4]`` takes the anchor value
at every update, so its freeze bit has no effect. Every other tap adapts
while the CDR loop is closed, because the CDR detector works on the FFE
input and no tap can move its zero.

Updates
~~~~~~~

When word ``m`` completes a period, the unit presents the update in cycle
``t_m + 15`` for that cycle alone. It carries every ``c[k]`` of the
accumulators after the step above and the epoch after the toggle. The FFE
takes it at the end of cycle ``t_m + 15`` when the epochs agree and no marked
load happens in that cycle, so the first word equalized with it is the word
on ``adc_data`` in cycle ``t_m + 12``. Otherwise the FFE drops it. ``TAP_ACTIVE`` reads the FFE's active
set, which is the last accepted update or the last marked load.

Swaps and reset
~~~~~~~~~~~~~~~

A word that carries ``tap_mark`` reloads every accumulator from the staging
tap bank at the end of cycle ``t_m + 14``, toggles the epoch and, at the end
of cycle ``t_m + 12``, drops the partial sums of the earlier words. The
marked word itself is the first word of the new period, because the FFE
equalized it with the staged taps. Updates that the unit presents between
the marked load in the FFE (end of ``t_m + 3``) and the reload carry the old
epoch and are dropped, and the FFE runs on exactly the staged set until the
first update of the new period. One epoch bit is enough as long as
successive tap marks are at least 11 cycles apart. The swap in-flight rule
keeps them at least ``OUT_LAT + 1`` cycles apart.

``rst_n`` sets every ``A[k]`` to the default tap set times ``2**16``
(``c[4]`` = 128, other taps 0), the epoch, ``P``, ``S`` and ``cnt`` to 0,
and clears every pipeline flag, so no update is presented. The release load
after ``rst_n`` marks a word for the tap bank, which reloads the accumulators
from the committed bank before any valid word is counted. The adaptation
therefore starts from software's committed set after every data-path reset.

Level tables (jw_level_est)
---------------------------

The level estimator turns the table bank ``TB`` (levels ``L``, threshold
offsets ``toff``, ``alpha``, ``tau`` and the manual bit) into the staged
tables. ``TB`` is the staging threshold bank, except that its levels and
``alpha`` are those of the last table update when an update has been issued
since the register block last marked a word for the threshold bank (see Level
adaptation and table updates):

.. code-block:: text

   aL[b]          = (alpha * L[b] + 32) >>> 6
   T[j]           = manual ? toff[j] : sat_8(((L[j] + L[j+1]) >>> 1) + toff[j])
   ref[a][b]      = L[a] + aL[b]
   spec_thr[j][b] = T[j] + aL[b]
   tau_level[a]   = sat_8((tau * L[a] + 32) >>> 6)
   level[a]       = L[a]

The staged tables used in cycle ``c`` are derived from ``TB`` as it was in
cycle ``c-2``. A swap request or the release load that marks a word in cycle
``c`` loads the staging bank at the end of that cycle and drops the levels and
``alpha`` of the last update, so ``TB`` is the new staging bank from cycle
``c+1``. ``TB`` never changes while a threshold mark or an update mark is in
flight, so each consumer finds the staged tables settled when the mark reaches
it. The level estimator also keeps the active bank for readback
(``THR_ACTIVE``), loaded from ``TB`` when the ``y`` word at S7 carries
``thr_mark`` or ``upd_mark``.

Every consumer of the tables (``jw_dfe``, ``jw_cdr``, ``jw_mlse``) holds its
own active copy and takes the staged tables for the word that carries
``thr_mark`` or ``upd_mark`` at its input and for every later word. After
reset each active copy holds the tables of the default threshold bank.

Level adaptation and table updates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptive part (``jw_level_adapt``) estimates the four levels and ``alpha``
by sign-sign LMS on the S10 words. Each of the five values has an accumulator
of 26 bits, signed, with 18 fraction bits in level units (``AL[a]``) or in
units of 1/64 (``AA``). The value that an accumulator stands for is
``rnd(A) = (A + 2**17) >>> 18``.

The unit is on in a cycle when ``ADAPT_CTRL`` bit 1 (levels) or bit 2
(``alpha``) is set. The levels step when bit 1 is set and ``level_freeze`` is
clear, and ``alpha`` steps when bit 2 is set and ``alpha_freeze`` is clear.
The fields of ``LEVEL_CTRL`` and ``LEVEL_LANES`` are given in
:doc:`interface`.

For lane ``i`` of the S10 word ``m``, with ``d[-1]`` the ``d_prev`` of the
word and ``sat[i]`` the per-lane saturation mark aligned with ``e``:

.. code-block:: text

   sgn(v)    = +1 if v > 0, 0 if v = 0, -1 if v < 0
   ok(i)     = in_set(i) and not sat[i] and not sat[i-1]
   t(i)      = (e[i] = 0) ? z[d[i]] : sgn(e[i])
   r(i)      = (e[i] = 0) ? zA : sgn(e[i]) * (d[i-1] >= 2 ? +1 : -1)
   S[a]      = sum over lanes with ok(i) and d[i] = a of t(i)
   R         = sum over lanes with ok(i) of r(i)
   NSAT      = number of lanes with sat[i] set

``in_set`` is the lane set of ``LEVEL_LANES`` under the rule of Adaptation
lane sets, formed from ``LEVEL_LANES`` as it was in cycle ``t_m + 9``.
``z[a]`` and ``zA`` are the votes of a lane whose error is 0. They are
registered at the end of cycle ``t_m + 9`` from the accumulators and ``TB``
as they are in that cycle:

.. code-block:: text

   z[a] = sgn(TB.L[a] * 2**18 - AL[a])
   zA   = sgn(TB.alpha * 2**18 - AA)

An error of 0 means that ``y`` lies on the table value, so the lane votes
that the level sits on the table's side of its accumulator. Without this
vote the accumulator integrates the distance from the level to the integer
table value and never settles when the level lies between two integers.
With it, a table value within half a unit of the level holds the accumulator
near that value, so a steady eye issues no update.

``sat[-1]`` is the mark of the last lane of the previous S10 word, kept every
cycle whether the word is valid or not. A lane is left out when it or the lane
before it is marked, because ``e[i]`` depends on ``d[i-1]``. The word is
considered for the levels when, in cycle ``t_m + 10``, it is valid and no
threshold swap or update is in flight (``SWAP`` bit 1 reads 0), and ``NSAT``
does not exceed the saturation lane limit (as in cycle ``t_m + 11``). It is
considered for ``alpha`` when it is considered for the levels. Neither
holds while ``cdr_enable`` is set and ``captured`` is clear (both as in cycle
``t_m + 10``). ``captured`` is the capture state of the CDR (``STATUS``
bit 1).

The levels and ``alpha`` wait for capture like the FFE taps, and they hold
again whenever capture is cleared. A hold changes no accumulator, partial sum
or count, so a loop that slips after a burst, or a frequency acquisition
before the first capture, leaves the levels where they were, and a recapture
resumes from the adapted eye.

Words at S10 while a threshold swap or update is in flight are left out,
because the DFE decided some of them with the tables before the change and the
next update can come only when the mark has left the output unit. An
accumulator that kept stepping over that time would run on past the tables.
At 144 lanes with ``MLSE_EN`` = 1 and ``level_shift`` 8 its loop gain would be
about 2.3 per update, and the tables would swing by about 3 units. With the
words in flight left out, an update moves a value by about one unit, and the
accumulators step again only on words decided after the update.

Decimation
^^^^^^^^^^

The partial sums ``P[a]`` with the word count ``cntL`` collect the words
considered for the levels, and ``PR`` with ``cntA`` the words considered for
``alpha``, each in blocks of ``2**dec_shift`` words. At the end of cycle
``t_m + 12``, with ``dec_shift`` as in that cycle:

.. code-block:: text

   if (!on) { P = 0; PR = 0; cntL = 0; cntA = 0 }
   else {
     if (word m carries thr_mark) { P = 0; PR = 0; cntL = 0; cntA = 0 }   (before the word is added)
     if (considered for the levels) {
       if (cntL >= 2**dec_shift - 1) { levels apply word m with D = P + S; P = 0; cntL = 0 }
       else { P = P + S; cntL = cntL + 1 }
     }
     if (considered for alpha) {
       if (cntA >= 2**dec_shift - 1) { alpha applies word m with DR = PR + R; PR = 0; cntA = 0 }
       else { PR = PR + R; cntA = cntA + 1 }
     }
   }

``P``, ``PR``, ``D`` and ``DR`` are 16-bit signed and cannot overflow, because
``dec_shift`` is at most 7.

Step and common-mode removal
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

For a word at which the levels apply (``inc``) or ``alpha`` applies
(``incA``), in cycle ``t_m + 13``:

.. code-block:: text

   q      = sgn(4*LEVEL_MEAN * 2**18 - (AL[0] + AL[1] + AL[2] + AL[3]))
   g[a]   = 4*D[a] - (D[0] + D[1] + D[2] + D[3]) + 4*q
   inc[a] = g[a] * 2**(16 - level_shift)
   incA   = 4*DR * 2**(16 - alpha_shift)

``LEVEL_MEAN`` is signed. ``q`` uses the accumulators and ``LEVEL_MEAN`` as
they were in cycle ``t_m + 12``, and the shifts and the step conditions are
used as they are in cycle ``t_m + 13``. One sign on one level moves that level by
``2**-level_shift`` before the common part is removed. The sum of ``g[a]``
over the four levels is ``16*q``, so the update moves the level sum only
through ``q``, which pulls the sum of the level accumulators to
``4*LEVEL_MEAN`` by one step per level and update. The pull acts on the
accumulators and not on the table levels, because a pull on the integer
table sum stops only when a level reaches the edge of its update band and
leaves it there. The baseline loop alone therefore owns the DC
offset.

At the end of cycle ``t_m + 14``, with ``TB`` and ``alpha_max`` as in that
cycle:

.. code-block:: text

   if (!on)                       { AL[a] = TB.L[a] * 2**18; AA = TB.alpha * 2**18 }
   else {
     if (word m carries thr_mark) { AL[a] = TB.L[a] * 2**18; AA = TB.alpha * 2**18 }
     if (the levels apply word m and the levels step)
       AL[a] = clamp(AL[a] + inc[a], -128 * 2**18, 127 * 2**18)
     if (alpha applies word m and alpha steps)
       AA = clamp(AA + incA, 0, alpha_max * 2**18)
     else if (!(word m carries thr_mark) and search in RUN or HELD and
              !(cdr_enable and !captured))
       AA = sv * 2**18
   }

``alpha`` steps only while the alpha search (see Alpha search) is in its
state PRE, with the state as in cycle ``t_m + 13`` like the other step
conditions. In RUN and HELD the search owns ``alpha``. At the end of every
cycle in which the search is in RUN or HELD, ``AA`` is loaded with the search
value ``sv`` of that cycle, unless a marked word reloads it in that cycle or
``cdr_enable`` is set and ``captured`` is clear (the state, ``sv``, the mark,
``cdr_enable`` and ``captured`` as in that cycle). ``alpha`` therefore holds
while capture is clear, and a value that changed meanwhile reaches ``AA``
when the hold ends. The candidate rule below then gives ``sv`` exactly, so
``alpha`` of the candidate is ``sv`` two cycles after the search presents
it, and the sign-sign accumulator never steps while the search runs or
holds.

The reload from ``TB`` comes before the step. The marked word itself never
steps the reloaded values, because its own mark is in flight when it reaches
S10. A clamp acts only on a step, so a reloaded ``alpha``
above ``alpha_max`` stands until ``alpha`` steps. The accumulator epoch
``acc_epoch`` toggles at the end of cycle ``t_m + 14`` when word ``m`` carries
``thr_mark``.

Updates
^^^^^^^

At the end of every cycle the candidate takes ``acc_epoch`` and, for each of
the five values, ``v`` of ``TB`` (a level or ``alpha``) and its accumulator
``A`` as they are in that cycle:

.. code-block:: text

   cand = (|A - v * 2**18| >= 3 * 2**16) ? rnd(A) : v

A value therefore changes only when its accumulator has moved three quarters
of a unit away from the table, and after the change it stands a quarter of a
unit inside the new value. An accumulator that wanders about a half unit
issues no update, where plain rounding would flip the value on every crossing
and hold the threshold bank for ``OUT_LAT`` cycles each time. A band of a
whole unit was rejected, because with it the 16-lane cold start of
``test_adapt_model.py`` (run with that band outside the suite) stayed on a
closed eye after 22,000 words.

The table epoch ``tb_epoch`` toggles
at the end of every cycle in which the register block marks a word for the
threshold bank. The adaptation issues an update in cycle ``u`` when, in that
cycle:

* the unit is on,
* no threshold swap and no update is in flight (``SWAP`` bit 1 reads 0),
* no write of ``SWAP`` with bit 1 and ``PSTRB[0]`` set is in its access phase
  (while the register block is out of reset),
* the candidate's epoch equals ``tb_epoch``, and
* the candidate's levels or ``alpha`` differ from those of ``TB``.

The register block decodes such a write in its setup phase and keeps the
decoded request in a register until the access completes, so the request
reaches the update logic from a flop and not from the APB inputs. For an
update that the candidate would issue in cycle ``u``, a request is ordered
by its phases:

* a request whose access phase includes cycle ``u`` blocks the update, and
  the request completes in the first cycle the bank is idle,
* a request whose setup phase is in cycle ``u`` or later waits in PREADY
  until the update has left the output unit, because the bank is in flight
  from cycle ``u + 1``,
* a request that completed before cycle ``u`` has put the bank in flight, and
  the update waits.

A swap and an update therefore never start in the same cycle.

At the end of cycle ``u`` the update register takes the candidate's levels and
``alpha``, which replace those of ``TB`` from cycle ``u+1``, ``LEVEL_UPD_CNT``
counts the update, and the threshold bank is in flight. The ``y`` word at S7
in cycle ``u + 3``, which is word ``m`` with ``t_m = u - 4``, carries
``upd_mark``. Every consumer takes the new tables on that word exactly as on a
swap mark: the DFE for the decisions and errors of word ``m`` (its comparators
in cycle ``u + 3`` and its error stage in cycle ``u + 4``), and the CDR
detector and the MLSE for word ``m`` at S10 in cycle ``u + 6``. ``THR_ACTIVE``
reads the new levels and ``alpha`` from cycle ``u + 4``. The update is in
flight until the end of cycle ``t_m + OUT_LAT``, when the marked word is in
the output register. ``OUT_LAT`` is 12 with ``MLSE_EN`` = 0 and 57 with
``MLSE_EN`` = 1.

A candidate computed before a swap has reached the accumulators carries the
old epoch and is never issued, so a swap always wins over an update from the
old bank. An unchanged candidate issues nothing.

At most one threshold swap or update is in flight at a time (see Banks and
swaps). Successive ``thr_mark`` or ``upd_mark`` words therefore reach the MLSE
at least ``OUT_LAT - 3`` = 54 cycles apart, above the ``MLSE_STEPS - 1`` = 41
that its two table banks need. ``TB`` does not change while a mark is in
flight, so the tables still hold when the DFE error stage reloads them two
cycles after its comparators and when the CDR and the MLSE take them at S10.

Reset values
^^^^^^^^^^^^

``rst_n`` sets ``AL[a]`` to the default levels times 2^18, ``AA``, ``P``,
``PR``, ``cntL``, ``cntA``, both epochs, ``sat[-1]``, the votes ``z`` and
``zA`` and ``LEVEL_UPD_CNT`` to 0, the
candidate to the default levels and ``alpha``, and clears the update register,
so ``TB`` is the staging bank. The release load then reaches the accumulators
as a threshold mark does, so the adaptation starts from the committed bank.
Nothing is issued before the release load has reached them, because the epochs
differ until then.

Alpha search
^^^^^^^^^^^^

Before lock ``alpha`` adapts by the sign-sign rule above while ``c[5]``
holds, which brings it to the natural first postcursor of the sampling phase.
After lock ``c[5]`` is released, and a search (``jw_alpha_search``) steps
``alpha`` by the lag-1 correlation of the error. The Viterbi's metric is
matched when the noise at its input is white, so on the MLSE build the
search looks for the ``alpha`` at which the correlation is zero. The DFE
build aims at a slightly negative correlation, which a bias term sets. The
search has three states, which
``ALPHA_SEARCH_STATUS`` reports:

.. list-table::
   :header-rows: 1

   * - State
     - ``alpha``
     - ``c[5]``
   * - PRE (0)
     - the sign-sign rule
     - holds while ``alpha_enable`` is set and ``alpha_freeze`` is clear
   * - RUN (1)
     - the search value ``sv = min(a, alpha_max)``, stepped after each block
     - adapts, and follows every step of ``a``
   * - HELD (2)
     - ``sv = min(a, alpha_max)``
     - adapts

The fields of ``ALPHA_SEARCH`` and ``ALPHA_SEARCH_TIME`` are given in
:doc:`interface`. Each field is used as it is in the cycle of the rule that
reads it, and ``sv`` is formed from ``a`` and ``alpha_max`` in the cycle in
which it is used.

Figure terms
""""""""""""

Every S10 word carries two terms over the lanes ``i`` of the level lane set
whose error and previous error are both usable:

.. code-block:: text

   ok2(i) = in_set(i) and not sat[i] and not sat[i-1] and not sat[i-2]
   C_w    = sum over lanes with ok2(i) of e[i] * e[i-1]
   S_w    = sum over lanes with ok2(i) of e[i]**2

``in_set`` is the lane set of ``LEVEL_LANES`` as in the level adaptation.
For lanes 0 and 1, lanes ``i-1`` and ``i-2`` are lanes ``N_LANES-1`` and
``N_LANES-2`` of the previous S10 word: ``e[-1]`` is the error of the last
lane of that word, and ``sat[-1]`` and ``sat[-2]`` are the marks of its last
two lanes. The unit keeps them in every cycle, whatever the validity of the
word, and ``rst_n`` sets them to 0. The terms are formed over three cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - ``t_m + 10``
     - ``e[i] * e[i-1]`` and ``e[i]**2`` of every lane with ``ok2(i)``,
       summed over each group of 8 lanes, are registered with
       ``TB.alpha`` of that cycle, which is the ``alpha`` that decided the
       word, and with the word's ``tap_mark``
   * - ``t_m + 11``
     - the group sums are added into ``C_w`` and ``S_w``
   * - ``t_m + 12``
     - the search cycle of word ``m``: the rules below

Counting
""""""""

In RUN the search counts ``start_words`` words once after it starts, and
then runs blocks of ``settle_words`` words that only settle the taps
followed by ``max(block_words, 1)`` words whose terms it adds into the block
sums ``C`` and ``S``. With ``k`` the start count, ``n`` the count of the
block so far, and every rule below taken in the search cycle ``c`` of word
``m`` with the search in RUN and no restart (see Restarts), at the end of
cycle ``c``:

.. code-block:: text

   if (word m carries tap_mark) { k = 0; n = 0; C = 0; S = 0 }
   if (!cdr_lock || alpha_freeze) { n = 0; C = 0; S = 0; the compare in flight is dropped }
   counts = !(word m carries tap_mark) && cdr_lock && !alpha_freeze
            && no compare in flight && (word m is considered for alpha)
            && (TB.alpha registered with word m) == sv
   if (counts) {
     if (k < start_words) k = k + 1
     else {
       if (n >= settle_words) { C = C + C_w; S = S + S_w }
       if (n + 1 >= settle_words + max(block_words, 1)) {
         block end: the compare register takes C and S with this word's terms
         n = 0; C = 0; S = 0
       } else n = n + 1
     }
   }

The marked word itself does not count, and the start count begins again
after it, so a swapped tap bank has ``start_words`` words to settle before the
next block. A tap mark keeps ``a``, the direction, the reversal count and a
compare in flight. A smaller ``start_words``, ``settle_words`` or
``block_words`` written during a count acts from the next counted word. The
last word of a block is always a measured word. ``C`` is exact in 39 bits
signed and ``S`` in 38 bits unsigned at 144 lanes.

Compare and step
""""""""""""""""

Let ``b`` be the search cycle of the word that ends a block. The compare
takes three more cycles, and no word counts while it is in flight (cycles
``b + 1`` to ``b + 3``):

.. list-table::
   :header-rows: 1

   * - End of cycle
     - Step
   * - ``b``
     - the compare register takes ``C`` and ``S``
   * - ``b + 1``
     - ``64 * C`` and ``lag_bias * S``, with ``lag_bias`` as in cycle ``b + 1``
   * - ``b + 2``
     - ``g = 64 * C + lag_bias * S``, registered as ``g > 0`` and ``g < 0``
   * - ``b + 3``
     - the step, the reversal count, the block count and the state

At the end of cycle ``b + 3``, with ``a``, ``alpha_max``, ``reversals`` and
the last direction ``dir`` (0 after a restart) as in that cycle:

.. code-block:: text

   s = (g > 0) ? -1 : (g < 0) ? +1 : 0
   if (s != 0) {
     blocked  = (s < 0 && a == 0) || (s > 0 && a >= alpha_max)
     reversal = blocked || (dir != 0 && s != dir)
     if (!blocked) { a = a + s; step pulse with s, high during cycle b + 4 }
     dir = s
     rev = min(rev + reversal, 15)
   }
   blocks = min(blocks + 1, 65535)
   if (rev >= max(reversals, 1)) state = HELD

A positive correlation (plus the bias) means that the error still carries
part of the first postcursor that the target should keep, so ``a`` steps
down, and a negative one steps it up. ``g = 0`` steps nothing and is no
reversal. A step that a bound blocks counts as a reversal, so a figure that
keeps pushing ``alpha`` past 0 or ``alpha_max`` holds the search there after
``reversals`` blocks. ``a`` changes by one at most, and ``sv`` stays within
``alpha_max`` when software lowers it below ``a``. From cycle ``b + 4`` the
next block starts with its settle, or the search holds. A cycle in ``b + 1``
to ``b + 3`` with ``cdr_lock`` clear or ``alpha_freeze`` set drops the
compare, and no step follows.

The step pulse also moves ``c[5]`` by the step, so that the next block
measures the new ``alpha`` with a first postcursor tap that has already
followed it (see Accumulators in FFE adaptation).

Restarts
""""""""

A restart in cycle ``c`` returns the search to PRE at the end of that cycle
and sets ``k``, ``n``, ``C``, ``S``, the compare pipeline, ``dir``, ``rev``
and ``blocks`` to 0. ``a`` keeps its value. A cycle restarts the search when
any of the following holds in it:

* ``search_enable`` or ``ADAPT_CTRL`` bit 2 (``alpha_enable``) is clear,
* the CDR requests a bank restore (the restore pulse of Capture and lock),
* the CDR reports a first capture (``first_capture``),
* a word that carries ``thr_mark`` reaches the level accumulators, that is
  cycle ``t_m + 14`` of a marked word ``m``, in which ``AL`` and ``AA`` are
  reloaded.

A threshold swap from software, a restore and the release load after
``rst_n`` all mark a word, so each of them restarts the search when its
mark reloads the accumulators. While the search is in PRE these registers
stay 0.

The search enters RUN at the end of a cycle in PRE with no restart,
``cdr_lock`` set and ``alpha_freeze`` clear. It then loads
``a = min(TB.alpha, alpha_max)`` with ``TB`` as in that cycle, so after a
swap it runs from the swapped ``alpha`` once the loop is locked. In HELD,
loss of lock, ``alpha_freeze`` and tap marks change nothing. ``rst_n`` puts
the search in PRE with every register 0, ``a`` included.

Table updates
"""""""""""""

Every value that the search presents reaches the tables by the update path of
the levels (see Updates): ``AA`` takes ``sv`` at the end of the cycle, the
candidate takes it a cycle later, and the update is issued when the
threshold bank is idle. The DFE, the CDR detector and the MLSE therefore
take each value on one word, with the levels of the same candidate. Words at
S10 while the update is in flight are not considered, and a word decided
before the update carries the old ``TB.alpha``, so no word decided at another
value counts in a block. In HELD the candidate keeps ``sv``, so a steady eye
issues no update for ``alpha``.

Ports of jw_alpha_search
""""""""""""""""""""""""

The unit sits inside ``jw_level_est``. The cycles below are those of the
rules above, for the S10 word ``m``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Cycle
     - Meaning
   * - ``cfg_i``
     - in
     - every cycle
     - level configuration, each field used in the cycle of its rule
   * - ``cdr_lock_i``, ``restore_i``, ``first_capture_i``
     - in
     - cycle ``c`` of the rule
     - lock state, restore pulse and first-capture pulse of the CDR
   * - ``reload_i``
     - in
     - ``t_m + 14``
     - the marked word ``m`` reloads the level accumulators
   * - ``lane_set_i``
     - in
     - ``t_m + 10``
     - ``in_set`` of the level lane set
   * - ``e_i``, ``sat_lane_i``, ``tap_mark_i``
     - in
     - ``t_m + 10``
     - error, saturation marks and tap mark of the S10 word
   * - ``table_alpha_i``
     - in
     - every cycle
     - ``TB.alpha`` of the cycle
   * - ``considered_i``
     - in
     - ``t_m + 12``
     - word ``m`` is considered for ``alpha``
   * - ``search_on_o``
     - out
     - registered
     - the state is RUN or HELD
   * - ``value_o``
     - out
     - every cycle
     - ``sv``, from the registered ``a`` and ``alpha_max`` of the cycle
   * - ``step_o``
     - out
     - registered
     - the step pulse and its sign, high in cycle ``b + 4``
   * - ``status_o``
     - out
     - registered
     - ``a``, the state, ``rev`` and ``blocks``

Starting the adaptation from cold
---------------------------------

A cold start programs nothing about the channel. The taps, the levels and
``alpha`` start from their reset banks: ``c[4]`` = 128, the reset value of
the anchor, every other tap 0, and the default levels and ``alpha``. The eye
is closed at first, so decisions are often wrong until the taps, the levels
and ``alpha`` have moved. Start the block as follows:

#. Keep the reset values of the tap and threshold banks, of ``ADAPT_ANCHOR``
   (``c[4]`` = 128), ``ADAPT_CTRL`` (``s`` = 10, ``D`` = 2), ``ADAPT_FREEZE``
   (no tap frozen) and ``LEVEL_CTRL`` (``level_shift`` = 8, ``alpha_shift`` =
   10), or choose your own adaptation settings within the rules below. Keep
   the reset values of ``CDR_GAIN``, ``CDR_FD_CTRL``, ``CDR_FD_TURN``,
   ``CDR_FD_CAPTURE`` and ``CDR_FREQ_LIMIT`` as well. If you change them, write them before the
   CDR is enabled.
#. Enable the AGC (``AGC_CTRL`` bit 0) and wait until it has settled. On
   the testbench and long-reach profiles the gain code is within one step
   of its final value about 300 cycles after the first valid word.
#. Enable the CDR with acquisition: write ``CDR_CTRL`` with
   ``cdr_acq_enable`` alone first (2), then with ``cdr_enable`` as well (3),
   so that a disabled cycle with acquisition on clears the detector form
   flag. The frequency detector starts with the enable, from ``freq`` = 0.
   The CDR must wait for the AGC, because with the gain still at its reset
   value the eye reaches the detector at about three quarters of the default
   levels. The wait is part of the start-up budget (see CDR (jw_cdr)).
#. Set ``ADAPT_CTRL`` bits 0 to 2. The taps, the levels and ``alpha`` start
   when the CDR reports capture, and the alpha search starts when it reports
   lock. ``ALPHA_SEARCH_STATUS`` reads HELD once the search has chosen
   ``alpha``.

The CDR detector works on the FFE input, so its zero is the same on the
closed eye of the cold start and on the adapted eye, and no tap is held at a
value of the channel while the loops run. The acquisition form captures on
the closed eye, the taps, the levels and ``alpha`` open it, and the detector
changes to its tracking form once the error count passes (see CDR
(jw_cdr)).

The levels must move at least as fast as the taps, so keep ``level_shift`` at
or below ``s``. One sign moves a level by ``2**-level_shift`` and a tap by
``2**-s`` LSB, and a tap LSB moves ``y`` by about a quarter of a level unit at
the testbench amplitude. With slower levels, the sign of ``e`` is set by the
level error rather than by the residual ISI, and the taps follow the gain
error instead of the channel. On the 16-lane model at 26 dB with
``s`` = 6 and ``D`` = 2, ``level_shift`` = 8 leaves the MSE at 16.8 dB after
9,000 words, while ``level_shift`` = 6 reaches 5.3 dB after 3,000 words and
``s`` = ``level_shift`` = 8 reaches 6.6 dB after 7,000 words.

``c[5]`` holds while ``alpha`` adapts by its sign-sign rule before lock (see
Accumulators), so you need not freeze it. The first postcursor can be
cancelled by ``c[5]`` or kept by ``alpha``, and the MSE is nearly flat along
the line on which the two trade it, so no sign-sign rule of both finds the
``alpha`` that the detector needs. Before lock, ``alpha`` therefore adapts
with ``c[5]`` held and reaches the natural first postcursor of the sampling
phase. At lock the alpha search takes over with ``c[5]`` free and moves
``alpha`` along that line by the figure of merit of the detector (see Alpha
search), and ``c[5]`` follows every value that the search holds. Keep
``search_enable`` set for a cold start. With it clear, ``alpha`` stays on the
sign-sign rule with ``c[5]`` held. With the tap adaptation alone, or with
``alpha_freeze`` set, ``c[5]`` adapts and cancels the first postcursor, which
suits a slicer-only link or a fixed ``alpha``.

Speculative DFE (jw_dfe)
------------------------

The DFE decides the ``y`` word at S7 and leaves at S10. With ``b`` the
decision of the previous symbol:

.. code-block:: text

   d(b)  = [y > spec_thr[0][b]] + [y > spec_thr[1][b]] + [y > spec_thr[2][b]]
   d[n]  = d(d[n-1])
   e[n]  = sat_8(y[n] - ref[d[n]][d[n-1]])

Each comparison is true when ``y`` is strictly greater, so a tie goes to the
lower level. For lane 0, ``d[n-1]`` is the carry: the decision of the last lane
of the previous word, whatever that word's validity. The carry resets to 0.
The S10 output also carries ``y`` delayed to S10 and ``d_prev``, the carry that
lane 0 used. The flags are those of the ``y`` word. The error saturation
counter adds the lanes of every valid word ``m`` in which ``e`` clipped, at the
end of cycle ``t_m + 12``.

The result equals a serial DFE. The RTL forms the 4-to-4 map of each lane
from its 12 comparisons, composes the maps in a parallel prefix, and keeps a
single 2-bit 4-to-1 select as the only recursion from word to word.

Saturated lanes
---------------

A full-scale sample is clipped, so the symbol it belongs to and the decision
errors around it are wrong by an unknown amount. The loops therefore judge
saturation lane by lane and leave out only the terms that depend on a clipped
sample. A whole word holds a loop only when it has too many such lanes.

The ``fs`` bits of S2 are registered with ``x`` at S3. The FFE marks lane
``i`` of the ``y`` word ``m`` when the sample of the same symbol or of either
neighbour was at full scale:

.. code-block:: text

   sat_lane[i] = fs[n-1] | fs[n] | fs[n+1]        n = m*N_LANES + i

The bits are taken from the S3 words ``m-1``, ``m`` and ``m+1``, so
``fs[n-1]`` of lane 0 is the last lane of word ``m-1`` and ``fs[n+1]`` of the
last lane is lane 0 of word ``m+1``. These three samples meet the main cursor
and the two largest neighbouring taps, and a clipped sample further away moves
``y`` by a small tap only. The marks are formed on every word, valid or not,
and the DFE carries them unchanged to S10. At S10 the word also carries

.. code-block:: text

   NSAT     = number of lanes with sat_lane[i] set
   sat_over = NSAT > sat_lane_limit

with ``sat_lane_limit`` (register ``SAT_LANE_LIMIT``) as it is in cycle
``t_m + 9``. The DFE drives ``sat_lane`` and ``sat_over`` at S10 beside ``e``
for every loop that takes ``e`` there. The ``sat`` flag keeps its meaning for
the ADC saturation counter.

.. list-table:: Saturation rules of the loops
   :header-rows: 1

   * - Loop
     - Terms left out
     - Whole word held when
   * - Baseline
     - ``e[i]`` of every lane with ``sat_lane[i]`` or ``sat_lane[i-1]``
     - ``bl_hold_sat`` and ``sat_over``
   * - AGC
     - none
     - ``agc_hold_sat`` and ``NFS_m > sat_lane_limit``; a run of
       ``2**agc_window`` such words before the first complete AGC window,
       and of ``overload_run + 1`` after it, steps the gain down
   * - CDR detector term and transition
     - lane ``i`` when ``sat_lane[i]`` or ``sat_lane[i-1]``
     - ``cdr_hold_sat`` and ``sat_over``
   * - CDR lock error count ``NE``
     - lane ``i`` when ``sat_lane[i]``
     - ``cdr_hold_sat`` and ``sat_over``
   * - FFE adaptation
     - lane ``i`` when ``sat_lane[i]`` or ``sat_lane[i-1]``
     - ``sat_over``
   * - Levels, ``alpha`` and the alpha search figure
     - lane ``i`` when ``sat_lane[i]`` or ``sat_lane[i-1]``
     - ``sat_over``
   * - Offset and gain estimators
     - lane ``i`` when ``sat_lane[i]`` or ``sat_lane[i-1]``
     - ``NSAT > sat_limit``, or fewer than two contributing lanes
   * - Skew estimator
     - lane ``i`` when ``sat_lane[i-1]``, ``sat_lane[i]`` or
       ``sat_lane[i+1]``
     - ``NSAT > sat_limit``, or fewer than two contributing lanes

The default limit is 36 lanes, a quarter of a 144-lane word. On the testbench
channel a word of ordinary data has at most 7 full-scale samples and 18 marked
lanes (channel model, 2,000 words at each of four fixed phases), while a burst
at four times the gain marks 122 lanes or more. A reduced build with 36 lanes
or fewer never reaches the default limit, so you must program a smaller one
there if a test needs the word hold.

Recovery after a burst
~~~~~~~~~~~~~~~~~~~~~~

Let ``m_b`` be the last word with a full-scale sample, and let the CDR be
locked before the burst. These bounds hold with ``cdr_hold_sat`` set or clear
and with the other registers at their defaults:

* Decisions of word ``m_b + 2`` and later carry no error caused by the burst.
  The FFE spreads a clipped sample over the next 19 symbols, and the MLSE
  windows that reach those symbols decide at most 50 symbols past the clipped
  one, which is within word ``m_b + 1`` at 144 lanes. On the ``MLSE_EN`` = 0
  build the bound assumes ``alpha`` = 0, because a 1-tap decision feedback
  can carry a wrong decision further. A reduced build with fewer lanes
  reaches further in words (``m_b + 3`` at 16 lanes with ``MLSE_EN`` = 0).
* With the hold bits set, a word over the limit leaves ``B``, the AGC window,
  ``freq``, the frequency detector and the lock windows exactly where an
  invalid word would, and ``pi_code`` moves on at ``freq``. Until the first complete AGC window
  the AGC ``code`` steps down once for every ``2**agc_window`` such words in a
  row, and after it once for every ``overload_run + 1`` (see AGC). With ``cdr_hold_sat`` clear, a burst at
  four times the gain leaves 8 unmarked lanes in a word on average (channel
  model), so most burst words fall below ``cdr_tr_min`` and are held by the
  transition rule.
* ``cdr_lock`` stays high. A held word does not count in a lock window, and a
  window with fewer than ``lock_min_words`` counted words changes nothing. If
  lock is lost all the same, it is declared again within
  ``(lock_count + 1) * 2**lock_window`` words after ``m_b`` (512 at the
  defaults).

``cdr_hold_sat`` resets to 0, because the lane rule alone holds the CDR
through a full-scale burst. Set it where the analog gain can step by less
than full scale, so that words with many clipped lanes and some unmarked
transitions do not steer the phase.

CDR (jw_cdr)
------------

The CDR starts from a closed eye. Its phase detector works on the FFE input
``x``, so its zero depends on the pulse at the ADC and on no FFE tap, level
or ``alpha``. In acquisition a rotational frequency detector drives the
frequency integrator from the detector sum ``P`` and a cursor sum ``Q`` of
the acquisition form, which needs only the outer-level decisions, and
declares capture once the pair (``P``, ``Q``) has stopped turning. The loop
keeps the acquisition form while the FFE, the levels and ``alpha`` adapt,
and changes to the tracking form once the error count shows an open eye.
Lock is then declared from the frequency movement and the error count.

Phase detector
~~~~~~~~~~~~~~

The detector takes the S10 word ``m`` in cycle ``t_m + 10`` together with the
S3 samples ``x`` of the same word, which ``jw_cdr`` delays by 7 cycles. For
lane ``i``, with ``A[i] = level[d[i]]`` and ``K[a] = tau_level[a]`` from the
detector's active tables:

.. code-block:: text

   q[i]  = !sat_lane[i] && !sat_lane[i-1]
   tr[i] = q[i] && (d[i] != d[i-1])
   o[i]  = q[i] && ((d[i] == 3 && d[i-1] == 0) || (d[i] == 0 && d[i-1] == 3))
   u[i]  = tracking ? tr[i] : o[i]
   pt[i] = tr[i] ? x[i]*(A[i-1] + K[d[i]]) - x[i-1]*A[i] : 0
   pa[i] = o[i]  ? x[i]*A[i-1] - x[i-1]*A[i]             : 0
   qa[i] = u[i]  ? x[i]*A[i]                             : 0
   S     = tracking ? sum of pt[i] : sum of pa[i]
   SQ    = sum of qa[i]
   NTR   = sum of u[i]
   P     = NTR == 0 ? 0 : (S <<< 6) >>> max(msb(NTR), CDR_NORM_MSB_MIN)
   Q     = NTR == 0 ? 0 : (SQ <<< 6) >>> max(msb(NTR), CDR_NORM_MSB_MIN)
   NE    = number of lanes with !sat_lane[i] && |e[i]| > lock_e_thr

``msb(n)`` is ``floor(log2(n))``, the position of the leading one of ``n``,
and ``CDR_NORM_MSB_MIN`` is a package constant, 3.
Lane ``i-1`` of lane 0 is the last lane of the previous word. ``d_prev``
comes from the DFE, and the CDR keeps ``x``, the error and the ``sat_lane``
bit of the last lane of every S10 word, valid or not. ``rst_n`` clears them.
``x`` is 7-bit signed in half-LSB, and ``level`` and ``K`` are 8-bit signed,
so a lane needs three products (``x[i]`` by the 9-bit factor ``A[i-1] +
K[d[i]]``, ``x[i-1]`` by ``A[i]`` and ``x[i]`` by ``A[i]``). At 144 lanes
``S`` and ``SQ`` fit in 23 bits and ``P`` and ``Q`` in ``PD_W`` = 23 bits,
so none of them wraps.

``tracking`` is the detector form flag of the lock detector as it is in cycle
``t_m + 10`` (see Capture and lock). A term uses the symbols ``n`` and
``n-1``, so it is left out when either lane is marked (see Saturated lanes).
``NTR`` counts the transitions that the form uses, so a word without outer
transitions, for example on a pattern without them or with the outer levels
clipped, holds the loop in the acquisition form instead of driving it blind.
The detector takes new ``level`` and ``tau_level`` tables on the word that
carries ``thr_mark`` or ``upd_mark``, like the other consumers of the tables.

The ``h(0)`` terms of a transition and of the reverse transition cancel, as
does an offset common to ``x``, so with ``K`` = 0 the mean of both forms is
``E[a*A]`` times ``h(1) - h(-1)`` of the pulse at the ADC. Both forms are
therefore zero where the first postcursor and the first precursor of the
unequalized pulse are equal, and negative when the sampling point is late.
``K`` moves only the tracking zero. With uniform levels the zero moves to
``h(-1) - h(1) = (tau/64)*(h(0) - h(1)/3)``, because on a transition ``x[i]``
also carries ``h(1)`` times the previous symbol.
``tau`` (register ``TAU``, 0 at reset) is the offset of the tracking zero, and
the acquisition form never uses it, so a nonzero ``tau`` makes the phase
step at the form change. :doc:`cdr` gives that step per unit of ``tau`` on
the channel profiles, and you must keep it within the 6 steps that
``pi_code`` can move in one cycle.

``Q`` follows the main cursor ``h(0)`` of the unequalized pulse, weighted by
``E[a*A]`` over the used transitions, so it peaks near the sampling point
and varies over one UI like a cosine where ``P`` varies like a sine. The
frequency detector uses ``Q`` of the acquisition form. In the tracking form
``Q`` is formed over every transition and nothing uses it.

The normalization makes ``P`` 64 times the mean term per counted transition,
times 1 to 2, so the loop gain follows neither the eye opening nor the form.
With 64 to 127 transitions ``P`` equals ``S``. A word with fewer than 8
counted transitions is scaled by 8, as if it had 8. This limits the boost
of the one to three outer transitions that a word holds near the middle of
a closed eye, which would otherwise form side lobes strong enough to hold
the loop away from the zero. On a closed eye, where the acquisition form
counts 0.5 to 10 outer transitions per word, ``P`` is therefore 8 times
``S`` on almost every word. ``Q`` is normalized by the same shift.
``P``, ``Q``, ``NTR``, ``NE`` and the form flag of word ``m`` are in the
detector's output register in cycle ``t_m + 14``. The products and the sums
of 16 lanes take S11, the sum of the groups S12 and the normalization shift
S13.

Loop filter
~~~~~~~~~~~

The word is informative (``ok``) when it is valid, ``cdr_enable`` is set,
``NTR`` reaches the minimum of the form that the detector used for the word
(``cdr_tr_min`` in the tracking form, the larger of 1 and ``cdr_tr_min >> 4``
in the acquisition form, because a closed eye gives few outer decisions),
and not both ``cdr_hold_sat`` and ``sat_over`` are set
(``cdr_hold_sat`` is used in cycle ``t_m + 10``). A word over the saturation
limit is then a held word. With ``pd = ok ? P : 0``, the loop forms its
update in cycle ``T = t_m + 14`` and registers it at the end of that cycle:

.. code-block:: text

   slew  = freq >= 0 ? -CDR_SLEW_STEP * 2**16 : +CDR_SLEW_STEP * 2**16
   prop  = stepping ? slew :
           waiting  ? 0 :
           form     ? rsh(pd <<< kp_gain, kp_shift) : rsh(pd <<< acq_kp_gain, acq_kp_shift)
   inc   = clamp(prop + freq, -6*2**16, +6*2**16)
   iterm = (ok && !waiting && !stepping && (captured || !acq))
           ? rsh(pd, form ? ki_shift : acq_ki_shift) : 0
   fterm = drive_valid ? drive : 0
   f1    = freq + iterm + fterm
   freq  = clamp(f1, -freq_limit, +freq_limit)
   at_limit = (f1 >= freq_limit) || (f1 <= -freq_limit)

   rsh(v, s) = s == 0 ? v : (v + 2**(s-1)) >>> s

``acq`` is ``cdr_acq_enable``, and ``form`` is the ``tracking`` flag that the
detector used for word ``m``. ``captured``, ``stepping`` and ``waiting`` are
the values of the lock detector in cycle ``T`` (see the slew below), and
``drive`` and ``drive_valid`` are the
output register of the frequency detector in cycle ``T`` (see Frequency
detector). ``rsh`` rounds to the nearest value, halves up. A plain ``>>>``
would bias the terms by half a unit per word and move the balance point of
the integrator. ``kp_gain`` and ``acq_kp_gain`` are left shifts of the
proportional term for a detector gain too small for a right shift of 0.

In frequency acquisition (``acq`` set, ``captured`` clear) the integral term
of ``P`` is off and the frequency detector alone drives the integrator,
while the proportional term of ``P`` stays on with the acquisition gains.
After capture the integral term of ``P`` takes over. ``fterm`` enters on
every cycle in which the frequency detector has a drive, whether or not the
word of that cycle is informative. The acquisition form resets to a
proportional factor of 1 (``acq_kp_shift`` 0) and an integral shift of 7
(``acq_ki_shift`` 7). The architecture asks 45 degrees of phase margin of the
tracking loop only. The acquisition form keeps 40.5 to 47.1 degrees on the
linearized loop over the detector gains of the sweeps (1,651 to 2,423) and
35.2 degrees at a gain of 2,900 (``python3 -m model.cdr_linear --acquisition
1651 2423 2900``). The reset gains and their margins are derived in
:doc:`cdr`.

``freq`` is 0 in the first cycle with ``cdr_enable`` set, because every cycle
with ``cdr_enable`` clear and the data-path reset write 0 to it, so every
acquisition starts from 0 and the worst start is 200 ppm away. When
``cdr_enable`` is clear, ``inc``, ``freq`` and ``at_limit`` are 0.

A slew moves the phase against the learned frequency and then waits until
the words sampled during it have left the detector. The lock detector keeps
a slew counter. A slew request is a one-cycle pulse, and at the end of an
enabled cycle in which it is high the counter is loaded with ``n +
CDR_SLEW_WAIT``, where ``n = max(fd_slew_cycles, 1)`` with
``fd_slew_cycles`` as it is in that cycle and ``CDR_SLEW_WAIT`` = 20. At the
end of a cycle without the pulse in which the counter is not 0 it counts
down by one. Every cycle with ``cdr_enable`` clear writes 0 to it. In cycle
``T``:

.. code-block:: text

   slewing  = slew pulse || counter != 0
   stepping = counter > CDR_SLEW_WAIT
   waiting  = counter != 0 && !stepping

The cycle of the pulse is an ordinary loop cycle, in which only the
frequency detector stops (``slewing`` clears ``run``). In the ``n`` cycles
with ``stepping`` set the proportional term is replaced by ``slew`` with
``CDR_SLEW_STEP`` = 4, and in the 20 cycles with ``waiting`` set it is 0.
In all ``n + 20`` the integrator takes no ``iterm``, and the frequency
detector has no drive, because its output register was written 0 at the end
of the pulse cycle. ``freq`` therefore keeps its value through the counter,
and ``freq >= 0``, read in each stepping cycle, has the same result in all
``n``, unless ``freq_limit`` is lowered below ``|freq|`` during the slew.
That clamps ``freq``, and a limit of 0 can then also reverse the remaining
steps. The phase moves by ``4n`` steps relative to the phase at ``freq``
(44 steps at the reset value of 11), and at ``freq`` alone through the wait.
At the reset ``freq_limit`` ``|inc|`` stays at or below 4 steps, so the
clamp never acts during a slew. ``slewing`` is output as ``CDR_FD_STATUS``
bit 9 (``n + 21`` cycles for one slew). A write of ``fd_slew_cycles`` during
a slew leaves the counter alone.

At the end of cycle ``t_m + 15`` the phase accumulator adds ``inc`` modulo
2^23, and ``pi_code`` is its top 7 bits, so ``pi_code`` reflects word ``m`` in
cycle ``t_m + 16``. This is 6 cycles from the detector input, the cycle in
which the word's decisions enter the detector with ``x`` already delayed to
meet them, and 16 cycles from ``adc_data``. The 7-cycle delay of ``x`` lies
before the detector input and is not part of the 6. The interpolator and ADC
of the testbench add 2 cycles, so the whole loop is 18 cycles. The clamp
keeps every loop update of ``pi_code`` within 6 steps, and ``freq`` never
wraps.
``at_limit`` is registered with the update at the end of cycle ``t_m + 14``
and is seen during cycle ``t_m + 15``: ``STATUS`` bit 2 reads it in that
cycle, the sticky status bit and interrupt ``FREQ_LIMIT`` are set at the end
of that cycle, and the monitor takes it in that cycle. The register is 0 for
an update whose cycle had ``cdr_enable`` clear or lay in the data-path reset.
It keeps the path from the configuration through the integrator sums out of
the status logic, because that path does not fit the port budgets of the
unit.

A word that is invalid or has too few transitions therefore leaves the
integral term out, while the phase keeps moving at ``freq``. Only the reset
of both resets together clears the phase accumulator, so a data-path reset
alone holds ``pi_code`` (see :doc:`interface`).

Frequency detector
~~~~~~~~~~~~~~~~~~

``jw_cdr_freq`` averages ``P`` and ``Q`` over sub-windows of ``2**gs``
cycles, removes their running means, and forms the cross product of
consecutive sub-windows. Its drive is proportional to the rotation rate of
the pair and carries its sign, so it steers the integrator toward the
channel frequency. Capture does not depend on the size of the drive. It
comes from the count of quadrant changes of the pair, which has the same
meaning on every eye.

The detector runs while

.. code-block:: text

   run = cdr_enable && cdr_acq_enable && !captured && !slewing

with ``captured`` and ``slewing`` as registered in the lock detector in the
cycle. A cycle is a restart when any of these holds:

* ``run`` is clear.
* The word in the detector output register (cycle ``T`` of the word) carries
  ``tap_mark`` or ``thr_mark``, that is a tap or threshold swap or a bank
  restore reaching the detector. The detector carries both bits with the
  word from S10, valid or not, and ``upd_mark`` does not count.
* A field of ``CDR_FD_CTRL``, ``CDR_FD_TURN`` or ``CDR_FD_CAPTURE`` differs
  from the copy of those fields that the detector registered at the end of
  the cycle before.

At the end of a restart cycle every register of the detector is written 0,
which includes the valid bits of its stages, the gear, the means, the
quadrant signs, the window counters, both runs, both pulses and the drive,
and the word of that cycle is not taken into F0. ``Qpeak`` is the exception.
It is written ``fd_q_floor * 1024``, with ``fd_q_floor`` as it is in the
restart cycle (the new value in the cycle of a write). ``rst_n`` writes it
0, which no stage reads before the restart of the next cycle. The copy of
the fields is written at the end of every cycle, restart or not and also
with ``run`` or ``cdr_enable`` clear, and ``rst_n`` writes it 0, so the
first cycle after the data-path reset is a restart. The first cycle after a
restart with ``run`` set starts at gear 0 with empty state. A restart
follows the enable, a slew, every loss of capture or of lock, every swap or
restore marker and every field write that changes a value, so the means and
``Qpeak`` never mix two banks and a sub-window never mixes two settings. The
fields are used in the cycle of the stage that reads them, and the length of
a sub-window is latched when it starts.

The gear ``g`` runs from 0 to ``fd_last_gear``, and a sub-window of gear
``g`` is ``2**gs`` cycles long with ``gs = min(fd_m_shift + g, 7)``. At the
reset values the gears 0 to 4 have sub-windows of 2, 4, 8, 16 and 32
cycles.

For the word ``m`` whose ``P`` and ``Q`` are in the detector output register
in cycle ``T = t_m + 14``, the stages are registered at the end of these
cycles:

.. list-table::
   :header-rows: 1

   * - Stage
     - Registered at the end of
     - Register
   * - F0
     - ``T``
     - input: ``in_run``, ``in_ok``, ``in_p``, ``in_q``
   * - F1
     - ``T + 1``
     - sub-window sums, and the end register of a finished sub-window
   * - F2
     - ``T + 2``
     - running means and the mean-removed vector
   * - F3
     - ``T + 3``
     - scaled vector
   * - F4
     - ``T + 4``
     - cross products, quadrant, window, gear and the capture pulse
   * - F5
     - ``T + 5``
     - ``drive`` and ``drive_valid``

In the rules below every name read is the register as it is in the cycle
of the stage, before that cycle's update, and a name with a prime is a new
value formed in that cycle. ``ms`` is ``fd_mean_shift`` and ``h`` is
``fd_hyst``.

.. code-block:: text

   F0:  in_run = 1;  in_ok = ok;  in_p = P;  in_q = Q

   F1:  if in_run:
          sum_p' = sum_p + (in_ok ? in_p : 0);  sum_q' = sum_q + (in_ok ? in_q : 0)
          n'  = n_ok + in_ok
          gs  = cyc == 0 ? min(fd_m_shift + g, 7) : sub_gs
          sub_gs = gs
          if cyc >= 2**gs - 1:
            end = {valid 1, p sum_p', q sum_q', n n', gs}
            cyc = 0;  sum_p = 0;  sum_q = 0;  n_ok = 0
          else:
            end.valid = 0
            cyc = cyc + 1;  sum_p = sum_p';  sum_q = sum_q';  n_ok = n'
        else:
          end.valid = 0

   F2:  usable = end.valid && 2*end.n >= 2**end.gs
        vec.valid = 0
        if end.valid && !usable:
          have_prev = 0                    (wins over the F4 rule of the same cycle)
        if usable:
          pa = end.p >>> end.gs;  qa = end.q >>> end.gs
          if !init:
            acc_p = pa <<< ms;  acc_q = qa <<< ms;  init = 1
          else:
            mp = acc_p >>> ms;  mq = acc_q >>> ms
            pc = pa - mp;  qc = qa - mq
            acc_p = acc_p + pc;  acc_q = acc_q + qc
            vec = {valid 1, pc, qc, qa, mq}

   F3:  scl = {valid vec.valid, ps sat16(vec.pc >>> fd_shift),
               qs sat16(vec.qc >>> fd_shift), qa vec.qa, mq vec.mq}

   F4:  prod.valid = 0;  capture = 0;  side = 0
        if scl.valid:
          pp = scl.ps;  pq = scl.qs
          if g >= 1:  Qpeak = max(Qpeak, scl.qa)
        if scl.valid && !have_prev:
          sp = scl.ps < 0;  sq = scl.qs < 0;  have_prev = 1
        else if scl.valid:
          prod = {valid 1, a pp * scl.qs, b pq * scl.ps}
          sp' = scl.ps > h ? 0 : scl.ps < -h ? 1 : sp
          sq' = scl.qs > h ? 0 : scl.qs < -h ? 1 : sq
          delta = (k(sp', sq') - k(sp, sq)) mod 4
          net' = net + (delta == 1 ? 1 : delta == 3 ? -1 : 0)
          dc' = dc + (delta == 2 ? 1 : 0)
          sp = sp';  sq = sq'
          if wcount + 1 >= 2**fd_window:
            decide (below)
            net = 0;  dc = 0;  wcount = 0
          else:
            net = net';  dc = dc';  wcount = wcount + 1

   decide:
        last   = g == fd_last_gear
        dmax   = (FD_DOUBLE_FRAC << fd_window) >> 4
        fast   = last ? dc' > dmax : dc' != 0
        slow   = |net'| <= fd_gear_turns && dc' == 0
        still  = last && |net'| < 4 && dc' <= dmax
        high   = 16*scl.mq >= fd_q_frac*Qpeak
        pass   = still && high
        low    = still && !high
        down   = fast && g > 0
        up     = !down && slow && g < fd_last_gear
        g      = down ? g - 1 : up ? g + 1 : g
        crun   = pass ? min(crun + 1, 15) : (low || !last) ? 0 : max(crun - 1, 0)
        srun   = low  ? min(srun + 1, 15) : 0
        need   = max(fd_capture_count, 1)
        capture = pass && crun + 1 >= need
        side    = low  && srun + 1 >= need

   F5:  drive_valid = prod.valid
        drive = prod.valid ? sat(-rsh(prod.a - prod.b, fd_gain)) : 0

``k(sp, sq)`` is the quadrant index of the signs (1 for negative) of the
scaled pair: 0 for (0, 0), 1 for (1, 0), 2 for (1, 1) and 3 for (0, 1).
``sat16`` clamps to -32767 to +32767, and ``sat`` clamps the drive to
``-(2**23 - 1)`` to ``2**23 - 1``. ``>>>`` is an arithmetic shift that
rounds toward minus infinity, and ``rsh`` is the rounded shift of the loop
filter. Each product of two values within ``sat16`` is below ``2**30`` in
size, so ``prod.a - prod.b`` is below ``2**31`` and the rounding term of
``rsh`` adds at most ``2**30``. F5 forms the difference, the rounding add and
the shift in 34 bits ahead of ``sat``, so nothing in F5 wraps.

A sub-window counts every cycle in which the detector runs, valid word or
not, so its length in time is fixed. It is usable when at least half of its
cycles carried an informative word (for ``gs`` = 0, when its one cycle
did), and an unusable sub-window is dropped at F2: it forms no vector,
moves no mean and does not count in any window. The first usable sub-window
after a restart only loads the means, the first vector only loads ``pp``,
``pq`` and the quadrant signs, and every later vector forms a product, may
count a turn and counts in the window. A window therefore holds
``2**fd_window`` products. An unusable sub-window also clears
``have_prev``, so the next vector starts a new chain: it loads ``pp``,
``pq`` and the quadrant signs again, forms no product and counts no turn,
and the window in progress keeps its count.

``sum_p`` and ``sum_q`` hold 128 values of ``P`` and the means keep
``2**ms`` times their value, so both are ``PD_W + 7`` bits wide and never
wrap. A sub-window holds at most ``2**gs`` words of its latched length, so
its averages ``pa`` and ``qa`` lie in the range of ``P``. The running mean
starts from an average and moves by a fraction ``2**-ms`` of the distance
to the next one, with ``ms`` fixed between restarts, so ``mp`` and ``mq``
stay in that range too, and no stage needs a clamp. ``mq`` is the mean of
``Q`` that was removed from the vector, so the
Q fraction test compares the mean cursor sum at the window end with
``Qpeak`` as it was before that vector. ``Qpeak`` collects the sub-window
averages of ``Q`` at gears 1 and above, where a sub-window spans enough of
the beat to pass over the peak of the curve, and it starts from the floor
``fd_q_floor * 1024``, so that a start that has never turned past the main
peak still has a reference. The test keeps capture off a side zero of the
acquisition form, where the main cursor is low. A window at the last gear
that is still but fails the test counts in the side run ``srun`` instead.
The side pulse, after ``fd_capture_count`` such windows in a row, requests
a slew of the phase with no bank restore (see Capture and lock), so a start
that the proportional term holds at a side zero moves off it. The gear
steps up after a window with few turns, so the sub-windows grow as the beat
slows. Below the last gear it steps down after a window with a double step,
which shows that the pair turned more than a quarter between sub-windows.
At the last gear it steps down only on more than ``dmax`` double steps,
which is ``FD_DOUBLE_FRAC/16`` of the vectors of a window rounded down, and
a window with fewer turns can be still. ``dc`` counts the double steps of the
window. It has the width of ``wcount``, because a window holds at most
``2**fd_window`` vectors, and it never saturates. ``FD_DOUBLE_FRAC`` is a
package constant, 5, so ``dmax`` is 5 at the reset ``fd_window`` of 4, and
0 for a window of 2 vectors or fewer. Sinusoidal jitter moves the pair back
and forth across the quadrants, which makes double steps but almost no net
turn, while a beat too fast for the last gear makes a net turn or, near a
half turn per sub-window, a double step on most vectors.

``crun`` counts the windows that pass, and the capture pulse comes with the
pass that brings it to ``fd_capture_count``. A window at the last gear that is not
still takes one off the count, down to 0, so a failed window among passing
ones delays a capture by two windows instead of restarting it. A low window
and a window at a lower gear clear it. ``srun`` counts the low windows in a
row and restarts at 0 on any other window end. Both stop at 15. A
window that passes or is low never changes the gear. Because a
write of ``fd_last_gear`` restarts the detector, the gear never exceeds it.

The capture pulse and the side pulse are registered at the end of ``T + 4``
and high during ``T + 5``, so at most one of them is high in a cycle. The
lock detector sets ``captured`` at the end of the cycle of a capture pulse
(see Capture and lock), so the detector stops from ``T + 6``. A side pulse
makes the slew pulse high during ``T + 6``, so the detector stops from that
cycle. The drive of
the sub-window that ends with word ``m`` is in the output register during
``T + 6`` = ``t_m + 20`` and enters the integrator update of that cycle,
``FD_LAT`` = 6 cycles after ``P`` of the word reached the loop. It moves
``pi_code`` from cycle ``t_m + 22``. A drive formed at the end of ``T + 5``
still enters the update of ``T + 6`` when that cycle already has
``captured`` set, because the output register is written 0 only at the end
of the first restart cycle.

A phase that rotates with the code ahead of the channel gives ``F > 0``, and
the integrator must then fall, so the drive is ``-F`` scaled. ``fd_gain``
sets the frequency loop gain, and ``fd_shift`` keeps the mean-removed
averages within 16 bits on the largest eye. The reset values of the fields
are listed in :doc:`interface`, and their derivation is not yet part of
:doc:`cdr`.

Capture and lock
~~~~~~~~~~~~~~~~

The lock detector works one cycle behind the loop. The loop registers, at the
end of cycle ``t_m + 14``, the terms of word ``m`` that the lock detector
needs: ``ok``, ``NE``, the new ``freq`` and the clip

.. code-block:: text

   clip = f1 - freq

with ``freq`` after the update. ``clip`` is the part of the integrator
movement that the clamp removed, and it is 0 unless the clamp acted. In a
cycle with ``cdr_enable`` clear every term is 0. The lock detector adds the
terms to the window totals at the end of cycle ``t_m + 15``.

A window is ``2**lock_window`` cycles, counted while ``cdr_enable`` is set.
The window counter is 0 in every cycle in which ``cdr_enable`` is clear, and
the first cycle with ``cdr_enable`` set is cycle 0 of the first window. A
cycle whose count is ``2**lock_window - 1`` or more is the last of its
window, so a smaller ``lock_window`` ends the current window at once. Over
the window, the terms registered in its cycles give ``nw``, the informative
words, and ``ne``, the sum of ``NE`` over them (saturating at 2^32-1).
``fclip`` is the sum of ``clip`` over every cycle of the window, informative
or not, saturating at -(2^31-1) and 2^31-1. In the last cycle of a window,
with that cycle's terms included, the window is judged and the totals
restart:

.. code-block:: text

   counted = nw >= lock_min_words
   f_ok    = |freq - f_start| <= lock_freq_thr
   e_ok    = ne <= lock_e_max
   good    = captured && tracking && f_ok && e_ok

``freq`` is the last registered value and ``f_start`` its value at the
previous judging cycle. ``captured``, ``tracking`` and ``cdr_lock`` in these
tests are their values before the judging cycle.

The lock run also sums the clamp residue of its windows. ``run_clip`` is
the sum of ``fclip`` and ``run_words`` the sum of ``nw`` over the windows
that the lock run has counted, the judging window included. ``run_clip``
saturates like ``fclip`` and ``run_words`` at 2^24-1. Both restart at 0
with the lock run, whenever it clears, whenever ``cdr_lock`` changes and
in every cycle with ``cdr_enable`` clear. When the lock run reaches
``lock_count``, the residue is judged at full width with the tracking
integral shift:

.. code-block:: text

   c_ok = (|run_clip| << ki_shift) <= (run_words << lock_clip_shift)

``|run_clip| << ki_shift`` is the part of ``P`` that pressed beyond the
clamp, so ``c_ok`` holds when it is at most ``2**lock_clip_shift`` units of
``P`` per informative word, 4,096 at the reset value. The test keeps a limit
below the offset from locking (:doc:`design_review`, finding R5). With
``freq_limit`` at 180 ppm and the far end at 200 ppm, the integrator stays
clamped at the limit and the proportional term makes up the remaining
20 ppm (24,160 units of ``freq``) with a static phase error of about 16
steps, at a detector gain of about 1,500 units of ``P`` per step. The
clamped ``freq`` no longer moves, so ``f_ok`` passes, and the error count
passes because the FFE adapts at that phase. The integral term of such a
loop presses against the clamp on every informative word. A loop held ``D``
units of ``freq`` beyond its limit needs a mean ``P`` of
``D * 2**(kp_shift - kp_gain)``, so it never locks while that exceeds
``2**lock_clip_shift``. At the reset values this is a limit more than 4,096
units (3.4 ppm) below the offset, and a loop closer to its limit locks with
a static error below about 2.6 steps at a tracking detector gain of about
1,550. The bound depends on neither ``lock_window`` nor ``ki_shift``.

``c_ok`` acts only where the lock run ends, and the loss run counts windows
that are not ``good``, so a locked loop is never dropped by its residue. A
loop at its limit with jitter presses on the clamp only while the jitter
moves the input frequency beyond the limit. At 0.04 UI and 1 MHz the jitter
swings the input frequency by 4.7 ppm, and over a run of three windows at
the reset values, about one jitter period, the residue averages at most
about 2,000 units of ``P`` per word, half the threshold, so such a loop
locks.

With ``acq`` set, ``captured`` sets at the end of every enabled cycle in
which the capture pulse of the frequency detector is high, ``captured`` is
clear and the restore pulse is low, whether or not the cycle ends a window.
The capture timer then restarts at 0 and the relock timer stops. A restore
request wins over a capture in the same cycle, because the banks that the
capture would adapt are being replaced. Its capture pulse is lost, and the
frequency detector restarts when the restore marker reaches it.

The side pulse of the frequency detector requests a slew in every enabled
cycle in which it is high, ``acq`` is set and ``captured`` is clear. The
slew pulse is then high in the next cycle, as after a capture timeout, with
which the request is ORed. A side pulse requests no bank restore and changes
neither ``captured``, ``tracking``, ``fresh`` nor a timer, so a relock timer
that is counting goes on counting. The frequency detector runs again once
the slew counter has reached 0. With ``acq`` clear the frequency
detector never runs, and capture comes from the capture run below.

Every judging cycle, counted or not, advances the two timeouts below. An
uncounted window changes nothing else. For a counted window:

* Not captured, ``acq`` clear: the capture run counts windows with ``f_ok``
  and clears on any other. At ``lock_count`` windows ``captured`` sets.
* Captured in the acquisition form (``tracking`` clear, ``acq`` set): the form
  run counts windows with ``e_ok`` and clears on any other. At
  ``form_count`` windows ``tracking`` sets.
* Not locked: the lock run counts ``good`` windows and clears on any other.
  At ``lock_count`` windows ``cdr_lock`` sets if ``c_ok`` holds, and
  otherwise the run clears with ``run_clip`` and ``run_words``.
* Locked: the loss run counts windows that are not ``good`` and clears on a
  ``good`` one. At ``loss_count`` windows ``cdr_lock`` clears, the sticky
  status bit and interrupt ``LOCK_LOST`` are set, and the relock timer starts
  at 0. With ``acq`` set, ``captured`` and ``tracking`` clear as well, so the
  frequency detector restarts at gear 0 in the next cycle from the present
  ``freq``, with no slew and no bank restore. A loss of lock takes precedence
  over the form run in the same judging cycle.

When ``acq`` is clear, ``tracking`` is written to 1 in every cycle, also
with ``cdr_enable`` clear, and loss of lock leaves ``captured`` set. ``rst_n``
clears ``tracking`` like every lock register, so it reads 0 in the first cycle
after the data-path reset whatever ``acq`` is. Change
``cdr_acq_enable`` only while ``cdr_enable`` is clear, because setting it on
a locked loop returns the detector to the acquisition form. The timeouts act
only with ``acq`` set, and their timers count only in judging cycles with
``acq`` set. A timer stops at 255 and expires when it reaches or passes its
timeout, so a timeout lowered below the count expires at the next judging
cycle. A timeout of 0 never expires:

* Capture timeout: while ``captured`` is set and ``cdr_lock`` is clear, the
  capture timer counts judging cycles. When it reaches ``capture_timeout``,
  ``captured`` and ``tracking`` clear, a bank restore is requested and a
  slew is requested. The frequency detector runs again once the slew
  counter has reached 0, after the steps and the wait.
* Relock timeout: from a loss of lock until ``captured`` sets again, the
  relock timer counts judging cycles. When it reaches ``relock_timeout``, a
  bank restore is requested and the timer stops until the next loss of lock.
  After a recapture the capture timeout takes over. Every loss of lock
  starts the relock timer, with ``acq`` set or not, and it counts only while
  ``captured`` is clear.

The timeouts are applied after the runs of the same judging cycle, so a
capture timeout clears ``tracking`` even where the form run sets it. No timer
expires in a judging cycle that sets ``captured`` or ``cdr_lock``, also when
the capture comes from the frequency detector. A run restarts at 0 whenever
the flag it drives changes: the capture run and the form run when
``captured`` or ``tracking`` changes, in any cycle, and the lock and loss
runs when ``cdr_lock`` changes.

The lock detector keeps a flag ``fresh``, which ``rst_n`` and every cycle
with ``cdr_enable`` clear set, which is set at the end of every judging
cycle that requests a bank restore, and which clears when ``captured``
sets. Where it is set and cleared in one cycle, it is set. A capture in a cycle with ``fresh`` set is a first capture. It raises
``first_capture`` during the next cycle. The adaptation target of one
million UI is counted from the first capture, and the alpha search restarts
on it (see Level adaptation and table updates). A recapture after a loss of
lock is not a first capture, so the taps, the levels and ``alpha`` go on
from the values they held.

A count of 0 acts as 1 for ``lock_count``, ``loss_count`` and
``form_count``. ``tracking`` and ``cdr_lock`` change at the end of the
judging cycle, and so does ``captured`` except for a capture of the
frequency detector. The loop, the frequency detector, the detector form and
the adaptation holds see the new values from the next cycle. ``LOCK_LOST``,
the restore request, the slew request and ``first_capture`` are one-cycle
pulses in the cycle after the cycle that raises them. ``NE`` uses
``lock_e_thr`` as it is in cycle ``t_m + 10``, the loop fields are used in
cycle ``t_m + 14``, and the window fields in the cycle that uses them. A
cycle with ``cdr_enable`` clear writes 0 to every loop, frequency detector
and lock register (``captured``, ``tracking`` unless ``acq`` is clear,
``cdr_lock``, the run counters, ``run_clip`` and ``run_words``, the timers,
the window totals with ``fclip`` and ``f_start``, and the slew counter),
sets ``fresh`` and raises no event. A ``LOCK_LOST`` pulse, a restore
request or a ``first_capture`` pulse already on its way from the last
enabled cycle still takes effect, while a slew request then finds the
counter held at 0 and is dropped.

The mean ``|P|`` is no criterion at all. Tracked jitter raises it on a loop
that tracks, and a loop at its limit with jitter is clamped for part of every
jitter period while it still tracks, so neither the mean ``|P|`` nor the
limit flag blocks capture or lock once the loop tracks. A loop held beyond
its limit fails ``c_ok``, and a loop that slips at its limit fails the
error count.

The FFE taps, the levels and ``alpha`` are held while ``cdr_enable`` is set
and ``captured`` is clear, so that they never adapt on slipping data and a
loop that recaptures after a loss of lock resumes on its adapted eye. A
hold changes no accumulator (see Level adaptation and table updates).

A bank restore returns the taps, the levels and ``alpha`` to their committed
banks, because they adapted on a slipping phase. The register block takes it
as described in Banks and swaps.

Start-up budget
~~~~~~~~~~~~~~~

Lock must come within two million UI (13,888 cycles of 144 UI) from any phase
at any offset up to 200 ppm, and the worst start must leave at least a fifth
of that. One ppm is 1,208 units of ``freq`` at 144 lanes, so 200 ppm is
241,592 units. ``freq_limit`` is 270,336 units (223.8 ppm, 4.125 steps per
cycle) at its reset value. The integrator starts from 0 at the enable, so
every start is at most 200 ppm from the channel. Lock time is counted from
the first valid word, so the wait for the AGC is part of the budget. A start
spends its time in these parts:

.. list-table::
   :header-rows: 1

   * - Part
     - Rule
   * - AGC settling
     - the CDR is enabled once the AGC has settled (308 cycles after the
       first valid word in the cold-start order of
       ``test_top_loop_model.py``, 44,352 UI)
   * - Frequency acquisition
     - the frequency detector pulls the integrator in, stepping up its
       gears as the beat slows
   * - Capture
     - ``fd_capture_count`` windows of ``2**fd_window`` sub-windows at
       ``fd_last_gear`` pass the turn and Q fraction tests
   * - Adaptation to the form change
     - the taps, the levels and ``alpha`` open the eye, then ``form_count``
       windows pass the error count
   * - Lock windows
     - ``lock_count`` good windows in the tracking form (55,296 UI at the
       reset values)

The table gives the parts of the cold starts of the cycle-accurate model
with a single capture, 228 of 240 starts at 23 dB, 144 lanes and
``MLSE_EN`` = 0, from 16 phases (0 to 0.9375 UI in steps of 1/16 UI) at
-200, -100, 0, +100 and +200 ppm on the testbench, long-reach and optical
profiles. They were measured with the detector values of the analysis in
:doc:`cdr` (``fd_hyst`` 320, ``fd_q_frac`` 7), before the side run and the
``Qpeak`` floor were added.

.. list-table::
   :header-rows: 1

   * - Part
     - UI
   * - AGC settling
     - 44,352
   * - Enable to capture (no capture earlier than 2,023 cycles after the
       enable, the climb through gears 0 to 3 and three windows at gear 4)
     - 291,456 to 757,440, median 344,880
   * - Capture to the form change
     - 72,720 to 371,664, median 94,896
   * - Lock windows
     - 55,296
   * - Whole start
     - 468,432 to 1,058,256, median 542,160

A capture that is dropped costs ``capture_timeout`` lock windows (32 at the
reset value, 589,824 UI) and the ``n + 21`` cycles of the slew (see Loop
filter) before the frequency detector restarts, and a slew off a side zero
costs ``fd_capture_count`` windows at the last gear and the same slew. Such
starts took 0.8 to 1.0 million UI more in the same runs.

At the reset values every one of the 240 starts locks with a single
capture, holds lock for 2,048 cycles and tracks within 0.50 steps RMS. The
worst lock comes at 1,334,736 UI (long reach, 0 ppm), which leaves 33.3 % of
the budget, against the fifth that the target asks. The worst per profile
is 1,168,848 UI on the testbench, 1,334,736 UI on the long reach and
1,095,120 UI on the optical profile, and the median is 542,160 UI:

.. code-block:: text

   python dv/tests/test_top_loop_model.py --phases 16 --jobs 3

With 0.04 UI of sinusoidal jitter the starts lock within the budget as well
(see :doc:`cdr`, Capture under jitter).

The loop gains of both forms follow from the linearized loop with the whole
loop delay of 18 cycles (``python3 -m model.cdr_linear``). At the reset
values the tracking form has 56.0 to 57.2 degrees of phase margin on the
adapted state. The acquisition margins are given under Loop filter.

Windowed MLSE (jw_mlse)
-----------------------

The MLSE is a 4-state Viterbi detector on the ``1 + alpha*D`` target, whose
state is the previous symbol. It takes ``y`` and ``d`` at S10 and decides
each word in 9 (``N_LANES/16``) windows of 16 symbols. Window ``w`` of word
``m`` decides the symbols ``n0 = m*N_LANES + 16*w`` to ``n0 + 15`` and runs
its trellis over the symbols ``n0 - W`` to ``n0 + 15 + T``, crossing word
boundaries. W (``MLSE_WARM``) and T (``MLSE_LOOK``) are package parameters,
10 and 16. The warm-up starts from the DFE decision ``t`` of symbol ``n0 - W - 1``, which
comes from the ``d`` of the S10 words ``m-1`` and ``m``. The other states start
one largest branch metric behind, so a wrong tentative decision costs the
window at most that much. With these lengths, on the testbench channel at
the SNR of the error-rate target (serial symbol error rate near 4e-4), the
disagreement with an unbounded serial Viterbi on the same ``y`` stays at 5 or
fewer symbols in two million for ``alpha`` up to 48/64, which is the range
that the MLSE supports:

.. code-block:: text

   BM_MAX = (2**(BM_DIFF_W-1)-1)**2
   PM[s]  = (s == t) ? 0 : BM_MAX
   for k = n0-W .. n0+15+T:
     for every new state a:
       cand[b] = PM[b] + BM(y[k], a, b)
       PM'[a]  = min over b of cand[b]     (ties to the lowest b)
       pred[a] = that b
     PM = PM'
   s_end = state with the smallest PM      (ties to the lowest state)
   decisions = the survivor of s_end over n0 .. n0+15

   BM(y, a, b) = D*D,  D = clip(y - ref[a][b], -(2**(BM_DIFF_W-1)-1), 2**(BM_DIFF_W-1)-1)

The decision of the symbol in state ``a`` is ``a``. ``BM_DIFF_W`` is 6, so
differences are clipped to plus or minus 31 and ``BM_MAX`` is 961. The RTL
keeps the path metrics modulo 2^``PM_W`` (``PM_W`` = 12) and compares them by
the sign of their difference. The spread of the candidates stays at or below
2 * ``BM_MAX``, which is below 2^(``PM_W``-1), so the result equals exact
comparison. All windows of word
``m`` use the reference table active for word ``m``. The table changes on the
S10 word that carries ``thr_mark``. The output word's valid flag is the AND of
the valid flags of the S10 words ``m-1``, ``m`` and ``m+1``, and its other
flags are those of word ``m``. Word ``m`` leaves at stage S10 + ``MLSE_LAT``.
Decisions are formed for every word, valid or not. W must lie between 1 and
``N_LANES - 1`` and T must not exceed ``N_LANES``, so that a window reaches at
most one word on each side. The two table banks of the pipeline need successive
marks at least ``MLSE_STEPS - 1`` cycles apart, which the swap in-flight rule
guarantees.

Output (jw_output)
------------------

The output unit takes the detected word at Sdet and drives ``out_data`` and
``out_valid`` two cycles later. In the first stage, with ``d[n-1]`` of lane 0
taken from a carry that holds the last detected symbol of the previous word
(valid or not, reset to 0):

.. code-block:: text

   g[n] = precode_enable ? (d[n] + d[n-1]) mod 4 : d[n]
   Gray: 0 -> 00, 1 -> 01, 2 -> 11, 3 -> 10

Lane ``i`` puts its Gray MSB on ``out_data[2i]`` and its LSB on
``out_data[2i+1]``. The bits of a word in time order are ``out_data[0]``,
``out_data[1]``, and so on. In the second stage ``out_data`` carries the
generator's bits instead when ``prbs_gen_enable`` is set, and ``out_valid``
is the word's valid flag.

PRBS31
~~~~~~

Both the generator and the checker use ``b[k] = b[k-28] XOR b[k-31]`` over
the bits in time order (x^31 + x^28 + 1). The generator's state is its last
31 bits, all ones after reset, and it advances by ``2*N_LANES`` bits on every
valid output word, whether ``prbs_gen_enable`` is set or not. An invalid word
carries the next bits without advancing. ``precode_enable`` is used in cycle
Sdet and ``prbs_gen_enable`` in cycle Sdet + 1.

The checker runs on the Gray bits of the first stage, on valid words, while
``prbs_chk_enable`` is set. It predicts every bit from the 31 bits before it,
taking the earliest ones from the previous valid word, and counts the
mismatches ``errs`` of the word. A word that follows an invalid word, reset or
a disabled checker only loads the history. Otherwise ``errs`` is added to the
error counter. When ``errs > prbs_los_thr`` the checker is out of sync; if it
was in sync, the loss-of-sync counter and the sticky status bit and interrupt
``PRBS_LOS`` are set. A word with ``errs`` = 0 puts it back in sync. A single
bit error costs three mismatches. The history loads on every valid word, and a
word is counted only when the previous cycle held a valid word with the checker
enabled. Sync holds while the checker is disabled, and ``rst_n`` clears it. The
checker takes ``prbs_chk_enable`` and ``prbs_los_thr`` in cycle Sdet + 1 with
the word, and its counters, the sync bit and ``PRBS_LOS`` change at the end of
cycle Sdet + 3. A counter clear in that cycle wins and the word's count is
lost.

Banks and swaps
---------------

The tap bank (24 taps) and the threshold bank each exist as a shadow that
software writes, a committed copy, a staging copy, and the active copies of
their consumers. A write of 1 to a bit of ``SWAP`` whose access phase
completes in cycle ``c`` copies that bank's shadow into its committed copy
and its staging copy at the end of cycle ``c``. It also marks the word on
``adc_data`` in cycle ``c``, valid or not, so word ``m`` with ``t_m = c``
carries the mark from S1 on and is the first word on which every consumer uses
the new set:

.. list-table::
   :header-rows: 1

   * - Bank
     - Consumer
     - Takes the staged set
   * - Taps
     - ``jw_ffe``
     - at the end of cycle ``t_m + 3``, used from the ``y`` of word ``m``
   * - Threshold
     - ``jw_level_est`` (readback)
     - at S7 of word ``m``
   * - Threshold
     - ``jw_dfe``
     - for the decisions and errors of word ``m``
   * - Threshold
     - ``jw_cdr``
     - for the detector terms of word ``m``
   * - Threshold
     - ``jw_mlse``
     - for the windows of word ``m``

A swap is in flight from the end of cycle ``c`` until the end of the cycle in
which the marked word is in the output register (``t_m + OUT_LAT``). A second
request of the same bank waits in PREADY until then, and ``SWAP`` reads the
in-flight bits. Shadow writes never wait. ``rst_n`` clears the marks and the
in-flight state.

The threshold bank has one in-flight state for swaps and table updates
together, so ``SWAP`` bit 1 also reads 1 while an update is in flight. A
threshold swap request waits in PREADY while either is in flight. The level
adaptation issues no update in a cycle in which a threshold swap request is
in its access phase, so the request waits for at most the one swap or update
already in flight and completes in the first cycle the bank is idle.

A bank restore requested by the CDR (see Capture and lock) in cycle ``c``
sets a restore-pending bit of each bank at the end of cycle ``c``. In a cycle
in which a bank's restore is pending, the bank is not in flight and no swap
request of the bank is in its access phase, the
register block copies that bank's committed copy into its staging copy and
marks the word on ``adc_data`` in that cycle for that bank, as at the end of
a data-path reset below, and clears the pending bit. A swap request of the
bank completing in that cycle takes precedence, copies the shadow and clears
the pending bit as well. A swap request of the bank that waits in PREADY
holds the restore back, because a restore of one bank taken while a request
of both banks waits for the other would keep that request waiting for more
than the marks already in flight. The request then completes in the first
cycle both its banks are idle and clears their pending bits. A restore
request in a cycle in which a pending bit
is cleared leaves it set, so that bank is restored once more after the mark
of that cycle. A restore puts the bank in flight like a swap, so
``SWAP`` reads it and a swap request meanwhile waits in PREADY. The level
adaptation issues no update while a threshold restore is pending, so a
pending restore waits for at most the one swap or update already in flight.
``rst_n`` clears the pending bits, and ``presetn`` leaves them and the
in-flight state, so a pending restore still takes place during or after a
register-block reset. It then copies the committed banks as that reset left
them, which are the defaults.

In the first cycle ``r`` after the data-path reset ends, the register block
copies both committed banks into the staging copies and marks the word on
``adc_data`` in cycle ``r`` for both banks, as a swap of both banks would.
Software's last committed sets therefore survive a data-path reset, and a
half-written shadow never reaches the data path. A swap request completing in
cycle ``r`` itself takes precedence and copies the shadow.

A reset of the register block clears the flop that holds level updates off
for a waiting threshold swap request, and it returns the shadows to their
reset values. A ``SWAP`` write that meets that reset therefore swaps nothing.
It completes with PSLVERR in the first cycle after the reset ends, whatever
the state of the banks, and never holds off a level update. A swap request
waiting when ``rst_n`` asserts completes in the first cycle of the data-path
reset, and the release load carries the set it committed. The cycle rules
for both banks are in :doc:`interface`, Resets.

Latency summary
---------------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - ``adc_data`` to ``y``
     - 7
   * - ``adc_data`` to ``d`` and ``e``
     - 10
   * - Phase detector input to ``pi_code``
     - 6
   * - ``adc_data`` to an adaptive tap update at the FFE
     - 15
   * - ``adc_data`` to ``pi_code``
     - 16
   * - ``adc_data`` to ``out_data``, ``MLSE_EN`` = 0
     - 12
   * - ``adc_data`` to ``out_data``, ``MLSE_EN`` = 1
     - 57

Monitors (jw_monitor)
---------------------

The monitors are built when ``MON_EN`` = 1. They watch the S10 word of the DFE
(``y``, ``d``, ``e``, ``d_prev`` and the flags), the final decisions at Sdet
and the CDR's ``at_limit``. None of them feeds back into the data path.

Lane sets
~~~~~~~~~

Lane ``i`` of a word belongs to the monitored set when bit ``i mod 16`` of
``mon_lane_mask`` is set, so the mask picks the same positions in every group
of 16 lanes. The histogram takes the lanes with ``i mod 16`` = ``hist_lane``,
which is one lane from every group (``N_LANES/16`` lanes per word).

Per-word terms
~~~~~~~~~~~~~~

The monitor keeps its own active copy of the level tables, loaded on the S10
word that carries ``thr_mark`` or ``upd_mark`` exactly as the CDR does, so word ``m`` is
measured with the tables that decided it. For every lane ``i`` of the S10 word
``m``, with ``d[i-1]`` of lane 0 taken from ``d_prev``:

.. code-block:: text

   noise[i]   = e[i]^2
   signal[i]  = level[d[i]]^2
   s_j[i]     = y[i] > spec_thr[j][d[i-1]] + slicer_off[j]        j = 0..2
   miss_j[i]  = s_j[i] != (d[i] > j)
   r[i]       = y[i] - level[d[i]]                                  (9-bit signed)
   bin[i]     = 32*d[i] + clip((r[i] >>> hist_shift) + 16, 0, 31)

``s_j`` is the second slicer. Its comparison is strictly greater, as in the
DFE, and ``slicer_off[j]`` is 8-bit signed, so ``spec_thr + slicer_off`` is
formed without loss. The sums of word ``m`` are taken over the monitored set
``M``:

.. code-block:: text

   NOISE_m  = sum over i in M of noise[i]
   SIGNAL_m = sum over i in M of signal[i]
   SYM_m    = |M|
   MISS_m[j] = sum over i in M of miss_j[i]
   HIST_m[b] = number of histogram lanes i with bin[i] = b

``mon_lane_mask``, ``hist_lane``, ``hist_shift`` and ``slicer_off`` are used
as they are in cycle ``t_m + 10``.

Accumulation window
~~~~~~~~~~~~~~~~~~~

The window has one state bit, ``running``. Word ``m`` is accumulated at the end
of cycle ``t_m + 12`` when ``running`` is set in that cycle and the word is
valid:

.. code-block:: text

   WORDS    = min(WORDS + 1, 2^32 - 1)
   SYMBOLS  = min(SYMBOLS + SYM_m, 2^48 - 1)
   NOISE    = min(NOISE + NOISE_m, 2^48 - 1)
   SIGNAL   = min(SIGNAL + SIGNAL_m, 2^48 - 1)
   SLICER[j] = min(SLICER[j] + MISS_m[j], 2^32 - 1)
   BIN[b]   = min(BIN[b] + HIST_m[b], 2^24 - 1)              b = 0..127
   if (mon_words != 0 && WORDS >= mon_words) running = 0     (WORDS after this word)

Invalid words change nothing. ``mon_words`` is used as it is in the cycle of
the accumulation. A ``MON_CMD`` write completing in cycle ``c`` acts at the
end of cycle ``c``:

.. list-table::
   :header-rows: 1

   * - Bits 1:0
     - Action
   * - 01 (start)
     - every result above is cleared, ``running`` = 1, ``done`` = 0; a word
       that would have been accumulated in cycle ``c`` is lost
   * - 10 (stop)
     - if ``running``, the accumulation of cycle ``c`` still happens and
       ``running`` = 0; otherwise nothing
   * - 11 (clear)
     - every result is cleared, ``running`` = 0, ``done`` = 0
   * - 00
     - nothing

A window ends in cycle ``c`` when ``running`` is set in cycle ``c`` and clear
in cycle ``c + 1``, by the word count or by a stop. ``done`` is set at the end
of cycle ``c + 4``, when ``SNR`` has settled, unless a start or a clear
completes in one of the cycles ``c + 1`` to ``c + 4``. The results only change
while ``running`` is set, so after ``done`` every result register holds the
same window and you can read them in any order. Results read during a running
window are live partial values.

SNR estimate
~~~~~~~~~~~~

The SNR is computed without a divider from the base-2 logarithm of the two
power sums. For an unsigned ``x``:

.. code-block:: text

   LOG(0) = 0
   LOG(x) = 256*p + LOG_TABLE[k],  p = floor(log2 x),  k = floor(64*x / 2^p) - 64
   LOG_TABLE[k] = floor(256 * log2(1 + k/64) + 0.5),   k = 0..63
   SNR = (771 * (LOG(SIGNAL) - LOG(NOISE)) + 2048) >>> 12

``LOG`` has 8 fraction bits, and ``SNR`` is in units of 1/16 dB (771/4096 is
10 log10(2)/16 rounded to 12 bits) and lies within plus and minus 2^12. The table is
generated by ``scripts/gen_log_table.py`` into ``rtl/jw_mon_log_table.sv``.
``SNR`` in cycle ``c`` is computed from ``SIGNAL`` and ``NOISE`` as they were
in cycle ``c - 4``, every cycle, and ``rst_n`` clears it. A window with
``NOISE`` = 0 reads ``LOG(SIGNAL)`` scaled alone, which is the largest value it
can give. The MSE is ``NOISE / SYMBOLS`` in ``y`` units squared, formed by
software from the two registers.

Counters
~~~~~~~~

These counters run whether a window is open or not. They stop at 2^32-1 and
any write clears them, the clear winning over an increment in the same cycle,
like every other counter of the block.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
     - Changes at the end of cycle
   * - ``ADC_SAT_CNT``
     - full-scale samples of valid words (the existing counter, reused)
     - ``t_m + 3``
   * - ``FFE_SAT_CNT``
     - clipped ``y`` lanes of valid words (the existing counter, reused)
     - ``t_m + 8``
   * - ``MON_LIMIT_CNT``
     - cycles ``c`` in which the registered ``at_limit`` (``STATUS`` bit 2)
       is set and was clear in cycle ``c - 1`` (``rst_n`` leaves the previous
       value clear)
     - ``c + 1``
   * - ``MON_DET_CNT``
     - lanes of valid final words whose final decision differs from the DFE
       decision of the same symbol; never counts when ``MLSE_EN`` = 0
     - ``t_m + 10 + MLSE_LAT + 2``

For ``MON_DET_CNT`` the word at Sdet (``t_m + 10 + MLSE_LAT``) is compared
lane by lane with the DFE decisions of word ``m``, and the word counts when
the MLSE output flags it valid. The DFE decisions reach Sdet through a delay
line of ``MLSE_LAT`` stages of ``2*N_LANES`` bits, 12,960 flops at 144 lanes.
The MLSE could instead carry the DFE decisions inside each window along its
pipeline, which costs the same flops spread over nine modules, or recompute
them from a delayed ``y``, which costs four times as many. A one-read,
one-write register file behind the RAM wrapper would be smaller, but it adds a
macro to the layout of every ``MON_EN`` = 1 build, so the delay line is kept.

The ``MON_EN`` = 1 build adds no ADC or FFE saturation counter of its own,
because the existing counters already count every full-scale sample and every
clipped lane.

Eye contour scan
~~~~~~~~~~~~~~~~

The second slicer moves one threshold of the main slicer by ``slicer_off[j]``
and counts the symbols that the moved threshold decides differently. You get
the vertical eye opening around threshold ``j`` as follows:

1. Write ``MON_WORDS`` with the window length and ``MON_LANES`` with the lanes
   to measure.
2. For each offset ``v`` of the scan, write ``slicer_off[j]`` = ``v``, start a
   window with ``MON_CMD`` = 1 and wait until ``MON_CMD`` reads ``done``.
3. Read ``MON_SLICER_CNT[j]`` and ``MON_SYMBOLS``. Their ratio is the fraction
   of symbols whose ``y`` lies between the threshold and the moved threshold.
4. The eye boundary on each side is the offset where the ratio reaches your
   target error ratio. Scan positive offsets for the upper half of the eye and
   negative ones for the lower half.

All three thresholds can be scanned in the same windows, because each has its
own offset and counter. A change of the offset applies from the next S10
word, so start the window after the write.

Monitor timing
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Result
     - Reflects word ``m`` from cycle
   * - ``MON_WORD_CNT``, ``MON_SYMBOLS``, ``MON_NOISE``, ``MON_SIGNAL``,
       ``MON_SLICER_CNT``, histogram bins
     - ``t_m + 13``
   * - ``MON_SNR``
     - ``t_m + 17``
   * - ``MON_DET_CNT``
     - ``t_m + 10 + MLSE_LAT + 3``
