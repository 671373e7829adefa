CDR detector sweeps
===================

The phase detector of ``jw_cdr`` works on the FFE input. The samples ``x``
after the baseline subtract are delayed to meet the decisions of the same
symbols, and a lane with a transition contributes

.. code-block:: text

   x[i]*A[i-1] - x[i-1]*A[i]

with ``A`` the level value of the decision ``d``. The acquisition form counts
only transitions between the two outer levels, and the tracking form counts
every transition and can add the offset term ``x[i]*tau_level[d[i]]``. The
exact definition is in CDR (jw_cdr) of :doc:`spec`. The ``h(0)`` terms cancel
between the two lanes of a pair, so the mean of both forms is ``E[a*A]``
times ``h(1) - h(-1)`` of the pulse at the ADC. Both forms are therefore zero
where the first precursor and the first postcursor of the unequalized pulse
are equal, and negative when the sampling point is late. No FFE tap, level or
``alpha`` moves that zero. They change only the decisions, and with them the
gain and the noise of the detector.

Each form's sum over a word is normalized by its count of contributing
transitions, a shift by the position of the count's leading one, so ``P`` is
64 times the mean term per transition, times 1 to 2. The shift is never less
than ``CDR_NORM_MSB_MIN`` (3), so a word with fewer than 8 transitions is
scaled as if it had 8. Without that floor the one to three outer transitions
of a word near the middle of a closed eye would be scaled by 32 or 64, and
those phases would form side lobes strong enough to hold the sweep. On the
cold state a word holds 0.5 to 10 outer transitions, so there ``P`` is 8
times the sum on almost every word. On an open eye the normalization sets
the gain, and the acquisition ``Kd`` of the cold and the adapted state differ
by less than a factor of 1.5.

Channel profiles with a CTLE
----------------------------

``PulseShape`` takes an optional CTLE with one zero and two poles, at unit
DC gain:

.. code-block:: text

   H(f) = (1 + j f/fz) / ((1 + j f/fp1) (1 + j f/fp2))     fp1 = 0.4 fb, fp2 = fb

``ctle_peaking_db`` is the peak of ``|H(f)|`` over ``H(0)``, and the zero is
solved from it. With no peaking, or 0 dB, the pulse is left exactly as
before, so the profiles without a CTLE are unchanged bit for bit.

The peaking of every profile follows one rule, as the adaptation of an
analog front end would set it. The peaking is the one, on a 0.1 dB grid
from 0 to 20 dB, that gives the least peak distortion outside cursors 0 and
+1, that is the sum of ``|h(k)|`` for ``k`` from -8 to +31 without ``k`` = 0
and +1, over ``h(0)``, at the sampling phase where that sum is least. The
first postcursor is left out because the ``1+alpha*D`` target keeps it. The
amplitude is set so that the ADC sees the same received power as on the raw
profile, rounded to 0.1. The optical profile is the testbench pulse with the
optical levels, so it takes the testbench CTLE.

.. list-table::
   :header-rows: 1

   * - Profile
     - Raw pulse
     - Peaking
     - Zero
     - Amplitude
     - Distortion, raw and with CTLE
     - Best phase
     - h(-2) to h(+4) at the best phase
   * - Testbench (``TESTBENCH_CTLE_SHAPE``)
     - poles at 1.0 and 0.3 UI
     - 5.8 dB
     - 0.151 fb (8.0 GHz)
     - 6.0
     - 0.42, 0.022
     - -0.223 UI
     - -0.007, 0.000, 1, 0.470, 0.002, -0.006, 0.000
   * - Long reach (``LONG_REACH_CTLE_SHAPE``)
     - poles at 1.6 and 0.4 UI
     - 9.5 dB
     - 0.097 fb (5.1 GHz)
     - 5.5
     - 1.04, 0.059
     - -0.266 UI
     - -0.007, 0.000, 1, 0.570, 0.041, -0.002, 0.000
   * - Optical (``OPTICAL_CTLE_SHAPE``, ``OPTICAL_LEVELS``)
     - testbench pulse
     - 5.8 dB
     - 0.151 fb
     - 6.0
     - 0.42, 0.022
     - -0.223 UI
     - as testbench

Phases are given from the peak of the pulse. The noise is added at the ADC,
after the CTLE, so the CTLE does not shape it. The long-reach profile still
needs a large ``alpha``. ``floatrx.mmse_alpha`` gives 32/64 on it at its
error-rate SNR, against the 0.3 the profile must keep.

Every profile has its error-rate SNR, at which the floating-point receiver
gives a pre-FEC BER near 1e-4. It is ``floatrx.snr_for_ber`` rounded to
0.1 dB, with the receiver that the tests of the raw profile use.

.. list-table::
   :header-rows: 1

   * - Profile
     - Floating-point receiver
     - Error-rate SNR
     - BER there
   * - Testbench
     - MMSE taps, slicer, ``alpha`` 0
     - 20.1 dB
     - 8.15e-5 (1,000,000 symbols)
   * - Long reach
     - MMSE taps, Viterbi at ``alpha`` 32/64
     - 18.8 dB
     - 5.4e-5 (250,000 symbols)
   * - Optical
     - MMSE taps, slicer, ``alpha`` 0
     - 20.7 dB
     - 7.85e-5 (1,000,000 symbols)

Sweep setup
-----------

A sweep holds one record of 2^20 symbols and one record of noise, and
samples them at every phase, so the points of a sweep differ only by the
phase. At each phase the analog gain is set so that the mean ``|x|`` is 16
ADC LSB (32 half-LSB, the AGC target), and the samples are rounded and
clipped to six bits. Phases are given in interpolator steps (1/128 UI) from
the peak of the pulse, and a positive step samples later. Two receiver states
are swept:

.. list-table::
   :header-rows: 1

   * - State
     - FFE
     - Levels and ``alpha``
     - Decisions
   * - Cold
     - ``c[4]`` = 128 alone, so ``y`` = ``x``
     - -48, -16, 16 and 48, ``alpha`` 0
     - slicer at the midpoints
   * - Adapted
     - least-squares fit at every phase, ``c[4]`` at 128, ``c[5]`` at 0
       (it holds while ``alpha`` adapts), the other 22 taps free, four of
       them precursors
     - a common gain times the transmitted levels, and ``alpha`` fitted
       with them (0 to 48/64)
     - 1-tap DFE on the ``1+alpha*D`` target

The fit of the adapted state takes the first 2^18 symbols and the transmitted
symbols. It stands in for the sign-sign LMS and the level estimator, which
these sweeps do not run, and which settle on the same levels on a linear
channel.

``P`` is the mean over the words of a record of the per-word value that the
loop takes. It is 0 on a word whose count of contributing transitions is
below the form's minimum (16 in the tracking form and 1 in the acquisition
form, at the reset value of ``cdr_tr_min``). The normalization includes its
floor, and no lane is marked as saturated. A word is informative
in the acquisition form when it has at least one outer transition.

