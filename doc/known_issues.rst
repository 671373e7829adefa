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
   * - ``make coverage``, ``make formal``, ``make pnr``
     - not written; no layout has been run, and no gate-level test exists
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
   * - Cold-start lock with every loop adapting (``test_top_adapt.py``
       ``cold_start_lock``, expected failure)
     - lock is declared at -200 ppm but the phase keeps slipping (RMS phase
       error 3,712 steps), so the lock target from a main-cursor-only start
       is not met
   * - Error rate with everything adapting (``error_rate_adapting``,
       expected failure)
     - after the cold start the sampling clock slips 7 times (from cycle
       10,387 on), and a slip counts as errors
   * - Long-reach profile (``error_rate_long_reach``, expected failure)
     - the adapted ``alpha`` stays at 4/64, below the 0.3 the profile needs,
       so the MLSE gain on that channel is not shown
   * - Optical eye (``optical_eye``, expected failure)
     - after lock at 515,808 UI the loop loses lock and slips 7 times (BER
       0.5); the levels follow the eye (outer to inner spacing 0.881 against
       0.800 transmitted) and ``alpha`` adapts to 10/64
   * - Loops over a long run (``long_run_loops``, expected failure)
     - with every loop adapting the phase wanders (RMS 7,546 steps about its
       start), so R7 and R8 are not shown at the top level
   * - Jitter transfer (``test_top_full.py`` ``jitter_transfer``, expected
       failure)
     - with the per-lane saturation rule and the signed capture test, the
       2 MHz point measures -1.46 dB against 1.06 dB for the linearized loop
       (limit 1 dB); the other four points were within the limit before
       these changes and were not compared again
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
   * - Signed capture test
     - ``CDR_CAPTURE_THR`` resets to 3,072, which turns the signed test on;
       the three failures above appeared with it, and the suite has not been
       run with the test off (``CDR_CAPTURE_THR`` = 0, which keeps the mean
       ``|P|`` test during the sweep)
   * - Lock from any phase at +200 ppm (``test_top_saturation.py``
       ``test_lock_eight_phases``, two phases expected to fail)
     - from two of the eight phases (cases 3 and 6) the sweep misses capture
       on its first pass and no lock comes within two million UI; the other phases
       lock after 1,548,288 to 1,622,016 UI, close to the limit, and every
       phase at -200 ppm locks within 737,280 UI
   * - Capture 2 dB below the 1e-4 point (``test_top_saturation.py``
       ``capture_margin``, expected failure)
     - at 21.2 dB with 0.04 UI of jitter at 0.25 MHz the loop at +200 ppm is
       not captured within two million UI, while -200 ppm locks after
       663,552 UI
   * - Saturation burst at +200 ppm with ``cdr_hold_sat`` set
       (``test_top_saturation.py``, both builds, marked as expected failures)
     - on the ``MLSE_EN`` = 0 build no lock comes within two million UI from
       0.71 UI with the signed capture test, so the burst is never reached;
       the same case on the ``MLSE_EN`` = 1 build passed in the last full
       run, and the other burst cases leave no error from word ``m_b + 2`` on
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
   * - Error rate with sub-ADC mismatch (``test_top_front_est.py``
       ``mismatch_convergence``, expected failure)
     - with offsets up to 3 LSB, gains up to 5 % and skews up to 0.03 UI and
       the trim open, the residuals are 0.58 LSB and 2.08 % (bound 1.67 %),
       and the BER is 2.52e-4 against 1.03e-4 (ratio 2.44)
   * - Exported skew and an integrating trim (``test_top_front_est.py``
       ``skew_trim_closed`` and ``skew_trim_common``, expected failures)
     - ``SKEW`` is the floor of its accumulator, so the mean of
       ``adc_skew_est`` stays at -0.5 LSB and a trim that integrates it moves
       every sub-ADC together (mean residual skew 0.015 to 0.125 UI in
       11,000 cycles, CDR phase ramp of about one step per 1,000 cycles); the
       lane spread grows from 0.05 to 0.18 UI, because a trim that integrates
       an integrated estimate has no damping
   * - Estimator updates at 144 lanes (``test_top_front_est.py``
       ``lane_writes_stream`` at 144 lanes, marked as an expected failure)
     - on the estimator design before the merge ``adc_skew_est`` left the
       model at cycle 675 in 3 lanes; the case passed in the last full run of
       the merged design, and the mark stays until it has passed again
   * - AGC at a clipping start (``test_top_saturation.py``
       ``agc_clipping_start``, expected failure)
     - the AGC holds on every word with more full-scale samples than
       ``SAT_LANE_LIMIT`` and no such word forces a gain-down step, so a
       start-up gain that clips every word is never left (review finding
       F2, not yet fixed)
   * - ``make synth`` at full size
     - the whole top is timed at 16 lanes only, because its 144-lane netlist
       does not fit one job's share of memory (see :doc:`synthesis`); the
       144-lane FFE is timed with its sub-filters as timing models, not flat;
       ``make synth`` has not run as a whole on this revision, and four of
       its rows come from the revision before the adaptation, estimator and
       monitor units were merged; the figures are for an unplaced netlist
   * - Level adaptation input path (``syn/synth.sh jw_level_est``)
     - after buffering, the path from ``e_i`` to the group sums of
       ``jw_level_adapt`` has -325 ps against the 540 ps input budget, and
       +218 ps in the 16-lane top, because each group of 16 lane signs is
       summed by a chain of adders
   * - MLSE area
     - nine windows of 166,035 cells (before buffering) come to about 1.49
       million cells at 144 lanes, above the 0.7 to 1 million of the
       architecture's estimate; the narrower metrics and the shorter warm-up
       of :doc:`mlse` were the two reductions tried
   * - CI run time
     - ``.ci/run`` took 32 minutes on 8 cores in a clean clone (``make test``
       20 minutes, with 161 CPU minutes in all), above the 30-minute aim; a
       2-core machine has not been timed, and by CPU time it would need more
       than 80 minutes
   * - Mutants
     - the new units (FFE adaptation, level adaptation, front estimators,
       monitors) have no drawn mutants; 10 of the 29 drawn mutants survive
       or are listed (``dv/mutants_known.tsv``), and none has been proved
       equivalent with eqy yet

