CDR detector and frequency acquisition
======================================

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

Beside ``P`` the detector forms the cursor sum ``Q``, the sum of
``x[i]*A[i]`` over the same transitions. ``Q`` follows the main cursor of the
pulse at the ADC. It peaks near the zero of ``P`` and falls on both sides,
so while the loop slips the pair (``P``, ``Q``) runs once round a closed
curve per UI, in the direction set by the sign of the frequency error. The
frequency detector of ``jw_cdr`` measures that rotation (see Frequency
detector below).

Each form's sums over a word are normalized by its count of contributing
transitions, a shift by the position of the count's leading one, so ``P`` is
64 times the mean term per transition, times 1 to 2, and ``Q`` has the same
shift. The shift is never less than ``CDR_NORM_MSB_MIN`` (3), so a word with
fewer than 8 transitions is scaled as if it had 8. Without that floor the one
to three outer transitions of a word near the middle of a closed eye would be
scaled by 32 or 64 and would outweigh the main lobe. On the cold state a word
holds 0.3 to 7.6 outer transitions, so there ``P`` is 8 times the sum on
almost every word. On an open eye the normalization sets the gain.

A pair counts in neither form when either of its lanes carries a saturation
mark, that is when its sample or a neighbour was at full scale (see Saturated
lanes in :doc:`spec`). At the AGC target of 32 half-LSB the ADC clips 4 % to
13 % of the samples, depending on the phase and the profile, and most of them
on the outer levels. At the zero the marks remove 21 % to 31 % of the outer
pairs of the cold state, and a larger share of the largest terms. Against a
sweep that counts every pair they lower the acquisition ``Kd`` of the cold
state by 21 % to 34 % and the tracking ``Kd`` of the adapted state by 10 %
to 18 %. Every figure on this page leaves the marked pairs out.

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
floor, and a pair with a marked lane does not count. A word is informative in
the acquisition form when it has at least one outer transition.

A zero is a sign change between two points of the 1/16 UI table, located
again at every step inside that interval. Its slope, a straight-line fit over
the 8 steps around it in ``P`` per step per word, is the detector gain
``Kd``. A zero is stable where the slope is negative. The slip mean is the
mean of the 16 table points from -0.5 to +0.4375 UI, which is what a loop
that slips at a constant rate sees. The MSE is the mean square of ``y`` less
its target, taken from the transmitted symbols, over the mean square of the
levels, so that a change of the eye gain with the phase does not count.

The sweeps are judged by four rules:

* Every form has exactly one stable zero in every state.
* The zeros of the two forms lie within 6 steps of each other, the most that
  ``pi_code`` moves in one cycle.
* The zero of the adapted state lies within 6 steps of the cold-state zero.
* The adapted MSE at the tracking zero is within 0.5 dB of the best phase.

Cold state
----------

On the cold state the eye is closed, and 13 % to 20 % of the decisions are
wrong at the zero. The acquisition form counts 0.3 to 7.6 outer transitions
per word, and 0.22 to 1.00 of the words are informative.

Testbench profile at 20.1 dB:

.. table::

   ==========  =============  =====  ===========  ==========  ===========
   Phase (UI)  Acquisition P  Outer  Informative  Tracking P  Transitions
   ==========  =============  =====  ===========  ==========  ===========
      -0.5000         -2,433    0.7        0.482      -4,197         57.6
      -0.4375          2,455    0.7        0.492       4,008         59.8
      -0.3750          4,945    1.3        0.735       3,980         61.1
      -0.3125          4,271    2.0        0.865       1,264         62.0
      -0.2500            829    2.3        0.900      -3,958         63.5
      -0.1875            127    2.5        0.906      -5,074         67.2
      -0.1250         10,690    3.6        0.971       3,445         74.4
      -0.0625         21,510    6.2        0.998       9,703         82.2
      +0.0000         14,290    7.6        1.000       6,829         85.8
      +0.0625           -656    7.3        1.000         -66         84.9
      +0.1250        -12,692    5.8        0.996      -5,195         80.4
      +0.1875        -12,495    3.4        0.963      -3,681         73.6
      +0.2500         -1,021    1.7        0.808       4,271         67.1
      +0.3125          1,279    1.9        0.849       5,455         61.8
      +0.3750         -2,546    2.0        0.856      -1,678         58.7
      +0.4375         -4,983    1.4        0.753      -8,113         57.3
      +0.5000         -2,542    0.7        0.496      -4,150         57.8
   ==========  =============  =====  ===========  ==========  ===========

Long-reach profile at 18.8 dB:

.. table::

   ==========  =============  =====  ===========  ==========  ===========
   Phase (UI)  Acquisition P  Outer  Informative  Tracking P  Transitions
   ==========  =============  =====  ===========  ==========  ===========
      -0.5000         -1,832    0.5        0.414      -3,375         56.6
      -0.4375            725    0.4        0.337       2,286         58.8
      -0.3750          2,633    0.8        0.549       2,682         60.3
      -0.3125          3,008    1.3        0.731         439         61.4
      -0.2500          1,559    1.7        0.817      -3,062         63.1
      -0.1875            194    1.8        0.828      -4,579         66.2
      -0.1250          3,751    2.1        0.871        -551         71.1
      -0.0625         10,500    3.4        0.965       4,363         75.9
      +0.0000          9,605    4.6        0.990       4,438         78.2
      +0.0625          1,495    4.7        0.991         837         77.5
      +0.1250         -6,328    3.9        0.974      -2,369         74.5
      +0.1875         -7,819    2.4        0.905      -1,791         70.4
      +0.2500         -1,951    1.3        0.722       2,631         66.0
      +0.3125            959    1.4        0.747       3,976         61.3
      +0.3750         -1,050    1.5        0.770        -718         57.6
      +0.4375         -2,807    1.1        0.659      -5,637         55.8
      +0.5000         -1,836    0.5        0.417      -3,273         56.8
   ==========  =============  =====  ===========  ==========  ===========

Optical profile at 20.7 dB:

.. table::

   ==========  =============  =====  ===========  ==========  ===========
   Phase (UI)  Acquisition P  Outer  Informative  Tracking P  Transitions
   ==========  =============  =====  ===========  ==========  ===========
      -0.5000         -1,185    0.3        0.221      -5,520         57.8
      -0.4375          1,346    0.4        0.308         588         59.7
      -0.3750          3,665    1.0        0.650         534         61.4
      -0.3125          4,737    1.8        0.833      -1,296         62.8
      -0.2500          2,760    2.3        0.900      -4,639         64.9
      -0.1875            555    2.7        0.928      -3,491         70.2
      -0.1250          8,952    3.7        0.971       4,993         79.2
      -0.0625         19,736    5.8        0.996      11,019         86.8
      +0.0000         13,041    6.9        0.999       7,432         89.7
      +0.0625           -416    6.6        0.999         -80         88.6
      +0.1250        -11,372    5.3        0.993      -6,034         84.2
      +0.1875        -11,726    3.3        0.960      -5,393         77.1
      +0.2500         -1,223    2.0        0.856       1,694         69.0
      +0.3125           -318    2.0        0.859       4,762         62.3
      +0.3750         -3,757    1.7        0.814        -979         59.1
      +0.4375         -4,028    0.9        0.611      -7,464         57.7
      +0.5000         -1,250    0.3        0.232      -5,462         57.8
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
      -0.5000         87,904      72,296    -14.54              -3,540
      -0.4375         76,719      61,609    -15.80               3,417
      -0.3750         67,832      54,155    -16.79               7,499
      -0.3125         61,301      48,187    -17.83              11,909
      -0.2500         54,957      41,424    -18.66              18,855
      -0.1875         50,494      34,496    -19.19              26,532
      -0.1250         46,193      28,058    -19.40              34,966
      -0.0625         34,802      20,891    -19.38              32,459
      +0.0000         17,633      10,805    -19.24              17,384
      +0.0625         -1,079        -375    -19.00              -1,079
      +0.1250        -19,804     -11,270    -18.57             -19,920
      +0.1875        -36,365     -20,561    -17.86             -35,237
      +0.2500        -45,909     -27,813    -16.66             -30,721
      +0.3125        -49,976     -34,224    -14.60              -8,277
      +0.3750        -54,951     -38,610    -11.49              -2,894
      +0.4375        -62,892     -39,987     -7.76              -6,130
      +0.5000        -66,462     -38,589     -4.18              -3,707
   ==========  =============  ==========  ========  ==================