A zero is a sign change between two points of the 1/16 UI table, located
again at every step inside that interval. Its slope, a straight-line fit over
the 8 steps around it in ``P`` per step per word, is the detector gain
``Kd``. A zero is stable where the slope is negative. The slip mean is the
mean of the 16 table points from -0.5 to +0.4375 UI, which is what a loop
that slips at a constant rate sees. The MSE is the mean square of ``y`` less
its target, taken from the transmitted symbols, over the mean square of the
levels, so that a change of the eye gain with the phase does not count.

The sweeps are judged by five rules:

* Every form has exactly one stable zero in every state.
* The zeros of the two forms lie within 6 steps of each other, the most that
  ``pi_code`` moves in one cycle.
* The adapted MSE at the tracking zero is within 0.5 dB of the best phase.
* The ``P`` of the acquisition form reaches the sweep drive
  ``sweep_step * 2**acq_ki_shift`` (6,144 at the reset values) in both
  directions, and a loop that slips on a downward pass stays below the
  capture share of its runs (see Capture against the slip).
* In each sweep direction the main lobe of the acquisition form holds the
  drive, and no side lobe reaches half of it. A downward sweep is held by
  the positive lobe before the stable zero and an upward sweep by the
  negative lobe after it. The main lobe is the stretch of table points of
  that sign next to the zero, and a side lobe is any point of that sign
  outside it. Both are taken per informative word, because the sweep and
  the integrator move only on informative words, and each peak is located
  again at 2-step spacing within half a table step.

A slip and the lobes on the adapted state are judged on the held receiver.

Cold state
----------

On the cold state the eye is closed, and 13 % to 20 % of the decisions are
wrong at the zero. The acquisition form counts 0.5 to 10 outer transitions
per word, and 0.38 to 1.00 of the words are informative.

Testbench profile at 20.1 dB:

.. table::

   ==========  =============  =====  ===========  ==========  ===========
   Phase (UI)  Acquisition P  Outer  Informative  Tracking P  Transitions
   ==========  =============  =====  ===========  ==========  ===========
      -0.5000         -5,069    1.3        0.737      -6,398         91.4
      -0.4375          3,364    1.0        0.626       5,934         95.1
      -0.3750          7,905    2.0        0.865       6,366         96.3
      -0.3125          7,509    3.3        0.965         855         95.7
      -0.2500          1,809    4.0        0.981      -6,216         95.3
      -0.1875          2,875    4.3        0.984      -7,782         96.0
      -0.1250         24,280    6.2        0.998       5,146         96.6
      -0.0625         33,138    8.7        1.000      13,326         97.8
      +0.0000         19,896    9.8        1.000       8,807         98.5
      +0.0625            521    9.6        1.000         139         97.8
      +0.1250        -17,166    8.3        1.000      -7,096         95.7
      +0.1875        -24,698    6.2        0.998      -7,256         93.6
      +0.2500        -12,208    3.9        0.978       2,524         93.6
      +0.3125          1,214    3.3        0.965       7,267         92.8
      +0.3750         -2,602    3.6        0.971         466         91.2
      +0.4375         -8,247    2.8        0.941      -7,966         90.5
      +0.5000         -5,089    1.3        0.746      -6,392         91.5
   ==========  =============  =====  ===========  ==========  ===========

Long-reach profile at 18.8 dB:

.. table::

   ==========  =============  =====  ===========  ==========  ===========
   Phase (UI)  Acquisition P  Outer  Informative  Tracking P  Transitions
   ==========  =============  =====  ===========  ==========  ===========
      -0.5000         -4,289    1.3        0.735      -5,875         90.0
      -0.4375            386    0.7        0.512       2,850         93.7
      -0.3750          4,338    1.2        0.698       5,838         95.1
      -0.3125          5,722    2.2        0.887       1,617         94.8
      -0.2500          3,269    3.0        0.953      -3,971         94.3
      -0.1875            995    3.3        0.961      -6,865         94.2
      -0.1250          9,285    3.9        0.980      -1,076         94.2
      -0.0625         19,776    5.5        0.996       6,788         94.1
      +0.0000         16,608    6.6        0.999       6,758         94.0
      +0.0625          4,409    6.8        0.999       1,612         93.2
      +0.1250         -8,347    6.1        0.997      -3,416         91.8
      +0.1875        -15,393    4.7        0.991      -4,305         90.7
      +0.2500        -10,700    3.2        0.955         770         91.1
      +0.3125           -629    2.6        0.928       4,907         90.8
      +0.3750           -191    2.8        0.938       1,063         89.1
      +0.4375         -4,323    2.4        0.907      -5,632         88.1
      +0.5000         -4,256    1.3        0.734      -5,874         90.1
   ==========  =============  =====  ===========  ==========  ===========

Optical profile at 20.7 dB:

.. table::

   ==========  =============  =====  ===========  ==========  ===========
   Phase (UI)  Acquisition P  Outer  Informative  Tracking P  Transitions
   ==========  =============  =====  ===========  ==========  ===========
      -0.5000         -2,693    0.6        0.428      -6,797         91.6
      -0.4375          1,858    0.5        0.380       3,685         94.9
      -0.3750          5,602    1.4        0.758       3,332         96.6
      -0.3125          7,925    2.8        0.939      -1,963         96.4
      -0.2500          4,936    3.8        0.978      -6,984         95.7
      -0.1875          2,318    4.3        0.985      -5,741         95.9
      -0.1250         16,897    5.6        0.995       6,788         96.1
      -0.0625         27,252    7.5        1.000      13,583         97.3
      +0.0000         17,419    8.5        1.000       8,866         98.3
      +0.0625            505    8.4        1.000          41         97.9
      +0.1250        -14,956    7.3        0.999      -7,631         95.8
      +0.1875        -20,995    5.6        0.995      -8,693         93.3
      +0.2500         -9,520    4.0        0.980        -192         92.7
      +0.3125           -391    3.5        0.969       5,765         91.6
      +0.3750         -5,329    3.3        0.962       1,123         91.0
      +0.4375         -7,526    2.0        0.870      -6,814         91.2
      +0.5000         -2,742    0.6        0.435      -6,781         91.7
   ==========  =============  =====  ===========  ==========  ===========

Adapted state
-------------

On the adapted state the receiver is fitted again at every phase, as the
taps, the levels and ``alpha`` follow a slow phase change. The held column
keeps the receiver fitted at the tracking zero at every phase. That is what
the loop sees over a fast phase change or a slip, because the taps and
``alpha`` hold while the loop is not captured. The row at +0.5 UI differs
from the row at -0.5 UI, because the anchored main tap then sits one symbol
further along the pulse.

Testbench profile at 20.1 dB:

