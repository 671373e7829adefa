CDR detector sweeps
===================

From a main-cursor-only start the eye is closed and most decisions are
wrong, so the tracking form of the phase detector (see CDR (jw_cdr) in
:doc:`spec`) reads a large bias at almost every phase. The specification
therefore gives the detector an acquisition form for the cold start. It is
Mueller-Muller over transitions between the two outer levels, on ``e`` and
the outer levels (the e form):

.. code-block:: text

   o[i]  = (d[i] == 3 && d[i-1] == 0) || (d[i] == 0 && d[i-1] == 3)
   pa[i] = o[i] ? -(e[i] + e[i-1] + level[0] + level[3]) * level[d[i]] : 0

It reads zero where ``h(1) - alpha = h(-1)``. At the cold start ``alpha`` is
0 and it equals the first proposal on the equalized samples (the y form),
which reads zero where ``h(1) = h(-1)``:

.. code-block:: text

   pa[i] = o[i] ? -(y[i] + y[i-1]) * level[d[i]] : 0

The symmetric form ``p = e[n]*A[n-1] - e[n-1]*A[n]``, with ``A`` the level
value of ``d`` and counted over every transition, was the alternative. This
page gives floating-point sweeps of these forms and of the tracking form over
the sampling phase on the channel profiles behind a CTLE, at the cold start
and in the states that the equalizer passes through after capture. The block
in this revision has the tracking form only, so the acquisition figures
describe the specified detector ahead of the RTL.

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
clipped to six bits. At the cold start the FFE has ``c[4]`` = 128 alone, so
``y`` is ``x`` in half-LSB and its mean ``|y|`` is 32. The levels are the
defaults (-48, -16, 16 and 48), the thresholds are their midpoints,
``alpha`` and ``tau`` are 0, and ``e = y - level[d]``. ``P`` is the mean sum
of the terms over a word of 144 lanes, and the lane counts are the mean
number of contributing lanes per word. Saturated lanes are not marked.

A word is informative in the acquisition form when it holds at least
``cdr_tr_min >> 4`` outer transitions, which is 1 at the register defaults.
Only informative words move the integrator and the sweep, so the mean ``P``
over informative words is what the integrator holds against the sweep. The
informative share is the fraction of such words.

A zero is a sign change between two points of the 1/16 UI table, located
again at every interpolator step (1/128 UI) inside that interval. Its slope
is a straight-line fit over the 8 steps around it, in ``P`` per step per
word, which is the detector gain ``Kd``. A zero is stable where the slope is
negative, because ``P`` is negative when the sampling point is late and the
loop moves the phase toward a stable zero. The slip mean is the mean of the
16 table points from -0.5 to +0.4375 UI, against the drive that cancels the
sweep. The drive is ``sweep_step * 2**acq_ki_shift`` (2,304) for the
acquisition form and ``sweep_step * 2**ki_shift`` (4,608) for the tracking
form at the register defaults. The y form was judged against 4,608, because
it was proposed before the acquisition form had its own integral shift.

A form is accepted when it has exactly one stable zero and a slip mean below
a third of its drive. The e form must also reach its drive in both
directions with its mean ``P`` over informative words, because the sweep
runs both ways.

Cold-start sweeps
-----------------

At the cold start the e form gives exactly the ``P`` of the y form at every
phase, because ``alpha`` is 0 and the levels are the defaults, so the
acquisition column and the acquisition rows below hold for both. The tables
give the sweeps at the error-rate SNR.

Testbench profile at 20.1 dB:

==========  =============  ===========  ===========  ==========  ===========  ===========
Phase (UI)  Acquisition P  Outer lanes  Symmetric P  Tracking P  Transitions  Informative
==========  =============  ===========  ===========  ==========  ===========  ===========
   -0.5000           -634          1.3       -6,398      -8,368         91.4        0.737
   -0.4375            420          1.0        5,933      -1,991         95.1        0.626
   -0.3750            988          2.0        6,364        -825         96.3        0.865
   -0.3125            939          3.3          856      -2,171         95.7        0.965
   -0.2500            226          4.0       -6,215      -4,555         95.3        0.981
   -0.1875            359          4.3       -7,782      -5,173         96.0        0.984
   -0.1250          3,037          6.2        5,146        -151         96.6        0.998
   -0.0625          4,195          8.7       13,326       1,105         97.7        1.000
   +0.0000          2,565          9.8        8,807      -2,907         98.5        1.000
   +0.0625             67          9.6          139      -6,969         97.8        1.000
   +0.1250         -2,168          8.3       -7,096      -8,725         95.7        1.000
   +0.1875         -3,089          6.2       -7,255      -6,495         93.6        0.998
   +0.2500         -1,526          3.9        2,524        -763         93.6        0.978
   +0.3125            152          3.3        7,267         719         92.8        0.965
   +0.3750           -325          3.6          466      -4,051         91.2        0.971
   +0.4375         -1,031          2.8       -7,965      -9,013         90.5        0.941