Long-reach profile at 18.8 dB:

.. table::

   ==========  =============  ==========  ========  ==================
   Phase (UI)  Acquisition P  Tracking P  MSE (dB)  Held acquisition P
   ==========  =============  ==========  ========  ==================
      -0.5000         81,316      69,777    -13.60              -1,733
      -0.4375         74,889      60,073    -14.76               3,681
      -0.3750         66,008      52,348    -15.59               8,590
      -0.3125         60,677      47,010    -16.45              13,607
      -0.2500         55,892      40,940    -17.12              19,051
      -0.1875         52,033      34,644    -17.56              24,998
      -0.1250         46,800      28,202    -17.74              31,361
      -0.0625         35,945      21,086    -17.72              30,725
      +0.0000         19,989      11,910    -17.54              19,043
      +0.0625          2,338       1,758    -17.23               2,307
      +0.1250        -15,325      -8,241    -16.72             -15,185
      +0.1875        -31,365     -17,184    -15.93             -29,573
      +0.2500        -42,671     -24,320    -14.68             -27,010
      +0.3125        -48,659     -29,774    -12.70              -9,065
      +0.3750        -51,910     -33,181     -9.92              -3,049
      +0.4375        -56,953     -34,668     -6.72              -4,204
      +0.5000        -57,949     -33,434     -3.67              -1,852
   ==========  =============  ==========  ========  ==================

Optical profile at 20.7 dB:

.. table::

   ==========  =============  ==========  ========  ==================
   Phase (UI)  Acquisition P  Tracking P  MSE (dB)  Held acquisition P
   ==========  =============  ==========  ========  ==================
      -0.5000         85,635      74,089    -15.01              -4,695
      -0.4375         74,677      62,804    -16.46               7,445
      -0.3750         66,188      55,022    -17.53              11,107
      -0.3125         60,079      48,681    -18.60              14,057
      -0.2500         54,875      41,788    -19.42              19,859
      -0.1875         52,266      35,146    -19.89              26,430
      -0.1250         47,371      29,879    -20.01              34,128
      -0.0625         33,865      21,855    -19.96              30,902
      +0.0000         16,677      11,103    -19.84              16,377
      +0.0625           -835        -257    -19.61                -835
      +0.1250        -18,517     -11,380    -19.20             -18,558
      +0.1875        -35,524     -21,191    -18.50             -34,030
      +0.2500        -46,741     -28,408    -17.27             -32,458
      +0.3125        -50,924     -34,564    -15.11             -10,663
      +0.3750        -55,759     -39,225    -11.83              -6,077
      +0.4375        -65,423     -41,099     -7.96              -9,618
      +0.5000        -71,224     -40,239     -4.31              -4,780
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
     - 1, -4, 13, -32, 128, 0, -2
     - -43.5, -14.5, 14.5, 43.5
     - 16.5/64
     - 1.1e-3
   * - Optical
     - 1, -3, 10, -28, 128, 0, 1
     - -43.8, -16.8, 16.8, 43.8
     - 13.8/64
     - 6.5e-5

Zeros and detector gain
-----------------------

The zeros in steps from the pulse peak, with ``Kd`` in parentheses, from the
1/16 UI tables above and the located steps between them. The slip mean of
the adapted state is given on the held and on the refitted receiver.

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
     - +7.6 (-1,867), +43.1 (-484)
     - -60.2, +33.0
     - 1,473
   * -
     -
     - tracking
     - -37.8 (-629), +7.9 (-856), +46.4 (-1,001)
     - -60.7, -18.7, +27.9
     - 437
   * -
     - adapted
     - acquisition
     - +7.5 (-2,357)
     - none
     - 2,826 held, 14,179 refitted
   * -
     -
     - tracking
     - +7.7 (-1,399)
     - none
     - 1,294 held, 12,442 refitted
   * - Long reach
     - cold
     - acquisition
     - +9.4 (-1,082), +44.6 (-280)
     - -58.3, +34.9
     - 790
   * -
     -
     - tracking
     - -38.9 (-404), +9.7 (-474), +47.1 (-736)
     - -59.9, -15.3, +27.4
     - -27
   * -
     - adapted
     - acquisition
     - +9.1 (-2,215)
     - none
     - 3,972 held, 15,563 refitted
   * -
     -
     - tracking
     - +9.4 (-1,272)
     - none
     - 2,123 held, 13,774 refitted
   * - Optical
     - cold
     - acquisition
     - +7.8 (-1,669)
     - -60.5
     - 1,298
   * -
     -
     - tracking
     - -44.7 (-213), +7.9 (-941), +47.0 (-899)
     - -57.5, -20.2, +30.2
     - -242
   * -
     - adapted
     - acquisition
     - +7.6 (-2,199)
     - none
     - 2,711 held, 13,619 refitted
   * -
     -
     - tracking
     - +7.8 (-1,418)
     - none
     - 917 held, 12,765 refitted

On every profile and in both states the two forms read zero within 0.4 step
of each other, at +7.5 to +9.7 steps, where ``h(1) = h(-1)``. The adapted
receiver does not move the zero by more than 0.2 step from the cold state,
as expected of a detector on ``x``. The form change therefore moves the
phase by less than half a step at ``tau`` 0.

The acquisition form has one stable zero on the optical cold state and on
every adapted state. On the cold testbench and long-reach states a second
stable zero lies at +43.1 and +44.6 steps, 35.5 and 35.2 steps after the
main zero, with 26 % of its slope on both. A cold start from that phase is tested at the
top level (``test_top_cdr.py``). The tracking form has three stable zeros in
the cold state, 37 to 53 steps apart. The loop never uses it in that state,
because the form change waits for the error count of the lock detector. In
the adapted state the tracking form has one stable zero on every profile.

The held ``Kd`` at the adapted zero is within 3 % of the refitted one
(-2,357, -2,189 and -2,199 for the acquisition form and -1,394, -1,236 and
-1,412 for the tracking form), so the taps do not take part in the loop
dynamics. The acquisition ``Kd`` is 1,082 to 1,867 on the cold state and
2,199 to 2,357 on the adapted state. The long-reach profile, whose closed eye
has the fewest outer transitions, gains the most when the eye opens. The
tracking ``Kd`` of the adapted state is 0.57 to 0.64 of the acquisition
``Kd`` there.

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
     - +7.7
     - -19.00 dB
     - -14
     - -19.41 dB
     - 0.42 dB
   * - Long reach
     - +9.4
     - -17.18 dB
     - -13
     - -17.75 dB
     - 0.57 dB
   * - Optical
     - +7.8
     - -19.61 dB
     - -16
     - -20.01 dB
     - 0.40 dB

The best phase lies 22 to 24 steps (0.17 to 0.19 UI) before the zero of the
detector on all three profiles. The MSE stays within 0.25 dB of the best
from -24 to 0 steps and rises steeply beyond +0.25 UI. The testbench and
optical profiles are within 0.5 dB at the zero, and the long-reach profile
misses that by 0.07 dB at ``tau`` 0. On that profile you can program a
negative ``tau``, which moves the tracking zero earlier (see below).

Offset of the tracking zero
---------------------------

The offset term adds ``tau/64`` times ``x[i]*A[i]`` over the transitions of
the tracking form. With uniform levels it moves the zero to
``h(-1) - h(1) = (tau/64)*(h(0) - h(1)/3)``. The ``h(1)`` part is there
because the term is counted only on transitions, where the mean product of
the previous and the present symbol is -1/3 of the mean square of the
present one. With the first postcursor at 0.27 to 0.37 of ``h(0)`` this is
9 % to 12 % less than ``(tau/64)*h(0)``, and non-uniform levels and the
saturation marks change the coefficient again, so take the move from the
sweeps. On the adapted state the zero moves later by 1.108 steps per unit of
``tau`` on the testbench profile, 1.064 on the long-reach profile and 1.120
on the optical profile, from the slope of the offset term at the zero over
``Kd``. The acquisition form has no offset term, so at the form change the
phase moves by the zero distance of the table above (under 0.4 step on the
adapted state) plus about 1.1 steps per unit of ``tau``. ``|tau|`` must stay
at 5 or less to keep the move within the 6 steps that ``pi_code`` moves in
one cycle. On the long-reach profile a ``tau`` of -4 moves the tracking zero
4.3 steps earlier, to +5.1, where the MSE is 0.39 dB above the best phase
(``python3 -m model.cdr_sweep --profiles "long reach" --states adapted --tau
-4``).

