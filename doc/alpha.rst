Target alpha
============

The DFE and the MLSE decide on the ``1+alpha*D`` target, so the FFE has to
shape the pulse to a main cursor and a first postcursor of ``alpha`` times
the main cursor. The first postcursor can be cancelled by ``c[5]`` or kept
by ``alpha``. With ``c[5]`` free the MSE hardly changes along the line on
which the two trade it, while the error rate changes by a factor of two or
more along the same line, so the MSE cannot choose ``alpha``. Before lock
``alpha`` adapts by sign-sign with ``c[5]`` held, which brings it within a
few thousand words to the natural first postcursor of the sampling phase. At
lock ``c[5]`` is released and a search sets ``alpha``. The search steps
``alpha`` by 1/64 after every block of words in the direction that whitens
the error at the detector input, moves ``c[5]`` with every step, and holds
``alpha`` after a programmed number of reversals.

Error rate against alpha
------------------------

The tables give the floating-point receiver at the phase where the CDR
detector settles and at the error-rate SNR of each build, found as the
top-level error-rate tests find them: the phase from the zero of the
detector S-curve, the SNR where the build's floating-point detector at its
MMSE ``alpha`` gives a BER of about 1e-4. At every ``alpha`` the FFE has the
MMSE taps for the ``1+alpha*D`` target with ``c[5]`` free, designed at that
phase and SNR. The Viterbi runs over blocks of 4,096 symbols with 128
symbols of overlap on each side, which decides exactly as the serial Viterbi
with unbounded traceback on the checks of the model tests, and the DFE is
the one-tap DFE of the same target. Every point counts two million symbols, and
every ``alpha`` sees the same noise. The MSE is against the outer level. The
lag correlation ``rho1`` is the mean of ``e[n]*e[n-1]`` over the mean of
``e[n]**2``, with ``e`` formed from the DFE decisions as the block forms it.
The figures come from ``python3 dv/model/alpha_curves.py`` (about 25 minutes
on one core), which prints the same tables with the alphas that each figure
picks.

Testbench profile, sampled at 0.065 UI, at 18.68 dB for the Viterbi and 19.42 dB for the DFE:

.. list-table::
   :header-rows: 1

   * - alpha
     - MSE (dB)
     - rho1
     - Viterbi BER
     - rho1, DFE SNR
     - DFE BER
   * - 0/64
     - -19.47
     - -0.405
     - 7.49e-04
     - -0.420
     - 2.83e-04
   * - 2/64
     - -19.59
     - -0.383
     - 5.72e-04
     - -0.395
     - 2.49e-04
   * - 4/64
     - -19.69
     - -0.358
     - 4.45e-04
     - -0.369
     - 2.16e-04
   * - 6/64
     - -19.80
     - -0.332
     - 3.47e-04
     - -0.342
     - 1.88e-04
   * - 8/64
     - -19.89
     - -0.305
     - 2.71e-04
     - -0.314
     - 1.60e-04
   * - 10/64
     - -19.98
     - -0.276
     - 2.19e-04
     - -0.284
     - 1.41e-04
   * - 12/64
     - -20.06
     - -0.246
     - 1.77e-04
     - -0.253
     - 1.27e-04
   * - 14/64
     - -20.13
     - -0.216
     - 1.46e-04
     - -0.222
     - 1.13e-04
   * - 16/64
     - -20.19
     - -0.184
     - 1.24e-04
     - -0.190
     - 1.07e-04
   * - 18/64
     - -20.24
     - -0.152
     - 1.11e-04
     - -0.157
     - 1.01e-04
   * - 20/64
     - -20.28
     - -0.120
     - 9.73e-05
     - -0.124
     - 9.38e-05
   * - 22/64
     - -20.32
     - -0.088
     - 9.38e-05
     - -0.092
     - 9.12e-05
   * - 24/64
     - -20.34
     - -0.056
     - 9.07e-05
     - -0.059
     - 9.00e-05
   * - 26/64
     - -20.35
     - -0.025
     - 8.93e-05
     - -0.028
     - 9.25e-05
   * - 28/64
     - -20.36
     - +0.005
     - 9.12e-05
     - +0.003
     - 9.90e-05
   * - 30/64
     - -20.35
     - +0.035
     - 8.88e-05
     - +0.033
     - 1.06e-04
   * - 32/64
     - -20.33
     - +0.063
     - 9.25e-05
     - +0.062
     - 1.16e-04
   * - 34/64
     - -20.30
     - +0.089
     - 9.43e-05
     - +0.089
     - 1.28e-04
   * - 36/64
     - -20.26
     - +0.114
     - 1.02e-04
     - +0.114
     - 1.42e-04
   * - 38/64
     - -20.21
     - +0.137
     - 1.06e-04
     - +0.138
     - 1.70e-04
   * - 40/64
     - -20.16
     - +0.158
     - 1.12e-04
     - +0.159
     - 2.11e-04
   * - 42/64
     - -20.09
     - +0.176
     - 1.19e-04
     - +0.178
     - 2.73e-04
   * - 44/64
     - -20.01
     - +0.192
     - 1.27e-04
     - +0.196
     - 3.49e-04
   * - 46/64
     - -19.93
     - +0.206
     - 1.38e-04
     - +0.211
     - 4.46e-04
   * - 48/64
     - -19.84
     - +0.219
     - 1.46e-04
     - +0.224
     - 5.53e-04

