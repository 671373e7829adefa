Design review
=============

The architecture was reviewed before any design work by working concrete
cases through it (rows R1 to R12 and the unnumbered rows after them). The
plan for the adaptation, the per-lane saturation rule, the front estimators
and the monitors was reviewed the same way before they were built (rows F1
to F12). The later changes to the capture test (withdrawn before merging),
the AGC, the skew export and the cold start were reviewed from their
specification text (rows G1 to G11), and the later fixes of the front
estimators, the AGC and the adaptation loops from their specification and
the cycle-accurate model (rows L1 to L9).

The CDR acquisition from a cold start was reviewed as an architecture change
(rows C1 to C5), from its specification and register changes (rows K1 to
K10), and again after the detector sweeps changed the acquisition form (rows
M1 to M7). The move of the CDR detector to the FFE input was reviewed from
the plan (rows D1 to D5) and from its specification and detector sweeps
(rows E1 to E5). The direction of the acquisition sweep was changed after
the cold starts of the cycle-accurate model (row S1). The clamp residue of
the lock test and the capture rule against the slip pull were reviewed twice
from their plan (rows N1 to N4, then P1 to P7).

The frequency sweep was then replaced by a rotational frequency detector,
and the sign-sign rule for ``alpha`` after lock by a search on the lag-1
correlation of the error with ``c[5]`` free. The architecture of this change
was reviewed first (rows H1 to H5), then its plan (rows T1 to T14), and then
the amendment of the plan that replaced the dithered error-power compare of
the search by the lag-1 figure (rows U1 to U5). Earlier rows that were
written for the sweep now say what answers them, or that their mechanism is
gone.

The capture rule of the frequency detector was then changed so that cold
starts with sinusoidal jitter capture, and the plan of that change was
reviewed from the rule and the specification of the detector (rows V1 to
V4).

