CDR detector sweeps
===================

From a main-cursor-only start the eye is closed and most decisions are
wrong, so the tracking form of the phase detector (see CDR (jw_cdr) in
:doc:`spec`) reads a large bias at almost every phase. An acquisition form is therefore proposed
for the cold start. It is Mueller-Muller on the equalized samples, counted
only over transitions between the two outer levels:

.. code-block:: text

   o[i]  = (d[i] == 3 && d[i-1] == 0) || (d[i] == 0 && d[i-1] == 3)
   pa[i] = o[i] ? -(y[i] + y[i-1]) * level[d[i]] : 0

It reads zero near ``h(1) = h(-1)``. The symmetric form
``p = e[n]*A[n-1] - e[n-1]*A[n]``, with ``A`` the level value of ``d`` and
counted over every transition, is the alternative. This page gives
floating-point sweeps of all three forms over the sampling phase on the
channel profiles behind a CTLE. The block in this revision has the tracking
form only, so the acquisition and symmetric figures describe candidates, not
the RTL.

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
number of contributing lanes per word.

A zero is a sign change between two points of the 1/16 UI table, located
again at every interpolator step (1/128 UI) inside that interval. Its slope
is a straight-line fit over the 8 steps around it, in ``P`` per step per
word, which is the detector gain ``Kd``. A zero is stable where the slope is
negative, because ``P`` is negative when the sampling point is late and the
loop moves the phase toward a stable zero. The slip mean is the mean of the
16 table points from -0.5 to +0.4375 UI, against the drive of 4,608
(``sweep_step * 2**ki_shift`` at the register defaults) that cancels the
sweep. A form is accepted when it has exactly one stable zero and a slip
mean below a third of 4,608 (1,536).

Cold-start sweeps
-----------------

The tables give the sweeps at the error-rate SNR.

Testbench profile at 20.1 dB:

==========  =============  ===========  ===========  ==========  ===========
Phase (UI)  Acquisition P  Outer lanes  Symmetric P  Tracking P  Transitions
==========  =============  ===========  ===========  ==========  ===========
   -0.5000           -634          1.3       -6,398      -8,368         91.4
   -0.4375            420          1.0        5,933      -1,991         95.1
   -0.3750            988          2.0        6,364        -825         96.3
   -0.3125            939          3.3          856      -2,171         95.7
   -0.2500            226          4.0       -6,215      -4,555         95.3
   -0.1875            359          4.3       -7,782      -5,173         96.0
   -0.1250          3,037          6.2        5,146        -151         96.6
   -0.0625          4,195          8.7       13,326       1,105         97.7
   +0.0000          2,565          9.8        8,807      -2,907         98.5
   +0.0625             67          9.6          139      -6,969         97.8
   +0.1250         -2,168          8.3       -7,096      -8,725         95.7
   +0.1875         -3,089          6.2       -7,255      -6,495         93.6
   +0.2500         -1,526          3.9        2,524        -763         93.6
   +0.3125            152          3.3        7,267         719         92.8
   +0.3750           -325          3.6          466      -4,051         91.2
   +0.4375         -1,031          2.8       -7,965      -9,013         90.5
==========  =============  ===========  ===========  ==========  ===========

Long-reach profile at 18.8 dB:

==========  =============  ===========  ===========  ==========  ===========
Phase (UI)  Acquisition P  Outer lanes  Symmetric P  Tracking P  Transitions
==========  =============  ===========  ===========  ==========  ===========
   -0.5000           -536          1.3       -5,875      -7,626         90.0
   -0.4375             48          0.7        2,849      -3,278         93.7
   -0.3750            542          1.2        5,837      -1,143         95.1
   -0.3125            715          2.2        1,616      -2,379         94.8
   -0.2500            409          3.0       -3,971      -4,461         94.3
   -0.1875            124          3.3       -6,865      -5,305         94.2
   -0.1250          1,160          3.9       -1,075      -2,271         94.2
   -0.0625          2,472          5.5        6,788         699         94.1
   +0.0000          2,079          6.6        6,758        -462         94.0
   +0.0625            552          6.8        1,612      -3,200         93.2
   +0.1250         -1,044          6.1       -3,415      -4,998         91.8
   +0.1875         -1,924          4.7       -4,304      -4,584         90.7
   +0.2500         -1,337          3.2          771      -2,117         91.1
   +0.3125            -79          2.6        4,908      -1,022         90.8
   +0.3750            -24          2.8        1,063      -3,924         89.1
   +0.4375           -540          2.4       -5,632      -7,595         88.1