Long reach profile, sampled at 0.083 UI, at 18.77 dB for the Viterbi and 20.24 dB for the DFE:

.. list-table::
   :header-rows: 1

   * - alpha
     - MSE (dB)
     - rho1
     - Viterbi BER
     - rho1, DFE SNR
     - DFE BER
   * - 0/64
     - -18.71
     - -0.459
     - 1.79e-03
     - -0.501
     - 3.30e-04
   * - 2/64
     - -18.84
     - -0.442
     - 1.41e-03
     - -0.481
     - 2.77e-04
   * - 4/64
     - -18.98
     - -0.424
     - 1.11e-03
     - -0.459
     - 2.35e-04
   * - 6/64
     - -19.10
     - -0.404
     - 8.74e-04
     - -0.435
     - 1.98e-04
   * - 8/64
     - -19.23
     - -0.382
     - 6.86e-04
     - -0.410
     - 1.67e-04
   * - 10/64
     - -19.34
     - -0.358
     - 5.36e-04
     - -0.383
     - 1.47e-04
   * - 12/64
     - -19.45
     - -0.333
     - 4.27e-04
     - -0.355
     - 1.24e-04
   * - 14/64
     - -19.55
     - -0.306
     - 3.46e-04
     - -0.326
     - 1.13e-04
   * - 16/64
     - -19.64
     - -0.278
     - 2.82e-04
     - -0.296
     - 1.00e-04
   * - 18/64
     - -19.73
     - -0.248
     - 2.45e-04
     - -0.264
     - 8.88e-05
   * - 20/64
     - -19.80
     - -0.218
     - 2.10e-04
     - -0.232
     - 7.88e-05
   * - 22/64
     - -19.87
     - -0.187
     - 1.76e-04
     - -0.200
     - 7.25e-05
   * - 24/64
     - -19.92
     - -0.156
     - 1.57e-04
     - -0.167
     - 6.93e-05
   * - 26/64
     - -19.97
     - -0.125
     - 1.42e-04
     - -0.135
     - 7.12e-05
   * - 28/64
     - -20.00
     - -0.094
     - 1.35e-04
     - -0.102
     - 7.05e-05
   * - 30/64
     - -20.02
     - -0.064
     - 1.26e-04
     - -0.071
     - 7.00e-05
   * - 32/64
     - -20.03
     - -0.034
     - 1.25e-04
     - -0.040
     - 7.62e-05
   * - 34/64
     - -20.03
     - -0.006
     - 1.20e-04
     - -0.011
     - 8.05e-05
   * - 36/64
     - -20.02
     - +0.021
     - 1.24e-04
     - +0.017
     - 9.50e-05
   * - 38/64
     - -20.00
     - +0.047
     - 1.26e-04
     - +0.044
     - 1.07e-04
   * - 40/64
     - -19.96
     - +0.070
     - 1.30e-04
     - +0.069
     - 1.16e-04
   * - 42/64
     - -19.91
     - +0.091
     - 1.43e-04
     - +0.091
     - 1.27e-04
   * - 44/64
     - -19.86
     - +0.110
     - 1.50e-04
     - +0.112
     - 1.63e-04
   * - 46/64
     - -19.79
     - +0.128
     - 1.62e-04
     - +0.130
     - 1.93e-04
   * - 48/64
     - -19.71
     - +0.143
     - 1.88e-04
     - +0.147
     - 2.29e-04

Optical profile, sampled at 0.062 UI, at 19.15 dB for the Viterbi and 20.04 dB for the DFE:

