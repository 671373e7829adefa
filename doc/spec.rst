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
                                                                    +-> jw_cdr -> pi_code (S15)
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
     - 1 builds the monitors (not yet built, see the known issues)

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
     - corrected sample ``xc`` and the saturated flag
   * - S3
     - ``jw_agc_baseline``
     - ``x`` after the baseline subtract
   * - S7
     - ``jw_ffe``
     - ``y``
   * - S10
     - ``jw_dfe``
     - ``d``, ``e``, ``y`` and ``d_prev``
   * - S15
     - ``jw_cdr``
     - phase accumulator and ``pi_code``
   * - S10 + MLSE_LAT
     - ``jw_mlse``
     - MLSE decisions (``MLSE_LAT`` = W + 16 + T + 3 = 45)
   * - Sdet + 2
     - ``jw_output``
     - ``out_valid``, ``out_data``; Sdet is S10 or S10 + MLSE_LAT

Every word carries the flags of ``jw_flags_t``: ``valid``, ``sat`` (a sample
of the word was at full scale), ``tap_mark`` and ``thr_mark`` (the swap marks
of the two banks). Flags travel with the word unchanged except ``valid``,
which each unit forms as stated below.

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
     - 7-bit signed, half-LSB units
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
   * - Precursor target ``tau``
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

   v     = 2*s[i] + off[i]
   xc[i] = (v * g[i] + 128) >>> 8

The word's ``sat`` flag is set when any sample is -32 or +31, on every word,
valid or not. The ADC saturation counter adds the number of full-scale samples
of every valid word ``m`` at the end of cycle ``t_m + 3``. The S1 samples,
``xc`` and ``x`` reset to 0, so the words that follow a reset are known. The per-lane skew values are not applied. They drive ``adc_skew_est``
directly.

Per-lane offsets, gains and skews are data-path state. They are written and
read over APB, a write taking effect from the cycle after its access phase,
and ``rst_n`` returns them to 0, 256 and 0. A lane index of ``N_LANES`` or
more reads 0 and ignores writes. The background estimators that
will update them are not built yet.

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
``m`` at S10, ``E_m`` is the sum of its ``N_LANES`` errors, and the word is
considered when it is valid, ``bl_enable`` is set, ``bl_freeze`` is clear,
and not both ``bl_hold_sat`` and its ``sat`` flag are set. At the end of
cycle ``t_m + 12``:

.. code-block:: text

   if (!bl_enable)      B = 0
   else if (considered) B = sat_20(B + (E_m >>> bl_shift))

AGC
~~~

The AGC measures ``x`` at S3. For word ``m``, ``A_m`` is the sum of ``|x[i]|``
over all lanes, and the word is considered when it is valid, ``agc_enable``
is set, ``agc_freeze`` is clear, and not both ``agc_hold_sat`` and ``sat``
are set. The AGC has an accumulator ``acc`` and a word count ``cnt``. At the
end of cycle ``t_m + 5``:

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

``code`` drives ``afe_gain_code`` and resets to 32. A higher code asks the
analog front end for more gain. An APB write of ``AGC_CODE`` completing in a
cycle sets ``code`` at the end of that cycle and overrides an AGC step in the
same cycle.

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
dropped. Adaptation is not built yet, so the top level ties the update port
off. After reset the active set is ``c[4]`` = 128 and all other taps 0, with
epoch 0, until the release load described in Banks and swaps.

Level tables (jw_level_est)
---------------------------

The level estimator turns the staging threshold bank (levels ``L``, threshold
offsets ``toff``, ``alpha``, ``tau`` and the manual bit) into the staged
tables:

.. code-block:: text

   aL[b]          = (alpha * L[b] + 32) >>> 6
   T[j]           = manual ? toff[j] : sat_8(((L[j] + L[j+1]) >>> 1) + toff[j])
   ref[a][b]      = L[a] + aL[b]
   spec_thr[j][b] = T[j] + aL[b]
   tau_level[a]   = sat_8((tau * L[a] + 32) >>> 6)
   level[a]       = L[a]

The staged tables are registered and follow the staging bank within three
cycles. The staging bank cannot change while a mark is in flight, so each
consumer finds the staged tables settled when the mark reaches it. The level
estimator also keeps the active bank for readback (``THR_ACTIVE``), loaded
when the ``y`` word at S7 carries ``thr_mark``. The adaptive part (levels and
alpha from the decision error, with the level mean held) is not built yet.

Every consumer of the tables (``jw_dfe``, ``jw_cdr``, ``jw_mlse``) holds its
own active copy and takes the staged tables for the word that carries
``thr_mark`` at its input and for every later word. After reset each active
copy holds the tables of the default threshold bank.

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

CDR (jw_cdr)
------------

Phase detector
~~~~~~~~~~~~~~

For lane ``i`` of the S10 word, with lane ``i-1`` of lane 0 taken as the
previous word (``d_prev`` from the DFE and the error of its last lane, which
the CDR keeps every cycle):

.. code-block:: text

   tr[i] = d[i] != d[i-1]
   p[i]  = tr[i] ? (tau_level[d[i]] - e[i-1]) * level[d[i]] : 0
   P     = sum of p[i]           NTR = sum of tr[i]
   NE    = number of lanes with |e[i]| > lock_e_thr

``e[i-1]`` estimates ``h(-1) * level[d[i]]``, so ``P`` is zero on average
where the first precursor of the equalized pulse equals ``tau/64`` of the main
cursor and negative when the sampling point is late. ``P``, ``NTR`` and ``NE``
of word ``m`` are available in cycle ``t_m + 13``.

Loop filter
~~~~~~~~~~~

