Known issues
============

Each line names a feature not yet built, a target not yet met or not yet
measured, a failing test, or a weakness found by review, with its reason.
The failing tests stay in the suite as expected failures. Unless a line names
another command, the figures come from ``make test`` on the merged design.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Full-size ``make synth`` on this revision
     - ``make synth`` has not run as a whole on this revision, because the
       list takes several hours on a shared machine; ``jw_cdr`` (16 lanes),
       ``jw_agc_baseline`` (16 lanes) and ``jw_apb_regs`` (144 lanes) were
       synthesized on this revision, before the resets were timed through
       the clear arcs, and the other rows come from earlier revisions of
       their units (see :doc:`synthesis`)
   * - Layouts with the current flow
     - ``jw_level_est`` (its run stopped in detailed routing when the shared
       machine ran out of memory), ``jw_dfe``, ``jw_ffe_subfilter_wrap``,
       ``jw_mon_hist``, ``jw_monitor`` and ``jw_adc_front`` have only layouts
       of the flow before the reset arcs, made on earlier revisions, in which
       no path through a clear arc was timed; ``jw_ffe_adapt`` was laid out on
       this revision with that flow and passes ``make pnr-retime`` with the
       current constraints (see :doc:`synthesis`)
   * - Whole-top timing at 144 lanes
     - one endpoint fails by 66.9 ps, the reset pin of the ``jw_cdr`` model,
       whose setup time (2,339.8 ps) comes from paths through clear arcs
       inside the CDR. The models are written without the same-domain
       exception of the unit constraints, so these may be paths that the
       exception sets false, but that has not been shown, and the top has not
       been timed again with the exception in the models (see
       :doc:`synthesis`)
   * - Gate-level run on this revision
     - ``make gate`` has not run on this revision
   * - Mutants of the new logic
     - no mutant of ``dv/mutants.tsv`` lies in ``jw_cdr_freq.sv`` or
       ``jw_alpha_search.sv`` or on the changed lines of ``jw_cdr_loop.sv``,
       ``jw_cdr_lock.sv``, ``jw_level_adapt.sv`` and ``jw_ffe_adapt.sv``; the
       44 rows of the table still find their lines

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Eight-phase cold starts on the RTL at 144 lanes (``test_top_cdr.py``
       ``cold_start_minus_200`` and ``cold_start_plus_200``, ``make test-full``)
     - not run on this revision; ``make test`` runs two phases at each of
       -200 and +200 ppm on both builds, and the 240 cold starts of the
       cycle-accurate model (16 phases, five offsets, three profiles) all
       lock (see the README). On the RTL of the frequency detector before its
       S11 group sums were put in carry-save form (same pipeline), the eight
       phases locked on ``MLSE_EN`` = 0 at 487,296 to 819,072 UI, RMS 0.33
       to 0.38 steps
   * - RMS phase error after a cold start with 0.04 UI of jitter
       (``test_top_loop_model.py`` ``test_cold_start_with_jitter`` and
       ``test_capture_with_jitter``)
     - the starts lock within the budget, and these cases check lock only,
       because the tracking loop passes most of the jitter. On the
       cycle-accurate model the RMS phase error after lock is 2.92 to 3.10
       steps at 1 MHz, 3.15 to 3.32 steps at 1.04 and 1.1 MHz, 4.74 and 4.79
       steps at 2 MHz and 5.20 to 5.30 steps at 3 MHz, against 2 (see
       :doc:`cdr`, Capture under jitter)
   * - Error rate after a cold start on the optical eye and the long-reach
       profile with ``MLSE_EN`` = 1 (``test_top_adapt.py`` ``optical_eye`` and
       ``error_rate_long_reach``, expected failures in ``make test-full``)
     - not run with the alpha search. Before it, ``alpha`` adapted to 14/64
       and 16/64 with ``c[5]`` held, and the ratios to the floating-point
       Viterbi receiver were 1.75 and 2.04. On the word-level model of
       :doc:`alpha` the search holds at 28/64 and 35/64 on these profiles
       with a BER within 1.1 times the floating-point receiver's. Both cases
       pass on ``MLSE_EN`` = 0 in ``make test``, and ``error_rate_adapting``
       passes on ``MLSE_EN`` = 1
   * - Error rate after a cold start on the testbench channel with
       ``MLSE_EN`` = 0 (``error_rate_adapting``, ``make test-full``)
     - not run on this revision
   * - Steady eye with the search held (``test_top_adapt.py``
       ``steady_search``, expected failure on ``MLSE_EN`` = 0)
     - once the tracking loop is closed in cycle 8,000 on the designed taps of
       ``steady_tables`` at 0 ppm, no lock comes within two million UI, so the
       check that a held search issues no table update is not reached; the
       cause is not traced. ``steady_tables`` itself passes
   * - Form change under jitter (``test_top_cdr.py``
       ``form_change_jitter``, expected failure)
     - at -180 ppm with 0.04 UI of jitter at 1 MHz lock is held, but the RMS
       phase error is 3.07 steps against 2; the linearized loop predicts 2.79
       steps, because at 1 MHz it passes 0.76 of the jitter, so the target
       cannot be met at this amplitude (see :doc:`cdr`, RMS phase error under
       jitter); the companion at 0.02 UI passes. On ``MLSE_EN`` = 1
       (``make test-full``) the RMS is 3.06 steps and the companion passes.
       These figures come from the revision before the frequency detector,
       with the same tracking gains, and the case fails its RMS check again
       in ``make test`` on this revision
   * - Cold start at the limit with jitter (``test_top_cdr.py``
       ``limit_cold_start``, ``make test-full``, expected failure)
     - at an offset equal to the limit the start captures and locks with and
       without 0.04 UI of jitter at 1 MHz (review finding D1), but with the
       jitter the RMS phase error is 2.73 steps (``MLSE_EN`` = 0) and 2.78
       steps (``MLSE_EN`` = 1) against 2; the linearized loop predicts 2.80
       steps. These figures come from the revision before the frequency
       detector, and the case has not run on this revision
   * - Integrator limit with jitter (``test_top_cdr.py``
       ``limit_with_jitter``, expected failure)
     - with the limit at 200 ppm and 0.04 UI of jitter at 1 MHz lock is held
       with the limit flag set, but the RMS phase error is 2.84 steps against
       2; the linearized loop predicts 2.80 steps, so the target cannot be met
       at this amplitude (see :doc:`cdr`, RMS phase error under jitter); the
       companion at 0.02 UI passes. On ``MLSE_EN`` = 1 (``make test-full``)
       the RMS is 2.83 steps and the companion passes. These figures come
       from the revision before the frequency detector, and the case fails
       its RMS check again in ``make test`` on this revision
   * - Detector sweep checks (``test_cdr_sweep.py``, expected failures)
     - on the cold testbench and long-reach states the acquisition form has a
       second stable zero at step +43.1 and +44.6 (slope -484 and -280); the
       tracking form has three stable zeros on every cold state, where it is
       never used; the adapted MSE at the tracking zero of the long-reach
       profile is 0.57 dB above the best phase, against 0.5 (a ``TAU`` of -4
       gives 0.39 dB, see :doc:`cdr`); and the acquisition form keeps 41.2 to
       42.8 degrees of phase margin on the adapted state at ``acq_kp_shift`` 0
       and ``acq_ki_shift`` 7, below the 45 degrees that the architecture asks
       of the tracking loop, which has 57.9 to 59.2
   * - Reset value of ``fd_hyst`` (``test_cdr_sweep.py``
       ``test_fd_reset_values``, expected failure)
     - the register model resets ``fd_hyst`` to 384, and the analysis of
       :doc:`cdr` sets 320, because at 384 the long-reach cold eye passes the
       turn test at 30 ppm on 9 % to 15 % of the windows
   * - Acquisition on the cold testbench word table (``test_cdr_sweep.py``
       ``test_fd_captures``, expected failure)
     - with the side run and the ``Qpeak`` floor in the model, the start at
       0 ppm from half a UI has no capture within 8,000 cycles; the adapted
       long-reach table, which failed in the same way, captures from every
       start with the capture rule of :doc:`spec`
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
     - ``.ci/run`` took 28 minutes on eight cores beside two layouts (see the
       README); it has not been timed on two cores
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
   * - Acquisition time with jitter above 2 MHz (review finding V1)
     - below the last gear a window with one double quadrant step steps the
       gear down, and acquisition has no timer of its own, so a jitter that
       puts double steps into most windows at gear 3 keeps the detector below
       its last gear with neither a capture nor a side pulse. The review's
       own loop model found this for 10 of 12 phases with 0.04 UI at 2.5 to
       4 MHz. The cycle-accurate model locks the three starts run at 3 MHz
       (-200, +100 and +200 ppm, worst 1,076,688 UI), and no test runs jitter
       above 2 MHz
   * - Windows that alternate between the capture and side tests (review
       finding V2)
     - a low window clears the capture run and any other window clears the
       side run, so a repeating pattern of two low windows and one passing
       window at the last gear fires neither a capture nor a side pulse, as
       it did before the capture run counted down. No start of the test
       suite has shown the pattern
   * - Lock margin at -200 ppm with 2 MHz jitter
     - the start of ``test_capture_with_jitter`` at -200 ppm with 0.04 UI at
       2 MHz locks at 1,592,784 UI on the cycle-accurate model, leaving 20.4 %
       of the budget against the fifth that the test requires
   * - Cold starts at the ``fd_hyst`` of the analysis
     - ``fd_hyst`` resets to 384, where the analysis of :doc:`cdr` gives 320
       (``test_cdr_sweep.py`` ``test_fd_reset_values`` is an expected
       failure). All 240 cold starts of the cycle-accurate model lock at 384
       (worst 1,334,736 UI, 33.3 % of the budget left, ``python
       dv/tests/test_top_loop_model.py --phases 16 --jobs 3``). The starts
       have not been run at 320
   * - Limit just below the offset
     - a loop held beyond its frequency limit by the proportional term locks
       only while its clamp residue over the lock run stays below
       ``2**lock_clip_shift`` units of ``P`` per informative word, so a limit
       up to about 3.4 ppm below the offset can lock with up to about 2.6
       steps of static phase error at the reset values; a limit 20 ppm below
       never locks (``limit_below_offset``)
   * - Residue test of the lock run in the formal proof
     - ``make formal`` proves the saturating residue totals but not the
       comparison ``c_ok``, whose induction did not finish in five minutes;
       the bound checker asserts ``c_ok`` in every simulation
       (``a_clip_ok``)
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
       ``cdr_tr_min`` to 4 and scale ``lock_e_max`` by 16/144. The
       acquisition form is the exception. A 16-lane word holds about two outer
       pairs, below the floor of 8 in the normalization, so its gain is about
       a quarter of the full build's. The lock cases of ``test_top_cover.py``
       therefore set ``acq_kp_gain`` to 2 and ``acq_ki_shift`` to 5 and
       shift the averages of the frequency detector 2 bits less
       (``fd_shift``). A beat also turns 9 times slower per cycle than at 144
       lanes, so the same cases lower ``fd_q_floor``, ``fd_q_frac``,
       ``fd_last_gear``, ``fd_window`` and ``fd_capture_count``. The 16-lane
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
     - with ``search_enable`` set, its reset value, the search enters RUN as
       soon as ``alpha`` is enabled on a locked receiver and releases
       ``c[5]``, but no test enables ``alpha`` on a receiver that is already
       locked. With ``search_enable`` clear, ``alpha`` keeps the sign-sign
       rule while ``c[5]`` holds whatever first postcursor it had cancelled,
       so ``alpha`` stays at 0. In that case swap in taps with ``c[5]`` = 0
       before you enable ``alpha``
   * - Held ``alpha`` against the zero of the figure (review finding U1)
     - the residual ISI of taps that still converge biases the lag-1
       figure, and ``start_words`` (512 words at reset) limits the bias by
       delaying the first block. No test checks on every profile that the
       held ``alpha`` lies within one step of the floating-point zero of the
       figure. ``test_alpha_curves.py`` checks the held value on the
       word-level adaptive receiver only, against the floating-point error
       rate (``test_search_holds_near_best`` on the testbench profile and
       ``test_search_early_lock`` on the long reach)
   * - Tap swap during the ``alpha`` search (review finding U3)
     - a tap mark in RUN restarts the start count and the block in progress
       but keeps the reversal count, so the search holds at its first count
       of ``reversals`` even where the swap moved ``c[5]``.
       ``test_alpha_search_unit.py`` ``freeze_lock_and_marks`` and
       ``test_top_adapt.py`` ``search_exact`` check the rule, the latter
       with a swap of the active taps, which leaves ``c[5]`` where it was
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
   * - Designed taps against the detector zero
     - the detector settles where ``h(1) = h(-1)`` of the pulse at the ADC,
       not at the pulse peak, so the designed-tap cases design their taps and
       the floating-point reference at the phase where the detector settles
       (``test_top_full.py`` ``design_phase``); taps designed at the peak gave
       a BER ratio of about 10 at the phase the loop holds
   * - Area of ``jw_level_est``
     - the two per-lane products of the ``alpha`` search (``e[i]*e[i-1]``
       and ``e[i]**2``) and their adder trees take most of the 142,821 cells
       of ``jw_level_est`` at 144 lanes, against 25,601 cells in the last
       run recorded before the search (see :doc:`synthesis`)