.. list-table::
   :header-rows: 1

   * - alpha
     - MSE (dB)
     - rho1
     - Viterbi BER
     - rho1, DFE SNR
     - DFE BER
   * - 0/64
     - -19.80
     - -0.404
     - 8.08e-04
     - -0.419
     - 2.76e-04
   * - 2/64
     - -19.91
     - -0.381
     - 6.20e-04
     - -0.395
     - 2.36e-04
   * - 4/64
     - -20.02
     - -0.357
     - 4.85e-04
     - -0.369
     - 2.03e-04
   * - 6/64
     - -20.12
     - -0.331
     - 3.79e-04
     - -0.342
     - 1.76e-04
   * - 8/64
     - -20.22
     - -0.303
     - 3.05e-04
     - -0.314
     - 1.49e-04
   * - 10/64
     - -20.30
     - -0.275
     - 2.55e-04
     - -0.284
     - 1.34e-04
   * - 12/64
     - -20.38
     - -0.245
     - 2.08e-04
     - -0.254
     - 1.16e-04
   * - 14/64
     - -20.45
     - -0.215
     - 1.67e-04
     - -0.222
     - 1.05e-04
   * - 16/64
     - -20.51
     - -0.183
     - 1.42e-04
     - -0.190
     - 9.47e-05
   * - 18/64
     - -20.57
     - -0.152
     - 1.26e-04
     - -0.157
     - 9.28e-05
   * - 20/64
     - -20.61
     - -0.119
     - 1.15e-04
     - -0.125
     - 8.62e-05
   * - 22/64
     - -20.64
     - -0.087
     - 1.08e-04
     - -0.092
     - 8.40e-05
   * - 24/64
     - -20.66
     - -0.056
     - 9.97e-05
     - -0.060
     - 8.67e-05
   * - 26/64
     - -20.68
     - -0.025
     - 9.60e-05
     - -0.028
     - 8.55e-05
   * - 28/64
     - -20.68
     - +0.006
     - 9.78e-05
     - +0.003
     - 9.00e-05
   * - 30/64
     - -20.67
     - +0.035
     - 9.70e-05
     - +0.033
     - 9.62e-05
   * - 32/64
     - -20.65
     - +0.063
     - 1.01e-04
     - +0.061
     - 1.05e-04
   * - 34/64
     - -20.62
     - +0.089
     - 1.03e-04
     - +0.088
     - 1.16e-04
   * - 36/64
     - -20.59
     - +0.114
     - 1.09e-04
     - +0.114
     - 1.28e-04
   * - 38/64
     - -20.54
     - +0.137
     - 1.15e-04
     - +0.137
     - 1.48e-04
   * - 40/64
     - -20.48
     - +0.158
     - 1.27e-04
     - +0.159
     - 1.86e-04
   * - 42/64
     - -20.41
     - +0.176
     - 1.35e-04
     - +0.178
     - 2.30e-04
   * - 44/64
     - -20.34
     - +0.192
     - 1.44e-04
     - +0.195
     - 3.00e-04
   * - 46/64
     - -20.25
     - +0.206
     - 1.57e-04
     - +0.211
     - 3.80e-04
   * - 48/64
     - -20.16
     - +0.218
     - 1.67e-04
     - +0.223
     - 5.06e-04

On every profile the Viterbi's BER stays within 1.1 times its best over
10/64 to 14/64 of ``alpha`` and the DFE's over 8/64. The DFE's best lies
4/64 to 10/64 below the Viterbi's, because its error propagation grows with
``alpha``. Both are far from the value that sign-sign adaptation with
``c[5]`` held has reached at lock (12/64 to 15/64 on every profile), which
is where the search starts.

Choosing the figure
-------------------

Error power
^^^^^^^^^^^

The sum of ``e**2`` over a block, weighted by ``1/(1 + alpha**2)`` on the
MLSE build and plain on the DFE build, was the first candidate. The
weight is the distance of the Viterbi's dominant error event. Note that
``e`` is formed with ``c[4]`` at its anchor, and the levels follow the eye
amplitude. The MMSE ``c[4]`` of the unanchored receiver falls from 185 to
154 over 0 to 48/64 on the testbench, so the anchored levels grow by 20 %
over that range and ``e**2`` by 1.6 dB with them. The error power in the
block's units therefore carries a scale that rises with ``alpha``. The
table gives where each figure is least on the curves above and the BER
there against the best of the curve.