The word is informative (``ok``) when it is valid, ``cdr_enable`` is set,
``NTR >= cdr_tr_min``, and not both ``cdr_hold_sat`` and its ``sat`` flag are
set (``cdr_hold_sat`` is used in cycle ``t_m + 10``). A saturated word is then
a held word, so an ADC saturation burst leaves the loop where it was. Note that
one full-scale sample marks the whole word, so ``cdr_hold_sat`` suits only an
eye that reaches full scale rarely, and it is clear after reset. With ``pd = ok ? P : 0``, at the end of cycle
``t_m + 13``:

.. code-block:: text

   inc   = clamp((pd >>> kp_shift) + freq, -6*2**16, +6*2**16)
   sweep = (cdr_acq_enable && !captured) ? (dir ? -sweep_step : +sweep_step) : 0
   f1    = freq + (ok ? (pd >>> ki_shift) + sweep : 0)
   freq  = clamp(f1, -freq_limit, +freq_limit)
   at_limit = (f1 >= freq_limit) || (f1 <= -freq_limit)
   if (sweep != 0 && f1 >=  sweep_limit) dir = 1
   if (sweep != 0 && f1 <= -sweep_limit) dir = 0

``inc`` uses ``freq`` before this update. When ``cdr_enable`` is clear,
``inc``, ``freq``, ``dir`` and ``at_limit`` are 0. The CDR keeps the error of
the last lane of every S10 word, valid or not, and ``rst_n`` clears it. At the end of cycle ``t_m + 14`` the
phase accumulator adds ``inc`` modulo 2^23, and ``pi_code`` is its top 7 bits,
so ``pi_code`` reflects word ``m`` in cycle ``t_m + 15``. This is 5 cycles
from the detector input and 15 cycles from ``adc_data``. The clamp keeps every
change of ``pi_code`` within 6 steps, and ``freq`` never wraps. The sticky
status bit and interrupt ``FREQ_LIMIT`` are set whenever ``at_limit`` is
true.

A word that is invalid or has too few transitions therefore leaves the
integrator and the sweep where they are, while the phase keeps moving at
``freq``. Only the reset of both resets together clears the phase accumulator,
so a data-path reset alone holds ``pi_code`` (see :doc:`interface`).

Capture and lock
~~~~~~~~~~~~~~~~

A window is ``2**lock_window`` cycles, counted while ``cdr_enable`` is set.
The window counter is 0 in every cycle in which ``cdr_enable`` is clear, and
the first cycle with ``cdr_enable`` set is cycle 0 of the first window. A cycle
whose count is ``2**lock_window - 1`` or more is the last of its window, so a
smaller ``lock_window`` ends the current window at once.
During a window the CDR counts ``nw``, the informative words, and adds
``sabs``, the sum of ``|P|`` over them, and ``ne``, the sum of ``NE`` over
them (both saturating at 2^32-1). ``lim`` records whether ``at_limit`` was
true in any cycle of the window. In the last cycle of a window, after that
cycle's update, the window is judged and the counts restart:

.. code-block:: text

   counted = nw >= lock_min_words
   pd_ok   = (sabs >> lock_window) <= lock_pd_thr
   f_ok    = |freq - f_start| <= lock_freq_thr && !lim
   e_ok    = ne <= lock_e_max
   good    = captured && pd_ok && f_ok && e_ok      (captured before this window's update)

``f_start`` is ``freq`` at the end of the previous window. An uncounted
window changes nothing. For a counted window, capture and lock each keep a
run counter:

* Not captured: the run counts windows with ``pd_ok`` and clears on any other;
  at ``lock_count`` windows ``captured`` sets. Captured: the run counts windows
  without ``pd_ok``; at ``loss_count`` windows ``captured`` clears.
* Not locked: the run counts ``good`` windows; at ``lock_count`` windows
  ``cdr_lock`` sets. Locked: the run counts windows that are not ``good``; at
  ``loss_count`` windows ``cdr_lock`` clears and the sticky status bit and
  interrupt ``LOCK_LOST`` are set.

A count of 0 acts as 1. ``captured`` and ``cdr_lock`` change at the end of
the judging cycle. ``LOCK_LOST`` is set in the cycle after the judging cycle in
which ``cdr_lock`` clears. ``NE`` uses ``lock_e_thr`` as it is in cycle
``t_m + 10``, and the other CDR fields are used in cycle ``t_m + 13``. A cycle
with ``cdr_enable`` clear writes 0 to every loop and lock register
(``captured``, ``cdr_lock``, both run counters, the window totals, ``lim`` and
``f_start``) and raises no event. A ``LOCK_LOST`` pulse already on its way
from the last enabled judging cycle still sets the status bit. Capture uses the detector alone, so the sweep stops
as soon as the loop tracks, even while unequalized ISI keeps ``|e|`` large.
The error count takes part only in ``cdr_lock``. The FFE and level adaptation
will be held while ``captured`` is clear, so that the taps never adapt on
slipping data.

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
window at most that much. With these lengths the disagreement with an
unbounded serial Viterbi on the same ``y`` stays at 5 or fewer symbols in two
million for ``alpha`` up to 48/64, which is the range that the MLSE supports:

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

In the first cycle ``r`` after the data-path reset ends, the register block
copies both committed banks into the staging copies and marks the word on
``adc_data`` in cycle ``r`` for both banks, as a swap of both banks would.
Software's last committed sets therefore survive a data-path reset, and a
half-written shadow never reaches the data path. A swap request completing in
cycle ``r`` itself takes precedence and copies the shadow.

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
     - 5
   * - ``adc_data`` to ``pi_code``
     - 15
   * - ``adc_data`` to ``out_data``, ``MLSE_EN`` = 0
     - 12
   * - ``adc_data`` to ``out_data``, ``MLSE_EN`` = 1
     - 57
