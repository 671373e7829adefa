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
   * - ``make coverage``
     - not written; the formal proofs run in ``make formal`` (see :doc:`formal`)
   * - Layout of every unit (``make pnr``)
     - ``jw_cdr`` at 16 lanes, ``jw_output`` and ``jw_apb_regs`` at 144
       lanes are laid out and clean; ``jw_dfe``, ``jw_adc_front``,
       ``jw_ffe_adapt``, ``jw_agc_baseline``, ``jw_level_est``,
       ``jw_front_est``, ``jw_monitor``, an FFE sub-filter and an MLSE
       add-compare-select step are not, the units for lack of time and the
       last two because they have no flops and need a register wrapper that
       does not exist (see :doc:`synthesis`)
   * - Adaptation tests on the 144-lane ``MLSE_EN`` = 1 build
     - the 144-lane cases of ``test_top_adapt.py`` and ``test_top_full.py``
       run on the ``MLSE_EN`` = 0 build in ``make test`` and on the
       ``MLSE_EN`` = 1 build only with ``JW_FULL_MLSE=1``, so the BER against
       the floating-point Viterbi receiver is not measured

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - 144-lane adaptation cases with the cold-start usage
     - ``test_top_adapt.py`` starts every 144-lane case as the
       specification's usage says (reset values of ``ADAPT_CTRL``,
       ``ADAPT_FREEZE`` and ``LEVEL_CTRL``, levels adapting during the
       sweep), now on the profiles behind their CTLE with ``c[4]`` and the
       held ``c[3]`` of their designed taps. These cases have not been run
       since the CDR acquisition change, and ``adaptation_target`` now also
       asserts lock and bounds the converged MSE against the float receiver
       at the phase the CDR settles on. The figures in the rows below come
       from the revision before that change; those after the first sentence
       of each row come from the earlier settings (``s`` = 8,
       ``level_shift`` = 12, ``c[5]`` free)
   * - Adaptation target (``test_top_adapt.py`` ``adaptation_target``)
     - the case passes but does not check the target: in a run on this
       revision no tap moved in 4.3 million UI (``c[3]`` 0, ``c[4]`` 128,
       ``c[5]`` 0, ``alpha`` 0, no lock at every snapshot) and the MSE stayed
       near 18.7 dB from start to end, because the taps and ``alpha`` wait for
       capture and the CDR never captured; the case asserts neither lock nor a
       converged MSE against an independent figure
   * - Cold-start lock with every loop adapting (``test_top_adapt.py``
       ``cold_start_lock``, expected failure)
     - no lock within two million UI at -200 ppm; with the earlier settings
       lock was declared but the phase kept slipping (RMS phase error 3,712
       steps); from a
       main-cursor-only start the eye is closed and the decision-directed
       phase detector has no zero: with ``c[4]`` alone on the testbench
       channel at 26 dB, a slicer at levels matched to the eye makes 35 % to
       58 % symbol errors over the UI, and the mean ``P`` is between -2,900
       and -5,500 per word at every phase from -0.5 to +0.5 UI (a floating
       point sweep of the detector with ``tau`` = 0), near the 4,608 that
       cancels the sweep, so the CDR captures on this bias; on the integer
       model with ``c[4]`` = 184, the default
       levels and no adaptation, the loop at 0 ppm declares capture after
       about 1,000 cycles and its frequency then runs to -2.1 steps per
       cycle by cycle 3,000, and with ``c[4]`` = 128 and the levels adapting
       it tracks the sweep at 0 ppm without capture on the first pass (phase
       lag 693 steps after 1,900 cycles)
   * - Error rate with everything adapting (``error_rate_adapting``,
       expected failure)
     - no lock within two million UI; with the earlier settings the
       sampling clock slipped 7 times after the cold start (from cycle 10,387
       on), and a slip counts as errors
   * - Long-reach profile (``error_rate_long_reach``, expected failure)
     - no lock within two million UI; the adapted ``alpha`` stayed at 4/64,
       below the 0.3 the profile needs,
       with ``c[5]`` free; ``c[5]`` now holds while ``alpha`` adapts, and
       the 144-lane model at a fixed phase reaches 34/64 with it held and
       22/64 with it free after 5,000 words; the case needs lock from the
       cold start and has not passed on the block
   * - Optical eye (``optical_eye``, expected failure)
     - no lock within two million UI; with the earlier settings the loop
       locked at 515,808 UI, then lost lock and slipped 7 times (BER
       0.5); the levels follow the eye (outer to inner spacing 0.881 against
       0.800 transmitted) and ``alpha`` adapts to 10/64
   * - Loops over a long run (``long_run_loops``, expected failure)
     - no lock within two million UI; with the earlier settings the phase
       wandered (RMS 7,546 steps about its start), so R7 and R8 are not shown
       at the top level
   * - Cold-start acquisition at 144 lanes (``test_top_cdr.py``)
     - with every CDR register at reset, ``c[4]`` = 176 and ``c[3]`` held at
       -29 on the testbench profile behind its CTLE at 23 dB, the loop locks
       at 3 of 8 phases at -200 ppm (184,320 to 239,616 UI, RMS phase error
       0.57 to 0.65 steps) and at 0 ppm from 0.2 UI (1,234,944 UI), and
       never captures within two million UI at the other phases of -200 ppm,
       at every phase of +200 ppm, at -100 ppm and at +100 ppm. The form
       change under jitter, the single-level run, the offset step and the
       integrator limit with jitter are therefore not reached, and the
       capture forced with ``capture_frac`` = 0 is dropped with both banks
       restored but not followed by lock. Each case is an expected failure
       with its figures. The block measured here does not yet scale the
       proportional term of the acquisition form by ``2**acq_kp_gain``,
       which the specification now requires, and these cases have not been
       run since
   * - Lock at other offsets, jitter transfer, error rate and gaps
       (``test_top_full.py`` ``lock_other_offsets``, ``jitter_transfer``,
       ``error_rate`` and ``lock_plus_200_gaps_burst``, expected failures)
     - with the designed taps the loop locks at -200 ppm near the preset
       (``lock_minus_200_precoded`` passes, bit-exact), but it does not lock
       within 13,888 cycles at -100 ppm, at 0 ppm from 0.4 UI (jitter setup)
       and 0.55 UI (BER setup) or at +200 ppm from 0.71 UI, so the jitter
       transfer, the BER and the gaps are not measured on this revision.
       ``lock_other_offsets`` passed before the acquisition change. These
       runs also predate ``acq_kp_gain`` in the block
   * - Capture test on block sums of the integrator input
     - a capture and lock test on 8-cycle block sums of the integrator input
       was specified and built as a replacement for the signed test, but it
       is not part of this revision, because after buffering ``jw_cdr`` at
       144 lanes failed by -1,850 ps (register to register) and -2,514 ps
       (configuration input to register) on its one-cycle block total, and
       review found that tracked jitter of 0.04 UI at 1 MHz and above blocks
       its capture and drops ``cdr_lock`` (review findings G1 to G4 and G11)
   * - Lock from any phase at +200 ppm (``test_top_saturation.py``
       ``test_lock_eight_phases``, the +200 ppm phases expected to fail)
     - with the designed taps on the testbench profile none of the eight
       phases at +200 ppm locks within two million UI, while every phase at
       -200 ppm locks after 147,456 to 368,640 UI with an RMS phase error of
       0.56 to 0.65 steps. Before the acquisition change six of the eight
       phases at +200 ppm locked
   * - Saturation cases at +200 ppm (``test_top_saturation.py``
       ``burst_plus_200_hold_clear``, ``burst_plus_200_hold_set``,
       ``scattered_full_scale``, ``burst_during_acquisition`` and
       ``capture_margin``, expected failures)
     - at +200 ppm the CDR does not lock within two million UI, so the
       bursts are never reached; this holds with ``cdr_hold_sat`` clear and
       set, with 1 in 2,000 samples at full scale, with a burst during the
       sweep and at 21.2 dB with 0.04 UI of jitter at 0.25 MHz. The -200 ppm
       bursts pass with both ``cdr_hold_sat`` settings, and a burst during
       the sweep at -200 ppm locks after 147,456 UI.
       ``burst_plus_200_hold_clear`` and ``burst_during_acquisition`` passed
       before the acquisition change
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
   * - Single-level runs (``test_top_full.py`` ``single_level_runs``,
       expected failure)
     - the phase moves at exactly the preset frequency through the single
       level from reset and no lock is declared, but the loop then does not
       lock within 13,888 cycles at 0 ppm, so the run of one level after
       lock is not reached
   * - Error rate with sub-ADC mismatch from the start
       (``test_top_front_est.py`` ``mismatch_convergence``, expected
       failure)
     - the CDR does not lock within two million UI with offsets up to 3 LSB,
       gains up to 5 % and skews up to 0.03 UI in the channel, at +100 ppm
       from 0.35 UI and at -150 ppm from 0.5 UI, and the code trace is the
       same with the estimators off, so the estimators, which wait for
       capture, never start; after the acquisition change it still does not
       lock at +100 ppm from 0.35 UI. With the same mismatch switched on after lock
       (``mismatch_after_lock``), the case meets its bounds and the error
       rate target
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
   * - Whole top at 144 lanes
     - timed hierarchically at the slow corner with every unit, the MLSE
       window and the FFE sub-filters as timing models (see :doc:`synthesis`).
       66 endpoints fail, all from the APB reset synchronizer
       ``rst_apb_n_reg``, which ``jw_apb_regs`` reads as data: -1,099 ps to
       ``dp_regs_status[125]_reg`` and -1,476 ps to ``prdata[18]``, because
       the model of ``jw_apb_regs`` keeps the unbuffered load of its reset
       pins (754 fF); the layout of ``jw_apb_regs``, with its reset pins
       buffered, has +865 ps or more on every path, but no layout of the top
       has confirmed or removed the failure, and the fast corner was not timed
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
   * - CI run time
     - the whole ``.ci/run`` has not been timed on two cores since the model
       builds were changed. From its steps it comes to about 80 to 85
       minutes on two cores (the table in the README), within the 100-minute
       aim but not shown by a run. An earlier clean clone pinned to two cores
       was stopped at 100 minutes with 37 of the 145 tests done. On 8 cores
       ``.ci/run`` of this revision took 28 minutes in a clean clone with an
       empty HOME (160 CPU minutes), on a machine that also ran one mutant
       job of two cores for part of the time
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
       detector was rewritten for the acquisition, for the same reason. The line numbers of 15 other rows no longer point at
       their text, and the runner finds those lines by the text nearest the
       number. ``make mutants`` took 6.3 minutes on 8 cores in the run of
       the README, with 46 mutants, above its 6-minute aim, and the whole
       table has not been run since. After the sharing, ``scripts/mutants.py
       run --jobs 2 --units front,front_est,adapt,level`` killed the 11
       simulated mutants of those units, and ``scripts/mutants.py run
       --prove --ids 6,7,8`` proved the other three

Weaknesses found by review or by the tests
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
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
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