Loop gains and margins
----------------------

The linearized loop (``python3 -m model.cdr_linear``) takes the whole delay
from a sample to the sample that it moves: 16 cycles in the block from
``adc_data`` to ``pi_code`` and 2 in the interpolator and ADC model of the
testbench. ``test_top_loop_model.py`` compares it with the integer loop of
the model. At the reset values the tracking form has a proportional factor
of 1 (``kp_gain`` 0, ``kp_shift`` 0) and an integral factor of 2^-8
(``ki_shift`` 8). The acquisition form has a proportional factor of 1
(``acq_kp_gain`` 0, ``acq_kp_shift`` 0) and, after capture, an integral
factor of 2^-7 (``acq_ki_shift`` 7). The normalized detector gain is large
enough that no left shift of the proportional term is needed. The
architecture asks 45 degrees of phase margin of the tracking loop only.

.. list-table::
   :header-rows: 1

   * - Form and state
     - Kd
     - Crossover
     - Phase margin
     - Gain margin
     - Peaking
   * - Tracking, adapted
     - 1,236 to 1,418
     - 1.13 to 1.29 MHz
     - 57.9 to 59.2 degrees
     - 12.1 to 13.3 dB
     - 1.34 to 1.44 dB
   * - Acquisition, adapted
     - 2,189 to 2,357
     - 2.01 to 2.15 MHz
     - 41.2 to 42.8 degrees
     - 7.4 to 8.1 dB
     - 2.74 to 3.08 dB
   * - Acquisition, cold
     - 1,082 to 1,867
     - 1.05 to 1.73 MHz
     - 45.6 to 48.4 degrees
     - 9.5 to 14.2 dB
     - 2.51 to 2.97 dB

The ranges cover the refitted and the held ``Kd`` of the three profiles. With a
proportional factor of 1 the acquisition margin falls as ``Kd`` rises, so the
lowest belongs to the testbench adapted state (``Kd`` 2,357).

The reset values were chosen as follows:

* A proportional factor of 2 in the tracking form would leave 44.0 to
  49.2 degrees, and ``ki_shift`` of 7 and 6 give 48.2 to 48.5 and 32.5 to
  32.7 degrees.
* The acquisition form keeps a proportional factor of 1, because that term
  holds the phase of the slipping loop once the frequency detector has
  brought the beat inside its hold range, which is what lets the capture
  test pass (see Capture decisions). ``acq_ki_shift`` 7 acts only after
  capture, and every capture of the word-table starts below settled with it.