.. table::

   ==========  =============  ==========  ========  ==================
   Phase (UI)  Acquisition P  Tracking P  MSE (dB)  Held acquisition P
   ==========  =============  ==========  ========  ==================
      -0.5000        149,527     104,087    -14.54              -4,847
      -0.4375        123,409      89,128    -15.80               6,085
      -0.3750        109,089      78,618    -16.79              13,283
      -0.3125         98,248      70,183    -17.83              24,169
      -0.2500         86,075      60,739    -18.66              35,203
      -0.1875         72,511      50,373    -19.19              40,877
      -0.1250         56,653      38,737    -19.40              43,682
      -0.0625         38,453      26,074    -19.38              35,839
      +0.0000         19,421      13,127    -19.24              19,151
      +0.0625            384         190    -19.00                 384
      +0.1250        -18,757     -12,825    -18.57             -18,834
      +0.1875        -37,709     -25,767    -17.86             -37,267
      +0.2500        -55,185     -37,907    -16.66             -51,771
      +0.3125        -70,062     -48,072    -14.60             -27,089
      +0.3750        -81,418     -54,579    -11.49              -8,115
      +0.4375        -89,401     -56,114     -7.76              -9,178
      +0.5000        -89,269     -53,894     -4.18              -5,049
   ==========  =============  ==========  ========  ==================

Long-reach profile at 18.8 dB:

.. table::

   ==========  =============  ==========  ========  ==================
   Phase (UI)  Acquisition P  Tracking P  MSE (dB)  Held acquisition P
   ==========  =============  ==========  ========  ==================
      -0.5000        149,618     100,449    -13.60              -3,134
      -0.4375        122,929      87,880    -14.76               4,838
      -0.3750        106,659      76,799    -15.59              14,015
      -0.3125         96,854      69,148    -16.45              24,844
      -0.2500         85,626      60,384    -17.12              32,560
      -0.1875         72,896      50,674    -17.56              35,838
      -0.1250         58,188      39,901    -17.74              37,957
      -0.0625         41,394      28,112    -17.72              34,279
      +0.0000         23,422      15,825    -17.54              22,062
      +0.0625          5,262       3,476    -17.23               5,178
      +0.1250        -12,835      -8,842    -16.72             -12,739
      +0.1875        -30,589     -20,871    -15.93             -30,056
      +0.2500        -47,381     -32,000    -14.68             -43,915
      +0.3125        -62,052     -41,066    -12.70             -28,780
      +0.3750        -73,727     -46,462     -9.92             -10,115
      +0.4375        -81,587     -48,429     -6.72              -6,590
      +0.5000        -79,887     -47,236     -3.67              -3,206
   ==========  =============  ==========  ========  ==================

Optical profile at 20.7 dB:

.. table::

   ==========  =============  ==========  ========  ==================
   Phase (UI)  Acquisition P  Tracking P  MSE (dB)  Held acquisition P
   ==========  =============  ==========  ========  ==================
      -0.5000        148,659     105,850    -15.01              -6,103
      -0.4375        121,973      90,470    -16.46              10,407
      -0.3750        107,341      79,517    -17.53              16,054
      -0.3125         96,573      70,792    -18.60              25,245
      -0.2500         84,494      61,097    -19.42              35,077
      -0.1875         70,714      50,291    -19.89              37,845
      -0.1250         54,295      38,115    -20.01              39,571
      -0.0625         36,275      25,341    -19.96              33,060
      +0.0000         18,221      12,708    -19.84              17,909
      +0.0625            349         190    -19.61                 349
      +0.1250        -17,675     -12,462    -19.20             -17,706
      +0.1875        -35,858     -25,268    -18.50             -34,946
      +0.2500        -53,354     -37,719    -17.27             -48,062
      +0.3125        -68,663     -48,512    -15.11             -26,767
      +0.3750        -80,958     -55,949    -11.83             -12,273
      +0.4375        -90,671     -58,415     -7.96             -13,953
      +0.5000        -94,211     -56,377     -4.31              -6,143
   ==========  =============  ==========  ========  ==================

At the tracking zero the fit gives these receivers:

.. list-table::
   :header-rows: 1

   * - Profile
     - ``c[0]`` to ``c[6]``, the others 0
     - Levels
     - ``alpha``
     - Symbol error rate
   * - Testbench
     - 1, -3, 10, -27, 128, 0, 1
     - -45.1, -15.0, 15.0, 45.1
     - 13.6/64
     - 5.5e-5
   * - Long reach
     - 1, -5, 14, -33, 128, 0, -1
     - -43.4, -14.5, 14.5, 43.4
     - 16.2/64
     - 1.2e-3
   * - Optical
     - 1, -3, 10, -28, 128, 0, 1
     - -43.8, -16.8, 16.8, 43.8
     - 13.8/64
     - 6.5e-5

Zeros and detector gain
-----------------------

The zeros in steps from the pulse peak, with ``Kd`` in parentheses, from the
1/16 UI tables above and the located steps between them. The slip mean of
the acquisition form is given as a share of the drive of 6,144 at the reset
values, on the held receiver for the adapted state.

.. list-table::
   :header-rows: 1

   * - Profile
     - State
     - Form
     - Stable zeros (Kd)
     - Unstable zeros
     - Slip mean
   * - Testbench
     - cold
     - acquisition
     - +8.2 (-2,423), +44.9 (-613)
     - -59.4, +38.3
     - 2,033 (0.331)
   * -
     -
     - tracking
     - -39.0 (-855), +8.1 (-1,068), +48.4 (-1,135)
     - -60.0, -18.7, +30.2
     - 507
   * -
     - adapted
     - acquisition
     - +8.2 (-2,384)
     - none
     - 3,848 held (0.626), 25,077 refitted
   * -
     -
     - tracking
     - +8.1 (-1,621)
     - none
     - 1,304 held, 18,499 refitted
   * - Long reach
     - cold
     - acquisition
     - +10.6 (-1,651)
     - -56.6
     - 1,307 (0.213)
   * -
     -
     - tracking
     - -37.6 (-694), +10.3 (-680), +49.2 (-861)
     - -58.5, -15.1, +31.1
     - 67
   * -
     - adapted
     - acquisition
     - +10.3 (-2,265)
     - none
     - 4,765 held (0.776), 28,417 refitted
   * -
     -
     - tracking
     - +10.3 (-1,542)
     - none
     - 1,564 held, 20,936 refitted
   * - Optical
     - cold
     - acquisition
     - +8.2 (-2,119)
     - -59.8
     - 1,456 (0.237)
   * -
     -
     - tracking
     - -42.9 (-668), +8.0 (-1,103), +49.1 (-1,019)
     - -59.1, -19.9, +32.2
     - -102
   * -
     - adapted
     - acquisition
     - +8.2 (-2,239)
     - none
     - 3,482 held (0.567), 24,482 refitted
   * -
     -
     - tracking
     - +8.1 (-1,571)
     - none
     - 809 held, 18,503 refitted

On every profile and in both states the two forms read zero within 0.4 step
of each other, at +8.0 to +10.6 steps, where ``h(1) = h(-1)``. The adapted
receiver does not move the zero by more than 0.4 step from the cold state,
as expected of a detector on ``x``. The form change therefore moves the
phase by less than half a step at ``tau`` 0.