==========  =============  ===========  ===========  ==========  ===========

Optical profile at 20.7 dB:

==========  =============  ===========  ===========  ==========  ===========
Phase (UI)  Acquisition P  Outer lanes  Symmetric P  Tracking P  Transitions
==========  =============  ===========  ===========  ==========  ===========
   -0.5000           -337          0.6       -6,797      -8,649         91.6
   -0.4375            232          0.5        3,685      -2,905         94.9
   -0.3750            700          1.4        3,331      -2,211         96.6
   -0.3125            991          2.8       -1,964      -3,570         96.4
   -0.2500            617          3.8       -6,983      -5,115         95.7
   -0.1875            290          4.3       -5,741      -5,088         95.9
   -0.1250          2,113          5.6        6,787        -568         96.1
   -0.0625          3,422          7.5       13,582         524         97.3
   +0.0000          2,202          8.5        8,866      -3,142         98.3
   +0.0625             63          8.4           41      -7,071         97.9
   +0.1250         -1,876          7.3       -7,630      -9,087         95.8
   +0.1875         -2,626          5.6       -8,693      -7,433         93.3
   +0.2500         -1,190          4.0         -193      -2,459         92.7
   +0.3125            -49          3.5        5,765        -200         91.6
   +0.3750           -666          3.3        1,124      -3,775         91.0
   +0.4375           -941          2.0       -6,813      -8,419         91.2
==========  =============  ===========  ===========  ==========  ===========

The zeros, in interpolator steps from the pulse peak, at the error-rate SNR
and 2 dB below:

.. list-table::
   :header-rows: 1

   * - Profile
     - SNR
     - Form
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
noise smooths the sweep. Its slip mean is 4 % to 6 % of 4,608 everywhere.
The symmetric form has three stable zeros on every profile, so it is not
usable from the cold start. The tracking form is biased by 72 % to 94 % of
4,608 over a slip, because most decisions are wrong.

Note that the acquisition form counts few lanes. Its ``P`` lies between
-3,089 and 4,195 on the testbench profile, -1,924 and 2,472 on the
long-reach profile and -2,626 and 3,422 on the optical profile (error-rate
SNR), so it never reaches the 4,608 that cancels the sweep, nor on the
long-reach profile the default ``capture_thr`` of 3,072. Only 0.5 to 10
outer transitions per word contribute, fewer than the default
``cdr_tr_min`` of 16 if the count of the acquisition form is used for it.
At the register defaults the loop therefore cannot follow the sweep on the
acquisition form. Just to reach 4,608 in both directions, its terms need a
gain of 1.5 on the testbench profile, 2.4 on the long-reach profile and 1.8
on the optical profile, or ``sweep_step`` must be smaller by those factors.

At the form change
------------------

The loop changes to the tracking form once the equalizer has adapted. This
state is modelled by the least-squares fit at the acquisition zero (the
stable zero nearest the pulse peak), with ``c[4]`` at 128 and ``c[3]`` and
``c[5]`` at 0, because ``c[3]`` holds ``pre`` while the CDR is enabled and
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

The acquisition form must not stay in use once ``alpha`` has adapted. On
the long-reach profile and on the optical profile 2 dB below its error-rate
SNR it has no zero at the adapted state, and elsewhere it is biased by 80 %
to 91 % of 4,608 over a slip. The cause is the target: at an outer
transition ``y[i] + y[i-1]`` keeps ``alpha`` times the two previous levels,
so the sum of the equalized samples should have ``alpha * level[d[i-1]]``
and ``alpha * level[d[i-2]]`` removed, or ``alpha`` should stay at 0 until
the change.

Running the sweeps
------------------

The figures on this page come from the sweep script, run from ``dv/``:

.. code-block:: text

   python3 -m model.cdr_sweep

It checks the BER at each error-rate SNR, then prints the 1/16 UI table,
the zeros, slopes and slip means of every form and the sweeps at the form
change for each profile at the error-rate SNR and 2 dB below. It took 20
minutes with two worker processes (``--jobs``, default 2). ``--symbols``
sets the symbols per phase (default 2^20).

``dv/tests/test_cdr_sweep.py`` checks the CTLE rule and amplitudes, the
long-reach ``alpha``, the BER at each error-rate SNR and the acceptance
rule on each profile at its error-rate SNR, with 2^17 symbols per phase. It
takes about 35 seconds. The testbench profile fails the acceptance rule
with its second zero and is listed in :doc:`known_issues`.