.. list-table::
   :header-rows: 1

   * - Profile
     - Build
     - Block ``e**2`` figure least at
     - BER ratio
     - Level-normalized figure least at
     - BER ratio
     - Lag figure changes sign at
     - BER ratio
   * - Testbench
     - MLSE
     - 36/64
     - 1.15
     - 48/64
     - 1.65
     - 28/64
     - 1.03
   * - Testbench
     - DFE
     - 14/64
     - 1.26
     - 28/64
     - 1.10
     - 22/64
     - 1.01
   * - Long reach
     - MLSE
     - 36/64
     - 1.04
     - 48/64
     - 1.58
     - 34/64
     - 1.00
   * - Long reach
     - DFE
     - 18/64
     - 1.28
     - 32/64
     - 1.10
     - 28/64
     - 1.02
   * - Optical
     - MLSE
     - 36/64
     - 1.13
     - 48/64
     - 1.73
     - 28/64
     - 1.02
   * - Optical
     - DFE
     - 14/64
     - 1.25
     - 28/64
     - 1.07
     - 22/64
     - 1.00

On the MLSE build the weighted error power is least at 36/64 only through
the level scale. Normalized to the levels, as the distance argument
requires, it falls all the way to 48/64, where the BER is 1.6 times the
best. On the DFE build the plain error power is least 8/64 to 10/64 below
the BER optimum, which leaves little of the factor of 1.5 for the
fixed-point receiver.

Lag correlation
^^^^^^^^^^^^^^^

The Viterbi's Euclidean metric is matched to white noise. With ``c[5]``
free the FFE is close to the MMSE equalizer of every target on the line, and
what changes along the line is the colour of its error. At small ``alpha``
the FFE cancels the postcursor and enhances the noise at high frequencies,
so successive errors are negatively correlated. At large ``alpha`` the
target keeps more postcursor than the channel has, and they are positively
correlated. ``rho1`` crosses zero where the Viterbi's BER is least on every
profile, so the MLSE build steps ``alpha`` against the sign of

.. code-block:: text

   C = sum of e[i]*e[i-1]

over the block. The DFE build takes the same figure with a bias toward
smaller ``alpha``, ``64*C + lag_bias*S`` with ``S`` the sum of ``e[i]**2``
over the same lanes and ``lag_bias`` = 6, so it settles where ``rho1`` is
-6/64. The bias follows from the curves (4 gives BER ratios of 1.00, 1.10
and 1.03 on the three profiles, 6 gives 1.01, 1.01 and 1.00, 0 gives 1.10,
1.37 and 1.07).

``C`` needs no weights, no level normalization and no division, because the
sign of a correlation does not depend on the scale of ``e``. It depends on
the taps and not directly on ``alpha``, so a block measured while the taps
still follow an ``alpha`` step is delayed but not biased. Over a block of
20,000 symbols the standard deviation of ``rho1`` is about 0.007, against a
slope of about 0.015 per 1/64 near the zero.

``c[5]`` at the reset step shift of 10 follows an ``alpha`` change with a
time constant of about 300 words, and it settles 2.07 LSB away per 1/64 of
``alpha`` on the testbench (0 to 31 for a step from 13/64 to 28/64). Left to
itself it makes the rule overshoot the zero by 2/64 or 3/64. Each step of
``alpha`` by ``s`` therefore also adds ``s * anchor * 2**10`` to the ``c[5]``
accumulator, which with ``c[4]`` at 128 moves ``c[5]`` by 2 LSB per 1/64, so
the next block starts close to the taps of the new ``alpha``.

Search rule
-----------

The search follows the states of the architecture (PRE until lock, then RUN,
then HELD). On entering RUN it lets ``start_words`` considered words pass,
so that the first block starts on an eye that has converged. In RUN every
block holds ``alpha`` at the centre ``a``. A block counts the considered
words whose table ``alpha`` equals ``a``. The first ``settle_words`` only
settle, and the next ``block_words`` add their terms over the lanes of the
``LEVEL_LANES`` set:

.. code-block:: text

   C += sum over lanes with ok(i) and ok(i-1) of e[i]*e[i-1]
   S += sum over lanes with ok(i) of e[i]**2          (DFE build)
   lane 0 pairs with the last lane of the previous word