The acquisition form has one stable zero on every profile and in both
states, except on the testbench profile in the cold state. There a second
stable zero lies at +44.9 steps (0.351 UI), 36.7 steps after the main zero,
with 25 % of its slope (58 % without the floor of the normalization). A cold start from that phase is tested at the top
level (``test_top_cdr.py``). The tracking form has three stable zeros in the cold state, 38 to
51 steps apart. The loop never uses it in that state, because the form
change waits for the error count of the lock detector. In the adapted state the tracking form
has one stable zero on every profile.

The held ``Kd`` at the adapted zero is within 3 % of the refitted one
(-2,384, -2,235 and -2,235 for the acquisition form and -1,618, -1,496 and
-1,567 for the tracking form), so the taps do not take part in the loop
dynamics. The acquisition ``Kd`` is 1,651 to 2,423 on the cold state and
2,239 to 2,384 on the adapted state. The long-reach profile, whose closed eye
has the fewest outer transitions, gains the most when the eye opens. The
tracking ``Kd`` of the adapted state is 0.68 to 0.70 of the acquisition
``Kd`` there.

Lobes and the sweep drive
-------------------------

The sweep moves the integrator by ``sweep_step`` on every informative word,
and a loop that tracks cancels it with its integral term. The loop can
therefore hold the sweep only where the mean ``P`` per informative word
reaches the drive ``sweep_step * 2**acq_ki_shift``. A side lobe that reaches
the drive would hold the sweep at a phase far from the zero, where the eye
stays closed and lock never follows. The table gives the peaks of the
acquisition form per informative word, with their share of the reset drive
of 6,144 (``sweep_step`` 48, ``acq_ki_shift`` 7) in parentheses.

.. list-table::
   :header-rows: 1

   * - Profile
     - State
     - Downward, main lobe
     - Downward, side lobe
     - Upward, main lobe
     - Upward, side lobe
   * - Testbench
     - cold
     - +33,625 (5.47)
     - +1,532 (0.25)
     - -24,746 (4.03)
     - -9,250 (1.51)
   * -
     - adapted, held
     - +43,916 (7.15)
     - none
     - -51,771 (8.43)
     - none
   * - Long reach
     - cold
     - +20,389 (3.32)
     - none
     - -15,664 (2.55)
     - none
   * -
     - adapted, held
     - +37,957 (6.18)
     - none
     - -43,915 (7.15)
     - none
   * - Optical
     - cold
     - +27,263 (4.44)
     - none
     - -21,091 (3.43)
     - none
   * -
     - adapted, held
     - +39,571 (6.44)
     - none
     - -48,062 (7.82)
     - none

Only the testbench cold state has side lobes. The floor keeps its upward
side lobe at 0.37 of its own main lobe, against 0.86 without the floor. The
drive must suit all three profiles, though, and the long-reach main lobes of
the cold state are the weakest. No drive meets both rules on an upward sweep
of the cold state, because the testbench side lobe of -9,250 needs a drive
above 18,500 and the long-reach main lobe of -15,664 a drive below 15,664. A
floor of 2 makes this worse (-18,396 against -28,905, a ratio of 0.64
against 0.59), and a floor of 4 or more gives the cold state the same shape
at half the scale.

Every start begins with an upward sweep on the cold state, so the upward
columns of the cold state set the drive. At 6,144 the cold main lobes hold
the upward sweep by 2.55 (long reach) to 4.03 (testbench). The testbench
upward side lobe at +58 steps reaches -9,250, 1.51 times the drive, which
misses the rule that a side lobe stay below half the drive. On the
floating-point sweeps it can hold an upward sweep about 50 steps past the
zero, where the eye stays closed and lock never follows. None of the 40
testbench cold starts of the cycle-accurate model stopped there (see Start-up
budget in :doc:`spec`). The downward columns apply only after a turn at the
top or a loss of lock. There the cold main lobes hold 3.32 to 5.47 times the
drive, and the one downward side lobe (+1,532) stays at 0.25 of it.

The drive also sets the time of the start. With ``acq_ki_shift`` fixed by the
loop, the drive follows ``sweep_step``, and the sweep across the range takes
most of the start-up budget. At 48 per informative word alone the far end
would not leave a tenth of the budget, and it is the slip pull of a slipping
loop, which speeds the upward sweep, that brings it inside. On the cold
state the slip pull is 0.24 (long reach) to 0.35 (testbench) of the step,
which puts the upward sweep at 59 to 65 units per informative word, close to
the free upward passes of the cycle-accurate model. A larger step
holds the weak long-reach main lobe by less, and at 64 it missed a long-reach
near-end start on the cycle-accurate model. The figures are given in
Start-up budget of :doc:`spec`.

MSE against phase
-----------------

.. list-table::
   :header-rows: 1

   * - Profile
     - Tracking zero
     - MSE at the zero
     - Best phase
     - Best MSE
     - Loss
   * - Testbench
     - +8.1
     - -19.00 dB
     - -14
     - -19.41 dB
     - 0.42 dB
   * - Long reach
     - +10.3
     - -17.12 dB
     - -13
     - -17.75 dB
     - 0.63 dB
   * - Optical
     - +8.1
     - -19.61 dB
     - -16
     - -20.01 dB
     - 0.40 dB

The best phase lies 22 to 24 steps (0.17 to 0.19 UI) before the zero of
the detector on all three profiles. The MSE stays within 0.25 dB of the best
from -24 to 0 steps and rises steeply beyond +0.25 UI. The testbench and
optical profiles are within 0.5 dB at the zero, and the long-reach profile
misses that by 0.13 dB at ``tau`` 0. On that profile you can program a
``tau`` of -4, which moves the tracking zero to +5.7 steps, where the MSE is
0.43 dB above the best (see below).

Offset of the tracking zero
---------------------------

The offset term adds ``tau/64`` times ``x[i]*A[i]`` over the transitions of
the tracking form. With uniform levels it moves the zero to
``h(-1) - h(1) = (tau/64)*(h(0) - h(1)/3)``. The ``h(1)`` part is there
because the term is counted only on transitions, where the mean product of
the previous and the present symbol is -1/3 of the mean square of the
present one. With the first postcursor at 0.27 to
0.37 of ``h(0)`` this is 9 % to 12 % less than ``(tau/64)*h(0)``, and
non-uniform levels change the coefficient again, so take the move from the
sweeps. On the adapted state the zero moves later by 1.154 steps per unit of ``tau``
on the testbench profile, 1.130 on the long-reach profile and 1.155 on the
optical profile, from the slope of the offset term at the zero over ``Kd``.
The acquisition form has no offset term, so at the form change the phase
moves by the zero distance of the table above (under 0.1 step on the adapted
state) plus about 1.15 steps per unit of ``tau``. A ``tau`` of 4 moves it by
about 4.6 steps, and ``|tau|`` must stay at 5 or less to keep the move within
the 6 steps that ``pi_code`` moves in one cycle. On the long-reach profile a
``tau`` of -4 moves the tracking zero 4.6 steps earlier, to +5.7, where the
MSE is 0.43 dB above the best, and a ``tau`` of -3 moves it to +6.9 with
0.48 dB (``python3 -m model.cdr_sweep --profiles "long reach" --states
adapted --tau -4``).