==========  =============  ===========  ===========  ==========  ===========  ===========

Long-reach profile at 18.8 dB:

==========  =============  ===========  ===========  ==========  ===========  ===========
Phase (UI)  Acquisition P  Outer lanes  Symmetric P  Tracking P  Transitions  Informative
==========  =============  ===========  ===========  ==========  ===========  ===========
   -0.5000           -536          1.3       -5,875      -7,626         90.0        0.735
   -0.4375             48          0.7        2,849      -3,278         93.7        0.512
   -0.3750            542          1.2        5,837      -1,143         95.1        0.698
   -0.3125            715          2.2        1,616      -2,379         94.8        0.887
   -0.2500            409          3.0       -3,971      -4,461         94.3        0.953
   -0.1875            124          3.3       -6,865      -5,305         94.2        0.961
   -0.1250          1,160          3.9       -1,075      -2,271         94.2        0.980
   -0.0625          2,472          5.5        6,788         699         94.1        0.996
   +0.0000          2,079          6.6        6,758        -462         94.0        0.999
   +0.0625            552          6.8        1,612      -3,200         93.2        0.999
   +0.1250         -1,044          6.1       -3,415      -4,998         91.8        0.997
   +0.1875         -1,924          4.7       -4,304      -4,584         90.7        0.991
   +0.2500         -1,337          3.2          771      -2,117         91.1        0.955
   +0.3125            -79          2.6        4,908      -1,022         90.8        0.928
   +0.3750            -24          2.8        1,063      -3,924         89.1        0.938
   +0.4375           -540          2.4       -5,632      -7,595         88.1        0.907
==========  =============  ===========  ===========  ==========  ===========  ===========

Optical profile at 20.7 dB:

==========  =============  ===========  ===========  ==========  ===========  ===========
Phase (UI)  Acquisition P  Outer lanes  Symmetric P  Tracking P  Transitions  Informative
==========  =============  ===========  ===========  ==========  ===========  ===========
   -0.5000           -337          0.6       -6,797      -8,649         91.6        0.428
   -0.4375            232          0.5        3,685      -2,905         94.9        0.380
   -0.3750            700          1.4        3,331      -2,211         96.6        0.758
   -0.3125            991          2.8       -1,964      -3,570         96.4        0.939
   -0.2500            617          3.8       -6,983      -5,115         95.7        0.978
   -0.1875            290          4.3       -5,741      -5,088         95.9        0.985
   -0.1250          2,113          5.6        6,787        -568         96.1        0.995
   -0.0625          3,422          7.5       13,582         524         97.3        1.000
   +0.0000          2,202          8.5        8,866      -3,142         98.3        1.000
   +0.0625             63          8.4           41      -7,071         97.9        1.000
   +0.1250         -1,876          7.3       -7,630      -9,087         95.8        0.999
   +0.1875         -2,626          5.6       -8,693      -7,433         93.3        0.995
   +0.2500         -1,190          4.0         -193      -2,459         92.7        0.980
   +0.3125            -49          3.5        5,765        -200         91.6        0.969
   +0.3750           -666          3.3        1,124      -3,775         91.0        0.962
   +0.4375           -941          2.0       -6,813      -8,419         91.2        0.870
==========  =============  ===========  ===========  ==========  ===========  ===========

The zeros, in interpolator steps from the pulse peak, at the error-rate SNR
and 2 dB below:

.. list-table::
   :header-rows: 1

   * - Profile
     - SNR
     - Form (acquisition is y and e)
     - Stable zeros (Kd)
     - Unstable zeros
     - Slip mean over 4,608
     - Accepted
   * - Testbench
     - 20.1 dB
     - acquisition
     - +8.2 (-310), +44.9 (-77)
     - -59.4, +38.3
     - +0.057
     - no
   * -
     -
     - symmetric
     - -39.0, +8.1, +48.4
     - -60.0, -18.7, +30.2
     - +0.110
     - no
   * -
     -
     - tracking
     - -5.3 (-456), +41.8 (-442)
     - -15.7, +33.3
     - -0.818
     - no
   * - Testbench
     - 18.1 dB
     - acquisition
     - +8.2 (-293)
     - -59.3
     - +0.058
     - yes
   * -
     -
     - symmetric
     - -40.2, +8.1, +48.5
     - -60.0, -19.6, +30.5
     - +0.097
     - no
   * -
     -
     - tracking
     - -7.1 (-220), +40.1 (-246)
     - -13.6, +35.4
     - -0.810
     - no
   * - Long reach
     - 18.8 dB
     - acquisition
     - +10.6 (-207)
     - -56.6
     - +0.036
     - yes
   * -
     -
     - symmetric
     - -37.6, +10.3, +49.2
     - -58.5, -15.1, +31.1
     - +0.014
     - no
   * -
     -
     - tracking
     - -1.6 (-258)
     - -11.0
     - -0.728
     - no
   * - Long reach
     - 16.8 dB
     - acquisition
     - +10.6 (-195)
     - -57.0
     - +0.039
     - yes
   * -
     -
     - symmetric
     - -38.5, +10.3, +49.2
     - -58.5, -15.9, +31.0
     - +0.024
     - no
   * -
     -
     - tracking
     - none
     - none
     - -0.720
     - no
   * - Optical
     - 20.7 dB
     - acquisition
     - +8.2 (-267)
     - -59.8
     - +0.040
     - yes
   * -
     -
     - symmetric
     - -42.9, +8.0, +49.1
     - -59.1, -19.9, +32.2
     - -0.022
     - no
   * -
     -
     - tracking
     - -6.4 (-352)
     - -14.8
     - -0.938
     - no
   * - Optical
     - 18.7 dB
     - acquisition
     - +8.2 (-259)
     - -59.7
     - +0.043
     - yes
   * -
     -
     - symmetric
     - -43.6, +8.1, +49.2
     - -59.1, -20.7, +32.6
     - -0.015
     - no
   * -
     -
     - tracking
     - none
     - none
     - -0.922
     - no

The acquisition form has one stable zero on every profile, near the phase
where ``h(1) = h(-1)``, except on the testbench profile at 20.1 dB. There a
second stable zero near step +45 has a quarter of the main zero's slope and
a peak ``P`` of about 150 beside it. It is gone 2 dB lower, where more
noise smooths the sweep. Its slip mean is 4 % to 6 % of 4,608, or 7 % to
12 % of 2,304, everywhere. The e form fails its acceptance where the y form
does, and also on the long-reach profile, which does not reach its drive
(see below).
The symmetric form has three stable zeros on every profile, so it is not
usable from the cold start. The tracking form is biased by 72 % to 94 % of
4,608 over a slip, because most decisions are wrong.

The acquisition form counts few lanes, 0.5 to 10 outer transitions per
word, so the informative share is 0.38 to 1.00 over the phase. It is lowest
near -0.45 UI, where the outer eye is most closed.

.. list-table::
   :header-rows: 1

   * - Profile
     - SNR
     - Informative share over one UI
     - ``P`` per word
     - ``P`` per informative word
     - Largest ``P`` per informative word over 2,304
   * - Testbench
     - 20.1 dB
     - 0.938
     - -3,089 to 4,195
     - -3,096 to 4,195
     - 1.82
   * - Testbench
     - 18.1 dB
     - 0.950
     - -2,856 to 3,813
     - -2,864 to 3,813
     - 1.65
   * - Long reach
     - 18.8 dB
     - 0.902
     - -1,924 to 2,472
     - -1,942 to 2,481
     - 1.08
   * - Long reach
     - 16.8 dB
     - 0.920
     - -1,753 to 2,300
     - -1,768 to 2,307
     - 1.00
   * - Optical
     - 20.7 dB
     - 0.890
     - -2,626 to 3,422
     - -2,638 to 3,424
     - 1.49
   * - Optical
     - 18.7 dB
     - 0.912
     - -2,448 to 3,181
     - -2,457 to 3,183
     - 1.38

