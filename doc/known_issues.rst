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
   * - ``make coverage``, ``make formal``
     - not written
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
       sweep); in ``make test`` on this revision ``adaptation_target`` passes
       and the five cases below end with no lock within two million UI, so
       their BER, ``alpha`` and long-run figures are not measured on it; the
       figures after the first sentence of each row come from the earlier
       settings (``s`` = 8, ``level_shift`` = 12, ``c[5]`` free)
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
   * - Jitter transfer (``test_top_full.py`` ``jitter_transfer``, expected
       failure)
     - with the per-lane saturation rule and the signed capture test, the
       2 MHz point measures -1.46 dB against 1.06 dB for the linearized loop
       (limit 1 dB); the other four points were within the limit before
       these changes and were not compared again. On the integer loop model
       the mean ``|P|`` of a window is 6,300 to 10,000 with 0.04 UI of jitter
       at 2 MHz, above ``lock_pd_thr`` (5,800), so ``captured`` clears and the
       sweep restarts during the measurement
   * - Error rate on the testbench channel (``test_top_full.py``
       ``error_rate``, expected failure)
     - with the signed capture test the BER setup at 0 ppm from 0.55 UI did
       not lock within 13,888 cycles, so the BER of the merged design is not
       measured
   * - Integrator limit (``test_top_full.py`` ``integrator_limits``, expected
       failure)
     - with the signed capture test the loop declares capture at
       ``CDR_FREQ`` -183,422 before the integrator reaches a limit set just
       below the -200 ppm offset, so ``FREQ_LIMIT`` is never raised; this is
       a false capture
   * - Capture test on block sums of the integrator input
     - a capture and lock test on 8-cycle block sums of the integrator input
       was specified and built as a replacement for the signed test, but it
       is not part of this revision, because after buffering ``jw_cdr`` at
       144 lanes failed by -1,850 ps (register to register) and -2,514 ps
       (configuration input to register) on its one-cycle block total, and
       review found that tracked jitter of 0.04 UI at 1 MHz and above blocks
       its capture and drops ``cdr_lock`` (review findings G1 to G4 and G11)
   * - Lock from any phase at +200 ppm (``test_top_saturation.py``
       ``test_lock_eight_phases``, two phases expected to fail)
     - from two of the eight phases (cases 3 and 6) the sweep misses capture
       on its first pass and no lock comes within two million UI; the other phases
       lock after 1,548,288 to 1,622,016 UI, close to the limit, and every
       phase at -200 ppm locks within 737,280 UI. The sweep starts upward, so
       at +200 ppm (``freq`` near -241,600) it reaches the offset only after
       about 10,300 informative words and passes it once within two million
       UI
   * - Capture 2 dB below the 1e-4 point (``test_top_saturation.py``
       ``capture_margin``, expected failure)
     - at 21.2 dB with 0.04 UI of jitter at 0.25 MHz the loop at +200 ppm is
       not captured within two million UI, while -200 ppm locks after
       663,552 UI.
   * - Saturation burst at +200 ppm with ``cdr_hold_sat`` set
       (``test_top_saturation.py``, ``MLSE_EN`` = 0 build, expected failure)
     - no lock comes within two million UI from 0.71 UI with the signed
       capture test, so the burst is never reached; the same case passes on
       the ``MLSE_EN`` = 1 build, and the other burst cases leave no error
       from word ``m_b + 2`` on
   * - Gaps at +200 ppm (``test_top_full.py`` ``lock_plus_200_gaps_burst``,
       expected failure)
     - with the signed capture test 1 bit in 309,024 is wrong around the gaps
       of 1, 20 and 200 cycles, while the model agrees with the block on
       every cycle
   * - Acquisition with scattered full-scale samples
       (``test_top_saturation.py`` ``scattered_full_scale``, expected
       failure in part)
     - with 1 in 200 samples at full scale at +200 ppm and ``cdr_hold_sat``
       clear no lock comes within two million UI; 1 in 2,000 at +200 ppm and
       1 in 200 at -200 ppm lock without a false lock
   * - Error rate with sub-ADC mismatch from the start
       (``test_top_front_est.py`` ``mismatch_convergence``, expected
       failure)
     - the CDR does not lock within two million UI with offsets up to 3 LSB,
       gains up to 5 % and skews up to 0.03 UI in the channel, at +100 ppm
       from 0.35 UI and at -150 ppm from 0.5 UI, and the code trace is the
       same with the estimators off, so the estimators, which wait for
       capture, never start. With the same mismatch switched on after lock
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
     - ``dv/mutants.tsv`` holds 46 mutants over every unit, and
       ``dv/mutants_known.tsv`` lists the five that are neither killed nor
       proved. Mutants 49, 50 and 52 in ``jw_level_adapt.sv`` survive the
       cold-start case and have no sharper test or proof yet. Mutants 49
       and 52 change the count of saturated lanes, which only matters on
       words with saturated lanes, and the case has none. Mutant 50 negates
       the sum of the level accumulators that holds the level mean and was
       not analysed. Mutant 29 is waived, because its extra loop iteration
       reads one element past an array, which Verilator reads as 0 and
       synthesis leaves undefined, so no simulation can catch it and eqy
       finds it not equivalent. Mutant 10 is equivalent by the argument in
       the list but not proved: its eqy run (``dv/eqy/mutant_10.eqy``) was
       stopped unfinished, and a variant with more registers matched
       reported a difference that the argument excludes and that was not
       examined further. Eight mutants are proved equivalent by the eqy configs in
       ``dv/eqy/``, which ``make mutant-proofs`` runs and CI does not.
       ``make mutants`` took 6.3 minutes on 8 cores in that run, above its
       6-minute aim. ``dv/tests/test_top_adapt.py`` ``loop_rules_exact`` did
       not kill 49, 50 or 52 either (a run of the three against it)

Weaknesses found by review or by the tests
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Saturated neighbour of an error term
     - ``e[n]`` uses ``d[n-1]``, but ``NE`` leaves out lane ``i`` only when
       lane ``i`` itself is marked (review finding F5, adopted for the CDR
       detector, the baseline sum, the front estimators, the FFE adaptation
       and the level and ``alpha`` sums)
   * - AGC after an overload
     - once an AGC window has closed, clipped words only hold the AGC, so an
       input that later clips every word holds it until software writes
       ``AGC_CODE`` or clears ``agc_enable`` (the fix of review finding G5);
       nothing in ``STATUS`` reports it, and every loop that holds on
       ``sat_over`` holds with it (review finding L6)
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
   * - Threshold swap held across ``presetn`` during an update (L5)
     - the specification gives three rules for this access that cannot all
       hold; not covered by a test
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