Loop gains and margins
----------------------

The linearized loop (``python3 -m model.cdr_linear``) takes the whole delay
from a sample to the sample that it moves: 16 cycles in the block from
``adc_data`` to ``pi_code`` and 2 in the interpolator and ADC model of the
testbench. ``test_top_loop_model.py`` compares it with the integer loop of
the model. At the reset values the tracking form has a proportional factor
of 1 (``kp_gain`` 0, ``kp_shift`` 0) and an integral factor of 2^-8
(``ki_shift`` 8). The acquisition form has a proportional factor of 1
(``acq_kp_gain`` 0, ``acq_kp_shift`` 0) and an integral factor of 2^-7
(``acq_ki_shift`` 7). The normalized detector gain is large enough that no
left shift of the proportional term is needed. The architecture asks 45
degrees of phase margin of the tracking loop only.

.. list-table::
   :header-rows: 1

   * - Form and state
     - Kd
     - Crossover
     - Phase margin
     - Gain margin
     - Peaking
   * - Tracking, adapted
     - 1,496 to 1,621
     - 1.36 to 1.47 MHz
     - 56.0 to 57.2 degrees
     - 11.0 to 11.7 dB
     - 1.26 to 1.30 dB
   * - Acquisition, adapted
     - 2,235 to 2,384
     - 2.05 to 2.17 MHz
     - 40.9 to 42.4 degrees
     - 7.3 to 7.9 dB
     - 2.82 to 3.14 dB
   * - Acquisition, cold
     - 1,651 to 2,423
     - 1.54 to 2.21 MHz
     - 40.5 to 47.1 degrees
     - 7.2 to 10.5 dB
     - 2.53 to 3.25 dB

The ranges cover the refitted and the held ``Kd`` of the three profiles. With a
proportional factor of 1 the acquisition margin falls as ``Kd`` rises, so the
lowest belongs to the testbench cold state (``Kd`` 2,423). At a ``Kd`` of
2,900 the acquisition form still has 35.2 degrees and 5.6 dB.

The reset values were chosen as follows:

* A proportional factor of 2 in the tracking form would leave 38 to 40
  degrees, and ``ki_shift`` of 7 and 6 gives 47 and 33 degrees.
* The acquisition form takes a proportional factor of 1 and
  ``acq_ki_shift`` 7, because these capture the most cold starts on the
  cycle-accurate model. The larger proportional term pulls the phase onto
  the main lobe twice as fast, and the smaller integral shift halves the
  drive of a given ``sweep_step``. A factor of 1/2 with ``acq_ki_shift`` 8
  would hold 46.9 to 48.5 degrees, and a factor of 1/2 with
  ``acq_ki_shift`` 7 only 30 to 32 degrees.
* ``sweep_step`` 48 at ``acq_ki_shift`` 7 gives a drive of 6,144. The cold
  slip mean is 0.21 to 0.33 of it, and it speeds the upward sweep of the
  first pass.
* The largest proportional term is 0.25 step per cycle on the cold state and
  0.40 on the held adapted state, so with ``freq`` at ``freq_limit`` (4.125
  steps per cycle) the 6-step clamp does not act.

The jitter transfer of the linearized tracking loop at the reset values,
from the phase of the channel to ``pi_code``:

.. list-table::
   :header-rows: 1

   * - Kd
     - 0.25 MHz
     - 0.5 MHz
     - 1 MHz
     - 2 MHz
     - 4 MHz
     - Peaking
   * - 1,542
     - +0.85 dB
     - +1.26 dB
     - +1.01 dB
     - -0.78 dB
     - -5.90 dB
     - 1.28 dB
   * - 1,621
     - +0.81 dB
     - +1.22 dB
     - +1.08 dB
     - -0.38 dB
     - -5.26 dB
     - 1.26 dB
   * - 1,180
     - +1.10 dB
     - +1.47 dB
     - +0.32 dB
     - -3.20 dB
     - -9.11 dB
     - 1.48 dB

The last row is the gain that ``cdr_linear.detector_gain`` finds at 23 dB
with the designed taps and the default levels on the testbench profile. The
top-level jitter-transfer test forms its prediction from the gain that it
measures in the same way.

Capture against the slip
------------------------

A capture run judges the share of the sweep that the integral term cancels,
which is the sum of the integral term, signed against the sweep, over
``sweep_step`` times the informative words of the run. A run captures when
this share is above ``capture_frac/16``. A loop that holds the sweep cancels
a share of 1 on average, and a run falls short of 1 only by the movement of
the integrator over it. A loop that slips cancels its slip pull, which is
positive on every profile, so it pulls against a downward sweep and with an
upward one. On a downward sweep toward the channel, beyond the beat at which
the averaged drive of the loop reverses, the pull is larger still. The
capture rule therefore has two parts:

* ``capture_frac`` resets to 15, so a run captures above a share of 0.9375.
* The adapted receiver is never swept downward. A loss of lock resumes the
  sweep upward from the present frequency, where the slip pull adds to the
  sweep, so a loop that still tracks recaptures on its adapted banks. A turn
  of the sweep to downward requests a bank restore, and the window after any
  restore request never counts toward capture, because the restore marker
  takes up to about 72 cycles to reach every consumer.

The rule holds only while the committed banks hold the reset values. If you
commit adapted taps, a downward pass runs on them, and the adapted figures
below apply to it.

The margins of the rule are checked by ``test_cdr_sweep.py`` on the loop
model described below. ``test_slip_mean`` takes the downward passes, in which
the slip pull works against the sweep, and checks the mean plus four
standard deviations of the slipping runs against 0.9375. On the adapted
state the first window runs on the held adapted receiver and the rest on
the cold one, which is harder than the rule, because the rule leaves the
window after the restore request out of every capture run. ``test_capture_share_tracking``
checks that the mean of the tracking runs, with jitter and at the limit,
less one standard deviation clears 0.9375, and that fewer than a quarter of
them fall short.

.. list-table::
   :header-rows: 1

   * - Profile
     - State
     - Slip, mean + 4 std
     - Slip margin
     - Tracking, mean - std
     - Tracking runs short
   * - Testbench
     - cold
     - 0.812
     - 0.126
     - 0.956
     - 7.2 %
   * -
     - adapted, restored
     - 0.858
     - 0.079
     - 0.959
     - 5.8 %
   * - Long reach
     - cold
     - 0.626
     - 0.312
     - 0.951
     - 10.7 %
   * -
     - adapted, restored
     - 0.669
     - 0.268
     - 0.956
     - 7.7 %
   * - Optical
     - cold
     - 0.765
     - 0.172
     - 0.957
     - 6.8 %
   * -
     - adapted, restored
     - 0.771
     - 0.167
     - 0.960
     - 5.6 %