With ``acq_ki_shift`` at 5 the testbench and optical profiles reach the drive
of 2,304 in both directions. The long-reach profile reaches it only with a
positive ``P``, with no margin 2 dB below its error-rate SNR, and never with
a negative one (-1,942 at most). The loop on it can therefore follow the
first, downward pass of the sweep but not a pass upward. Because ``P`` is
zero on a word without outer transitions, the mean over informative words is
the mean per word divided by the informative share, and the two differ by
less than 1 % where ``P`` is largest.

The y form at the form change
-----------------------------

The loop changes to the tracking form once the equalizer has adapted. For
the y form this state is modelled by the least-squares fit at its cold-start
zero (the stable zero nearest the pulse peak), with ``c[4]`` at 128 and
``c[3]`` and ``c[5]`` at 0, because ``c[3]`` holds ``pre`` while the CDR is enabled and
``c[5]`` holds while ``alpha`` adapts. The levels are a common gain times
the transmitted levels, and ``alpha`` is fitted with them. The fit takes the
transmitted symbols. Decisions come from the 1-tap DFE on the ``1+alpha*D``
target with thresholds at the midpoints of the fitted levels, and
``e = y - level[d] - alpha * level[d_prev]``.

The fit leaves the taps close to the start (``c[0]`` to ``c[2]`` and
``c[6]`` within 3 of 0), outer levels of 45.7 to 47.2 and ``alpha`` of 13/64 on the
testbench and optical profiles and 15/64 on the long-reach profile. The
tracking form is swept twice, with these taps held at every phase (fixed)
and with the fit repeated at every phase (re-fitted), as the taps would
follow a slow phase change.

.. list-table::
   :header-rows: 1

   * - Profile
     - SNR
     - Acquisition zero
     - Tracking, fixed, ``tau`` 0
     - Tracking, re-fitted, ``tau`` 0 (distance, Kd)
     - Kd acquisition over tracking
     - Acquisition form at this state
   * - Testbench
     - 20.1 dB
     - +8.2
     - no zero, ``P`` -21,869 to -23
     - -29.5 (-37.7, -349), and +39.8 (+31.6, -643)
     - 0.89
     - stable zero +10.2, slip mean +0.91
   * - Testbench
     - 18.1 dB
     - +8.2
     - no zero
     - -29.6 (-37.8, -336), and +38.5 (+30.3, -379)
     - 0.87
     - stable zero +13.2, slip mean +0.90
   * - Long reach
     - 18.8 dB
     - +10.6
     - no zero, ``P`` -16,520 to -830
     - -35.3 (-45.9, -260), and +35.6 (+25.0, -285)
     - 0.80
     - no zero, ``P`` 773 to 12,179
   * - Long reach
     - 16.8 dB
     - +10.6
     - no zero
     - -36.4 (-47.0, -200)
     - 0.97
     - no zero, ``P`` 1,122 to 11,133
   * - Optical
     - 20.7 dB
     - +8.2
     - no zero, ``P`` -21,256 to -1,961
     - -29.5 (-37.7, -350)
     - 0.76
     - stable zeros +10.6 and +46.3, slip mean +0.80
   * - Optical
     - 18.7 dB
     - +8.2
     - no zero
     - -29.6 (-37.8, -339)
     - 0.76
     - no zero, ``P`` 25 to 10,940

The Kd ratio compares the acquisition form at the cold start with the
tracking form re-fitted at its zero nearest the acquisition zero. It lies
between 0.76 and 0.97, within the factor of 2 that one pair of ``kp_shift``
and ``ki_shift`` allows for both forms.

With ``tau`` at 0 the tracking form settles 38 to 47 steps (0.29 to 0.37
UI) earlier than the acquisition form, where the first precursor of the
re-fitted equalizer is zero, so the loop steps by that much at the change.
The second stable zero, 25 to 32 steps late on the testbench and long-reach
profiles, lies where the eye is closed. With the taps held, the tracking form has no zero at all. Its most negative
``P`` lies at the acquisition zero, because later phases close the eye of a
filter with ``c[3]`` at 0. For the same reason no ``tau`` puts a stable
tracking zero at the acquisition zero. The whole ``tau`` nearest to it (11
on the testbench and optical profiles at the error-rate SNR) leaves ``P``
positive at every phase, and on the long-reach profile ``tau`` 8 gives a
zero 15 steps early (re-fitted).

