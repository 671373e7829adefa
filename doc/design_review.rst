Design review
=============

The architecture was reviewed before any design work by working concrete
cases through it. The table keeps every finding that held, its severity, the
change made, and the test or run that covers it. A finding whose covering test
does not exist yet or does not pass says so in the last column.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1. ``rst_n`` during a swap leaves the in-flight state set, so a later
       swap waits for ever; ``presetn`` during a swap leaves later consumers
       with default shadows
     - high
     - staging copy in the data-path domain, reset only by ``rst_n``; the
       mark travels with every word; ``rst_n`` clears the in-flight state
     - ``test_top_stream.py`` ``reset_during_swap`` (both builds); ``test_apb_regs.py``
   * - R2. A gap in ``adc_valid`` freezes the CDR phase while the transmitter
       drifts
     - high
     - an invalid word is a held word: the phase advances at ``freq``
     - ``test_top_full.py`` ``lock_minus_200_precoded`` (gaps of 1, 20 and 200 cycles at -200 ppm) and ``lock_plus_200_gaps_burst`` (+200 ppm, see the known issues); ``test_top_stream.py`` ``gaps_bursts_precode``
   * - R3. Release of ``rst_n`` drops the software starting point
     - medium
     - the active banks and the FFE adaptation accumulators load from the
       committed banks on release
     - ``test_top_stream.py`` ``resets_in_traffic`` and ``reset_during_swap``; ``test_apb_regs.py``; ``jw_ffe_adapt_checker`` ``a_reload``
   * - R4. An adaptive update in flight undoes a swap
     - high
     - per-bank epoch toggled by the mark; stale updates are dropped
     - ``test_ffe.py`` (update with the current and a stale epoch, update meeting a mark); ``jw_ffe_adapt_checker`` (epoch toggle and reload at the mark); no top-level swap test with adaptation on yet
     - ``test_ffe.py`` (update with the current and a stale epoch, update meeting a mark); the FFE adaptation is not built; for the level tables the epoch and the one-mark-in-flight rule are asserted in ``jw_front_level_checker`` and ``jw_swap_checker``, and ``test_level_smoke.py`` swaps after adaptation, with no model check yet
   * - R5. The lock detector reports lock with no information
     - high
     - windows count informative words only and need a minimum of them;
       lock is blocked at the integrator limit and needs few large errors
     - ``test_top_full.py`` ``single_level_runs`` and ``integrator_limits``; ``test_cdr_unit.py``
   * - R6. The CDR cannot pull in 200 ppm through its loop delay
     - high
     - frequency sweep while not captured, stopped by the capture test
     - ``test_top_full.py`` ``lock_plus_200_gaps_burst``, ``lock_minus_200_precoded``, ``lock_other_offsets``
   * - R7. FFE precursor adaptation cancels the Mueller-Muller restoring force
     - high
     - ``c[3]`` held at a programmed value while the CDR loop is closed
     - ``jw_ffe_adapt_checker`` ``a_pre_hold``; no run with every loop on yet
   * - R8. The baseline loop and the level estimator trade the DC offset
     - medium
     - the common part of the level updates is removed exactly and the
       level sum is pulled to four times a programmed mean
     - ``test_level_smoke.py`` (level sum stays at ``4*LEVEL_MEAN`` and follows a change); the DC-offset run with the baseline loop is not written
   * - R9. Exported skew estimates carry the CDR phase
     - medium
     - the skew estimator removes the mean across lanes
     - ``jw_front_est_checker`` asserts that the lane updates of every word
       add up to zero, in ``test_front_est.py`` and every top-level run; the
       channel tests are not written (see the known issues)
   * - R10. The MLSE is about a million cells and one window does not lay out
     - high
     - branch metrics per window from carried ``y``, modulo path metrics,
       narrow widths, synthesis per distinct module, layout at reduced size
     - ``make synth`` (``jw_mlse_window``): 166,035 cells before buffering, +887 ps at the slow corner after buffering; no layout has been run
   * - R11. Two trellis steps per stage do not close at 2.71 ns
     - medium
     - one trellis step per stage with six parallel comparisons
     - ``make synth`` (``jw_mlse_window``): +887 ps register to register at 2.71 ns after buffering
   * - R12. The smallest passing window lengths make the disagreement test a
       coin toss
     - medium
     - W and T chosen for 5 or fewer expected disagreements in two million
       symbols at the largest alpha, on three seeds
     - ``test_mlse_windows.py``: 0 disagreements on three seeds at alpha 48/64 and 32/64, with W = 10 and the warm-up started from the DFE decision
   * - Asserting one reset alone asynchronously can corrupt the half of the
       block that keeps running
     - high
     - a reset acting alone asserts and releases through the synchronizer;
       only both resets together assert at once
     - ``test_apb_regs.py`` ``test_reset_sync_sim``; ``test_top_stream.py`` ``resets_in_traffic``
   * - A data-path reset makes the interpolator code jump, and the
       interpolator supplies the clock
     - high
     - the phase accumulator is cleared only by both resets together
     - ``test_cdr_unit.py`` ``datapath_reset_holds_phase``; ``test_top_stream.py`` ``resets_in_traffic``
   * - From a cold start the sweep passes the right frequency before lock
       can be declared, because unequalized ISI blocks the lock test
     - high
     - capture is judged from the detector alone and stops the sweep; the
       error count takes part only in ``cdr_lock``; adaptation waits for
       capture
     - ``test_top_full.py`` lock tests (capture stops the sweep); ``jw_ffe_adapt_checker`` ``a_hold_capture`` for the adaptation hold
   * - A data-path reset activates a half-written shadow bank
     - high
     - a committed copy of each bank, written by a swap request and reset
       only by ``presetn``, is loaded on release of ``rst_n``
     - ``test_apb_regs.py`` (release load from the committed copy); ``test_model_selfcheck.py`` ``test_swap_during_reset_and_release``
   * - F12. The second slicer takes new thresholds on a different word from
       the DFE, so at zero offset it disagrees with the main slicer around a
       threshold swap
     - low
     - the monitor keeps its own copy of the tables and loads it on the S10
       word that carries ``thr_mark``, so every word is measured with the
       tables that decided it
     - ``test_top_monitor.py`` ``monitor_exact`` on both builds: three
       threshold swaps (levels, offsets and ``alpha``) and the release load
       after ``rst_n`` at zero offset, with no disagreement; adaptive table
       updates are not built and are not covered
   * - Level updates that win against a threshold swap request in the same
       cycle can starve it, because a dithering level has an update ready
       each time the bank turns idle
     - high
     - no update is issued while a threshold swap request is in its access
       phase, so the request waits for at most the one mark in flight
     - ``test_level_smoke.py`` (20 swaps under adaptation on both builds,
       each waiting ``OUT_LAT`` cycles or less); ``jw_front_level_checker``
       asserts the hold-off