At the end of the block ``a`` steps down by 1/64 if ``64*C + lag_bias*S``
is positive and up by 1/64 if it is negative, and a zero figure gives no
step. ``a`` is clamped to 0 and ``alpha_max``, and ``c[5]`` takes the step
described above. A reversal is a step whose direction differs from the last
nonzero step, or a step blocked by a bound. After ``reversals`` reversals the
state becomes HELD. Restart, freeze, a
drop of ``cdr_lock`` and the table path are as in the architecture, with
the block in place of the group of four.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Figure, ``MLSE_EN`` = 1
     - sign of ``C`` (``lag_bias`` = 0)
     - zero of ``rho1`` at the Viterbi's best BER on every profile
   * - Figure, ``MLSE_EN`` = 0
     - sign of ``64*C + 6*S`` (``lag_bias`` = 6)
     - the DFE's best BER lies below the whitening point
   * - Step
     - 1/64, with ``c[5]`` moved by ``anchor/64`` per step
     - the register grid, and the taps of the new ``alpha`` from the next
       block on
   * - ``start_words``
     - 512
     - the level-normalized MSE, in windows of 512 words against the
       converged value, is 0.22 to 0.35 dB high at lock on the long reach
       and at most 0.08 dB high from 256 words after lock on every profile
   * - ``block_words``
     - 139 (20,016 symbols at 144 lanes)
     - resolves ``rho1`` to about half a step
   * - ``settle_words``
     - 32
     - the rule tolerates the tap lag, so the settling time only keeps the
       table update of a step and the first tap update out of the sums
       (0 to 128 all hold at 28/64 or 29/64 on the testbench)
   * - ``reversals``
     - 4
     - ``alpha`` passes the zero by at most 3/64 before it turns, and four
       reversals bring it back within 1/64 of the zero
   * - ``alpha_max``
     - 48/64
     - the search holds between 21/64 and 35/64 on every profile and never
       passes 38/64, inside the range where the MLSE windows hold

Dithered comparison
^^^^^^^^^^^^^^^^^^^

A rule that holds ``a - delta`` and ``a + delta`` in blocks in the order
low, high, high, low and compares the error-power figures of the two sides
was measured on the adaptive receiver below (``python3
dv/model/alpha_curves.py search --rule dither --profiles testbench``,
delta 2/64, four reversals, and ``--settle 700``, ``--post-follow on`` or
``--post-shift 8 --settle 128`` for the other rows). It holds anywhere
between the value at lock and the optimum, because ``c[5]`` follows an
``alpha`` change with its time constant of about 300 words, so most blocks
compare two ``alpha`` values with nearly the same ``c[5]``, which is the
case of ``c[5]`` held. Moving ``c[5]`` with the probes or speeding it up
helps, but where the search then reaches the optimum it takes about 18,000
words or more, and it still holds low on some seeds.

.. list-table::
   :header-rows: 1

   * - Case
     - Held alpha, three seeds
     - Capture to hold (words)
   * - Weighted figure, ``settle_words`` 64
     - 18/64, 15/64, 30/64
     - 6,580 to 17,948
   * - Weighted figure, ``settle_words`` 700
     - 20/64 (no hold), 19/64 (no hold), 24/64 (no hold)
     - none in 40,000
   * - Weighted figure, ``c[5]`` stepped with ``alpha``
     - 30/64, 31/64, 14/64
     - 4,956 to 19,572
   * - Weighted figure, ``c[5]`` step shift 8, ``settle_words`` 128
     - 32/64, 30/64, 37/64
     - 25,460 to 30,800
   * - Plain figure (DFE build), ``settle_words`` 64
     - 14/64, 13/64, 13/64
     - 4,956 to 5,768

Search on the adaptive receiver
-------------------------------

The adaptive receiver is a word-level fixed-point model at the detector
phase, at 144 lanes with every lane in both lane sets, built from the
bit-exact FFE, DFE, sign sums and level rules at the reset values of
``ADAPT_CTRL`` and ``LEVEL_CTRL``. Every update takes effect on the next
word, without the pipeline delays of the block. Word 0 is the capture, where
the taps, the levels and ``alpha`` start from their reset values. Lock comes
where the lock detector would declare it at its reset values, after five
windows of 128 words with at most 512 errors above 12. After the hold the
receiver runs 14,000 words more, and the BER is counted on them, from the
DFE decisions on the DFE build and from a serial Viterbi on the same ``y``
and references on the MLSE build. The figures come from ``python3
dv/model/alpha_curves.py search`` (three seeds per profile and build, about
20 minutes on one core). The float ratio is the largest floating-point BER
of the curves above at the held values, over the best of the curve.