The y form must not stay in use once ``alpha`` has adapted. On
the long-reach profile and on the optical profile 2 dB below its error-rate
SNR it has no zero at the adapted state, and elsewhere it is biased by 80 %
to 91 % of 4,608 over a slip. The cause is the target: at an outer
transition ``y[i] + y[i-1]`` keeps ``alpha`` times the two previous levels,
so the sum of the equalized samples should have ``alpha * level[d[i-1]]``
and ``alpha * level[d[i-2]]`` removed. The e form removes them.

The e form after capture
------------------------

After capture the taps, the levels and ``alpha`` adapt while the loop keeps
the acquisition form. Three states are swept on each profile, with the taps
and levels fitted as in the previous section (``c[3]`` and ``c[5]`` at 0,
``c[4]`` at 128, a common gain on the transmitted levels):

.. list-table::
   :header-rows: 1

   * - State
     - ``alpha``
   * - Taps adapted, ``alpha`` 0
     - held at 0 while the taps and levels are fitted
   * - Half
     - held at half its least-squares value at the same phase
   * - Adapted
     - fitted with the taps and levels

The least-squares fit on the transmitted symbols stands in for the
sign-sign LMS and the level estimator, which these sweeps do not run. Each
state is swept twice. In the refitted sweep the state is fitted again at every phase, as
the taps follow a slow phase change, and its stable zero is where the loop
and the taps settle together. The zero is taken nearest the settled zero of
the state before, starting from the cold-start zero. In the held sweep the
state fitted at that zero is kept at every phase, which is what the loop
sees over a step or a slip, so Kd, the slip mean and the acceptance come
from it. On the adapted state the tracking form is swept with ``tau`` 0, held
and refitted, and its stable zero nearest the settled e zero gives the step
of the form change.

Phases are in interpolator steps from the pulse peak, Kd is in ``P`` per step
per word, and the slip mean is given over 2,304 and over 4,608.

.. list-table::
   :header-rows: 1

   * - Profile
     - SNR
     - State (``alpha``)
     - Settled zero
     - Stable zeros, held (Kd)
     - Slip mean, held
     - Tracking zero, held and refitted (from the e zero)
   * - Testbench
     - 20.1 dB
     - cold start (0)
     - +8.2
     - +8.2 (-310), +44.9 (-77)
     - +0.113, +0.057
     -
   * -
     -
     - taps adapted (0)
     - +7.6
     - +7.6 (-367), +43.6 (-67)
     - +0.154, +0.077
     -
   * -
     -
     - half (8.4/64)
     - -2.5
     - -43.5 (-123), -2.6 (-471)
     - -0.046, -0.023
     -
   * -
     -
     - adapted (30.9/64)
     - -31.1
     - -31.0 (-379)
     - -1.225, -0.613
     - -28.7 (+2.4), -29.5 (+1.6)
   * - Testbench
     - 18.1 dB
     - cold start (0)
     - +8.2
     - +8.2 (-293)
     - +0.115, +0.058
     -
   * -
     -
     - taps adapted (0)
     - +7.6
     - +7.6 (-344)
     - +0.151, +0.075
     -
   * -
     -
     - half (8.4/64)
     - -2.6
     - -41.3 (-20), -2.7 (-437)
     - -0.068, -0.034
     -
   * -
     -
     - adapted (31.6/64)
     - -31.9
     - -32.0 (-367)
     - -1.263, -0.631
     - -28.4 (+3.4), -29.6 (+2.2)
   * - Long reach
     - 18.8 dB
     - cold start (0)
     - +10.6
     - +10.6 (-207)
     - +0.071, +0.036
     -
   * -
     -
     - taps adapted (0)
     - +9.1
     - +9.1 (-295)
     - +0.127, +0.064
     -
   * -
     -
     - half (9.7/64)
     - -2.5
     - -43.1 (-105), -2.4 (-391)
     - -0.048, -0.024
     -
   * -
     -
     - adapted (40.0/64)
     - -40.2
     - -40.0 (-319)
     - -1.565, -0.782
     - -32.6 (+7.6), -35.3 (+4.9)
   * - Long reach
     - 16.8 dB
     - cold start (0)
     - +10.6
     - +10.6 (-195)
     - +0.078, +0.039
     -
   * -
     -
     - taps adapted (0)
     - +9.1
     - +9.1 (-270)
     - +0.129, +0.064
     -
   * -
     -
     - half (9.8/64)
     - -2.6
     - -2.7 (-350)
     - -0.074, -0.037
     -
   * -
     -
     - adapted
     - none, refitted ``P`` -5,376 to -261
     -
     -
     - refitted -36.4
   * - Optical
     - 20.7 dB
     - cold start (0)
     - +8.2
     - +8.2 (-267)
     - +0.080, +0.040
     -
   * -
     -
     - taps adapted (0)
     - +7.6
     - +7.6 (-310)
     - +0.112, +0.056
     -
   * -
     -
     - half (8.5/64)
     - -2.6
     - -2.7 (-425)
     - -0.021, -0.011
     -
   * -
     -
     - adapted (31.1/64)
     - -31.1
     - -31.0 (-372), +60.6 (-148)
     - -1.089, -0.544
     - -28.9 (+2.2), -29.5 (+1.6)
   * - Optical
     - 18.7 dB
     - cold start (0)
     - +8.2
     - +8.2 (-259)
     - +0.086, +0.043
     -
   * -
     -
     - taps adapted (0)
     - +7.6
     - +7.6 (-295)
     - +0.114, +0.057
     -
   * -
     -
     - half (8.4/64)
     - -2.6
     - -2.7 (-393)
     - -0.034, -0.017
     -
   * -
     -
     - adapted (31.8/64)
     - -32.0
     - -32.0 (-357), +59.6 (-107)
     - -1.163, -0.581
     - -28.6 (+3.4), -29.6 (+2.4)