A tracking run that falls short delays the capture by one run, while a false
capture costs ``capture_timeout`` windows, so the rule keeps its margin on
the slipping side.

Capture runs on a loop model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shares were measured on a loop model, not on the cycle-accurate model
(``python3 -m model.cdr_sweep --capture``, the first part of its output).
The model takes the acquisition ``P`` and the outer count of one word per
cycle from a table of every word of a 2^18-symbol record at every
interpolator step, built with the detector of the sweeps and the integer
normalization of the block. It runs the integer loop filter of the
acquisition form with the sweep, at the reset values and 144 lanes, with the
whole loop delay of 18 cycles. The cold state is the receiver of the sweeps.
The adapted state is the receiver fitted at the acquisition zero, rounded to
the register grids and held over the phase. A run slips when its phase moves
by one UI or more (a beat of 18 ppm or more) and tracks when it moves by less
than a quarter UI. The slipping runs come from sweeps past a channel 100 ppm
beyond either end of the range and from sweeps onto a channel at -100, 0 and
+100 ppm. The tracking runs hold the sweep at -100 and +100 ppm in both
directions, and at an offset equal to a frequency limit of 200 ppm (on the
downward pass after the turn at the top, and on the upward pass from the
preset), each with and without 0.04 UI of sinusoidal jitter at 1 MHz. Every
alignment of three windows without a turn counts as a run.

.. list-table:: Shares of runs of three windows, and of one window
   :header-rows: 1

   * - Profile
     - State
     - Downward slip, mean and std
     - Downward slip, worst
     - Upward slip, worst
     - Tracking, std
     - Tracking, lowest
     - One window, downward slip std and worst
   * - Testbench
     - cold
     - 0.374, 0.118
     - 0.904
     - 0.039
     - 0.030 to 0.044
     - 0.865
     - 0.229, 2.06
   * -
     - adapted, held
     - 0.792, 0.270
     - 1.546
     - 0.056
     - 0.026 to 0.040
     - 0.878
     - 0.387, 2.45
   * - Long reach
     - cold
     - 0.239, 0.093
     - 0.561
     - 0.109
     - 0.031 to 0.046
     - 0.858
     - 0.188, 1.41
   * -
     - adapted, held
     - 0.487, 0.288
     - 1.316
     - 0.448
     - 0.030 to 0.044
     - 0.866
     - 0.399, 1.67
   * - Optical
     - cold
     - 0.282, 0.108
     - 0.631
     - 0.035
     - 0.027 to 0.043
     - 0.883
     - 0.213, 1.98
   * -
     - adapted, held
     - 0.656, 0.288
     - 1.375
     - 0.315
     - 0.025 to 0.040
     - 0.882
     - 0.380, 2.16

Every tracking case has a mean share of 1.000. The slipping runs hold 2,655
to 3,630 downward and 1,011 to 1,684 upward runs per profile and state, and
the tracking runs 750 to 1,488 per case.

On the cold state the worst downward slip stays below 0.9375 by 0.034
(testbench), 0.377 (long reach) and 0.307 (optical), and its mean plus four
standard deviations by 0.09, 0.33 and 0.22. The worst runs come from
downward passes toward a channel 50 to 100 ppm below, where the averaged
drive of the loop already pushes away from the channel. An upward slip never comes near the capture share. On the held adapted
receiver a downward slip reaches 1.3 to 1.5, so no ``capture_frac`` can
separate it from a loop that tracks. That receiver must not be swept downward, which
is why a turn to downward restores the banks. Upward, its worst run reaches
0.056 (testbench), 0.448 (long reach) and 0.315 (optical), far below the
capture share.

A loop that tracks clears 0.9375 by 0.0625 on average, which is 1.4 to 2.5
standard deviations of its runs. Single runs can fall short (the lowest lie
at 0.86 to 0.88), but the loop keeps holding the sweep and captures in a
later run. The jitter adds little at 1 MHz, because three windows (384
cycles, 1.04 us) span about one period of it. At other jitter frequencies a
run of a loop that tracks spreads further and captures can come later. The
script measures 1 MHz only.

One window alone spreads far more than a run, with a standard deviation of
0.19 to 0.40 for a slip and up to 0.68 for a loop that tracks with jitter, so
a ``lock_count`` of 1 separates neither loop at any ``capture_frac``. At 16
lanes a word holds fewer outer pairs and a window spreads further still,
which is why ``exact_turn_mid_window`` captures outside the sweep range with
``lock_count`` 1.

First captures of whole passes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop model also runs whole passes with the capture rule, up from the
bottom and down from the top onto channels at -200, -100, 0, +100 and
+200 ppm, from 16 phases, with and without the jitter, and the two limit
cases (``python3 -m model.cdr_sweep --capture --outcome-seeds 16``, 300
seconds with two processes). After a capture the sweep stops, and the
capture is true when the phase moves by less than a quarter UI over the last
8 of the 24 windows that follow. The restored state runs its first window on
the held adapted receiver and the rest on the cold one, from cycle 144, which
is harder than a turn to downward under the rule, after which the window
holding the restore never counts. The table gives the false captures of the
160 downward passes of each profile and state:

.. list-table::
   :header-rows: 1

   * - Profile
     - State
     - ``capture_frac`` 12
     - 13
     - 14
     - 15
   * - Testbench
     - cold
     - 24
     - 7
     - 4
     - 1
   * -
     - adapted, held
     - 128
     - 128
     - 128
     - 128
   * -
     - restored
     - 42
     - 20
     - 10
     - 3
   * - Long reach
     - cold
     - 0
     - 0
     - 0
     - 0
   * -
     - adapted, held
     - 116
     - 111
     - 106
     - 95
   * -
     - restored
     - 4
     - 1
     - 0
     - 0
   * - Optical
     - cold
     - 1
     - 0
     - 0
     - 0
   * -
     - adapted, held
     - 128
     - 128
     - 127
     - 123
   * -
     - restored
     - 9
     - 5
     - 1
     - 0

No upward pass captured falsely in any state, and every capture of the limit
cases is true. The passes that miss capture are the same at every
``capture_frac`` but two (a long-reach cold limit case and a long-reach
upward pass, each one more at 15). Against ``capture_frac`` 12, a value of 15
delays a true capture by 128 cycles on average and by 384 cycles (one run)
at the 95th percentile. Two of 4,078 captures came more than three runs
later, one of them a long-reach cold upward pass at -100 ppm that missed the
channel at 15 and captured on the way down, 7,296 cycles later.

At 15 the testbench receiver still captures falsely on 1 of 160 cold and 3
of 160 restored downward passes. The restored passes add the first capture
run after the restore, which still holds the window on the adapted receiver.
Leaving that window out brings them to 1 of 160 (the state ``cleared`` of the
script), and the rule does so. A false capture is dropped by the capture
timeout and restores the banks.

A loss of lock resumes the sweep upward on the adapted banks, so a loop that
still tracks recaptures without adapting again. The offset step from +200 to
-200 ppm at 144 lanes (``test_top_cdr.py`` ``offset_step``) relocks on the
upward pass over the held adapted receiver.