Failing checks of the merged design
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Adaptation model convergence (``test_adapt_model.py``
       ``test_adaptation_model_converges_and_update_timing``, expected
       failure)
     - with the per-lane saturation hold added to the model, the model's MSE
       falls from 18.98 dB to 16.80 dB in 9,000 words, not the 6 dB the check
       expects

Weaknesses found by review or by the tests
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Saturated neighbour of an error term
     - ``e[n]`` uses ``d[n-1]``, but the baseline sum, ``NE``, the FFE
       adaptation, the level updates and the offset and gain estimators leave
       out lane ``i`` only when lane ``i`` itself is marked (review finding
       F5, adopted for the CDR detector, ``alpha`` and skew only)
   * - Estimator decimation on a word without contributing lanes
     - a word whose every lane is marked still counts as one of the
       ``2**dec`` words of the front estimators (F11)
   * - Lane sets
     - the FFE adaptation takes a stride (0 acts as 1) and the level
       adaptation a power-of-two stride shift, so the two lane-set registers
       follow different rules
   * - Table updates from a dithering level
     - a level or ``alpha`` whose accumulator sits near a half unit flips
       between two values, and every flip is a table update that holds the
       threshold bank for ``OUT_LAT`` cycles
   * - Swap request against a level update
     - no update is issued while a threshold swap request is in its access
       phase; this is a combinational path from the APB inputs into the
       update logic
   * - Estimator convergence bounds
     - the specification states no bound for the converged offset, gain and
       skew; ``test_top_front_est.py`` takes a third of the injected mismatch
       until one is stated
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
   * - Designer-written checks
     - ``test_front_est.py`` checks ``jw_front_est`` against a reading of the
       specification written by its designer, and ``test_adapt_smoke.py``,
       ``test_level_smoke.py``, ``test_monitor_smoke.py`` and
       ``test_front_est_top.py`` are smoke runs; the model-based tests above
       are the reference
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
   * - ``jw_apb_regs.sv`` size
     - the register block has grown past the 600-line guide and is not split