.. list-table::
   :header-rows: 1

   * - Profile
     - Build
     - Lock (words after capture)
     - Held alpha (1/64)
     - Peak (1/64)
     - Capture to hold (words)
     - BER after the hold
     - Float ratio
     - Float best BER
   * - Testbench
     - MLSE
     - 896
     - 28, 29, 28
     - 29
     - 4,657 to 4,999
     - 8.71e-05 to 9.28e-05
     - 1.03
     - 8.88e-05
   * - Testbench
     - DFE
     - 896
     - 23, 23, 22
     - 24
     - 3,973 to 4,657
     - 9.62e-05 to 1.04e-04
     - 1.01
     - 9.00e-05
   * - Long reach
     - MLSE
     - 1,024
     - 35, 35, 35
     - 38
     - 6,495 to 7,179
     - 1.17e-04 to 1.26e-04
     - 1.00
     - 1.20e-04
   * - Long reach
     - DFE
     - 1,024
     - 29, 27, 29
     - 29
     - 4,614 to 5,298
     - 8.06e-05 to 1.00e-04
     - 1.03
     - 6.93e-05
   * - Optical
     - MLSE
     - 896
     - 28, 28, 28
     - 29
     - 4,657 to 5,341
     - 1.00e-04 to 1.06e-04
     - 1.02
     - 9.60e-05
   * - Optical
     - DFE
     - 896
     - 21, 21, 22
     - 24
     - 3,631 to 4,828
     - 1.05e-04 to 1.24e-04
     - 1.03
     - 8.40e-05

The time from capture to the hold at 144 lanes is 3,631 to 7,179 words
(0.52 to 1.03 million UI), of which 2,735 to 6,155 words come after lock.
It is set by ``start_words``, by the distance from the value at lock to the
zero of the figure at one step per block of 171 words, and by the four
reversals around the zero, so the long reach, whose zero lies farthest, is
the slowest. The BER after the hold is that of the fixed-point receiver,
with sign-sign taps and integer levels, so it lies above the floating-point
curve by the implementation loss. That loss is largest on the DFE build (up
to 1.4 and 1.5 times the best floating-point BER on the long reach and the
optical eye). The adaptive receiver held at fixed values of ``alpha``
(``python3 dv/model/alpha_curves.py converged``) gives 8.2e-5 to 9.7e-5 on
the long reach and 9.0e-5 to 1.09e-4 on the optical eye over 20/64 to 28/64,
so the loss does not come from the held value. Note that errors of the DFE
come in bursts, so two million symbols resolve its BER less finely than the
count of errors alone suggests.

Early lock and the bounds
^^^^^^^^^^^^^^^^^^^^^^^^^

A search that starts while the eye still converges meets a figure that the
residual ISI sets. The earliest lock that the lock detector can declare is
640 words after capture. With lock forced there and at word 300, which the
lock detector cannot produce, every start on the testbench and long-reach
profiles holds between 28/64 and 35/64 on the MLSE build and between 22/64
and 29/64 on the DFE build, and none passes 37/64 (``python3
dv/model/alpha_curves.py search --profiles long_reach testbench --locks 640
300 --ber-words 0``). Without ``start_words`` and the ``c[5]`` step, one
long-reach DFE start forced at word 300 held at 1/64. On the closed eye
``rho1`` was about zero, two steps took ``alpha`` to the lower bound, and
four blocked steps there counted as reversals. With ``alpha_max`` set to
16/64, below the zero of the figure on the testbench, ``alpha`` climbs to
16/64, never passes it, and holds there after four blocked steps.

What was run
------------

``dv/tests/test_alpha_curves.py`` runs in ``make test``. It checks that the
block-parallel floating-point detectors decide exactly as the serial ones,
that on every profile and build the sign change of the lag figure on a
4/64 grid over 200,000 symbols per point gives a floating-point BER within
1.5 times the best of that curve, that the search on the adaptive receiver
holds within that band on the testbench profile for both builds and after
the earliest lock on the long-reach DFE case, and that ``alpha_max`` bounds
it. The file takes 3 to 4 minutes of processor time. Set ``JW_ALPHA_FULL=1`` for
two million symbols per point on the 2/64 grid.

The search has not been run in the RTL or on the cycle-accurate model of the
block, so neither the table path nor the pipeline delays nor a running CDR
are in the figures above. The curves are taken at one phase per profile
with no frequency offset or jitter.
