FFE implementation
==================

``jw_ffe`` is built as a two-parallel fast FIR. Output lanes are taken in
pairs, and the 24-tap filter of every pair is split into three 12-tap
sub-filters over the even taps, the odd taps and the tap sums:

.. code-block:: text

   A[j] = sum over k of c[2k]            * x[2j + 4 - 2k]
   B[j] = sum over k of c[2k+1]          * x[2j + 5 - 2k]
   C[j] = sum over k of (c[2k] + c[2k+1]) * (x[2j + 4 - 2k] + x[2j + 5 - 2k])

   y[2j]   = A[j] + B[j-1]
   y[2j+1] = C[j] - A[j] - B[j]

Here ``j`` counts the pairs of the word and ``k`` runs from 0 to 11. Pair 0
needs ``B[-1]``, which is formed again from the history instead of being
taken from the previous word, because that word may have used another tap
set. A word of ``N_LANES`` lanes therefore has ``N_LANES/2`` even and cross
sub-filters and ``N_LANES/2 + 1`` odd ones, 18 products per lane instead of
24. The fast FIR is exact in integer arithmetic, so ``y`` equals the direct
form bit for bit.

Arithmetic
----------

Every product is formed as radix-4 Booth partial products. The taps are
recoded into five one-hot digits per tap once per word, and every sample and
pair sum provides its multiples (1, 2, -1 and -2 times its value) once, for
all the products that use it. A partial product is therefore a 4-way select
per bit, with no correction bit. Each row enters the tree with its sign bit
inverted, and one constant row per sub-filter removes the resulting offset.

Each sub-filter reduces its 61 rows (60 partial products and the constant
row) to a carry-save pair in a tree of 3:2 compressors (``jw_csa_tree``). The
pairs are combined in two small trees, 4 rows for ``y[2j]`` and 6 rows for
``y[2j+1]``, where ``-A`` and ``-B`` enter as inverted carry-save pairs. All
trees work modulo 2^21 (``FFE_SUM_W``), which is exact because every ``y``
sum fits in 21 bits, even where an intermediate sub-filter sum does not.

The rounding term 64 is placed in the constant rows. ``A`` carries it for
``y[2j]``. ``C`` carries 132, which is 64 for ``y[2j+1]``, 64 to cancel the
term that ``A`` brings with its negation, and 4 for the two inverted pairs.
Each lane therefore ends in one carry-propagate adder, followed by the shift
by 7 and the clip to 8 bits.

Pipeline
--------

The S3 word ``m`` is on ``x_i`` in cycle ``t_m + 3``. The FFE registers it and
computes ``y`` from registered samples only, so no input reaches the
multipliers directly.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Logic
     - Register at the end of the cycle
   * - ``t_m + 3``
     - tap load or update
     - ``x_s4``, ``flags_s4`` (word ``m``), active tap set
   * - ``t_m + 4``
     - Booth recoding of the active set
     - ``x_s5`` (word ``m``), ``x_s4`` (word ``m+1``), ``tail_s5`` (19
       samples before word ``m``), digit registers
   * - ``t_m + 5``
     - pair sums, multiples, partial products, all trees
     - ``sum_s6``, ``carry_s6``, ``flags_s6``
   * - ``t_m + 6``
     - carry-propagate add, shift, clip
     - ``y_s7`` (``y_o``), per-lane clip flags, ``flags_s7`` (``y_flags_o``)
   * - ``t_m + 7``
     - count of clipped lanes
     - ``clip_count_s8``
   * - ``t_m + 8``
     - saturating add, clear
     - ``sat_count_o``

The multiply and the whole reduction share one stage, because the trees fit
in it at 16 lanes with 450 ps to spare and a carry-save pair per lane is the
narrowest point of the reduction to register. A register inside the trees
would hold several rows of 21 bits per lane instead of two. The sum stage is
lightly loaded.

The history holds the 19 samples before the word in ``tail_s5``. With fewer
than 19 lanes these samples span more than one earlier word, and the valid
flag of ``y`` is then the AND over every word that the output reaches, not
only words ``m-1``, ``m`` and ``m+1``.

Tap sets
--------

The active set and the epoch bit are the only tap state that software sees
(``taps_o``, ``tap_epoch_o``). The digit registers of the three sub-filters,
including the recoded tap sums, are loaded every cycle from the active set, so
every sub-filter of a word uses the set that was active in cycle ``t_m + 4``.

.. list-table::
   :header-rows: 1

   * - Event in cycle ``c``
     - Active set from cycle ``c + 1``
     - Epoch
   * - ``x_flags_i.tap_mark`` set
     - ``tap_stage_i``
     - toggles
   * - ``upd_valid_i`` set, ``upd_epoch_i`` equal to the epoch, no mark
     - ``upd_taps_i``
     - unchanged
   * - ``upd_valid_i`` set with another epoch, or with a mark
     - update dropped
     - as above

The saturation counter adds the clip count of a valid ``y`` word at the end
of cycle ``t_m + 8``, so ``FFE_SAT_CNT`` includes word ``m`` from cycle
``t_m + 9``. A clear in the same cycle wins, and the count saturates at
2^32 - 1.

The checker ``jw_ffe_checker`` is bound to every instance. It asserts that
the tap set changes only at a marked load or an accepted update and takes the
right value, that the epoch toggles only at a marked load, that ``y_flags_o``
follows the S3 flags with the valid rule above (so ``y`` is invalid after
reset until three valid S3 words have passed), and that the counter clears on
request and otherwise steps up by at most ``N_LANES``.

Synthesis
---------

You can synthesize and time the FFE, or any other module, with
``syn/synth.sh``, as :doc:`synthesis` describes:

.. code-block:: text

   syn/synth.sh jw_ffe rtl/jw_rxdsp.f N_LANES=48

Direct form against fast FIR
----------------------------

Both forms were synthesized with ``syn/synth.sh`` at ``N_LANES`` = 16. The
direct form used the same history, Booth rows and tree, with one tree of 121
rows per lane. The figures are from an earlier version of the flow, which
flattened the whole module and timed it without buffering.

.. list-table::
   :header-rows: 1

   * - Form
     - ``N_LANES``
     - Cells
     - Flops
     - Area (um²)
     - Register-to-register slack (ps)
     - Run time (s)
   * - Direct
     - 16
     - 100,855
     - 1,661
     - 13,408
     - 56
     - 2,246
   * - Two-parallel fast FIR
     - 16
     - 89,329
     - 2,017
     - 11,745
     - 450
     - 2,154

The fast FIR is 12% smaller at 16 lanes, and its share of the one extra odd
sub-filter per word falls as the lane count grows. Its trees are also half
as deep, which gives the slack above. The fast FIR is therefore the form
that is built. A three-parallel decomposition was not synthesized.

Both forms have 3 stages after the sample history. The worst slack of the
whole unit at 16 lanes is -3,291 ps, on the input-to-register path from
``x_flags_i.tap_mark`` to the 216 tap flops (436 loads on an unbuffered
input). The layout flow buffers this net. Register-to-output paths have more
than 1.9 ns of slack.

With the whole module flattened, runs at 48 and 144 lanes did not finish on
a shared machine, where one run at 16 lanes took about 37 minutes. The
present flow maps each kind of sub-filter once, and the full-size figures are
in :doc:`synthesis`.
