Known issues
============

Each line names a feature not yet built, a target not yet met or not yet
measured, a failing test, or a weakness found by review, with its reason.
The failing tests stay in the suite as expected failures. Unless a line names
another command, the figures come from ``make test`` on the merged design.
A line that says a case passed before means that it passed with the CDR
detector on the equalized samples and fails since the detector moved to the
FFE input.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Layout of ``jw_monitor`` (``make pnr``)
     - 45,664 cells at 16 lanes after synthesis, past the 40,000-cell limit;
       its histogram ``jw_mon_hist`` alone (22,550 cells at 16 lanes) was
       started but not run to the end for lack of time
   * - Layouts of ``jw_cdr`` and ``jw_apb_regs`` on this revision
     - both were clean on an earlier revision (see :doc:`synthesis`); the
       detector on the FFE input and the new CDR register fields have not
       been laid out
   * - Full-size ``make synth`` and ``make gate`` on this revision
     - ``make synth`` has not run as a whole on this revision, four of its
       rows come from earlier revisions, and ``jw_cdr`` at 144 lanes was
       synthesized before the upward preset was added (see
       :doc:`synthesis`). ``make gate`` passed on the revision before the
       reset copies and was not run again

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Cold start at every phase and offset (``test_top_loop_model.py``)
     - on the cycle-accurate model, from a cold start that programs nothing
       about the channel (AGC first, ``c[4]`` = 128, every other tap 0), 77
       of 80 starts over 8 phases at -200, -100, 0, +100 and +200 ppm on the
       testbench and long-reach profiles lock within two million UI with at
       least a tenth left (worst 1,703,376 UI, RMS 0.61 steps or less). The
       three long-reach starts at -100 ppm from 0.125 and 0.375 UI and at
       0 ppm from 0.5 UI do not capture on the first pass of the sweep, and
       the second pass does not fit the budget. ``make test`` runs the far
       end on each profile; ``JW_LOCK_FULL=1`` runs all 80, and they were not
       run again after the last reset changes
   * - Cold starts on the RTL at 144 lanes
     - ``make test`` runs the ``MLSE_EN`` = 1 build from two of eight phases
       at -200 and +200 ppm, and every phase locks. The eight-phase sets on
       both builds, ``cold_start_other_offsets`` on ``MLSE_EN`` = 1,
       ``limit_cold_start`` and ``form_change_offset`` run with
       ``make test-full`` and were not run on this revision
   * - Error rate after a cold start (``test_top_adapt.py``
       ``error_rate_adapting``, expected failure)
     - on the ``MLSE_EN`` = 1 build at -120 ppm lock comes late, so the window
       holds 3,989,088 bits against the 4,000,000 that the case requires
   * - Optical eye (``test_top_adapt.py`` ``optical_eye``, expected failure)
     - BER 1.37e-4 against 1.5 times 8.85e-5 for the floating-point receiver
       (ratio 1.55) after a cold start on the optical eye; passed before
   * - Long-reach profile (``test_top_adapt.py`` ``error_rate_long_reach``,
       expected failure)
     - no lock within two million UI at +80 ppm on the long-reach profile
       behind its CTLE, so the BER is not compared
   * - Loops over a long run (``test_top_adapt.py`` ``long_run_loops``,
       expected failure on both builds)
     - with every loop adapting the phase wanders by an RMS 3.01 steps
       (``MLSE_EN`` = 1, +150 ppm) and 3.03 steps (``MLSE_EN`` = 0) about its
       start, against 2
   * - Form change under jitter (``test_top_cdr.py``
       ``form_change_jitter``, expected failure)
     - at -180 ppm with 0.04 UI of jitter at 1 MHz lock is held, but the RMS
       phase error is 3.12 steps against 2; the linearized loop predicts 2.79
       steps, because at 1 MHz it passes 0.76 of the jitter, so the target
       cannot be met at this amplitude (see :doc:`cdr`, RMS phase error under
       jitter); the companion at 0.02 UI passes
   * - Single-level run in the acquisition form (``test_top_cdr.py``
       ``form_change_single_level``, expected failure)
     - during a run of one level in the acquisition form the integrator moved
       from 232,344 to 233,857; not analysed
   * - Offset step from +200 to -200 ppm (``test_top_cdr.py``
       ``offset_step``, expected failure)
     - after the step lock is not regained (RMS 9,029 steps); review finding
       M1 (the slip mean of the acquisition form on the adapted state against
       the pull margin) is the likely cause
   * - Integrator limit with jitter (``test_top_cdr.py``
       ``limit_with_jitter``, expected failure)
     - with the limit at 200 ppm and 0.04 UI of jitter at 1 MHz lock is held
       with the limit flag set, but the RMS phase error is 2.91 steps against
       2; the linearized loop predicts 2.80 steps, so the target cannot be met
       at this amplitude (see :doc:`cdr`, RMS phase error under jitter); the
       companion at 0.02 UI passes
   * - Lock after a dropped capture (``test_top_cdr.py``
       ``false_capture_timeout`` at 144 lanes, expected failure)
     - after the capture timeout drops the false capture and restores the
       banks, no lock comes within two million UI; the 16-lane exact case
       passes; passed before
   * - Tracking-only lock at 16 lanes (``test_top_cover.py``
       ``single_level_hold``, ``lock_loss_irq`` and ``prbs_loss_irq``,
       expected failures)
     - with the CDR in its tracking form from the start (no acquisition) the
       16-lane block does not lock by cycle 8,000 on the designed taps, so the
       corners after lock are not reached in these cases; their cover points
       are hit by ``test_top_full.py`` ``single_level_runs`` and
       ``test_apb_regs.py``; passed before
   * - Gain limit at 16 lanes (``test_top_front_est.py``
       ``accumulator_limits``, expected failure)
     - the gain estimate stops at 504 instead of its limit 511; passed before
   * - Detector sweep checks (``test_cdr_sweep.py``, expected failures)
     - on the cold testbench state the acquisition form has a second stable
       zero at step +44.9 (slope -613); the tracking form has three stable
       zeros on every cold state, where it is never used; the adapted MSE at
       the tracking zero of the long-reach profile is 0.63 dB above the best
       phase, against 0.5 (a ``TAU`` of -4 gives 0.43 dB, see :doc:`cdr`);
       the upward side lobe of the cold testbench state reaches 1.51 times the
       drive of 6,144, against half; the slip mean of the held adapted state
       is above a third of the drive on all three profiles; and the
       acquisition form keeps 40.5 to 47.1 degrees of phase margin at
       ``acq_kp_shift`` 0 and ``acq_ki_shift`` 7, below the 45 degrees that
       the architecture asks of the tracking loop, which has 56.0 to 57.2
   * - Residual sub-ADC timing (``test_top_front_est.py``
       ``mismatch_after_lock``, ``skew_trim_closed``, ``skew_trim_common``
       and ``skew_trim_long_window``)
     - the tests measure the residual against the symbol instants, so it
       includes the ramp of ``epsilon * i`` UI across the word that a
       frequency offset leaves and that the trim takes out with the skew
       (0.006 UI rms at -150 ppm); on the cycle-accurate model alone, with no
       RTL and before the skew window was divided by its length, the trim
       case left 0.005 UI at most and 0.0019 UI rms after 24,000 cycles, with
       the lane mean of ``adc_skew_est`` within 0.07 LSB
   * - MLSE area
     - nine windows of 166,035 cells (before buffering) come to about 1.49
       million cells at 144 lanes, above the 0.7 to 1 million of the
       architecture's estimate; the narrower metrics and the shorter warm-up
       of :doc:`mlse` were the two reductions tried
   * - CI run time on two cores
     - the last commit of the RTL and tests was timed on eight cores only,
       with a layout running beside it (see the README); the 100-minute aim
       on two cores is not shown on this revision
   * - Mutants
     - ``dv/mutants.tsv`` holds 44 mutants over every unit, and
       ``dv/mutants_known.tsv`` lists the one that is neither killed nor
       proved. Mutant 29 is waived,
       because its extra loop iteration reads one element past an array,
       which Verilator reads as 0 and synthesis leaves undefined. Mutant 12
       (one pass past the last lane group of ``jw_cdr_detector.sv``) writes
       only a group past the end of the group sums, which is ignored, and
       ``dv/eqy/mutant_12.eqy`` proves it equivalent at 32 lanes. Rows 51 and
       52 (the shared ``jw_clamp`` function and ``jw_add_tree``) are proved
       equivalent by ``dv/eqy/`` as well, and row 53 is killed. The eqy
       proofs run with ``make mutant-proofs``, not in CI. The line numbers of several
       rows no longer point at their text, and the runner finds those lines by
       the text nearest the number, with runs of blanks collapsed