Lock detector settings
----------------------

``NE`` at ``lock_e_thr`` 12, per 128-cycle window of 144 lanes, separates a
loop that tracks from one that slips:

.. list-table::
   :header-rows: 1

   * - State
     - NE per window
   * - Adapted, at the tracking zero
     - 10 (optical), 27 (testbench), 137 (long reach)
   * - Adapted, held, within 10 steps of the zero
     - 70 to 433
   * - Adapted, held and slipping over one UI
     - 2,467 to 2,639
   * - Cold, at the zero
     - 3,549 to 4,087

``lock_e_max`` resets to 512. On the cycle-accurate model with the AGC
settled, a slipping loop counted 1,098 to 2,229 errors per window and a locked
loop at most 4, so 512 leaves a factor of 2.1 against a slip. At 1,024 one
long-reach cold start at 0 ppm locked at a poor sampling point with 706 to 907
errors per window, which 512 refuses. The 80 cold starts of the start-up
budget lock at the same 77 starts with either value, and at 512 the form
change comes one window later on about half of them.

Running the sweeps
------------------

The figures on this page come from the sweep script and the linearized loop.
You can run both from ``dv/``:

.. code-block:: text

   python3 -m model.cdr_sweep --json sweep.json
   python3 -m model.cdr_linear --tracking 1496 1542 1571 1618 1621 --acquisition 1651 2119 2235 2265 2384 2423 2900

The sweep script checks the BER at each error-rate SNR, then prints the
1/16 UI tables, the zeros, slopes and slip means of both forms, the lobes in
both sweep directions, the MSE against phase, the held receiver and the
acceptance checks of every profile in both states, and last the time of a
cold sweep across the range on each profile. Its time with the pull takes
the pull against the sweep, which holds for a downward sweep only. For the
upward sweep of a cold start, add the pull to the step instead. It took 98 seconds with two
worker processes (``--jobs``, default 2) and one thread each
(``OMP_NUM_THREADS=1``). ``--symbols`` sets the symbols per phase (default
2^20), and ``--norm-msb-min`` replaces the floor of the normalization (the
comparison with a floor of 2 above used ``--states cold --norm-msb-min 2``).
The linearized loop takes the reset values of the register model, and you
can replace one with ``--set`` (for example ``--set cdr_ki_shift=7``).

The capture runs and the passes of Capture against the slip come from the
loop model of the sweep script:

.. code-block:: text

   python3 -m model.cdr_sweep --capture

It prints the shares of the slipping and tracking runs of every profile and
state, per run and per window, and then the true, false and missed captures
of the passes for ``capture_frac`` 12 to 15. ``--outcome-seeds`` sets the
phases of every pass (default 8).

``dv/tests/test_cdr_sweep.py`` checks the CTLE rule and amplitudes, the
long-reach ``alpha`` and the BER at each error-rate SNR. On the sweeps it
checks one stable zero per form and state, the two zeros within 6 steps, the
zero of the adapted state within 6 steps of the cold-state zero, the reach
of the acquisition form against the drive, the side lobes against half the
drive, the adapted MSE at the tracking zero and the phase margins at the
register reset values. On the loop model it checks the margins of the
capture rule (see Capture against the slip), and it checks that the register
model resets ``capture_frac`` and ``relock_timeout`` to the values of the
rule. It sweeps the cold state with 2^20 symbols per phase, because its
long-reach lobes lie within 5 % of the drive, and the adapted state with
2^17, which agrees with 2^20 within 0.1 step in the zeros, 1 % in ``Kd`` and
0.02 dB in the MSE. At the reset values (``sweep_step`` 48, ``acq_kp_shift``
0, ``acq_ki_shift`` 7) it took 97 seconds together with
``test_model_selfcheck.py`` (``pytest -n 2``), with 87 cases passing and 13
expected failures:

* the second acquisition zero of the testbench cold state,
* the three tracking zeros of the cold state on each profile,
* the upward side lobe of the testbench cold state (1.51 times the drive),
* the reset values of ``capture_frac`` and ``relock_timeout``, still 12 and
  96 against the 15 and 1 of the capture rule,
* the acquisition phase margin of the cold testbench and optical states and
  of the three adapted states (40.5 to 43.5 degrees),
* the long-reach adapted MSE at the tracking zero (0.63 dB above the best
  phase at ``tau`` 0).

Phase wander over a long run
----------------------------

``long_run_loops`` in ``test_top_adapt.py`` starts cold at +150 ppm from
0.81 UI, with a DC offset of 1.5 LSB in the channel and the baseline loop
on. After lock it runs two million UI with every loop adapting. The phase
error is the position of the first sample of every word against its
transmitted symbol, in steps. The case requires an RMS of 2 steps or less
about the mean of the first 2,048 cycles after lock, and it reports the mean
of every block of 2,048 cycles against that start.

The channel model scales the interpolator phase by ``1 + epsilon``, with
``epsilon`` the frequency offset. A reference phase that falls by
``128*epsilon`` steps per UI therefore drifts away from a sampling point
that holds its symbol, by ``128*epsilon**2`` steps per UI. At 150 ppm that is
4.1e-4 steps per cycle, or 5.7 steps over the run. The case took that
reference (``Channel.ideal_phase_steps``) before, and measured an RMS of
3.01 steps on ``MLSE_EN`` = 1 and 3.02 steps on ``MLSE_EN`` = 0, with block
means that rise by 0.85 step per block, as the drift predicts. It now
takes the transmitter time of every sample from the channel model.
``Channel.ideal_phase_steps`` now divides the offset and jitter terms by
``1 + epsilon``, so the other lock cases, which take it, no longer carry the
drift either (0.44 step RMS over a window of 2,048 cycles at 200 ppm).

To find a loop that moves the detector zero or the sampling phase, you can
freeze one loop right after lock. ``JW_LONG_RUN_FREEZE`` names the loops,
separated by commas. The case polls ``cdr_lock`` every 64 cycles and sets
the freeze fields as soon as it sees lock, 12 cycles after it in the runs
below:

.. list-table::
   :header-rows: 1

   * - ``JW_LONG_RUN_FREEZE``
     - Fields set
   * - ``levels``
     - ``LEVEL_CTRL`` level_freeze and alpha_freeze
   * - ``taps``
     - ``ADAPT_FREEZE`` bits 23:0
   * - ``baseline``
     - ``BL_CTRL`` bl_freeze
   * - ``agc``
     - ``AGC_CTRL`` agc_freeze

The ADC-front estimators are off in this case (``EST_CTRL`` at reset), so
it has no setting for them. Every run below locks 3,256 cycles (468,864 UI)
after the first valid word on ``MLSE_EN`` = 1 and 3,000 cycles (432,000 UI)
on ``MLSE_EN`` = 0. The RMS is given with both references. The block means are
those against the transmitter time.

