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
   * - Layout of ``jw_adc_front`` at 16 lanes (``make pnr``)
     - detailed routing of its 37,719 cells (4,243 um²) needed more than
       the 6 GB of memory that a layout job could take beside the other
       jobs of the machine, in both attempts: at 6.8 GB
       with two threads, when the kernel stopped it for lack of memory, and
       at 6.1 GB with one thread, when it was stopped at the limit. Global
       routing had finished with +602 ps of setup slack at the slow corner
       and no hold path under the 30 ps margin
   * - Layout of ``jw_ffe_adapt`` (``make pnr``)
     - 40,592 cells at 16 lanes after synthesis, past the 40,000-cell limit
       for a whole unit, and larger after synthesis (4,890 um²) than
       ``jw_adc_front``, whose detailed routing did not fit in 6 GB. The run
       was stopped after synthesis. Its per-tap update logic is a generate
       loop, not a module, so no sub-block can be laid out without splitting
       the RTL
   * - Layout of ``jw_monitor`` (``make pnr``)
     - 45,664 cells at 16 lanes after synthesis, past the 40,000-cell limit;
       its histogram ``jw_mon_hist`` alone (22,550 cells at 16 lanes) was
       started but not run to the end for lack of time
   * - Layouts of ``jw_cdr`` and ``jw_apb_regs`` on this revision
     - both were clean on an earlier revision (see :doc:`synthesis`), and
       the RTL of both has changed since

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Lock and adaptation on the 144-lane ``MLSE_EN`` = 1 build
     - ``make test`` runs the 144-lane cases of ``test_top_full.py``,
       ``test_top_adapt.py`` and ``test_top_cdr.py`` on the ``MLSE_EN`` = 0
       build. On the ``MLSE_EN`` = 1 build (``JW_FULL_MLSE=1 python3 -m
       pytest -n 2 --runxfail dv/tests/test_top_full.py
       dv/tests/test_top_adapt.py dv/tests/test_top_cdr.py -k full_sim``,
       outside ``make test``) 9 of 23 cases pass: ``error_rate``,
       ``jitter_transfer``, ``lock_other_offsets``, ``integrator_limits``,
       ``lock_minus_200_precoded``, ``single_level_runs``,
       ``cold_start_lock``, ``steady_tables`` and ``limit_below_offset``.
       Cold start at -200 ppm locks from 3 of 8 phases, and the other five
       capture and change form at 167,328 to 186,912 UI but do not lock
       within 2,000,000 UI. At +200 ppm 6 of 8 lock, at 0 ppm 1 of 2, and
       at -100 and +100 ppm 2 of 2. ``error_rate_adapting``, ``optical_eye``
       and ``error_rate_long_reach`` reach BER ratios of 1.25, 1.37 and 1.28
       against the floating-point Viterbi receiver, but lock comes late
       (570,240 to 1,233,792 UI), so their windows hold 3,989,088 bits
       against the 4,000,000 the cases require. ``adaptation_target`` has
       17.67 dB at 1,000,000 UI against 9.86 dB converged (lock at
       1,233,792 UI). ``long_run_loops`` has an RMS wander of 2.97 steps,
       ``lock_plus_200_gaps_burst`` sees no detector disturbance from the
       burst, and ``form_change_jitter``, ``form_change_single_level``,
       ``offset_step``, ``false_capture_timeout`` and ``limit_with_jitter``
       fail as on the other build or do not relock. The cause of the
       failed locks after the form change was not analysed
   * - Cold start without knowledge of the channel
     - every 144-lane cold start programs the main cursor ``c[4]`` = 176
       and holds ``c[3]`` at -29, the values of the designed taps of the
       testbench profile behind its CTLE, through ``ADAPT_ANCHOR`` and the
       tap shadow, because the tracking form has no zero near the
       acquisition zero while ``c[3]`` is held at 0 on that profile. A start
       from ``c[4]`` = 128 with ``c[3]`` held at 0 is not shown to lock, and
       on the model at ``c[4]`` = 128 the default ``lock_e_thr`` of 12 let
       lock be declared on a slipping loop
   * - Adaptation target at one million UI (``test_top_adapt.py``
       ``adaptation_target``)
     - the case passes, but it samples the MSE every 157,536 UI and checks
       the first sample past 1,000,000 UI: 9.89 dB at 1,102,752 UI against
       9.87 dB converged, while the sample at 945,216 UI was 20.30 dB, so
       the 0.5 dB target is shown at 1.10 million UI and not at 1.0 million.
       Lock came at 1,104,768 UI at +50 ppm
   * - Cold start at +200 ppm (``test_top_cdr.py`` ``cold_start_plus_200``,
       expected failure)
     - 6 of 8 phases lock, after 1,585,152 to 1,695,744 UI with an RMS phase
       error of 0.57 to 0.84 steps; from 0.062 and 0.312 UI no lock comes
       within two million UI. +200 ppm is the far end of the downward sweep,
       which alone takes about 1.5 million UI (see the start-up budget in
       :doc:`spec`). The ``MLSE_EN`` = 1 cold
       start (``cold_start_mlse``) runs only with ``JW_FULL_MLSE=1`` and was
       not run; the cold starts of ``test_top_cdr_full_sim`` were run on that
       build (see the ``MLSE_EN`` = 1 line above)
   * - Form change under jitter (``test_top_cdr.py``
       ``form_change_jitter``, expected failure)
     - at -180 ppm with 0.04 UI of jitter at 1 MHz, capture comes at 167,328
       UI and the change to the tracking form at 226,080 UI, but no lock
       follows within two million UI
   * - Single-level run in the acquisition form (``test_top_cdr.py``
       ``form_change_single_level``, expected failure)
     - during a run of one level in the acquisition form, where no word
       should have an outer transition and every word should be held,
       ``CDR_FREQ`` moved from 225,190 to 230,130; not analysed
   * - Offset step from +200 to -200 ppm (``test_top_cdr.py``
       ``offset_step``, expected failure)
     - after the step, lock is not regained and the phase slips (RMS 10,613
       steps). Review finding M1 (the slip bias of the acquisition form on
       the adapted state exceeds the pull margin until the banks are
       restored) is the likely cause and is not fixed
   * - Integrator limit with jitter (``test_top_cdr.py``
       ``limit_with_jitter``, expected failure)
     - with the limit at 200 ppm and 0.04 UI of jitter at 1 MHz, lock is held
       with the limit flag set, but the RMS phase error is 4.15 steps
       against 2
   * - Long-reach profile (``test_top_adapt.py`` ``error_rate_long_reach``,
       expected failure)
     - after a cold start on the long-reach profile behind its CTLE the
       adapted ``alpha`` reaches 19/64, just below the 0.3 (19.2/64) that the
       profile must reach, so the BER is not compared. The floating-point
       receiver at ``alpha`` 32/64 and 19.81 dB gives 3.32e-4 with the slicer,
       1.08e-4 with the DFE and 1.6e-5 with the Viterbi detector (500,000
       symbols, a one-off run of ``dv/model/floatrx.py``)
   * - Loops over a long run (``test_top_adapt.py`` ``long_run_loops``,
       expected failure)
     - with every loop adapting the phase wanders by an RMS 3.03 steps about
       its start, against 2, so R7 and R8 are not shown at the top level
   * - Timing of ``jw_cdr`` at 144 lanes
     - two loop paths miss the 540 ps port budget at the slow corner: -71 ps
       from ``cfg_i`` to the phase increment and -67 ps from the form flag to
       ``freq_at_limit_o`` (``SYN_ABC_LIGHT=jw_cdr syn/synth.sh jw_cdr
       rtl/jw_rxdsp.f N_LANES=144``); they have +26 ps and +70 ps at 16 lanes,
       and the default ``abc`` script did not finish the 144-lane unit in 90
       minutes (see :doc:`synthesis`)
   * - Acquisition detector on the testbench profile with its CTLE
       (``test_cdr_sweep.py`` ``test_acquisition_sweep[testbench]``,
       expected failure)
     - at 20.1 dB the cold-start sweep of the y form has a second
       stable zero near step +45 (slope -77 against -310 at the main zero
       near step +8), so the acceptance rule of one stable zero fails; 2 dB
       below, the second zero is gone (see :doc:`cdr`)
   * - e form of the acquisition detector at the cold start
       (``test_cdr_sweep.py`` ``test_e_form_cold_start``, testbench and
       long-reach profiles expected to fail)
     - the e form equals the y form at the cold start, so the testbench
       profile at 20.1 dB keeps its second stable zero near step +45; on the
       long-reach profile at 18.8 dB the mean ``P`` per informative word
       stays between -1,955 and 2,520 (2^17 symbols per phase), so it never
       reaches the drive of -2,304 that an upward pass of the sweep needs at
       ``acq_ki_shift`` 5
   * - e form of the acquisition detector on the adapted state
       (``test_cdr_sweep.py`` ``test_e_form_adapted``, all three profiles
       expected to fail)
     - with ``alpha`` adapted the held tracking zero lies 2.2 steps (testbench)
       and 2.1 steps (optical) after the settled e zero, within the 6-step
       limit, but the held e form fails the acceptance rule: its slip mean is
       -2,848 against a limit of 768 on the testbench profile, and the optical
       profile has a second stable zero near step +61. On the long-reach
       profile the refitted e form has no stable zero at 2^17 symbols per
       phase (the sweep at 2^20 finds one at step -40.2 with a largest ``P``
       of 14 per word), so the phase keeps moving early while ``alpha``
       adapts (see :doc:`cdr`)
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
   * - ``make synth`` at full size
     - the 144-lane FFE is timed with its sub-filters as timing models, not
       flat;
       ``make synth`` has not run as a whole on this revision, and four of
       its rows come from the revision before the adaptation, estimator and
       monitor units were merged; the figures are for an unplaced netlist
   * - MLSE area
     - nine windows of 166,035 cells (before buffering) come to about 1.49
       million cells at 144 lanes, above the 0.7 to 1 million of the
       architecture's estimate; the narrower metrics and the shorter warm-up
       of :doc:`mlse` were the two reductions tried
   * - CI run time on two cores
     - the last commit of the RTL and tests has been timed on eight cores
       only (25.9 minutes). On two cores the whole ``.ci/run`` took 57.6
       minutes before coverage joined it and 65.8 minutes on the first
       commit with coverage, which had four fewer test cases and failed its
       coverage step (the README gives each run), so the 100-minute aim is
       shown on that commit and not on the last
   * - Gate-level run on this revision (``make gate``)
     - ``make gate`` passed on the revision before the reset copies. On this
       revision its Yosys step, pinned to two cores, was still in ``abc``
       after 17 minutes and was stopped, so the netlist of the current RTL
       has not been simulated
   * - Mutants
     - ``dv/mutants.tsv`` holds 41 mutants over every unit, and
       ``dv/mutants_known.tsv`` lists the two that are neither killed nor
       proved. Mutant 12 in ``jw_cdr_detector.sv`` adds one pass past the
       last lane group and survives every case of ``test_cdr_unit.py``. It
       has not been analysed or proved. Mutant 29 is waived, because its
       extra loop iteration reads one element past an array, which Verilator
       reads as 0 and synthesis leaves undefined, so no simulation can catch
       it and eqy finds it not equivalent. Eight mutants are proved equivalent by the eqy configs in
       ``dv/eqy/``, which ``make mutant-proofs`` runs and CI does not.
       Mutants 44, 51 and 52 left the table when the clamps and the
       lane-group adder trees moved into the package function ``jw_clamp``
       and the module ``jw_add_tree``, because their lines no longer exist
       in the files they were drawn on, and no mutant has been drawn on that
       shared code. Mutants 10 and 11 left the table when the CDR lock
       detector was rewritten for the acquisition, for the same reason. The line
       numbers of other rows no longer point at their text, and the runner
       finds those lines by the text nearest the number, with runs of blanks
       collapsed. In the last ``.ci/run`` (see CI run time) ``make mutants``
       killed 30 mutants, listed 8 proofs and found the two known survivors,
       but it read mutant 18 as a gone line, because its statement had lost
       its alignment; with the blank-insensitive match,
       ``scripts/mutants.py run --ids 18`` killed it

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
     - the register defaults suit 144 lanes; the detector gain scales with
       the lane count, so reduced builds need a larger ``ki_shift`` and a
       lower ``cdr_tr_min`` (the 16-lane tests use 11 and 4), and the 16-lane
       CDR settles 0.067 UI early, which makes the 16-lane eye comparison of
       ``test_top_monitor.py`` an expected failure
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
   * - Uneven outer levels in the acquisition form (review finding M3)
     - the acquisition form is biased by about ``-s**2/2`` per outer
       transition, where ``s`` is ``level[0] + level[3]``; the level mean is 0
       at reset, so ``s`` stays near 0 unless software programs another mean
   * - Floor of the integral shift (review finding M4)
     - the integral term rounds toward minus infinity, which moves the
       balance point of the loop by half an integral unit per word; on the
       long-reach profile this removes the marginal zero of the acquisition
       form on the adapted state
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
     - on the model, designed taps on the raw testbench pulse (without its
       CTLE) capture falsely at -100, 0 and +200 ppm and never lock with the
       acquisition form; the top-level lock cases therefore run on the
       profile behind its CTLE, which the channel model states as the
       signal at the ADC
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