Weaknesses found by review or by the tests
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Lower clamp of the CDR window total
     - the window total of ``jw_cdr_lock`` can fall below ``RES_MIN`` only in
       a window with a sweep turn, because in a turn-free window the pulls
       add up to the frequency change plus a non-negative sweep term, at
       least -2^24. Such a window never steps the capture run, so the lower
       clamp has no effect at the outputs. ``window_total_clamps`` reaches
       it and checks the outputs against the model only
   * - Coverage of the one-word tail register of ``jw_ffe_adapt``
     - the one-word tail register of ``jw_ffe_adapt`` (``g_tail_word``) is
       elaborated only from 19 lanes up, and the 144-lane builds carry cover
       properties only, so ``make coverage`` does not measure that line. The
       144-lane runs reached it in a run with line points in every build
   * - Lock error count beside a saturated lane
     - ``e[i]`` is formed with ``d[i-1]``, but the CDR lock error count
       ``NE`` leaves out lane ``i`` only when lane ``i`` itself is marked
       (``jw_cdr_detector``), so the error of the lane after a clipped symbol
       can count as large. Such an error only counts against lock. Every
       other loop leaves out a lane whose own or previous mark is set (review
       finding F5): the CDR detector term and transition
       (``jw_cdr_detector``), the baseline sum (``jw_agc_baseline``), the
       offset, gain and skew estimators, the skew also for a mark on the next
       lane (``jw_front_est``), the FFE adaptation (``jw_ffe_adapt``) and the
       level and ``alpha`` sums (``jw_level_adapt``)
   * - Steady tables at reduced lane counts
     - ``test_adapt_model.py`` ``test_steady_eye_issues_no_update`` and
       ``test_top_adapt.py`` ``steady_tables`` show no table update on a
       steady eye at 144 lanes, with the CDR off and the designed taps; the
       same setup at 16 lanes (``MLSE_EN`` = 0, a model run outside the
       suite) issued 1 update in cycles 3,000 to 8,000, against 457 before
       the in-flight hold, the zero votes and the update band
   * - Swap requests before a ready level update
     - ``test_top_adapt.py`` ``swap_against_update_exact`` sweeps the second
       request cycle by cycle, but the level accumulators hold while a mark
       is in flight, so an update is rarely ready in the first idle cycle;
       the setup phases reached -4, -2 and -1 to +4 cycles from a ready update
       with ``MLSE_EN`` = 0 and only -1 to +4 with ``MLSE_EN`` = 1, and the case
       requires -1, 0 and +1
   * - Slip-blind error count
     - ``RxEnv.bit_errors``, which ``test_top_full.py`` uses, searches seven
       lags on every word, so a slip by whole UI costs no errors there; the
       adaptation tests use ``RxEnv.aligned_errors``, which fixes the
       alignment once after lock and counts the slips
   * - MSE of the adaptation test
     - with ``MON_EN`` = 0 the test forms the MSE from the recorded ADC words
       and the taps, tables and baseline read back over APB every 1,024
       cycles; the reads of one snapshot take about 70 cycles, so an update
       between them can mix two coefficient sets
   * - CDR defaults on reduced builds
     - the loop gains are the same at every lane count, because the detector
       sum is normalized by its transition count, but the 16-lane cases lower
       ``cdr_tr_min`` to 4 and scale ``lock_e_max`` by 16/144. The 16-lane
       eye comparison of ``test_top_monitor.py`` against the floating-point
       receiver at ideal timing stays an expected failure, because the CDR
       does not sample at ideal timing
   * - Unit checks outside the model
     - ``test_adapt_smoke.py``, ``test_level_smoke.py``,
       ``test_monitor_smoke.py`` and ``test_front_est_top.py`` are smoke
       runs; the model-based tests above are the reference
   * - Level decimation (review finding L1)
     - with ``dec_shift`` 6 or 7 the level step of a block grows with
       ``2**dec_shift`` and votes decided before an update are applied after
       it, so on a steady eye at 144 lanes the levels swing over up to 18
       values (model runs of the review, not in the suite); keep
       ``dec_shift`` at 4 or less
   * - Level step at 144 lanes (L2)
     - at ``level_shift`` 6 a steady eye at 144 lanes issues 146
       (``MLSE_EN`` = 0) and 64 (``MLSE_EN`` = 1) table updates in 5,000
       cycles; ``level_shift`` 7 and more issue none
   * - ``alpha`` enabled after the taps (L3)
     - ``c[5]`` holds whatever first postcursor it had cancelled when
       ``alpha`` starts to adapt, so ``alpha`` stays at 0; swap in taps with
       ``c[5]`` = 0 before you enable ``alpha``
   * - Long skew windows (L4)
     - with the skew ``dec`` at 13 or more the loop gain of the trim per
       window exceeds 1 and the trim limit-cycles by up to 0.28 UI (mean-loop
       runs of the review); keep ``dec`` at 11 or less
   * - Formal proofs at reduced sizes
     - ``make formal`` proves the DFE at 16 lanes and its prefix network at
       32; the prefix proof did not finish within 15 minutes at 48 or 144
       lanes, so the 144-lane network is checked by simulation only
   * - Order of the CDR enable bits
     - a single write that sets ``cdr_acq_enable`` and ``cdr_enable``
       together leaves the detector in the tracking form, because the form
       flag reads 1 while acquisition is off and only a disabled cycle with
       acquisition on clears it; the specification asks for the two writes
       in order, and the tests follow it
   * - AGC amplitude while the CDR sweeps
     - the AGC measures the samples at the phase that the CDR selects, so
       while the sweep runs the phase through the UI the measured amplitude
       moves with it. At 16 lanes with the 144-lane CDR defaults, whose
       sweep never captures there, the code moved from 29 to 31 after the
       160-word burst of ``agc_long_burst``; the case now tracks from 0 ppm
       without the sweep, as the loop did before the preset
   * - Designed taps on the raw testbench pulse
     - on the raw testbench pulse (without its CTLE) the detector on the FFE
       input has no stable zero with taps designed at the pulse peak: about
       12 % of the decisions are wrong there and the mean ``P`` stays between
       +11,000 and +35,000 per word over the whole UI. Every top-level lock
       case therefore runs on the profile behind its CTLE, which the channel
       model states as the signal at the ADC
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
   * - AGC overshoot during acquisition (review finding E4)
     - at 3.5 dB above the AGC target a third of the samples are at full
       scale, and leaving out every term beside a marked lane turns the slope
       of the acquisition form at its zero positive (floating-point review
       figures). The cold start enables the CDR only after the AGC has
       settled; no test drives an overshoot during acquisition
   * - Slip mean on the adapted state (review finding M1)
     - with the adapted receiver held, the slip mean of the acquisition form
       is 0.57 to 0.78 of the drive of 6,144 on the floating-point sweeps, and
       the long-reach value is above the 0.75 that capture needs, so a pass of
       the sweep after a loss of lock can capture a slipping long-reach loop.
       The false capture of ``exact_turn_mid_window`` on ``MLSE_EN`` = 1 was a
       case of the same bias, and the case passes since ``capture_frac``
       resets to 15 and a turn to downward restores the banks
   * - Designed taps against the detector zero
     - the detector settles where ``h(1) = h(-1)`` of the pulse at the ADC,
       not at the pulse peak, so the designed-tap cases design their taps and
       the floating-point reference at the phase where the detector settles
       (``test_top_full.py`` ``design_phase``); taps designed at the peak gave
       a BER ratio of about 10 at the phase the loop holds