.. list-table::
   :header-rows: 1

   * - Build
     - Frozen after lock
     - RMS, ramp reference
     - RMS, transmitter time
     - Block means
   * - ``MLSE_EN`` = 1
     - none
     - 3.01
     - 0.34
     - 0.0 0.0 0.0 0.0 0.0 0.0
   * - ``MLSE_EN`` = 1
     - levels and ``alpha``
     - 3.01
     - 0.34
     - 0.0 0.0 0.0 0.0 0.0 0.0
   * - ``MLSE_EN`` = 1
     - FFE taps
     - 3.01
     - 0.34
     - 0.0 0.0 0.0 0.0 0.0 0.0
   * - ``MLSE_EN`` = 1
     - baseline
     - 3.00
     - 0.34
     - 0.0 0.0 0.0 0.0 0.0 0.0
   * - ``MLSE_EN`` = 1
     - AGC
     - 3.01
     - 0.35
     - 0.0 0.0 0.0 0.0 0.0 0.0
   * - ``MLSE_EN`` = 0
     - none
     - 3.02
     - 0.34
     - 0.0 0.0 0.0 0.0 0.0 0.1

Every block mean against the ramp reference was 0.0, 0.8 or 0.9, 1.7, 2.6,
3.4 and 4.2 or 4.3 steps. The frozen loop changes neither figure, so no loop
moves the phase. With the baseline frozen the case fails its baseline check
only. The loop froze at 0, before it reached the 3 half-LSB of the channel
offset, and the phase held with that offset left in ``x``.

The case also logs the loop state at every snapshot, about every 1,100
cycles. The mean ``P`` of each interval comes from the integrator, which
adds ``P`` shifted right by ``ki_shift`` (8) on every informative word in
the tracking form, so 256 times its movement per cycle is the mean ``P`` to
within the rounding. On ``MLSE_EN`` = 1 with nothing frozen:

.. list-table::
   :header-rows: 1

   * - Cycles after lock
     - Phase error, ramp reference
     - Phase error, transmitter time
     - ``CDR_FREQ``
     - Mean ``P``
     - ``c[3]``, ``c[5]``, ``alpha``
   * - 1,102
     - 0.00
     - 0.00
     - -181,128
     - (first)
     - -27, 0, 13
   * - 4,396
     - +1.41
     - +0.05
     - -181,173
     - -4
     - -28, 0, 14
   * - 8,788
     - +3.18
     - 0.00
     - -181,155
     - 0
     - -27, 0, 14
   * - 13,966
     - +5.30
     - -0.03
     - -181,153
     - -10
     - -28, 0, 14

The phase errors are the means over the 1,024 cycles before each snapshot,
against the first one. Over the whole run ``CDR_FREQ`` stays within 150 of
-181,150 (2.764 steps per cycle), the mean ``P`` within 45 of zero against a
detector gain of about 1,500 per step, ``c[3]`` between -28 and -27 and
``alpha`` between 13/64 and 14/64. With the levels and ``alpha`` frozen,
``c[5]`` adapts to -3 or -4, and the phase does not move either.

You can run one case from the repository root, for example:

.. code-block:: text

   JW_LONG_RUN_FREEZE=taps python3 -m pytest -s -v dv/tests/test_top_adapt.py -k mlse-long_run_loops

Each run took about 40 seconds.

RMS phase error under jitter
----------------------------

Sinusoidal jitter of amplitude ``A`` UI is ``128 * A / sqrt(2)`` steps RMS
at the channel, 3.62 steps at 0.04 UI and 1.81 steps at 0.02 UI. The loop
follows it with the error transfer ``1 / (1 + L)`` from the channel phase to
the sampling phase, where ``L`` is the open loop of the linearized tracking
form with its whole delay of 18 cycles (``model.cdr_linear``). The predicted
RMS phase error adds the tracking error, ``|1 / (1 + L)|`` times the input
RMS, and the loop noise in power. The loop noise is measured by the case
itself. After the RMS with jitter, the case switches the jitter off at a
zero crossing, waits 1,024 cycles and takes the RMS over the next 2,048
cycles.

The detector gain is the tracking ``Kd`` of the adapted testbench state at
23 dB, the SNR of the cases. It is 1,626 at 2^17 symbols per phase, and
1,628 on the held receiver. You can compute it from ``dv/``:

.. code-block:: text

   python3 -c "from model import cdr_sweep as s; print(s.sweep_case(s.PROFILES[0], 'adapted', 1 << 17, snr_db=23.0)['forms']['tracking']['kd'])"

At the reset gains the crossover is then at 1.47 MHz, and at 1 MHz the error
transfer is 0.760 (-2.4 dB), so the loop removes only a quarter of the
jitter there. The tracking error alone is 2.75 steps at 0.04 UI, which is
above the 2 steps of the requirements whatever the noise. At 1 MHz the
amplitude must stay below about 0.028 UI to meet 2 steps with the measured
noise, and 0.04 UI meets it only below about 0.7 MHz.

The table gives the cases of ``test_top_cdr.py`` on the ``MLSE_EN`` = 0
build at 144 lanes. The 0.02 UI cases log the RMS, the loop noise and the
prediction, which they form with ``jitter_error_gain`` from the linearized
loop:

.. code-block:: text

   python -m pytest -rA dv/tests/test_top_cdr.py -k "dfe-form_change_jitter_small or dfe-limit_with_jitter_small"

The 0.04 UI cases take the loop noise of their 0.02 UI companions, which
have the same setup. ``limit_cold_start`` takes the RMS of its own run
without jitter as the loop noise. The 0.04 UI figures come from the same
command with ``--runxfail`` and ``-k "dfe-form_change_jitter or
dfe-limit_with_jitter or dfe-limit_cold_start"``.

.. list-table::
   :header-rows: 1

   * - Case
     - Jitter
     - Tracking error
     - Loop noise
     - Predicted
     - Measured
   * - ``form_change_jitter``
     - 0.04 UI
     - 2.75
     - 0.46
     - 2.79
     - 3.07
   * - ``form_change_jitter_small``
     - 0.02 UI
     - 1.38
     - 0.46
     - 1.45
     - 1.55
   * - ``limit_with_jitter``
     - 0.04 UI
     - 2.75
     - 0.52
     - 2.80
     - 2.84
   * - ``limit_with_jitter_small``
     - 0.02 UI
     - 1.38
     - 0.52
     - 1.47
     - 1.43
   * - ``limit_cold_start``
     - 0.04 UI
     - 2.75
     - 0.53
     - 2.80
     - 2.73

All figures are in steps RMS. The 0.02 UI companions check the RMS against
2 steps and against the prediction within 0.5 step. The 0.04 UI cases stay
expected failures, because their prediction is above 2 steps. Their measured
RMS lies between 0.07 step below and 0.28 step above the prediction, and the
cause of the difference was not traced. The measured column is the last run,
with the registered limit flag and the ideal phase of the channel model
divided by ``1 + epsilon``, and the expected-failure reasons of the cases
give an earlier run. All three 0.04 UI cases lock and hold
lock, the two at the limit with ``FREQ_LIMIT`` set.