The table keeps every finding that held, its severity, the change made or
the reason for none, and the test or run that covers it. Where no test
covers a finding, the last column says so. The table does not say whether a
test passes. The failing tests are listed in :doc:`known_issues`.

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
     - the active banks and the FFE and level adaptation accumulators load
       from the committed banks on release
     - ``test_top_stream.py`` ``resets_in_traffic`` and ``reset_during_swap``; ``test_apb_regs.py``; ``jw_ffe_adapt_checker`` ``a_reload``; ``test_top_adapt.py`` ``cold_start_exact`` (both builds, 16 lanes, bit-exact from the release load)
   * - R4. An adaptive update in flight undoes a swap
     - high
     - per-bank epoch toggled by the mark; stale updates are dropped
     - ``test_ffe.py``; ``test_top_adapt.py`` ``swap_under_traffic`` (both builds, 16 lanes): tap and threshold swaps under traffic with both adaptations running, bit-exact, stale tap updates and level candidates dropped
   * - R5. The lock detector reports lock with no information
     - high
     - windows count informative words only and need a minimum of them;
       lock is blocked at the integrator limit and needs few large errors
     - ``test_top_full.py`` ``single_level_runs`` and ``integrator_limits``; ``test_cdr_unit.py``
   * - R6. The CDR cannot pull in 200 ppm through its loop delay
     - high
     - the frequency sweep was replaced by a rotational frequency detector,
       which drives the integrator from the rotation of (``P``, ``Q``) while
       not captured and declares capture once the pair stops turning (rows
       H1 and H2)
     - ``test_top_full.py`` ``lock_plus_200_gaps_burst``,
       ``lock_minus_200_precoded`` and ``lock_other_offsets``;
       ``test_top_cdr.py`` cold starts (``CASES_144`` and
       ``test_top_cdr_two_phases_sim``); ``test_top_loop_model.py``
       ``test_cold_start_lock``
   * - R7. FFE precursor adaptation cancels the Mueller-Muller restoring force
     - high
     - the phase detector works on the FFE input, so no tap moves its zero,
       and ``c[3]`` adapts like every tap but the anchored main cursor (the
       earlier hold of ``c[3]`` is removed)
     - ``test_cdr_sweep.py`` ``test_zero_kept_by_adaptation`` (the zero
       moves by at most 0.4 step from the cold to the adapted state); ``test_top_adapt.py`` ``long_run_loops`` is an expected failure (the phase wanders with every loop adapting), see the known issues
   * - R8. The baseline loop and the level estimator trade the DC offset
     - medium
     - the common part of the level updates is removed exactly and the
       level sum is pulled to four times a programmed mean
     - ``test_top_adapt.py`` ``cold_start_exact`` (cold start with a DC offset, bit-exact); ``test_level_smoke.py``; ``long_run_loops`` is an expected failure
   * - R9. Exported skew estimates carry the CDR phase
     - medium
     - every estimator update is ``Nc*t[i] - T``, whose lanes add up to zero
     - ``jw_front_est_checker`` (zero-sum updates in every run); ``test_top_front_est.py`` ``skew_trim_closed`` and ``skew_trim_common`` are expected failures until they run with the windowed estimate rounded half away from zero, see the known issues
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
     - the sweep was replaced by the frequency detector, whose capture
       comes from the turns of (``P``, ``Q``) alone. The error count takes
       part only in the form change and in ``cdr_lock``, and the taps, the
       levels and ``alpha`` hold until capture
     - ``test_top_full.py`` lock tests; ``jw_ffe_adapt_checker``
       ``a_hold_capture``; ``jw_level_adapt_checker`` ``a_alpha_held``;
       ``test_top_adapt.py`` ``cold_start_lock``
   * - A data-path reset activates a half-written shadow bank
     - high
     - a committed copy of each bank, written by a swap request and reset
       only by ``presetn``, is loaded on release of ``rst_n``
     - ``test_apb_regs.py`` (release load from the committed copy); ``test_model_selfcheck.py`` ``test_swap_during_reset_and_release``
   * - F1. A threshold swap and a table update reach the MLSE too close
       together, or updates starve a waiting swap
     - high
     - one in-flight state for swaps and updates until the marked word leaves
       the output unit; no update is issued while a swap request is in its
       access phase
     - ``jw_swap_checker`` and ``jw_front_level_checker``; ``test_level_smoke.py`` (20 swaps under adaptation); ``test_top_adapt.py`` ``swap_under_traffic`` and ``swap_against_update_exact``
   * - F2. A start-up gain that clips every word holds an AGC that holds on
       saturation
     - high
     - a run of ``2**agc_window`` clipped words steps the gain down by
       ``agc_step``, so a clipping start is left at one step per window
     - ``test_top_saturation.py`` ``agc_clipping_start``;
       ``jw_agc_sat_checker`` ``a_agc_clip_run_steps_down``
   * - F3. A mark skipped while an adaptive unit holds leaves its epoch out
       of step
     - high
     - the reload and epoch toggle run on every marked word, whatever the
       hold state or enable
     - ``jw_ffe_adapt_checker``; ``test_top_adapt.py`` ``swap_under_traffic``
   * - F4. A tap mark and an adaptive set meet at the FFE
     - medium
     - the marked load wins and the update is dropped
     - ``test_ffe.py`` (update meeting a mark); ``jw_ffe_checker``
   * - F5. ``e[n]`` uses ``d[n-1]``, so a term of lane ``i`` is wrong when
       lane ``i-1`` holds a clipped symbol
     - medium
     - adopted for the CDR detector, ``alpha``, the baseline sum, the
       offset, gain and skew estimators, the FFE adaptation and the level
       sums (lane ``-1`` is the last lane of the previous S10 word); ``NE``
       leaves out only the marked lane itself
     - ``test_front_est.py`` ``est_marked_neighbours``; ``test_front_unit.py``
       ``agc_baseline_random`` (random lane marks); ``jw_front_est_checker``
       ``a_marked_left``; ``test_adapt_model.py``
       ``test_ffe_sums_leave_out_the_neighbour_of_a_marked_lane`` and
       ``test_level_sums_neighbour_rule_and_zero_votes``; ``test_top_adapt.py``
       ``loop_rules_exact`` (scattered full-scale samples, both builds);
       ``jw_ffe_adapt_checker`` ``a_neighbour``; ``test_top_saturation.py``
       ``lane_marks_stream`` (bit-exact at 16 lanes)
   * - F6. A software write of a lane value is lost to an estimator update
       computed before it
     - medium
     - updates are increments to the current accumulator, and a write in the
       cycle of an update wins with a zero fraction
     - ``test_top_front_est.py`` ``lane_writes_stream`` (16 lanes, 53 writes met an update) and ``freeze_and_restart``
   * - F7. Mean removal by rounding lets the common part of the per-lane
       corrections drift
     - medium
     - exact mean removal, the lane updates add up to zero
     - ``test_top_front_est.py`` ``test_model_update_sums_to_zero``; ``jw_front_est_checker``
   * - F8. An accumulator that wraps turns a large correction into its
       opposite
     - medium
     - every tap, level, ``alpha`` and per-lane accumulator saturates
     - ``test_top_front_est.py`` ``accumulator_limits``; ``jw_ffe_adapt_checker``
   * - F9. Products of the old epoch still in the adder trees at the reload
     - low
     - the marked word clears the partial sums after every earlier word has
       been added
     - ``test_top_adapt.py`` ``swap_under_traffic`` (bit-exact through the swaps)
   * - F10. The loops cannot start when the unequalized eye is closed
     - medium
     - the taps, the levels and ``alpha`` wait for capture (the levels no
       longer adapt before it, because the sweep is gone), ``c[5]`` holds
       while ``alpha`` adapts by the sign-sign rule before lock, and the
       level step defaults to faster than the tap step
     - ``jw_level_adapt_checker`` ``a_alpha_held``; ``jw_ffe_adapt_checker``
       ``a_hold_capture`` and ``a_post_hold``; ``test_top_adapt.py``
       ``cold_start_lock`` and ``error_rate_long_reach``
   * - F11. Lane-set limits (stride 0, an empty set, every lane marked)
     - low
     - stride 0 acts as 1 in both lane sets, which share one format and
       ``jw_lane_set``; a front-estimator word with fewer than two
       contributing lanes is not eligible and does not count as one of the
       ``2**dec`` words
     - ``jw_ffe_adapt_checker`` lane-set properties; ``test_adapt_model.py``
       ``test_lane_sets_follow_one_rule``; ``test_top_adapt.py``
       ``loop_rules_exact``; ``test_front_est.py`` ``est_marked_neighbours``;
       ``jw_front_est_checker`` ``a_enough_lanes``
   * - F12. The second slicer takes new thresholds on a different word from
       the DFE
     - low
     - the monitor loads its tables on the S10 word that carries
       ``thr_mark`` or ``upd_mark``
     - ``test_top_monitor.py`` ``monitor_exact`` (three threshold swaps and the release load at zero offset, no disagreement); table updates are not covered by a test with the monitors built
   * - G1. The capture statistic sums the informative words but divides by
       the window length, so a window with gaps (78 of 128 words) reads a
       slipping loop at 3,300 per word as 2,011 and captures falsely
     - high
     - the block test was withdrawn before merging (its one-cycle block
       total failed timing), and the signed capture test stays
     - does not apply to this revision
   * - G2. A captured loop that slips keeps ``captured`` set, because loss of
       capture still uses the mean ``|P|``, which a slipping loop passes, so
       the sweep never restarts after a false capture
     - high
     - the capture test that it names is gone, because capture now comes
       from the frequency detector. The capture timeout clears ``captured``
       when ``cdr_lock`` has not set within ``capture_timeout`` windows,
       restores the banks and slews the phase before the detector runs again
     - ``test_top_cdr.py`` ``false_capture_timeout``; ``test_cdr_unit.py``
       ``capture_timeout_slew``; ``jw_cdr_capture_checker``
       ``a_dropped_capture_slews``
   * - G3. With ``freq_limit`` below ``sweep_limit`` the sweep pins at the
       limit and never turns, and no window at the limit counts toward
       capture, so the loop never locks
     - high
     - no longer applies, because ``sweep_limit`` and the sweep are gone.
       The frequency detector needs no turn at the limit, and a limit below
       the offset leaves it running with ``FREQ_LIMIT`` set and no lock (row
       T5)
     - ``test_top_cdr.py`` ``limit_below_offset``; ``test_top_full.py``
       ``integrator_limits``
   * - G4. ``sstall`` saturates at 2^32-1, so at ``lock_window`` 21 and above
       a slipping loop passes the capture test
     - low
     - the block test was withdrawn before merging (its one-cycle block
       total failed timing), and the signed capture test stays
     - does not apply to this revision
   * - G5. With ``agc_enable`` set, a burst of 160 clipped words steps the
       gain down 10 times, and the window rule takes at least as long to
       raise it again
     - medium
     - clip runs of ``2**agc_window`` words step the gain only until the
       first complete AGC window after ``agc_enable`` is set or ``AGC_CODE``
       is written, and after it only runs longer than ``overload_run`` (L6)
     - ``test_front_unit.py`` ``agc_baseline_settled_burst``;
       ``test_top_saturation.py`` ``agc_long_burst`` (16 lanes, bit-exact)
   * - G6. The skew window sum is not divided by the window length, so the
       gain of a trim loop grows with the square of ``2**dec`` and a long
       window makes the trim limit-cycle
     - medium
     - the window sum is shifted right by ``dec``, so the trim gain no longer
       depends on the window length
     - ``test_front_est.py`` ``est_skew_window_length`` (16 and 1,024 words);
       ``test_top_front_est.py`` ``skew_trim_long_window`` (1,024 words),
       ``skew_trim_closed`` and ``skew_trim_common``
   * - G7. The rounded lane estimates of one window do not add up to zero,
       so the common trim random-walks by about 1.8e-3 UI times the square
       root of the time in seconds
     - medium
     - the remainder of the division starts the next window, so the
       exported estimates of a lane add up to its updates within one LSB
     - ``test_front_est.py`` ``est_skew_common_drift`` (24,000 cycles, the
       integrated common part of ``adc_skew_est`` stays within its bound)
   * - G8. At 144 lanes with the MLSE the level tables change at most once
       per 54 cycles, and ``level_shift`` 8 gives a loop gain of about 2.3
       per update period, so the tables swing by about 3 units
     - high
     - words at S10 while the threshold bank is in flight no longer step the
       level and ``alpha`` accumulators, so an update moves a value by about
       one unit and the accumulators wait for words decided with it; with
       the zero votes and the update band below, a steady eye issues no
       update
     - ``test_adapt_model.py`` ``test_steady_eye_issues_no_update``
       (cycle-accurate model at 144 lanes, CDR off, designed taps, reset
       ``LEVEL_CTRL``): with ``MLSE_EN`` = 1, 91 updates and levels over 3
       values before, 0 updates after; with ``MLSE_EN`` = 0, 439 before and 0
       after; ``test_top_adapt.py`` ``steady_tables`` on the 144-lane
       ``MLSE_EN`` = 1 block with ``JW_FULL_MLSE=1``: 0 updates in cycles
       3,000 to 8,000, levels -47, -16, 16, 47 and ``alpha`` 20 throughout,
       and the same on the ``MLSE_EN`` = 0 block;
       ``jw_level_adapt_checker`` ``a_hold_in_flight``
   * - G9. ``ADAPT_FREEZE`` resets with ``c[5]`` frozen while ``alpha``
       adaptation resets off, so enabling the tap adaptation alone leaves
       the first postcursor uncancelled
     - medium
     - ``c[5]`` holds at an update while ``alpha`` adapts by the sign-sign
       rule before lock (``ADAPT_CTRL`` bit 2 set, ``alpha_freeze`` clear and
       the search in PRE) and adapts otherwise, also while the search runs.
       ``ADAPT_FREEZE`` resets to 0
     - ``test_adapt_smoke.py`` (taps alone with the reset ``ADAPT_FREEZE``);
       ``test_adapt_model.py`` ``test_c5_adapts_unless_alpha_adapts``;
       ``test_top_adapt.py`` ``loop_rules_exact`` (both settings, both
       builds); ``jw_ffe_adapt_checker`` ``a_post_hold``
   * - A level or ``alpha`` whose accumulator sits near a half unit flips on
       every update, and each flip holds the threshold bank for ``OUT_LAT``
       cycles
     - medium
     - a lane with a zero error votes toward the table, so an accumulator
       settles when its table value is within half a unit of the level; the
       mean pull acts on the accumulators; a value changes only when its
       accumulator is three quarters of a unit from the table
     - ``test_adapt_model.py`` ``test_steady_eye_issues_no_update`` and
       ``test_level_sums_neighbour_rule_and_zero_votes``; ``test_top_adapt.py``
       ``loop_rules_exact``
   * - A threshold swap request reaches the update logic through a
       combinational path from the APB inputs
     - low
     - the register block registers the request in its setup phase and keeps
       it until the access completes; the cycle rule against an update is
       stated in the specification
     - ``test_top_adapt.py`` ``swap_against_update_exact`` (second requests
       swept cycle by cycle across the updates after a swap, setup phases
       from one cycle before to one cycle after a ready update and later,
       bit-exact, both builds); ``test_apb_regs.py``
       ``test_swap_pending_registered``; ``jw_front_level_checker``
   * - G10. On a main-cursor-only eye the detector has no zero crossing, so
       a capture test on the detector output can capture a slipping loop
       during a cold start
     - high
     - not fixed; a cold start needs a tap preset or a detector that does
       not use decisions
     - ``test_top_adapt.py`` ``cold_start_lock``, expected failure
   * - G11. Tracked sinusoidal jitter raises the block statistic, so 0.04 UI
       at 1 MHz and above blocks capture and drops ``cdr_lock`` on a loop that
       tracks
     - high
     - the block test was withdrawn before merging (its one-cycle block
       total failed timing), and the signed capture test stays, and a later capture test
       must judge the net movement of ``freq`` instead
     - does not apply to this revision
   * - L1. With ``dec_shift`` 6 or 7 the level step per block grows with
       ``2**dec_shift`` and votes decided before an update are applied after
       it, so on a steady eye at 144 lanes the levels swing over up to 18
       values (``dec_shift`` 7, both builds)
     - high
     - not fixed in this revision; the proposed fix divides the block sums by
       the block length and clears the sums on an update mark
     - model runs of the reviewer, not in the suite; listed in the known
       issues
   * - L2. At ``level_shift`` 6, which the cold-start procedure allows, a
       steady eye at 144 lanes still issues 146 (``MLSE_EN`` = 0) and 64
       (``MLSE_EN`` = 1) table updates in 5,000 cycles
     - medium
     - not fixed; a level step scaled with the lanes in the set, or a stated
       minimum ``level_shift`` of 7 at 144 lanes, is proposed
     - model runs of the reviewer; listed in the known issues
   * - L3. Enabling ``alpha`` after the taps have adapted leaves ``c[5]``
       holding the first postcursor, so ``alpha`` stays at 0
     - medium
     - answered by the alpha search. At lock ``c[5]`` is released, and the
       lag-1 figure moves ``alpha`` along the line on which ``alpha`` and
       ``c[5]`` share the first postcursor, with ``c[5]`` following every
       step (row U2)
     - ``test_top_adapt.py`` ``alpha_max_stop_exact``, whose search starts
       with ``alpha`` near 0 and ``c[5]`` on the first postcursor; no test
       enables ``alpha`` on a receiver that is already locked
   * - L4. A skew window of ``dec`` 13 or more holds the exported estimate
       so long that the trim loop gain per window exceeds 1 and the trim
       limit-cycles by up to 0.28 UI
     - medium
     - not fixed; the proposal limits ``dec`` to 11
     - mean-loop runs of the reviewer; listed in the known issues
   * - L5. A threshold swap access held across ``presetn`` while an update
       is in flight meets three rules that cannot all hold (completion after
       reset, wait while in flight, request taken from a register that the
       reset clears)
     - medium
     - a ``SWAP`` write whose setup or access phase meets ``presetn``
       completes with PSLVERR in the first cycle after the reset and swaps
       nothing, whatever the banks and updates in flight; a swap request of
       either bank waiting when ``rst_n`` asserts completes in the first
       cycle of the data-path reset, and the release load carries it
     - ``jw_apb_checker`` ``ast_swap_dropped_after_reset`` and
       ``ast_no_pending_after_reset``; ``test_top_regs.py``
       ``swap_held_across_presetn`` and ``tap_swap_held_across_resets`` on
       both builds, and ``test_apb_regs.py`` ``test_swap_meets_presetn``
   * - L6. After its first window the AGC holds on a lasting overload with
       no exit and no status, and every adaptive loop holds with it
     - medium
     - after the first window a run of more than ``overload_run`` clipped
       words (``AGC_OVERLOAD``, 2,048 at reset) steps the gain down by
       ``agc_step`` and sets ``IRQ_STATUS`` bit 3, so a lasting overload is
       left at one step per ``overload_run + 1`` words, while at the reset
       value a burst of 160 words still leaves the code alone; a write of
       ``AGC_CODE`` restarts the run
     - ``jw_agc_sat_checker`` ``a_agc_settled_clip_holds``,
       ``a_agc_overload_long_run`` and ``a_agc_overload_flagged``;
       ``test_top_saturation.py`` ``agc_overload_step`` and
       ``agc_long_burst``, and the interrupt case of ``test_apb_regs.py``
   * - L7. The saturation-rules table and the burst-recovery text still
       gave the old baseline lane rule and AGC clip-run steps
     - low
     - the text follows the baseline and AGC rules of the specification
     - reading of the specification
   * - L8. The two change sets contradicted each other in the review table
       and the known issues
     - low
     - merged as one statement per row
     - reading of this table
   * - L9. "The marked word itself can step the reloaded values" no longer
       holds, because the marked word is never considered while its own
       mark is in flight
     - low
     - the sentence is removed
     - reading of the specification
   * - C1. The tracking form takes over at capture, before the equalizer
       has adapted, so it has no zero and the loop ramps off
     - high
     - the acquisition form stays in use after capture, and ``tracking``
       sets only after ``form_count`` windows pass the error count
     - ``test_top_cdr.py`` ``cold_start_minus_200``,
       ``cold_start_other_offsets`` (form change logged) and
       ``form_change_single_level``; ``cold_start_plus_200`` and
       ``form_change_jitter`` are expected failures
   * - C2. A sweep turn in the middle of a window passes a net-movement
       capture test
     - high
     - no longer applies, because the sweep and its turns are gone. Capture
       needs no net movement of ``freq``, only a pair (``P``, ``Q``) that
       has stopped turning at the last gear (row H2)
     - ``test_cdr_unit.py`` ``fd_turns_with_noise``; ``test_cdr_sweep.py``
       ``test_fd_turn_test``
   * - C3. The lock budget has no room for a missed pass or a false capture
     - high
     - the sweep preset is gone. The integrator starts from 0 at the
       enable, so every start is at most 200 ppm from the channel, and a
       dropped capture costs ``capture_timeout`` windows and a slew. The
       parts of the start-up budget are in the specification, and the
       acquisition of the frequency detector has not been measured against
       them yet
     - ``test_top_cdr.py`` cold starts (lock time against the budget);
       ``test_top_loop_model.py`` ``test_cold_start_lock``
   * - C4. Loss of lock never returns to the sweep
     - high
     - loss of lock clears ``captured`` and ``tracking``, and the frequency
       detector restarts at gear 0 from the present frequency with the banks
       kept (row H5). A dropped capture or a relock timeout restores the
       committed banks
     - ``test_top_cdr.py`` ``offset_step``, ``false_capture_timeout`` and
       ``exact_acquisition`` (16 lanes, bit-exact); ``test_cdr_unit.py``
       ``form_run_and_loss``, ``capture_timeout_slew`` and
       ``fd_closed_loop``
   * - C5. The integrator limit with jitter blocks lock
     - medium
     - the limit is a sticky status and no criterion of capture or lock
     - ``test_top_cdr.py`` ``limit_below_offset``; ``test_top_full.py``
       ``integrator_limits``; ``limit_with_jitter`` holds lock with the flag
       but is an expected failure on its RMS phase error
   * - K1. A slipping loop beyond the lock-in edge pulls against the sweep
       for part of every beat, and one 128-cycle window is shorter than the
       beat at the lock-in edge, so a per-window test captures falsely
     - high
     - the run sum and ``capture_frac`` were removed with the sweep. Capture
       now needs ``fd_capture_count`` windows in a row at the last gear with
       less than a full turn of (``P``, ``Q``), so a loop that slips beyond
       the edge keeps turning and does not capture (row H2)
     - ``test_cdr_sweep.py`` ``test_fd_turn_test`` and ``test_fd_captures``
       (no capture beyond the lock-in edge); ``test_cdr_unit.py``
       ``fd_turns_with_noise``
   * - K2. Jitter makes single windows of a tracking loop fail, and
       windows at the limit never count, so the loop never captures and no
       timer runs
     - high
     - the run sum went with the sweep. The frequency detector counts
       quadrant changes with the hysteresis ``fd_hyst``, and the limit is no
       capture criterion
     - ``test_top_loop_model.py`` ``test_capture_with_jitter``;
       ``test_cdr_unit.py`` ``fd_turns_with_noise``; ``test_top_full.py``
       ``jitter_transfer``; ``test_top_cdr.py`` ``limit_with_jitter``
   * - K3. The lock budget does not close at -200 ppm with the default
       registers
     - high
     - the specification gives the parts of the start-up budget. The
       frequency acquisition, the capture and the adaptation with the
       frequency detector have not been measured against it yet
     - ``test_top_cdr.py`` cold starts (``CASES_144`` and
       ``test_top_cdr_two_phases_sim``); ``test_top_loop_model.py``
       ``test_cold_start_lock``
   * - K4. Setting ``cdr_acq_enable`` on a locked loop flips the detector
       form, and loss of lock and the form run meet in one judging cycle
     - medium
     - ``tracking`` is written to 1 while ``cdr_acq_enable`` is clear, loss
       of lock takes precedence, and the interface asks software to change
       ``cdr_acq_enable`` only with ``cdr_enable`` clear
     - ``test_cdr_unit.py`` ``tracking_without_acquisition`` and
       ``form_run_and_loss``
   * - K5. ``presetn`` during a pending restore leaves the outcome open
     - medium
     - ``presetn`` leaves the pending bits and the in-flight state, and the
       restore copies the committed banks as that reset left them
     - not covered by a test; no case drives ``presetn`` while a restore is
       pending
   * - K6. The acquisition form is blind on words without outer transitions
       that still count as informative, so the sweep runs on
     - medium
     - in the acquisition form ``NTR`` counts outer transitions against
       the larger of 1 and ``cdr_tr_min >> 4`` (row M6). The rule is kept
       with the frequency detector, to which such a word adds nothing
     - ``test_cdr_unit.py`` ``detector_forms``
   * - K7. The relock timeout is shorter than the worst resumed sweep, and
       runs on after a recapture
     - low
     - the sweep is gone, and after a loss of lock the frequency detector
       restarts from the present frequency. The relock timer stops when
       ``captured`` sets, and ``relock_timeout`` resets to 96 windows
     - ``test_top_cdr.py`` ``offset_step`` and ``exact_acquisition``;
       ``test_cdr_unit.py`` ``fd_closed_loop``
   * - K8. With ``sweep_step`` 0 a zero run sum captures any loop
     - low
     - no longer applies, because ``sweep_step`` and the run sum were
       removed with the sweep
     - does not apply to this revision
   * - K9. The pull of a held word is ambiguous
     - low
     - no longer applies, because ``pull`` was removed with the sweep. A
       word that is not informative adds nothing to a sub-window of the
       frequency detector
     - ``test_cdr_unit.py`` ``held_words`` and ``fd_restarts`` (invalid
       words break the chain of vectors)
   * - K10. At -200 ppm the integrator passes the turn point before capture
     - low
     - no longer applies, because the integrator starts from 0 and has no
       turn point
     - does not apply to this revision
   * - M1. After a loss of lock on the adapted state, the slip bias of the
       acquisition form exceeds the pull margin, so a sweep that turns at
       the bottom of the range captures a slipping loop
     - high
     - no longer applies, because the sweep, its turns and ``capture_frac``
       are gone. A loss of lock restarts the frequency detector from the
       present frequency on the kept banks, and its capture counts turns
       and does not depend on the slip mean
     - ``test_cdr_sweep.py`` ``test_fd_captures`` (cold and adapted states,
       no capture beyond the lock-in edge); ``test_top_cdr.py``
       ``offset_step``; ``test_top_saturation.py`` ``burst_drops_lock``
   * - M2. With ``kp_shift`` at 0 and the integral shift at 5, the
       acquisition loop has a phase margin of about 10 degrees at the loop
       delay
     - high
     - the proportional term of an acquisition-form word is
       ``rsh(pd <<< acq_kp_gain, acq_kp_shift)`` (see E1), and the
       acquisition form resets to ``acq_kp_gain`` 0, ``acq_kp_shift`` 0 and
       ``acq_ki_shift`` 7 (``CDR_GAIN`` 0x00070800), which capture the most
       cold starts on the cycle-accurate model; on the linearized loop this
       gives 40.5 to 47.1 degrees on the cold state and 40.9 to 42.4 on the
       adapted state, below 45 degrees except on the long-reach cold state,
       and the architecture asks 45 degrees of the tracking loop only, which
       has 56.0 to 57.2 (see :doc:`cdr`); the E1 reset of ``acq_kp_shift`` 1
       and ``acq_ki_shift`` 8 (46.9 to 48.5 degrees) is superseded
     - ``test_cdr_sweep.py`` ``test_loop_margin``, whose acquisition cases
       below 45 degrees are expected failures; ``test_top_cdr.py`` cold
       starts
   * - M3. Outer levels whose sum is not 0 bias the acquisition form by
       about ``-s**2/2`` per outer transition
     - medium
     - removed, because the acquisition form on the FFE input,
       ``x[i]*A[i-1] - x[i-1]*A[i]``, is antisymmetric: the ``h(0)`` terms of
       a 0-to-3 transition, ``h(0)*(a3*A0 - a0*A3)``, and of a 3-to-0
       transition, ``h(0)*(a0*A3 - a3*A0)``, add up to 0 for any levels, and
       so do the terms of an offset common to ``x``
     - reading of the specification
   * - M4. The floor of the integral shift moves the balance point of the
       loop by half an integral unit per word, which removes the marginal
       zero of the long-reach profile
     - medium
     - the proportional and integral shifts round half up (``rsh``), so a
       ``P`` that is zero on average moves neither the phase nor the
       integrator
     - ``test_cdr_unit.py``
   * - M5. The start-up budget that the specification refers to was missing
     - medium
     - the specification gives the parts of the budget and the cost of a
       dropped capture and of a side slew. Its figures for the frequency
       detector are not measured yet (row K3)
     - reading of the specification
   * - M6. A ``cdr_tr_min`` below 16 gives an acquisition minimum of 0, so
       words without outer transitions drive the sweep blind
     - low
     - the acquisition minimum is at least 1, and it is kept with the
       frequency detector
     - ``test_cdr_unit.py`` ``detector_forms``
   * - M7. The minimum of the three words in flight at a form change was
       undefined
     - low
     - the minimum and both shifts follow the form that the detector used
       for the word
     - reading of the specification
   * - D1. With windows at the frequency limit left out of capture, a start
       at an offset equal to the integrator limit (200 ppm) never captures,
       because the integrator is clamped in most cycles, and the taps never
       start
     - high
     - the frequency detector counts turns of (``P``, ``Q``), and the clamp
       is no criterion of capture, so no window is left out at the limit.
       The sweep turn that was left out before is gone
     - ``test_top_cdr.py`` ``limit_cold_start`` (``CASES_144``, ``make
       test-full``), a cold start at an offset equal to the limit with and
       without 0.04 UI of jitter
   * - D2. The acquisition gain changes several-fold with the eye: an open
       eye gives about 18 outer transitions per word and a closed one 0.5 to
       10, so the sweep rate that the loop can follow changes from one
       channel to another
     - high
     - each form's sum is normalized by the leading one of its transition
       count, floored at 8 transitions (see E2), and ``Q`` takes the same
       shift. The sweep rate is gone, and capture by the frequency detector
       does not depend on the gain (row H2), while its drive still scales
       with the eye. The acquisition ``Kd`` is 1,651 to 2,423 per step per
       word on the cold state and 2,239 to 2,384 on the adapted state (see
       :doc:`cdr`)
     - ``test_cdr_sweep.py`` ``test_fd_loop_margin`` and ``test_fd_captures``
       (cold and adapted states of every profile); ``test_top_loop_model.py``
       ``test_cold_start_lock`` on the testbench and long-reach profiles;
       ``test_top_cdr.py`` cold starts on the testbench profile
   * - D3. An offset term in both forms gives them different zeros, about 5
       steps apart at an offset of 1/8, so the form change moves the phase
       after the FFE has adapted
     - medium
     - ``tau`` is 0 at reset and acts only in the tracking form; the
       specification states the move at the form change, about 1.15 steps
       per unit of ``tau`` on the adapted state (see :doc:`cdr`)
     - ``test_top_cdr.py`` ``form_change_offset``, a form change with a
       nonzero ``tau`` followed by the loop, which runs with
       ``make test-full`` and was not run on this revision;
       ``test_cdr_sweep.py`` ``test_forms_share_zero`` at ``tau`` 0
   * - D4. A swap marker and, two cycles later, a restore marker toggle the
       epoch back, so a stale update from the accumulators before the swap
       is taken
     - medium
     - a restore copies the committed copy, waits while the bank is in
       flight and puts the bank in flight like a swap, so a swap and a
       restore are never both in flight on one bank
     - ``test_top_cdr.py`` ``exact_restore_against_swap``, a restore while a
       swap marker is in flight and the reverse, with every stale update
       dropped
   * - D5. Counted from the ``x`` input of the delay inside the CDR, the
       CDR latency is 12 to 14 cycles and breaks the limit of 12
     - low
     - the limit is counted from the cycle in which the decisions enter the
       detector with ``x`` already delayed to meet them, 6 cycles to
       ``pi_code``; ``adc_data`` to ``pi_code`` is 16 cycles, and the
       data-path drawing shows the ``x`` path
     - ``test_cdr_unit.py``, the detector-to-``pi_code`` latency in the
       cycle-accurate comparison
   * - E1. The normalized acquisition form has a detector gain of about
       2,600 to 2,850 per step per word on the cold state, and its
       proportional term is only a left shift of ``P``, so its factor cannot
       go below 1; with the whole loop delay of 18 cycles the reset
       ``acq_kp_gain`` of 2 is unstable, and no ``acq_ki_shift`` reaches 45
       degrees while the sweep drive stays below the lobes of every profile
     - high
     - the acquisition proportional term gets a rounded right shift of its
       own, ``rsh(pd <<< acq_kp_gain, acq_kp_shift)``, with
       ``acq_kp_shift`` in ``CDR_GAIN`` bits 23:21; the first reset of
       ``acq_kp_shift`` 1 with ``acq_ki_shift`` 8 gave 46.9 to 48.5 degrees
       and is superseded by ``acq_kp_shift`` 0 with ``acq_ki_shift`` 7 (see
       M2), which keeps the loop stable at 40.5 to 47.1 degrees
     - ``test_cdr_sweep.py`` ``test_loop_margin`` (acquisition form, cold
       and adapted state); ``test_top_cdr.py`` cold starts. The sweep drive
       of the case is gone
   * - E2. The normalization scales a word with one to three outer
       transitions by 32 or 64, against 8 at the main zero, so the closed-eye
       phases of the cold state form side lobes nearly as strong as the main
       lobes; an upward sweep is held there 0.3 to 0.5 UI from the zero,
       slides to a second stable zero where lock never follows, and the
       capture timeout then costs 1.77 million UI
     - medium
     - the shift is at least ``CDR_NORM_MSB_MIN`` (3, a package constant), so
       a word with fewer than 8 transitions is scaled as if it had 8, and
       the largest side lobe (testbench cold state) falls to -9,250 per
       informative word against its main lobe of -24,746. The sweep that a
       side lobe could hold is gone. A start that rests at a side zero
       fails the Q fraction test, and the side run slews it off (row H3)
     - ``test_cdr_sweep.py`` ``test_fd_side_zero``; ``test_cdr_unit.py``
       ``fd_q_fraction``; ``test_top_cdr.py`` ``side_zero_capture``
   * - E3. The tracking zero with a nonzero ``tau`` is not at ``h(-1) - h(1)
       = (tau/64)*h(0)``, because the offset term is counted on transitions
       only and ``x[i]`` also carries ``h(1)``; at a negative ``tau`` the
       stated move is 11 % to 13 % too large
     - low
     - the specification states the zero as ``(tau/64)*(h(0) - h(1)/3)`` for
       uniform levels and gives the move per unit of ``tau`` from the
       floating-point sweeps of each profile (1.130 to 1.155 steps on the
       adapted state)
     - ``test_top_cdr.py`` ``form_change_offset``, whose expected move comes
       from the tracking zero of the model at each ``tau``
   * - E4. With the AGC well above its target most outer symbols clip, the
       saturated-lane rule drops their terms, and the outer transitions that
       remain reverse the slope of the acquisition form; the normalization
       would keep the reversed drive at full gain
     - low
     - no change of the rule, which predates the detector on the FFE input;
       the floor of E2 scales a word with fewer than 8 outer transitions as
       if it had 8, so the transitions lost to clipping lower the gain of
       the reversed drive again as they did before the normalization; the
       overshoot at which the slope reverses is not measured on the model
     - none; no test runs the acquisition with the AGC above its target
   * - E5. The stage of its own for the normalization shift costs one cycle
       of loop delay and phase margin at every setting, and counted from
       ``x`` at S3 the CDR takes 13 cycles
     - medium
     - not changed; on the linearized loop the cycle costs 1.3 to 1.4
       degrees in the tracking form and 1.5 to 2.2 in the acquisition form
       at the reset gains, and with the whole delay of 18 cycles the
       tracking form keeps 56.0 degrees or more and the acquisition form
       40.5 to 47.1 (see M2); the latency limit is counted from the
       decisions at the detector input (6 cycles, see D5), and the stage keeps the shifter
       out of the loop update; merging the shift into ``rsh`` would win the
       cycle back if a later change needs the margin
     - ``test_cdr_sweep.py`` ``test_loop_margin`` at 18 cycles;
       ``test_cdr_unit.py``, the detector-to-``pi_code`` latency
   * - S1. A downward sweep from the top is slowed by the positive slip
       mean of the acquisition form, so the far end of the range at -200 ppm
       is not reached within the budget at a sweep step that still captures
     - high
     - no longer applies, because the sweep was replaced by the frequency
       detector. The integrator starts from 0 at the enable, so the far end
       is 200 ppm from the start in either direction
     - ``test_top_loop_model.py`` ``test_cold_start_lock``;
       ``test_top_cdr.py`` ``cold_start_minus_200`` and
       ``cold_start_plus_200``
   * - N1. Adding the clamp residue to the frequency movement of ``f_ok``
       leaves a dead band of ``lock_freq_thr * 2**(ki_shift - kp_shift -
       lock_window)``: a limit 10 ppm below the offset still locks, with 8 to
       9 steps of static phase error
     - high
     - the residue is judged apart from ``f_ok``, over the whole lock run and
       in units of ``P``: ``(|run_clip| << ki_shift) <= (run_words <<
       lock_clip_shift)``, ``lock_clip_shift`` 12 (rows P1, P6 and P7)
     - ``test_cdr_unit.py`` ``limit_held_by_proportional``;
       ``test_top_cdr.py`` ``limit_below_offset`` (144 lanes)
   * - N2. With the residue in ``f_ok``, a locked loop at its limit with
       large low-frequency jitter (1.69 UI at 100 kHz) fails up to 8 windows
       in a row and loses lock, where an unclamped loop fails none
     - medium
     - the residue acts on the lock run only; the loss run still counts the
       windows that are not ``good``, so the residue never drops a lock
     - ``test_cdr_unit.py`` ``limit_with_moving_input``; ``test_top_cdr.py``
       ``limit_with_jitter_small`` and ``limit_with_jitter`` (lock held,
       RMS see the known issues)
   * - N3. Restoring the banks one window after a loss of lock does not keep
       the adapted receiver off a downward pass: ``cdr_enable`` cleared and
       set on an adapted receiver raises no loss, and an upward pass that
       misses comes back down on the adapted taps, whose slip pull reaches
       0.78 of the drive
     - medium
     - no longer applies, because there is no downward pass without the
       sweep. A loss of lock restarts the frequency detector from the
       present frequency with the adapted banks kept (row H5)
     - ``test_cdr_unit.py`` ``fd_closed_loop``; ``test_top_saturation.py``
       ``burst_drops_lock``; ``test_top_cdr.py`` ``offset_step``
   * - N4. A restore one window after every loss of lock makes each relock a
       cold start of the adaptation, against the architecture, which restores
       only when lock is not regained within the sweep budget
     - low
     - not taken. A loss of lock keeps the banks and restarts the frequency
       detector from the present frequency, and ``relock_timeout`` keeps its
       reset of 96
     - ``test_top_cdr.py`` ``offset_step`` (relock on the held adapted
       receiver)
   * - P1. Judged per window against a mean of 32 per word, a limit 2.5 to
       6.8 ppm below the offset still locks with 2 to 5.5 steps of static
       error, and a threshold near 2 steps fails the window over the peak of
       0.04 UI of jitter at 1 MHz, so the lock run never completes
     - medium
     - the residue is summed over the lock run (about one jitter period at
       1 MHz) and compared in units of ``P``; at ``lock_clip_shift`` 12 a
       limit more than about 3.4 ppm below the offset never locks, and a
       nearer one locks with less than about 2.6 steps of static error
     - ``test_cdr_unit.py`` ``limit_held_by_proportional`` and
       ``limit_with_moving_input``; ``test_top_cdr.py``
       ``limit_with_jitter_small``
   * - P2. A capture share of 15/16 misses 21 % to 39 % of the runs of a
       tracking loop with jitter near 1.04, 1.1 and 2.0 MHz, in streaks of
       3 to 5 runs, which delays capture by 166,000 to 276,000 UI
     - medium
     - no longer applies, because the capture share was removed with the
       sweep. The frequency detector counts quadrant changes with
       hysteresis over windows at the last gear
     - ``test_top_loop_model.py`` ``test_capture_with_jitter`` (0.04 UI near
       1.04, 1.1 and 2 MHz)
   * - P3. ``down`` registered like ``dir`` before the update would request
       the restore at the turn at the bottom instead of the one at the top
     - medium
     - no longer applies, because ``down``, ``dir`` and the restore at a
       turn were removed with the sweep
     - does not apply to this revision
   * - P4. A restore at a loss of lock while the sweep runs downward
       discards the adaptation of a loop that captured on a downward pass
       and still tracks
     - medium
     - no longer applies. A loss of lock requests no restore, and the
       frequency detector restarts from the present frequency (row H5)
     - ``test_cdr_unit.py`` ``fd_closed_loop``; ``test_top_cdr.py``
       ``exact_acquisition`` (loss and relock, bit-exact)
   * - P5. The window after a turn to downward runs partly on the adapted
       banks, up to about 72 cycles with a swap or table update in flight,
       before the restore marker reaches every consumer
     - low
     - no longer applies to a turn, which is gone. The frequency detector
       restarts when a restore or swap marker reaches it, so no sub-window
       mixes two banks (row T2)
     - ``test_cdr_unit.py`` ``fd_restarts``; ``test_top_cdr.py``
       ``exact_fd_writes_and_swaps``
   * - P6. A residue threshold in ``freq`` units per word depends on
       ``ki_shift``: at ``ki_shift`` 9 a limit 10 ppm below the offset locks
     - low
     - the residue is shifted left by ``ki_shift`` and compared in units of
       ``P``
     - ``test_cdr_unit.py`` ``random_regression`` (``ki_shift`` and
       ``lock_clip_shift`` drawn at random, bit-exact)
   * - P7. A mean taken as the sum shifted by ``msb(nw)`` overstates it by up
       to 2 times
     - low
     - the sum is compared with ``run_words << lock_clip_shift``, an exact
       comparison without a divider
     - ``jw_cdr_capture_checker`` ``a_clip_ok``; ``test_cdr_unit.py``
   * - H1. On a cold eye the cross product of single words cannot resolve
       the capture point, because two words at most 2 cycles apart differ
       by only 0.027k rad at 30 ppm and the constant part of ``Q`` carries
       the noise of ``P`` into every product, so a decision at 30 ppm would
       need 3,000 to 28,000 cycles per window
     - critical
     - ``P`` and ``Q`` are averaged over sub-windows of ``2**gs`` cycles with
       their running means removed, and the gear steps the sub-window up
       from 2 to 32 cycles at the reset values as the beat slows
     - ``test_cdr_sweep.py`` ``test_fd_sign`` and ``test_fd_loop_margin``;
       ``test_cdr_unit.py`` ``fd_drive_sign_and_size`` and
       ``fd_gear_changes``; ``test_top_loop_model.py``
       ``test_cold_start_lock``; ``jw_cdr_freq_checker``, proved in
       ``cdr_loop_prove``
   * - H2. A threshold on ``|F|`` has no fixed meaning in ppm, because the
       gain of ``F`` may be 4 times smaller on the cold eye, so a threshold
       set for 30 ppm on the adapted eye captures at 120 ppm on the cold one,
       beyond the reversal of the phase loop drive
     - high
     - capture is gain-free. It needs ``fd_capture_count`` windows in a row
       at the last gear with fewer than four quadrant changes of the
       mean-removed pair, counted with the hysteresis ``fd_hyst``. ``F``
       only steers
     - ``test_cdr_sweep.py`` ``test_fd_turn_test`` and ``test_fd_captures``;
       ``test_cdr_unit.py`` ``fd_turns_with_noise``
   * - H3. A capture at the side zero of the cold acquisition form can
       repeat for ever, because the eye does not open there, the dropped
       capture leaves the loop at the same zero, and it recaptures
     - high
     - capture also needs the mean ``Q`` at ``fd_q_frac``/16 of ``Qpeak``,
       which starts from the floor ``fd_q_floor * 1024``. A still window
       that fails this test counts in the side run, which slews the phase
       with no restore, and a capture timeout slews it as well, by 44 steps
       at the reset ``fd_slew_cycles``
     - ``test_cdr_sweep.py`` ``test_fd_side_zero``; ``test_cdr_unit.py``
       ``fd_q_fraction`` and ``capture_timeout_slew``; ``test_top_cdr.py``
       ``side_zero_capture`` and ``false_capture_timeout``
   * - H4. The dithered search on ``e**2`` follows the converging eye. Near
       28/64 the weight ratio is about 0.10 dB, while blocks 190 cycles
       apart differ by about 0.27 dB from the convergence alone, so nearly
       every group steps up and ``alpha`` reaches 46/64 or ``alpha_max``
     - high
     - the compare was replaced by the lag-1 correlation of the error (see
       :doc:`alpha`). Before lock ``alpha`` adapts by sign-sign with
       ``c[5]`` held. At lock the search releases ``c[5]``, waits
       ``start_words``, steps ``alpha`` by 1/64 after each block against the
       sign of ``64*C + lag_bias*S``, and holds after ``reversals``
       reversals, which ends the table updates on a steady eye
     - ``test_top_adapt.py`` ``converging_eye``, ``alpha_max_stop_exact``,
       ``search_exact``, ``steady_tables`` and ``error_rate_adapting``;
       ``test_alpha_curves.py`` ``test_search_holds_near_best``,
       ``test_search_early_lock`` and ``test_search_stops_at_alpha_max``;
       ``test_alpha_search_unit.py``
   * - H5. Every recapture restarted the adaptation from cold values, so a
       saturation burst that fails the error count throws away the adapted
       eye, and after a step from +200 to -200 ppm the cold form may meet
       the side zero of H3
     - high
     - only a capture with ``fresh`` set (after the enable or a restore)
       raises ``first_capture``. A recapture keeps the taps, the levels and
       ``alpha``, which hold while ``captured`` is clear, and the relock
       timer stops at a recapture
     - ``test_top_saturation.py`` ``burst_drops_lock``; ``test_top_cdr.py``
       ``offset_step``; ``test_cdr_unit.py`` ``first_capture_fresh`` and
       ``fd_closed_loop``; ``jw_cdr_capture_checker`` ``a_first_capture``;
       ``jw_ffe_adapt_checker`` ``a_hold_capture``
   * - T1. A sub-window cut short by a smaller ``gs`` (a gear step down or a
       write of ``fd_m_shift``) is divided by the wrong shift, so ``Qpeak``
       takes twice the true average and capture never comes
     - high
     - the length ``gs`` is latched when a sub-window starts and carried
       with it to the average, so a new gear or ``fd_m_shift`` acts from
       the next sub-window
     - ``jw_cdr_freq_checker`` ``a_length_latched`` in ``cdr_loop_prove``;
       ``test_cdr_unit.py`` ``fd_gear_changes``
   * - T2. ``Qpeak`` never decays, so a later drop in the scale of ``Q``
       below three quarters (a tap or threshold swap, or a restore during
       acquisition) blocks capture for good
     - high
     - the frequency detector restarts when the word in its input carries
       ``tap_mark`` or ``thr_mark``, so ``Qpeak`` and the means never mix
       two banks
     - ``test_cdr_unit.py`` ``fd_restarts``; ``test_top_cdr.py``
       ``exact_fd_writes_and_swaps``; ``jw_cdr_freq_checker``
       ``a_restart_clears``
   * - T3. A start held at a side zero that never turns passes the Q test
       against a ``Qpeak`` taken at that zero and captures there about 2,030
       cycles after the start
     - high
     - no change of the rule. A capture at a side zero of a start that never
       turned is dropped by the capture timeout and the slew, and the side
       run of the detector with the ``Qpeak`` floor now also catches it
     - ``test_cdr_sweep.py`` ``test_fd_side_zero``; ``test_top_cdr.py``
       ``side_zero_capture``; ``test_cdr_unit.py`` ``fd_q_fraction``; see
       the known issues for starts that rest away from the main zero
   * - T4. A loss of lock in RUN can stop the alpha search for good, because
       the new search value was never loaded into ``AA`` while ``alpha``
       held, so no word was decided at it
     - high
     - in RUN and HELD ``AA`` follows the search value as a level whenever
       ``alpha`` is not held, so a value held back reaches the tables when
       the hold ends. A drop of ``cdr_lock`` restarts the block in progress
     - ``test_alpha_search_unit.py`` ``freeze_lock_and_marks``;
       ``test_top_adapt.py`` ``search_exact``
   * - T5. A frequency limit below the offset leaves the acquisition running
       with no timeout and no status but the gear
     - medium
     - no change. A limit below the offset leaves the detector running with
       the limit flag (``FREQ_LIMIT``) set and no lock
     - ``test_top_cdr.py`` ``limit_below_offset``; ``test_top_full.py``
       ``integrator_limits``
   * - T6. A dropped sub-window lets the next vector step across the gap, so
       a single-level run can count a double step or give ``F`` the wrong
       sign
     - medium
     - an unusable sub-window clears ``have_prev``, so the next vector starts
       a new chain and counts no step
     - ``jw_cdr_freq_checker`` ``a_chain_break_clears_prev`` in
       ``cdr_loop_prove``; ``test_cdr_unit.py`` ``fd_restarts``
   * - T7. The detector restarts while the words sampled during the slew are
       still in the loop, so it reads the slew as a 217 ppm beat and pushes
       ``freq`` off by about 95 ppm
     - medium
     - the slew steps are followed by ``CDR_SLEW_WAIT`` (20) cycles in which
       the proportional and integral terms are 0, and the detector runs
       again only when the counter reaches 0. A restore marker restarts the
       detector (T2)
     - ``test_cdr_unit.py`` ``capture_timeout_slew``; ``jw_cdr_checker``
       ``a_slew_wait_at_freq`` and ``a_slew_holds_freq`` in
       ``cdr_loop_prove``
   * - T8. A restore and a capture in the same cycle had no stated outcome,
       so ``first_capture`` could be lost or raised twice
     - medium
     - the restore wins, the capture pulse of that cycle is lost, and where
       ``fresh`` is set and cleared in one cycle it is set
     - ``jw_cdr_capture_checker`` ``a_restore_wins_over_capture`` in
       ``cdr_loop_prove`` and ``a_first_capture``; ``test_cdr_unit.py``
       ``first_capture_fresh``
   * - T9. The dithered figure follows the drift of the MSE while the eye
       converges, so ``alpha`` walks up for as long as the transient lasts,
       and a tap swap inside a group decides its step
     - medium
     - answered first by ``start_words`` before the first block and a
       restart of the group at a tap mark, then superseded by the lag-1
       figure, which measures each block on its own and takes no difference
       of blocks (U1 and U3 give the start rules as built)
     - ``test_top_adapt.py`` ``converging_eye``; ``test_alpha_curves.py``
       ``test_search_early_lock``
   * - T10. Writes of frequency detector fields during a run have no safe
       outcome (a lower ``fd_last_gear`` never captures, a lower
       ``fd_window`` waits for a counter to wrap)
     - medium
     - a change of any field of ``CDR_FD_CTRL``, ``CDR_FD_TURN`` or
       ``CDR_FD_CAPTURE`` restarts the detector in the next cycle
     - ``test_cdr_unit.py`` ``fd_restarts``; ``test_top_cdr.py``
       ``exact_fd_writes_and_swaps``
   * - T11. The rounding add of ``rsh(F, fd_gain)`` overflows 32 bits near
       the largest ``F``, so the drive has full size and the wrong sign
     - low
     - F5 forms the difference, the rounding add and the shift in 34 bits
       ahead of the saturation
     - ``jw_cdr_freq_checker`` ``a_drive_is_rounded_product`` in
       ``cdr_loop_prove``; ``test_cdr_unit.py`` ``fd_drive_sign_and_size``
   * - T12. The slew leaves one cycle of the detector running after a
       timeout, and a slew counter survives a clear of ``cdr_enable``
     - low
     - ``slewing`` is set in the cycle of the slew pulse, which stops the
       detector, and a cycle with ``cdr_enable`` clear writes 0 to the
       counter
     - ``jw_cdr_capture_checker`` ``a_slew_load``, ``a_slew_flags`` and
       ``a_slew_zero_when_disabled``; ``test_cdr_unit.py``
       ``capture_timeout_slew``
   * - T13. Probes clamped at a bound bias the dithered step, so the search
       holds at 0 when 1 is nearer the optimum
     - low
     - answered first by probes that shrink evenly near a bound, then
       superseded by the lag-1 figure, which has no probes. A step that a
       bound blocks counts as a reversal
     - ``test_alpha_search_unit.py`` ``bounds``; ``test_top_adapt.py``
       ``alpha_max_stop_exact``; ``test_alpha_curves.py``
       ``test_search_stops_at_alpha_max``
   * - T14. RUN and HELD ignore ``alpha_enable``, and nothing stops the
       sign-sign step of ``AA`` in RUN
     - low
     - clearing ``alpha_enable`` or ``search_enable`` returns the search to
       PRE, and the sign-sign step of ``AA`` acts only in PRE
     - ``test_alpha_search_unit.py`` ``restarts`` and ``random_traffic``
   * - U1. The lag-1 figure is absolute, so the residual ISI of taps that
       still converge biases it (1.2 steps at 0.28 dB of excess MSE), and
       HELD keeps the bias
     - high
     - ``start_words`` resets to 512, after which the excess MSE at the first
       block stays below 0.1 dB on every profile. The time from capture to
       the hold on the adaptive receiver is given in :doc:`alpha`, and it
       is not yet part of the start-up budget of the specification
     - ``test_alpha_curves.py`` ``test_search_holds_near_best`` (testbench,
       both builds) and ``test_search_early_lock``; no test checks the held
       ``alpha`` against the zero of the figure on every profile
   * - U2. A settle of 32 words does not let ``c[5]`` follow a step, so the
       search overshoots by about 2 steps and holds off the zero
     - medium
     - the step pulse of the search moves ``c[5]`` by one ``alpha`` step
       (``anchor/64``) in the cycle after the step, unless ``c[5]`` is
       frozen or reloads
     - ``test_adapt_model.py`` ``test_c5_follows_the_search_step``;
       ``jw_alpha_search_checker`` ``a_pulse_step`` in
       ``alpha_search_prove``; ``test_alpha_curves.py``
       ``test_search_holds_near_best``
   * - U3. A tap swap in RUN reads as an ``alpha`` error for about 900 words,
       so the search steps away and can hold two steps off
     - medium
     - a tap mark in RUN restarts the start count and the block in
       progress, and keeps the reversal count
     - ``test_alpha_search_unit.py`` ``freeze_lock_and_marks``;
       ``test_top_adapt.py`` ``search_exact``
   * - U4. ``C`` does not fit 38 bits signed at 144 lanes and the largest
       ``block_words``, so it can wrap and step ``alpha`` the wrong way
     - low
     - ``C`` is 39 bits signed, ``S`` 38 bits unsigned and ``g`` 46 bits
       signed
     - ``test_alpha_search_unit.py`` ``large_sums``
   * - U5. Lanes ``i-2`` of lanes 0 and 1 across the word boundary were not
       defined, so the RTL and the model could differ by one term of ``C``
     - low
     - lanes ``i-1`` and ``i-2`` of lanes 0 and 1 are the last two lanes of
       the previous S10 word, whose errors and marks are kept one word
     - ``test_alpha_search_unit.py`` ``marks_across_words``;
       ``test_adapt_model.py`` ``test_search_figure_terms``
   * - V1. Nothing bounds acquisition when no window reaches the last gear:
       with 0.04 UI of jitter at 2.5 to 4 MHz the windows at gear 3 hold 3
       or 4 double steps, which step the gear down below the last gear, so
       neither a capture nor a side pulse comes and no timer runs (10 of 12
       phases in 4 million UI on the review's own loop model)
     - high
     - none in this change, because the rule below the last gear is
       unchanged and a timer of acquisition is a new mechanism; listed in
       :doc:`known_issues`
     - none; no test runs jitter above 2 MHz
   * - V2. A capture run that counts down on every failing window captures
       through a window that fails the cursor test (pass, pass, low, pass
       captures at three), which weakens the guard against side zeros
     - medium
     - only a last-gear window that is not still counts the capture run
       down; a low window clears it, as before. The side run keeps its rule,
       so a repeating low, low, pass pattern fires neither pulse, as it did
       before this change (listed in :doc:`known_issues`)
     - ``test_cdr_unit.py`` ``fd_double_steps``; ``jw_cdr_freq_checker``
       ``a_capture_run_rule`` in ``cdr_loop_prove``
   * - V3. The text of the detector still said "windows in a row" and "down
       after a window with a double step", so a model written from it
       captures a window later than the rule
     - medium
     - the specification, :doc:`interface` and :doc:`cdr` state the count
       of passing windows, the take-back and the double bound
     - ``test_cdr_unit.py`` compares the RTL with the model written from
       the specification, cycle by cycle
   * - V4. A fixed bound of 5 double steps per window ignores
       ``fd_window``: at ``fd_window`` 2 the last gear can never step down,
       and a clean 108 ppm beat reads as still
     - low
     - the bound is ``(5 << fd_window) >> 4`` double steps, 5 at the reset
       ``fd_window`` of 4, and the count has the width of the window count
     - ``test_cdr_unit.py`` ``fd_gear_changes`` and ``fd_double_steps``;
       ``jw_cdr_freq_checker`` ``a_still_within_doubles``