* The largest proportional term is 0.33 step per cycle on the cold state and
  0.54 on the held adapted state, so with ``freq`` at ``freq_limit`` (4.125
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
   * - 1,272
     - +1.02 dB
     - +1.42 dB
     - +0.57 dB
     - -2.49 dB
     - -8.24 dB
     - 1.42 dB
   * - 1,418
     - +0.92 dB
     - +1.33 dB
     - +0.85 dB
     - -1.50 dB
     - -6.94 dB
     - 1.34 dB

The top-level jitter-transfer test forms its prediction from the gain that it
measures on its own run.

Frequency detector
------------------

The phase loop alone holds only small beats. Its lock-in edge, measured
below, is 5 to 35 ppm, while the integrator starts from 0 at the enable and
the channel may be 200 ppm away. The frequency detector of ``jw_cdr``
therefore drives the integrator until the beat is slow enough for the phase
loop. The exact rules are in Frequency detector of :doc:`spec`. In short, it
averages ``P`` and ``Q`` over sub-windows of ``m`` cycles, removes their
running means (``fd_mean_shift``), scales the pair (``fd_shift``) and forms
the cross product ``F`` of consecutive vectors. ``F`` is proportional to the
beat and has its sign, and the drive ``-rsh(F, fd_gain)`` enters the
integrator six cycles after the last word of the sub-window. The sub-window
doubles through the gears, from ``m`` = 2 at gear 0 to 32 at gear 4 at the
reset values, each time a window of ``2**fd_window`` vectors shows at most
``fd_gear_turns`` quarter turns and no double step, and a double step
lowers the gear (at the last gear, more than ``FD_DOUBLE_FRAC/16`` of the
vectors, 5 of 16 at the reset values). Quarter
turns are counted from the signs of the scaled pair with a hysteresis of
``fd_hyst``. A window at the last gear passes with less than a full turn, at
most that many double steps, and the mean ``Q`` of the window at
least ``fd_q_frac/16`` of the largest sub-window ``Q`` seen from gear 1 on.
Capture comes at the ``fd_capture_count``-th passing window. Every window
at the last gear that fails the turn test takes one passing window back,
and one that fails the Q test alone clears the count (see Capture under
jitter). During acquisition the proportional
term of ``P`` stays on, and it holds the phase once the detector has brought
the beat inside its hold range. That held phase is what the capture test
sees.

The figures of this section were measured on the model before it took the
side run, the ``Qpeak`` floor and the slew length of the specification
(``fd_q_floor``, ``fd_slew_cycles``), which end a rest at a side zero (see
Side zeros), and the double steps and the run of the capture rule at the
last gear (see Capture under jitter), except where Capture under jitter
gives them. The analysis on this page sets these reset values:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Reason
   * - ``fd_m_shift``
     - 1
     - ``m`` = 2 at gear 0 turns the pair by 0.81 rad per sub-window at
       450 ppm, inside the band of a third of a radian to a quarter turn
   * - ``fd_last_gear``
     - 4
     - ``m`` = 32 at the last gear, where the turn test passes on every
       window at rest and on at most 8 % at 20 ppm
   * - ``fd_window``
     - 4
     - 16 vectors, 512 cycles at the last gear
   * - ``fd_mean_shift``
     - 3
     - mean over about 8 sub-windows
   * - ``fd_shift``
     - 4
     - the scaled pair stays inside 16 bits at every gear
   * - ``fd_gain``
     - 9
     - 59 to 88 degrees of phase margin of the frequency loop on every gear
       and state (see Frequency loop)
   * - ``fd_hyst``
     - 320 (the register model resets it to 384)
     - rest and 30 ppm stay apart at the last gear on the weakest eye, while
       noise at rest lowers the gear on few enough windows for it to climb
   * - ``fd_gear_turns``
     - 4
     - one turn per window
   * - ``fd_capture_count``
     - 3
     - capture no earlier than 2,023 cycles after the enable
   * - ``fd_q_frac``
     - 7
     - rejects an aliased last gear and a side zero once the pair has turned
       (see Capture decisions)
   * - ``capture_timeout``
     - 32 windows
     - drops a capture at a side zero early enough for a second attempt
       within the budget

Word tables
~~~~~~~~~~~

The frequency detector is measured on word tables. A table holds the ``P``,
``Q`` and outer-pair count of every word of a record of 2^18 symbols at each
of the 128 steps of a UI, for one profile and state at its error-rate SNR.
Every step samples the same symbols and noise with one analog gain, the one
that holds the mean ``|x|`` at the AGC target over the whole UI, because the
AGC settles before the loop rotates. The cold state is the cold receiver of
the sweeps. The adapted state is the receiver fitted at the cold zero, on the
register grids, and held over the UI, as the taps, levels and ``alpha`` hold
while capture is clear. Marked pairs are left out as in the detector.

A run draws one word per cycle from the table at the step where the code
meets the channel, dithered between steps, so every word carries the data
and noise of one real word. The loop, the frequency detector and the lock
detector are those of the model (``model.cdr``). The increment of a cycle
moves the sampling phase 18 cycles later, the whole loop delay. The error
count of every word is held above the lock limit, as on a closed eye, so the
detector stays in the acquisition form and the adaptation never starts.

The mean curves of the tables, with the stable zeros of the mean ``P`` in
steps from the main zero and the mean ``Q`` there:

.. list-table::
   :header-rows: 1

   * - Profile and state
     - Main zero (step)
     - Stable zeros from it (Q)
     - Mean P
     - Mean Q
     - Mean Q over the UI
     - Spread per word, P and Q
   * - Testbench, cold
     - +7.6
     - 0 (125k), +35.7 (28k), -37.5 (36k)
     - -15,188 to 22,096
     - 3,665 to 126,479
     - 49,721 (0.39 of the peak)
     - 6,310 and 26,110
   * - Long reach, cold
     - +9.2
     - 0 (78k), +35.6 (21k)
     - -8,519 to 11,948
     - 3,292 to 78,512
     - 32,388 (0.41)
     - 5,092 and 21,306
   * - Optical, cold
     - +7.6
     - 0 (117k), +31.7 (28k)
     - -14,032 to 21,162
     - 722 to 118,695
     - 46,979 (0.40)
     - 5,980 and 24,748
   * - Testbench, adapted
     - +7.5
     - 0 (147k)
     - -35,817 to 31,502
     - 37,923 to 151,131
     - 93,951 (0.62)
     - 11,841 and 30,244
   * - Long reach, adapted
     - +9.0
     - 0 (131k)
     - -31,443 to 30,808
     - 38,353 to 135,022
     - 85,764 (0.64)
     - 12,672 and 28,194
   * - Optical, adapted
     - +7.6
     - 0 (143k)
     - -37,147 to 29,692
     - 23,234 to 146,742
     - 89,814 (0.61)
     - 11,299 and 28,136

With one gain over the UI the cold curves have a stable zero 32 to 36 steps
after the main zero on every profile, and the cold testbench has another
37.5 steps before it. At each side zero ``Q`` is 0.22 to 0.28 of its peak.
The long-reach cold curve is the weakest, with about half the ``P`` of the
testbench.

Sign and size of F
~~~~~~~~~~~~~~~~~~

The tables give the mean and the spread of ``F`` per vector, in units of
10^6, for a phase that turns at a fixed frequency error from a random start,
800 vectors per point, with the gear held. A positive error moves the
sampling point later, as a code ahead of the channel does, and it must give a
positive ``F``, so the drive ``-rsh(F, fd_gain)`` lowers the integrator. The
band of a gear runs from a third of a radian to a quarter turn per
sub-window. Gear 0 takes every error up to twice the frequency limit
(448 ppm).

Testbench, cold:

.. table::

   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   Gear  Band (ppm)         -450         -200         -100          -50          -25          -10          +10          +25          +50         +100         +200         +450
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   0     184-868      -1.63/2.89   -1.20/2.28   -0.63/1.94   -0.23/1.58   -0.14/1.33   -0.02/0.84   +0.00/0.80   +0.07/1.35   +0.22/1.59   +0.54/1.88   +1.19/2.42   +1.74/2.95
   1     92-434       -1.15/1.11   -1.67/2.32   -1.22/1.90   -0.62/1.35   -0.23/0.98   -0.03/0.72   +0.04/0.70   +0.20/1.08   +0.57/1.47   +1.09/1.75   +1.69/2.40   +1.14/1.07
   2     46-217       +0.08/0.42   -1.27/0.97   -1.68/2.11   -1.17/1.71   -0.58/1.01   -0.14/0.63   +0.14/0.74   +0.60/1.15   +1.18/1.69   +1.75/2.27   +1.31/1.01   -0.07/0.41
   3     23-109       -0.00/0.08   -0.18/0.34   -1.28/0.81   -1.71/2.09   -1.23/1.53   -0.43/0.74   +0.46/0.84   +1.19/1.61   +1.66/2.01   +1.33/0.86   +0.18/0.34   +0.00/0.07
   4     12-54        -0.00/0.04   +0.01/0.05   -0.18/0.27   -1.31/0.79   -1.74/2.05   -0.99/1.26   +1.00/1.27   +1.75/1.99   +1.29/0.76   +0.19/0.26   -0.01/0.05   +0.00/0.04
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========

Long reach, cold:

.. table::

   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   Gear  Band (ppm)         -450         -200         -100          -50          -25          -10          +10          +25          +50         +100         +200         +450
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   0     184-868      -0.56/1.25   -0.42/1.04   -0.20/0.88   -0.12/0.87   -0.03/0.69   -0.00/0.58   +0.00/0.46   +0.03/0.74   +0.09/0.82   +0.21/0.85   +0.45/1.06   +0.55/1.08
   1     92-434       -0.34/0.48   -0.55/0.88   -0.38/0.77   -0.21/0.60   -0.09/0.56   -0.01/0.42   +0.02/0.37   +0.06/0.55   +0.19/0.62   +0.37/0.75   +0.57/0.85   +0.37/0.44
   2     46-217       +0.02/0.21   -0.43/0.38   -0.56/0.73   -0.40/0.62   -0.20/0.43   -0.05/0.32   +0.05/0.37   +0.20/0.51   +0.38/0.60   +0.61/0.77   +0.45/0.40   -0.03/0.21
   3     23-109       +0.00/0.05   -0.05/0.16   -0.43/0.29   -0.57/0.68   -0.41/0.53   -0.14/0.29   +0.15/0.35   +0.41/0.58   +0.57/0.68   +0.46/0.31   +0.05/0.16   +0.00/0.05
   4     12-54        +0.00/0.03   +0.00/0.03   -0.05/0.12   -0.45/0.25   -0.57/0.65   -0.34/0.44   +0.35/0.45   +0.58/0.62   +0.44/0.25   +0.05/0.12   -0.00/0.03   +0.00/0.03
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========

Optical, cold:

.. table::

   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   Gear  Band (ppm)         -450         -200         -100          -50          -25          -10          +10          +25          +50         +100         +200         +450
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   0     184-868      -1.51/2.57   -1.05/2.03   -0.52/1.72   -0.22/1.40   -0.11/1.29   -0.03/0.80   -0.01/0.75   +0.06/1.27   +0.19/1.58   +0.48/1.73   +1.14/2.26   +1.61/2.77
   1     92-434       -1.12/1.06   -1.62/2.05   -1.11/1.73   -0.54/1.23   -0.18/0.92   -0.03/0.72   +0.05/0.69   +0.16/1.07   +0.49/1.36   +0.97/1.59   +1.63/2.00   +1.15/1.06
   2     46-217       +0.07/0.44   -1.28/0.85   -1.59/1.77   -1.06/1.43   -0.51/0.91   -0.12/0.67   +0.12/0.71   +0.52/1.05   +1.02/1.40   +1.69/1.89   +1.35/0.87   -0.06/0.40
   3     23-109       -0.00/0.07   -0.15/0.37   -1.31/0.63   -1.65/1.72   -1.08/1.25   -0.36/0.65   +0.39/0.78   +1.08/1.39   +1.59/1.63   +1.38/0.71   +0.16/0.38   +0.00/0.07
   4     12-54        -0.00/0.04   +0.01/0.05   -0.16/0.30   -1.37/0.60   -1.63/1.63   -0.87/1.05   +0.88/1.07   +1.62/1.55   +1.36/0.61   +0.16/0.29   -0.01/0.05   -0.00/0.04
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========

Testbench, adapted:

.. table::

   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   Gear  Band (ppm)         -450         -200         -100          -50          -25          -10          +10          +25          +50         +100         +200         +450
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   0     184-868      -4.18/3.93   -1.85/3.32   -0.75/2.87   -0.23/2.40   -0.08/1.65   +0.05/1.22   +0.05/1.09   +0.02/1.59   +0.19/2.38   +0.74/3.23   +1.94/3.52   +4.28/4.31
   1     92-434       -4.85/2.68   -3.57/3.12   -1.83/2.37   -0.70/2.00   -0.17/1.54   +0.01/0.88   +0.03/0.99   +0.15/1.60   +0.69/2.12   +1.85/2.63   +3.78/3.15   +4.80/2.48
   2     46-217       +0.26/0.96   -5.02/2.29   -3.74/2.70   -1.94/2.06   -0.70/1.34   -0.11/0.89   +0.10/1.02   +0.71/1.66   +1.83/2.24   +3.77/2.93   +5.00/2.33   -0.27/1.00
   3     23-109       +0.01/0.14   -0.72/0.88   -5.10/1.96   -3.75/2.40   -1.88/1.67   -0.46/0.91   +0.49/1.14   +1.88/1.94   +3.80/2.63   +5.06/1.96   +0.72/0.83   -0.00/0.15
   4     12-54        -0.00/0.08   +0.02/0.11   -0.70/0.61   -5.07/1.87   -3.73/2.33   -1.39/1.23   +1.43/1.53   +3.71/2.41   +5.03/1.84   +0.71/0.63   -0.02/0.10   +0.00/0.07
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========

Long reach, adapted:

.. table::

   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   Gear  Band (ppm)         -450         -200         -100          -50          -25          -10          +10          +25          +50         +100         +200         +450
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   0     184-868      -3.31/3.38   -1.45/2.89   -0.62/2.68   -0.18/2.15   -0.06/1.61   +0.03/1.21   +0.03/1.07   -0.04/1.36   +0.15/2.15   +0.62/2.85   +1.56/3.07   +3.39/3.55
   1     92-434       -3.86/2.34   -2.94/2.69   -1.50/2.10   -0.54/1.73   -0.12/1.42   +0.00/0.83   +0.02/0.94   +0.12/1.44   +0.55/1.90   +1.49/2.31   +3.02/2.73   +3.81/2.07
   2     46-217       +0.21/0.86   -4.01/1.93   -2.92/2.23   -1.55/1.72   -0.58/1.24   -0.11/0.77   +0.08/0.94   +0.58/1.35   +1.46/1.87   +3.05/2.46   +3.98/1.87   -0.22/0.88
   3     23-109       +0.00/0.14   -0.56/0.76   -4.07/1.62   -3.01/2.01   -1.53/1.41   -0.38/0.77   +0.40/1.04   +1.52/1.59   +3.05/2.14   +4.04/1.63   +0.57/0.70   -0.01/0.15
   4     12-54        -0.00/0.07   +0.02/0.10   -0.55/0.51   -4.01/1.51   -2.98/1.92   -1.14/1.04   +1.16/1.25   +2.97/1.96   +3.98/1.46   +0.56/0.55   -0.01/0.09   +0.01/0.07
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========

Optical, adapted:

.. table::

   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   Gear  Band (ppm)         -450         -200         -100          -50          -25          -10          +10          +25          +50         +100         +200         +450
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
   0     184-868      -4.32/3.75   -1.88/3.08   -0.76/2.73   -0.19/2.17   -0.04/1.55   +0.03/1.07   -0.02/1.12   -0.01/1.50   +0.16/2.15   +0.86/2.95   +2.12/3.29   +4.46/3.97
   1     92-434       -5.37/2.60   -3.91/2.90   -1.95/2.26   -0.73/1.92   -0.17/1.46   -0.01/0.83   +0.01/0.94   +0.14/1.66   +0.72/2.08   +1.97/2.48   +4.00/2.91   +5.42/2.46
   2     46-217       +0.30/0.97   -5.48/2.13   -3.94/2.44   -2.02/1.87   -0.73/1.33   -0.12/0.80   +0.10/0.96   +0.74/1.53   +1.93/2.08   +4.04/2.64   +5.48/2.20   -0.31/0.97
   3     23-109       +0.01/0.12   -0.76/0.88   -5.56/1.90   -3.98/2.10   -1.96/1.46   -0.47/0.87   +0.49/1.08   +1.95/1.77   +4.02/2.32   +5.55/1.80   +0.79/0.83   -0.00/0.13
   4     12-54        -0.00/0.07   +0.02/0.10   -0.77/0.63   -5.57/1.73   -3.97/2.02   -1.47/1.09   +1.50/1.41   +3.95/2.10   +5.48/1.70   +0.78/0.64   -0.02/0.09   +0.00/0.07
   ====  ==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========

On every profile and state the mean of ``F`` has the sign of the error at
every point of every gear's band, by more than three standard errors, and no
point below a band has the wrong sign by more than three. Beyond its band a
gear aliases. Gear 4 reads almost nothing at 200 ppm, where a sub-window of
32 cycles is 0.92 UI, and gear 2 reverses at 450 ppm. The gear rules keep
each gear inside its band as long as the error falls. Near the zero the
mean of ``F`` grows with the error, and its slope sets the frequency loop
below. The spread of one vector is about as large as its mean, so the drive
averages over many vectors.

Gears and the turn test
~~~~~~~~~~~~~~~~~~~~~~~

The share of windows without a full turn and without a double step at the
last gear, at rest on the main zero and at a turning phase, and the share of
windows with a double step at rest at the lower gears, from 200 windows
each:

.. list-table::
   :header-rows: 1

   * - Profile and state
     - Rest
     - +-10 ppm
     - +-15 ppm
     - +-20 ppm
     - +-30 ppm
     - Double at rest, gears 0 to 3
   * - Testbench, cold
     - 1.00
     - 0.57, 0.61
     - 0.07, 0.00
     - 0.01, 0.00
     - 0.00, 0.00
     - 0.80, 0.58, 0.27, 0.09
   * - Long reach, cold
     - 1.00
     - 0.68, 0.22
     - 0.24, 0.00
     - 0.08, 0.00
     - 0.02, 0.04
     - 0.68, 0.46, 0.17, 0.02
   * - Optical, cold
     - 1.00
     - 0.55, 0.35
     - 0.16, 0.00
     - 0.04, 0.00
     - 0.00, 0.00
     - 0.81, 0.64, 0.27, 0.06
   * - Testbench, adapted
     - 0.99
     - 0.91, 0.93
     - 0.00, 0.00
     - 0.00, 0.00
     - 0.00, 0.00
     - 0.81, 0.56, 0.30, 0.02
   * - Long reach, adapted
     - 0.99
     - 0.91, 0.91
     - 0.00, 0.00
     - 0.00, 0.00
     - 0.00, 0.00
     - 0.86, 0.71, 0.41, 0.09
   * - Optical, adapted
     - 1.00
     - 0.92, 0.97
     - 0.00, 0.00
     - 0.00, 0.00
     - 0.00, 0.00
     - 0.82, 0.52, 0.26, 0.02

The pair turns once in 512 cycles at 13.5 ppm, so the test cannot separate
10 ppm from rest, and it need not, because the phase loop locks in from
there. Three windows in a row at 20 ppm pass on the weakest eye with a
probability of about 5e-4. Noise at rest makes double steps at the low gears,
because the sub-windows are short there. They lower the gear on about half
of the windows at gear 1, so a loop that rests on its zero climbs the gears
in a random walk, and the hysteresis is a compromise. At 256, 3 of 120 cold
starts on the word tables at 23 dB had no capture after 9,000 cycles, and at
384 the long-reach cold eye passed the turn test at 30 ppm on 9 % and 15 % of
the windows.

Frequency loop
~~~~~~~~~~~~~~

``cdr_linear.FrequencyLoop`` linearizes the frequency loop of one gear. The
mean ``F`` grows by a slope ``kf`` per ppm per vector near zero error,
fitted through the origin over the points within half the gear's band. A
vector removes ``kf / 2**fd_gain`` freq units per ppm of error every ``m``
cycles. The measurement of a vector is the phase moved between the centres
of two sub-windows, a triangle of ``2m - 1`` cycles, the drive counts as a
hold of ``m`` cycles, and the loop takes the whole delay of 18 cycles plus
the 6 of the detector pipeline. ``python3 -m model.cdr_fd`` prints the
figures of every gear after its ``F`` curves.

.. list-table::
   :header-rows: 1

   * - Profile and state
     - kf at gears 0 to 4 (per ppm per vector)
     - Phase margin
     - 10 % settling
   * - Testbench, cold
     - 4.8k, 9.7k, 19.3k, 36.8k, 74.4k
     - 75 to 84 degrees
     - 543 to 575 cycles
   * - Long reach, cold
     - 1.6k, 3.2k, 6.5k, 12.4k, 24.6k
     - 85 to 88 degrees
     - 1,735 to 1,791 cycles
   * - Optical, cold
     - 4.4k, 9.0k, 17.9k, 34.6k, 68.3k
     - 76 to 85 degrees
     - 599 to 623 cycles
   * - Testbench, adapted
     - 9.4k, 18.5k, 37.2k, 74.2k, 146k
     - 61 to 79 degrees
     - 255 to 271 cycles
   * - Long reach, adapted
     - 7.6k, 14.9k, 29.8k, 59.6k, 117k
     - 66 to 81 degrees
     - 319 to 347 cycles
   * - Optical, adapted
     - 10.0k, 19.5k, 39.4k, 78.3k, 155k
     - 59 to 78 degrees
     - 223 to 255 cycles

The slope doubles with every gear, because it follows the phase moved per
sub-window, so the loop gain per cycle is about the same at every gear.
``kf`` follows the area of the curve and differs by a factor of 6 between
the long-reach cold eye and the adapted optical eye. ``fd_gain`` 9 keeps the
adapted loops above 59 degrees and settles the weakest cold loop in about
1,800 cycles. At 8 the adapted loops would keep only 29 to 32 degrees at
gear 4, with 33 % to 38 % overshoot, and at 10 the long-reach cold loop
would take about 3,600 cycles.

Capture decisions
~~~~~~~~~~~~~~~~~

The lock-in edge of the phase loop is measured on the captured loop of the
acquisition form, with the integral term of ``P`` on and the integrator at 0,
against a channel offset on a grid of 2.5 ppm from 8 starting phases. A
start locks in when it slips by less than one UI over 4,000 cycles. From
any phase the loop slips while it pulls in. From a held phase the
proportional term first holds the phase alone for 1,000 cycles, as it does
before a capture, and then the integral term starts. The table gives the
largest offset at which every start locked in, and in parentheses the next
point of the grid, the first at which one did not.

.. list-table::
   :header-rows: 1

   * - Profile and state
     - Any phase, positive
     - Any phase, negative
     - Held phase, positive
     - Held phase, negative
   * - Testbench, cold
     - 7.5 (10)
     - 22.5 (25)
     - 10 (12.5)
     - 22.5 (25)
   * - Long reach, cold
     - 5 (7.5)
     - 15 (17.5)
     - 5 (7.5)
     - 12.5 (15)
   * - Optical, cold
     - 7.5 (10)
     - 22.5 (25)
     - 10 (12.5)
     - 20 (22.5)
   * - Testbench, adapted
     - 25 (27.5)
     - 30 (32.5)
     - 27.5 (30)
     - 32.5 (35)
   * - Long reach, adapted
     - 20 (22.5)
     - 32.5 (35)
     - 22.5 (25)
     - 35 (37.5)
   * - Optical, adapted
     - 27.5 (30)
     - 30 (32.5)
     - 30 (32.5)
     - 32.5 (35)

The positive edge of the cold states is lower, because the slip mean of the
acquisition form is positive and pulls a slipping integrator up, away from a
channel that needs it lower.

Acquisitions on the word tables from 16 phases at each offset, 9,000 cycles
each, give the first capture against the true frequency error. A capture is
held when the phase moves by less than a quarter UI over the second half of
the 2,048 cycles after it.

.. list-table::
   :header-rows: 1

   * - Profile and state
     - Offset
     - Captured, held, at a side zero
     - Capture (cycles after the enable)
     - Error at capture (ppm)
   * - Testbench, cold
     - -200, -100, 0, +100, +200
     - 16, 16, 16, 16, 15 of 16; all held; 3 at a side zero from 0 ppm
     - 2,023 to 4,807
     - -17.5 to +11.7
   * - Long reach, cold
     - -200, -100, 0, +100, +200
     - 16, 16, 15, 16, 16 of 16; all held; 4 at a side zero from 0 ppm
     - 2,023 to 5,519
     - -9.6 to +7.7
   * - Optical, cold
     - -200, -100, 0, +100, +200
     - 16 of 16 at every offset; all held; 3 at a side zero from 0 ppm
     - 2,023 to 4,495
     - -18.3 to +11.6
   * - Testbench, adapted
     - -200, -100, 0, +100, +200
     - 16 of 16 at every offset; all held; none at a side zero
     - 2,023 to 5,607
     - -24.1 to +24.8
   * - Long reach, adapted
     - -200, -100, 0, +100, +200
     - 16 of 16 at every offset; all held; none at a side zero
     - 2,023 to 6,471
     - -24.4 to +20.0
   * - Optical, adapted
     - -200, -100, 0, +100, +200
     - 16 of 16 at every offset; all held; none at a side zero
     - 2,023 to 6,055
     - -19.6 to +24.3

Every capture is followed by a held phase, and no capture lies beyond the
first failing point of the held-phase edge, with one exception at the grid's
resolution: one long-reach cold start captured at +7.7 ppm, against a
held-phase edge of 5 ppm and a first failing point of 7.5 ppm, and it held.
The captures lie beyond the edge of a slipping start on the positive side of
the cold testbench and optical states (up to +11.7 ppm against 7.5), because
the capture test passes only on a phase that the proportional term already
holds, and from there the loop locks in further. The three starts without a
capture in 9,000 cycles rested where the proportional term held the phase
and the Q test failed (see Side zeros).

A uniform slip gives the window a mean ``Q`` equal to the mean of ``Q`` over
the UI, 0.39 to 0.41 of the peak on the cold states, and the aliased last
gear sees such a slip as a slow one. ``fd_q_frac`` 7 (0.4375) rejects it on
every cold state. At 6 a long-reach cold start on the cycle-accurate model
climbed the gears during the pull at 200 ppm (gear 3 looks slow on 48 % of
its windows at 200 ppm on that eye) and captured at about 200 ppm error. It
slipped, the capture timed out, and the start locked late. On the adapted
states the mean over the UI is 0.61 to 0.64 of the peak, so there the Q test
does not reject an aliased gear, and the gear rules alone keep it away.

Side zeros
~~~~~~~~~~

``Q`` at a side zero is 0.22 to 0.28 of its peak, so once the pair has
turned, the largest sub-window ``Q`` holds the main peak and a side zero
fails the Q test at any ``fd_q_frac`` from 5 up. A start that never turns
gives no such reference. From 0 ppm the proportional term holds the phase at
whichever stable zero is nearest, and there the largest ``Q`` is that zero's
own, so a side zero captures. Where the 0 ppm captures of the word tables
settled, in starts from 16 phases:

.. list-table::
   :header-rows: 1

   * - Profile, cold
     - Main zero
     - Side zero after it
     - Side zero before it
     - No capture
   * - Testbench
     - 13
     - 3 (+35.7)
     - 0 (-37.5)
     - 0
   * - Long reach
     - 11
     - 4 (+35.6)
     - none
     - 1
   * - Optical
     - 13
     - 3 (+31.7)
     - none
     - 0

A side zero does not open the eye, so the error count never passes, and the
capture timeout drops the capture, restores the banks and slews the phase by
half a UI against the learned frequency. The half UI lands 26 to 32 steps on
the other side of the main zero, near the edge of the main basin, which runs
from the unstable zero at -27 to -33 steps to the one at +24 to +26. The
next attempt can therefore meet the other side zero.

A start can also rest away from the main zero after the pair has turned.
When the detector brings the error below the hold range of a side zero
faster than the loop slips, the proportional term holds the phase there, the
Q test fails and no capture follows. The same happens where the mean ``P``
is small and balances a small residual error. The detector then reads no
turn and no longer moves the integrator, and no timeout runs without a
capture, so the start stays there until noise moves it. Of the word-table
starts, the testbench cold start from +200 ppm rested at the side zero
(+44 to +47 steps with its residual error of 2.7 ppm) for about 6,000
cycles, and the long-reach cold start from 0 ppm rested 47 steps before the
main zero with a residual error of -2.4 ppm to the end of its run. On the
cycle-accurate model some cold starts did the same (see below). The side run
of the specification requests the slew after ``fd_capture_count`` such
windows at the last gear. This case is listed in :doc:`known_issues`.

Capture under jitter
~~~~~~~~~~~~~~~~~~~~

Sinusoidal jitter moves the sampling phase against the code, and in
acquisition the proportional term follows only part of it, so the detector
sees a phase that swings about the point where it is held. ``P`` follows the
phase and ``Q``, near its peak, the square of it, so after the running means
are removed the pair traces a figure of eight about the origin, with ``Q``
at twice the jitter frequency. It crosses the quadrants back and forth and
jumps across a diagonal when both signs change between two sub-windows. The
net count of a window stays small, because the pair comes back, but double
steps are common. In the cold starts with 0.04 UI of jitter below, the
windows at the last gear held these double steps:

.. list-table::
   :header-rows: 1

   * - Jitter
     - Windows at the last gear
     - Double steps per window
   * - 1 MHz, 41 starts
     - 159
     - none in 125, one in 31, two in 3
   * - 2 MHz, 2 starts
     - 20
     - none in 12, one in 1, two in 3, three in 2, four and five in 1 each
   * - 3 MHz, 3 starts
     - 21
     - none in 10, one in 2, two in 6, three, four and six in 1 each

A beat turns the pair one way, so at the last gear it shows as a net count,
a full turn per window at 13.5 ppm. It makes double steps only near a half
turn per sub-window (108 ppm), where most of the 16 vectors make one. The
detector therefore lets double steps come on up to ``FD_DOUBLE_FRAC/16`` of
the vectors of a window at the last gear (5 of 16 at the reset values), and
a window there that fails the turn test takes one off the capture run
instead of clearing it, so the windows in which the jitter peaks delay a
capture without restarting it. A window that fails the Q test alone still
clears the capture run, because the Q test keeps capture off a side zero.

The rule keeps beats of 15 to 30 ppm from capturing. The detector held at
the last gear on the word tables at the reset ``fd_hyst`` of 384, with 1,000
windows per point, gives the share of still windows and the number of
windows that end with a capture or side pulse:

.. list-table::
   :header-rows: 1

   * - Profile and state
     - +-10 ppm
     - +-15 ppm
     - +-20 ppm
     - +-30 ppm
     - +-55 ppm
     - +-108 ppm
   * - Testbench, cold
     - 1.00, 0.97 (559, 512)
     - 0.23, 0.23 (0, 0)
     - 0.01, 0.01 (0, 0)
     - 0.01, 0.00 (0, 0)
     - 0.36, 0.33 (1, 3)
     - 0.97, 0.97 (909, 901)
   * - Long reach, cold
     - 0.99, 1.00 (957, 987)
     - 0.13, 0.12 (0, 0)
     - 0.02, 0.01 (0, 0)
     - 0.10, 0.02 (1, 0)
     - 0.85, 0.85 (601, 601)
     - 1.00, 1.00 (999, 999)
   * - Optical, cold
     - 0.98, 0.98 (814, 828)
     - 0.04, 0.08 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.24, 0.08 (0, 0)
     - 0.97, 0.98 (900, 916)
   * - Testbench, adapted
     - 0.91, 0.96 (911, 962)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.38, 0.38 (131, 164)
   * - Long reach, adapted
     - 0.88, 0.95 (882, 946)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.43, 0.42 (166, 199)
   * - Optical, adapted
     - 0.92, 0.98 (924, 976)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.00, 0.00 (0, 0)
     - 0.35, 0.34 (117, 118)

.. code-block:: text

   python3 -m model.cdr_fd --studies beats --set fd_hyst=384

As with the turn test, 10 ppm cannot be told from rest. Beats of 40 to 108
ppm pass on the cold eyes, and near 108 ppm also on the adapted eyes,
because the last gear aliases them. The gear climb keeps them away from the
last gear, because gear 3 counts 8 to 16 quarter turns per window at those
errors and never steps up, and on the cold eyes a uniform slip fails the Q
test, so such a run ends in a side slew rather than a capture.

Cold starts on the testbench profile with 0.04 UI of jitter, at the reset
values and in the cold-start order of ``test_top_loop_model.py``, lock with
a single capture:

.. list-table::
   :header-rows: 1

   * - Starts
     - Locked
     - Worst lock
     - Left
     - RMS after lock
   * - 1 MHz, +175 ppm from 0.994 UI and 40 random starts at 100 to 180 ppm
       of either sign from random phases
     - 41 of 41
     - 929,232 UI
     - 53.5 %
     - 2.92 to 3.10 steps
   * - 1.04, 1.1 and 2 MHz at -200 and +200 ppm from phase 0
     - 6 of 6
     - 1,592,784 UI (-200 ppm, 2 MHz, after one side slew)
     - 20.4 %
     - 3.15 to 3.32 steps, 4.74 and 4.79 steps at 2 MHz
   * - 3 MHz at -200, +100 and +200 ppm from phase 0
     - 3 of 3
     - 1,076,688 UI
     - 46.2 %
     - 5.20 to 5.30 steps

.. code-block:: text

   python dv/tests/test_top_loop_model.py --jitter-starts --jobs 3
   python dv/tests/test_top_loop_model.py --profiles testbench --offsets -200 200 --phases 1 --jitter-hz 1.04e6 1.1e6 2e6 --jobs 3
   python dv/tests/test_top_loop_model.py --profiles testbench --offsets -200 100 200 --phases 1 --jitter-hz 3e6 --jobs 3

The start at -200 ppm with 2 MHz leaves only just the fifth of the budget.
After its side slew, windows with a full turn take passes back, and one
window that fails the Q test, while the jitter lowers the mean ``Q``, clears
a run of two passes. Nothing bounds the
acquisition itself. A start whose windows at the last gear never complete
either run (for example low, low and passing windows in turn) raises no
capture, no side pulse and no timeout, and stays in acquisition.

Both runs write the window records of the detector to their results file,
from which the double steps above are counted. The RMS phase error after
lock exceeds the target of 2 steps at this amplitude, because the tracking
loop passes most of the jitter (see RMS phase error under jitter).

Cold starts on the cycle-accurate model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cold starts run the top model with the closed-loop channel at 23 dB, 144
lanes and ``MLSE_EN`` = 0, from 16 phases (0 to 0.9375 UI in steps of
1/16 UI) at -200, -100, 0, +100 and +200 ppm on each profile, 240 starts in
all. The AGC is enabled at cycle 6, ``CDR_CTRL`` is written with 2 and 3 at
cycles 318 and 320 and the adaptation is enabled at cycle 322, and the first
valid word comes at cycle 12, so the lock time counts the 308 cycles of the
AGC. These runs used the trial values of this analysis, which the run
writes first, and the earlier capture rule. The starts at the reset values
with the present rule are given in Start-up budget of :doc:`spec`.

.. code-block:: text

   python dv/tests/test_top_loop_model.py --phases 16 --jobs 2 --write 0x410=0x04093441 0x414=0x03040140 0x438=7 0x43C=0x602002

A start meets the target when it locks with at least a fifth of the budget
left (lock by 1,600,000 UI), holds lock for 2,048 cycles and tracks within
2 steps RMS.

.. list-table::
   :header-rows: 1

   * - Profile
     - Offset
     - Locked
     - Worst lock
     - Left
     - RMS, worst
     - Slews
   * - Testbench
     - -200 ppm
     - 15 of 16
     - 726,480 UI
     - 63.7 %
     - 0.37
     - 0
   * -
     - -100 ppm
     - 16 of 16
     - 1,758,672 UI
     - 12.1 %
     - 0.38
     - 0
   * -
     - 0
     - 16 of 16
     - 1,463,760 UI
     - 26.8 %
     - 0.49
     - 3
   * -
     - +100 ppm
     - 14 of 16
     - 726,480 UI
     - 63.7 %
     - 0.37
     - 0
   * -
     - +200 ppm
     - 15 of 16
     - 744,912 UI
     - 62.8 %
     - 0.36
     - 0
   * - Long reach
     - -200 ppm
     - 16 of 16
     - 1,058,256 UI
     - 47.1 %
     - 0.38
     - 0
   * -
     - -100 ppm
     - 16 of 16
     - 947,664 UI
     - 52.6 %
     - 0.39
     - 0
   * -
     - 0
     - 16 of 16
     - 1,574,352 UI
     - 21.3 %
     - 0.48
     - 5
   * -
     - +100 ppm
     - 16 of 16
     - 929,232 UI
     - 53.5 %
     - 0.39
     - 0
   * -
     - +200 ppm
     - 16 of 16
     - 1,058,256 UI
     - 47.1 %
     - 0.39
     - 0
   * - Optical
     - -200 ppm
     - 16 of 16
     - 597,456 UI
     - 70.1 %
     - 0.35
     - 0
   * -
     - -100 ppm
     - 16 of 16
     - 689,616 UI
     - 65.5 %
     - 0.36
     - 0
   * -
     - 0
     - 16 of 16
     - 689,616 UI
     - 65.5 %
     - 0.45
     - 0
   * -
     - +100 ppm
     - 16 of 16
     - 689,616 UI
     - 65.5 %
     - 0.36
     - 0
   * -
     - +200 ppm
     - 16 of 16
     - 560,592 UI
     - 72.0 %
     - 0.35
     - 0

235 of the 240 starts meet the target. The worst lock and RMS are over the
starts that locked. Every start that locked held lock, and the RMS phase
error after lock is 0.49 steps or less. The median start locks at
542,160 UI.

Four testbench starts never capture: +200 ppm from 0.625 UI, +100 ppm from
0.875 and 0.9375 UI and -200 ppm from 0.6875 UI. Each rests where the
proportional term holds the phase and the Q test fails, with a residual
error of 2.1 to 7.3 ppm at the end of the run (see Side zeros). A fifth,
-100 ppm from 0.0625 UI, rests the same way for most of its run and captures
at 1,601,856 UI, too late for the target. All five are the case that the
capture timeout does not cover.

On 8 starts at 0 ppm (3 testbench, 5 long reach) the first capture settles
at a side zero and is dropped by the capture timeout. The slew and a second
acquisition then lock at the main zero, at 1,371,600 to 1,574,352 UI. No
start needed a third capture.

The parts of the starts with one capture and no slew (228 starts):

.. list-table::
   :header-rows: 1

   * - Part
     - Rule
     - Measured
   * - AGC settling
     - the CDR is enabled 308 cycles after the first valid word
     - 44,352 UI
   * - Frequency acquisition to capture
     - the detector runs from ``freq`` 0 through the gears, and capture
       needs 3 windows of 512 cycles at the last gear, no earlier than
       2,023 cycles after the enable
     - 291,456 to 757,440 UI after the enable, median 344,880, and the one
       start that rested
   * - Adaptation to the form change
     - the taps, the levels and ``alpha`` open the eye, then ``form_count``
       windows pass the error count
     - 72,720 to 371,664 UI, median 94,896
   * - Lock windows
     - ``lock_count`` good windows of 128 cycles in the tracking form
     - 55,296 UI
   * - Whole start
     - lock within four fifths of two million UI
     - 468,432 to 1,058,256 UI (47.1 % left at the worst), and 1,758,672 UI
       for the start that rested

A dropped capture at a side zero adds ``capture_timeout`` windows
(589,824 UI at 32), the slew and a second acquisition, about 0.8 to 1.0
million UI in all, which leaves 21.3 % to 31.4 % of the budget. In an
earlier run with ``capture_timeout`` at 16 (and ``fd_gain`` 10, ``fd_hyst``
512, ``fd_q_frac`` 6) the timeout dropped a capture that was still moving
from a weak hold point to the main zero before the eye opened, and 2 of 16
long-reach starts at 0 ppm did not lock within the budget.

Lock detector settings
----------------------

``NE`` at ``lock_e_thr`` 12, per 128-cycle window of 144 lanes, separates a
loop that tracks from one that slips. Marked lanes do not count in ``NE``.

.. list-table::
   :header-rows: 1

   * - State
     - NE per window
   * - Adapted, at the tracking zero
     - 9 (optical), 25 (testbench), 117 (long reach)
   * - Adapted, held, within 10 steps of the zero
     - 62 to 322
   * - Adapted, held and slipping over one UI
     - 1,720 to 1,851
   * - Cold, at the zero
     - 2,531 to 2,757

``lock_e_max`` resets to 512, 3.4 times below the error count of a slip and
1.6 times above the worst held state within 10 steps of the zero.

Running the analysis
--------------------

The figures on this page come from three scripts, which you run from
``dv/``:

.. code-block:: text

   python3 -m model.cdr_sweep --json sweep.json
   python3 -m model.cdr_linear --tracking 1236 1272 1394 1399 1412 1418 --acquisition 1082 1669 1867 2189 2199 2215 2357
   python3 -m model.cdr_fd --json fd.json

The sweep script checks the BER at each error-rate SNR, then prints the
1/16 UI tables, the zeros, slopes and slip means of both forms, the MSE
against phase, the held receiver and the checks of every profile in both
states. It took 201 seconds with one worker process (``--jobs 1``, default
2) and one thread (``OMP_NUM_THREADS=1``). ``--symbols`` sets the symbols per
phase (default 2^20), ``--tau`` the offset of the tracking form and
``--norm-msb-min`` the floor of the normalization. The linearized loop takes
the reset values of the register model, and you can replace one with
``--set`` (for example ``--set cdr_ki_shift=7``).

The frequency-detector script builds the six word tables and prints their
curves and zeros, the ``F`` curves of every gear with the sign check, the
shares of the turn test, the lock-in edges and the acquisitions from every
phase at every offset, and ``--json`` keeps them. It took 311 seconds with
one worker process, 75 of them for the tables. It runs at the reset values
of this analysis, which ``--set`` replaces (for example ``--set
fd_hyst=256``). ``--studies`` picks among ``curves``, ``turns``, ``lockin``
and ``starts``, which run by default, and ``beats``, the beats at the last
gear under the capture rule (see Capture under jitter), and ``--symbols``,
``--vectors``, ``--phases``, ``--offsets`` and ``--cycles`` size them.

``dv/tests/test_cdr_sweep.py`` checks the CTLE rule and amplitudes, the
long-reach ``alpha`` and the BER at each error-rate SNR. On the sweeps it
checks one stable zero per form and state, the two zeros within 6 steps, the
zero of the adapted state within 6 steps of the cold-state zero, the adapted
MSE at the tracking zero and the phase margins at the register reset values.
On word tables of 2^16 symbols per step it checks, for every profile and
state, the sign of ``F`` over every gear's band (200 vectors per point), the
turn test at the last gear (at least 0.95 of the windows pass at rest and at
most 0.05 at 30 ppm), 45 degrees of margin of the linearized frequency loop
at every gear, and the acquisitions from 8 phases at -200, 0 and +200 ppm:
every start captures within 8,000 cycles, every capture holds, none lies
beyond the first failing point of the held-phase lock-in edge, and none from
a turning start settles at a side zero. 8,000 cycles leave 2,500 cycles from
capture to lock and the 308 cycles of the AGC inside four fifths of the
budget. It also reports where the 0 ppm captures of the cold testbench
settle, and it checks that the register model resets the fields to the
values of this analysis. It took 141 seconds with ``-n 2``, with 67 cases
passing and 12 expected failures:

* the second acquisition zero of the testbench and long-reach cold states,
* the three tracking zeros of the cold state on each profile,
* the acquisition phase margin of the three adapted states (41.2 to 42.8
  degrees),
* the long-reach adapted MSE at the tracking zero (0.57 dB above the best
  phase at ``tau`` 0),
* the reset value of ``fd_hyst``, 384 in the register model against the 320
  of this analysis,
* the acquisitions of the cold testbench and the adapted long-reach tables,
  where one 0 ppm start each has no capture within 8,000 cycles since the
  model took the side run and the ``Qpeak`` floor.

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
23 dB, the SNR of the cases. It is 1,428 at 2^17 symbols per phase, and
1,427 on the held receiver. You can compute it from ``dv/``:

.. code-block:: text

   python3 -c "from model import cdr_sweep as s; print(s.sweep_case(s.PROFILES[0], 'adapted', 1 << 17, snr_db=23.0)['forms']['tracking']['kd'])"

At the reset gains the crossover is then at 1.30 MHz, and at 1 MHz the error
transfer is 0.843 (-1.5 dB), so the loop removes only a sixth of the jitter
there. The tracking error alone is 3.05 steps at 0.04 UI, which is above the
2 steps of the requirements whatever the noise. At 1 MHz the amplitude must
stay below about 0.025 UI to meet 2 steps with the measured noise, and
0.04 UI meets it only below about 0.63 MHz.

The table gives the cases of ``test_top_cdr.py`` on the ``MLSE_EN`` = 0
build at 144 lanes. The 0.02 UI cases log the RMS, the loop noise and the
prediction, which they form with ``jitter_error_gain`` from the linearized
loop at a detector gain of 1,626, the figure of the sweeps before they left
out the marked pairs. The table gives the prediction at that gain and at
1,428:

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
     - Tracking error at 1,626
     - Loop noise
     - Predicted at 1,626
     - Predicted at 1,428
     - Measured
   * - ``form_change_jitter``
     - 0.04 UI
     - 2.75
     - 0.46
     - 2.79
     - 3.08
     - 3.07
   * - ``form_change_jitter_small``
     - 0.02 UI
     - 1.38
     - 0.46
     - 1.45
     - 1.60
     - 1.55
   * - ``limit_with_jitter``
     - 0.04 UI
     - 2.75
     - 0.52
     - 2.80
     - 3.09
     - 2.84
   * - ``limit_with_jitter_small``
     - 0.02 UI
     - 1.38
     - 0.52
     - 1.47
     - 1.62
     - 1.43
   * - ``limit_cold_start``
     - 0.04 UI
     - 2.75
     - 0.53
     - 2.80
     - 3.10
     - 2.73

All figures are in steps RMS. The 0.02 UI companions check the RMS against
2 steps and against the prediction at 1,626 within 0.5 step. The 0.04 UI
cases stay expected failures, because their prediction is above 2 steps.
Against the prediction at 1,626 their measured RMS lies between 0.07 step
below and 0.28 step above it. At 1,428 the two form-change cases agree
within 0.05 step, and the three cases at the frequency limit measure 0.19 to
0.37 step below the prediction, which was not traced. The measured column is the last run,
with the registered limit flag and the ideal phase of the channel model
divided by ``1 + epsilon``, and the expected-failure reasons of the cases
give an earlier run. All three 0.04 UI cases lock and hold
lock, the two at the limit with ``FREQ_LIMIT`` set.