The e form moves its zero from about +8 at the cold start, through about -3
at half ``alpha``, to about -31 once ``alpha`` has adapted on the testbench
and optical profiles. There the tracking form at ``tau`` 0 reads zero 2.2 to
3.4 steps later on the held state (1.6 to 2.4 refitted), at the error-rate
SNR and 2 dB below. The form change is therefore a step of at most 3.4 steps
on these profiles, within the 6 steps that ``pi_code`` can move in one
cycle, where the y form left a step of 38 to 47 steps. The refitted slope at
the adapted zero is -59 to -70, so the taps and the phase settle there
together, but five to six times more slowly than the held slope of -357
to -379 suggests.

On the long-reach profile the answer is no. At 18.8 dB the refitted sweep
only just reaches zero (largest ``P`` 14 per word, slope -24) at -40.2 with
``alpha`` at 40/64, and the held tracking zero is 7.6 steps later. At
16.8 dB the refitted ``P`` of the adapted state is negative at every phase,
so the phase keeps moving early while ``alpha`` adapts and there is no
settled zero to change forms from.

Note the following about the states on the way:

* At half ``alpha`` the tracking form at ``tau`` 0 has no zero within 36
  steps of the e zero, and none at all on the long-reach profile at 16.8 dB
  and on the optical profile. The form change must therefore wait until
  ``alpha`` has adapted, and not only until the error count has dropped.
* Held, the e form has a second, weaker stable zero near -43 at half
  ``alpha`` on the testbench profile and on the long-reach profile at
  18.8 dB, and near +60 once ``alpha`` has adapted on the optical profile.
  A slip or a large step on these states can end there.
* Held on the adapted state, the slip mean is -1.09 to -1.57 times 2,304
  wherever the zero settles. A sweep that resumes on the acquisition form
  after a loss of lock, before the banks are restored, is pulled negative by
  more than the sweep step on a slipping loop, so it cannot pass upward.
  With the taps adapted and ``alpha`` at 0 or at half its value, the slip
  mean stays within 16 % of 2,304.

Running the sweeps
------------------

The figures on this page come from the sweep script, run from ``dv/``:

.. code-block:: text

   python3 -m model.cdr_sweep

It checks the BER at each error-rate SNR, then prints the 1/16 UI table,
the zeros, slopes and slip means of every form, the informative share, the
three states after capture and the y form at the form change, for each
profile at the error-rate SNR and 2 dB below. It took 13 to 15 minutes with two
worker processes (``--jobs``, default 2) on a shared machine. ``--symbols``
sets the symbols per phase (default 2^20).

``dv/tests/test_cdr_sweep.py`` checks the CTLE rule and amplitudes, the
long-reach ``alpha`` and the BER at each error-rate SNR, with 2^17 symbols
per phase in the sweeps. On each profile at its error-rate SNR it applies
the acceptance rule to the y form and to the e form at the cold start, and
checks that the e form equals the y form there. On the adapted state it
checks that the held tracking zero lies within 6 steps of the settled e
zero, and applies the acceptance rule to the held e form. The file takes
about 55 seconds in one process. Its failing cases are listed in
:doc:`known_issues`.