The top-level adaptation tests in ``test_top_adapt.py`` add to the covering
tests above: ``swap_under_traffic`` swaps both banks under traffic with both
adaptations running and checks that stale updates are dropped (R4),
``long_run_loops`` checks ``c[3]``, the phase, the level mean and the
baseline over two million UI after lock (R7, R8), and ``cold_start_exact``
runs the cold start with a DC offset bit-exact against the model. So far
``swap_under_traffic`` and ``cold_start_exact`` have run at 16 lanes with one
adaptation at a time, and ``long_run_loops`` has not run (see
:doc:`known_issues`). The same test, with level updates following one
another on the ``MLSE_EN`` = 1 build, checks that a threshold swap request
waits for at most the one mark already in flight.
   * - A start-up gain that clips every word holds an AGC that holds on
       saturation, so the AGC never steps down
     - high
     - the AGC holds only on words whose full-scale count exceeds
       ``SAT_LANE_LIMIT``; no gain-down decision is forced for such words
     - ``test_top_saturation.py`` ``agc_clipping_start``: expected failure, see the known issues
   * - ``e[n]`` uses ``d[n-1]``, so a loop term of lane ``i`` is wrong when
       lane ``i-1`` holds a clipped symbol
     - medium
     - the CDR detector term and the skew term leave out lane ``i`` when lane
       ``i-1`` is marked, and the skew term also when lane ``i+1`` is marked;
       the baseline, ``NE``, offset and gain terms leave out marked lanes only
     - ``test_top_saturation.py`` ``lane_marks_stream`` (bit-exact at 16 lanes); ``test_top_front_est.py`` ``estimators_with_marks``, not run until both units are in one build
   * - A software write of a lane value is lost to an estimator update
       computed before it and written after it
     - medium
     - updates are increments to the current accumulator, and a write in the
       cycle of an update wins with a zero fraction
     - ``test_top_front_est.py`` ``lane_writes_stream`` (53 writes met an update, bit-exact at 16 lanes; the 144-lane case is an expected failure) and ``freeze_and_restart``
   * - Mean removal by rounding lets the common part of the per-lane
       corrections drift
     - medium
     - every update is ``Nc*t[i] - T``, whose lanes add up to exactly zero
     - ``test_top_front_est.py`` ``test_model_update_sums_to_zero``; ``skew_trim_closed`` and ``skew_trim_common`` show the exported integer parts still drift, see the known issues
   * - An estimator accumulator that wraps turns a large correction into its
       opposite
     - medium
     - every accumulator is clamped to its range
     - ``test_top_front_est.py`` ``accumulator_limits`` (16 lanes, ``SKEW`` held at -128 and 127) and ``test_model_accumulators_clamp_and_writes_restart``
   * - A word on which every lane is marked has no contributing lane
     - low
     - its update is zero; it still counts for the estimator decimation
     - ``test_top_front_est.py`` ``estimators_with_marks``, not run until both units are in one build
