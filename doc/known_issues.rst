Known issues
============

Each line names a feature not yet built, a target not yet met or not yet
measured, a failing test, or a weakness found by review, with its reason.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Level adaptation (levels and alpha)
     - not built; ``ADAPT_CTRL`` bits 1 and 2 and ``LEVEL_MEAN`` are storage
       only, and the adaptation target (within 0.5 dB of the converged MSE in
       one million UI) is not measured
   * - Per-lane saturation in the FFE adaptation
     - the per-lane marks and their limit register are not built, so the top
       level drives ``sat_lane`` with zeros and the limit with a constant 0;
       the FFE adaptation neither leaves out saturated lanes nor holds on
       saturated words until they are connected
   * - ADC-front background estimators (offset, gain, skew)
     - not built; ``adc_skew_est`` carries the software-written ``SKEW``
       registers, which reset to 0
   * - Monitor reference model
     - the monitors (``MON_EN`` = 1) are built, but the Python model does not
       cover them yet; ``test_monitor_smoke.py`` checks only the word and
       symbol counts, the SNR formula against the read power sums, the
       histogram total and the second slicer at zero offset
   * - Monitor timing and area
     - ``syn/synth.sh jw_monitor`` at 144 lanes with ``MLSE_EN`` = 0 gives
       110,387 cells and 9,186 flops, and -18,723 ps before buffering on the
       2,814-fanout enable and clear of the window sums and histogram bins;
       paths without a large fanout were not separated from these, and the
       ``MLSE_EN`` = 1 variant (14,688 more flops of delay line) was not
       synthesized; the ``MON_EN`` = 1 build with the MLSE is elaborated at
       32 lanes only
   * - FFE and level adaptation (sign-sign LMS, level and alpha estimation)
     - not built; the FFE update port is tied off at the top, the adaptation
       registers are storage only, and the adaptation target (within 0.5 dB
       of the converged MSE in one million UI) is not measured
   * - ADC-front estimators against the model
     - the reference model has no estimators yet; ``test_front_est.py``
       checks ``jw_front_est`` at 16 lanes against its own reading of the
       specification, and the top-level run only shows two disturbed lanes
       moving the right way, so no top-level test compares the lane values
       with the model and the R9 tests (skew estimates centred at a nonzero
       precursor target, a per-lane skew pattern recovered) do not exist
   * - Per-lane saturation marks at the ADC-front estimators
     - ``sat_lane_i`` is tied to 0 and the lane limit to a constant 0 at the
       top level until the per-lane marks are built, so the estimators never
       leave out a lane or hold a word for saturation
   * - FFE adaptation (sign-sign LMS)
     - not built; the FFE update port is tied off at the top, the adaptation
       registers are storage only, and the adaptation target (within 0.5 dB
       of the converged MSE in one million UI) is not measured
   * - Level adaptation against the reference model
     - the Python model does not yet contain the level adaptation or the
       update marks, so no test checks them bit-exactly; the only run with
       adaptation on is the 16-lane smoke run ``test_level_smoke.py``, and
       ``test_top_regs.py`` keeps ``ADAPT_CTRL`` bits 1 and 2 clear in its
       random register writes until the model has them
   * - Per-lane saturation marks in the level adaptation
     - the S10 marks and their lane limit do not exist yet, so the top level
       drives the marks with 0 and the limit with 0, and no word or lane is
       left out for saturation
   * - ADC-front background estimators (offset, gain, skew)
     - not built; ``adc_skew_est`` carries the software-written ``SKEW``
       registers, which reset to 0
   * - Monitors (``MON_EN`` = 1)
     - not built; a build with ``MON_EN`` = 1 stops at elaboration and the
       monitor addresses answer PSLVERR
   * - ``make coverage``, ``make formal``, ``make pnr``
     - not written; no layout has been run, and no gate-level test exists

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Error rate with the MLSE at 144 lanes
     - the BER test runs on the ``MLSE_EN`` = 0 build with a ``1 + 0*D``
       target; no full-size ``MLSE_EN`` = 1 build has been simulated, and the
       BER against the floating-point MLSE receiver is not measured
   * - ``make synth`` at full size
     - the 144-lane FFE was synthesized (772,940 cells before buffering) but
       its buffering and timing did not finish, so its slack and the
       tap-mark path after buffering are not measured; the whole top is
       timed at 16 lanes only (see :doc:`synthesis`); the three-parallel
       fast FIR was not tried; the units being added (adaptation, the
       adaptive level estimator, the front estimators, the monitors) are not
       in ``syn/modules.txt`` yet
   * - Unit timing before layout
     - ``syn/synth.sh`` reports negative slack on unbuffered high-fanout nets:
       ``jw_adc_front`` at 144 lanes -602 ps on the lane-select decode of the
       register read mux, ``jw_ffe`` -3,291 ps from ``tap_mark`` to the 216
       tap flops, ``jw_mlse`` at 16 lanes -1,105 ps on the table epoch, and
       ``jw_cdr`` -382 ps from ``cfg_i`` under the 540 ps unit input budget;
       none has been checked after buffering in a layout
   * - ADC-front timing with the estimators
     - at 144 lanes before layout, ``jw_front_est`` has 15,855 cells and
       +1,535 ps, and ``jw_adc_front`` has 149,104 cells, +1,315 ps register
       to register and +605 ps from ``est_step_i`` (fanout 144, unbuffered)
       to the lane accumulators; the worst front path is now ``adc_valid_i``,
       the S1 load enable with an unbuffered fanout of 1,729, at -2,899 ps
       under the 540 ps input budget
       ``jw_cdr`` -382 ps from ``cfg_i`` under the 540 ps unit input budget,
       and ``jw_level_est`` at 144 lanes (28,529 cells) -475 ps from the
       threshold mark at the accumulator stage, whose per-accumulator copies
       synthesis merges into one flop with a fanout of 132 (1.27 ns of
       unbuffered net delay); none has been checked after buffering in a
       layout
     - the figures of ``make synth`` are for an unplaced netlist with zero
       wire length; no module has been placed or routed
   * - MLSE area
     - nine windows of 166,035 cells (before buffering) come to about 1.49
       million cells at 144 lanes, above the 0.7 to 1 million of the
       architecture's estimate; the narrower metrics and the shorter warm-up
       of :doc:`mlse` were the two reductions tried
   * - CI run time
     - ``.ci/run`` takes about 45 minutes, above the 10-minute aim, mostly
       for the 144-lane build and its closed-loop tests and the mutant runs
   * - FFE adaptation checks
     - ``jw_ffe_adapt`` has its bound checker and a 16-lane smoke run
       (``test_adapt_smoke.py``) only; no model or test written from the
       specification compares it bit by bit yet, it has no mutants, and it
       has not been synthesized
   * - Mutants
     - 10 of the 29 drawn mutants survive (``dv/mutants_known.tsv``, each
       with its reason); the sign-off allows two waivers, and none has been
       proved equivalent with eqy yet
   * - Adaptation, cold-start lock and error-rate targets with every loop
       adapting (``test_top_adapt.py``, cases at 144 lanes)
     - not measured; the FFE adaptation and the level adaptation were built
       apart and have not yet been run together. Each was run alone at 16
       lanes, with the other one off, in ``cold_start_exact`` and
       ``swap_under_traffic``: both cases pass bit-exact on both builds. At
       144 lanes with the FFE adaptation alone, the default levels and an
       anchor of 186 to fit them, ``adaptation_target`` passed (MSE 18.77 dB
       after one million UI against 18.66 dB converged), but the CDR
       captured without declaring lock in four million UI, so the lock and
       error-rate cases could not be judged without the level adaptation
   * - Adaptation tests on the 144-lane ``MLSE_EN`` = 1 build
     - the cases at 144 lanes run on the ``MLSE_EN`` = 0 build in CI and on
       the ``MLSE_EN`` = 1 build only with ``JW_FULL_MLSE=1``, because that
       build is too slow to fit the CI time (see the figures in the README)

Weaknesses found by review or by the tests
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - ADC saturation burst at +200 ppm (``test_top_full.py``
       ``lock_plus_200_gaps_burst``, expected failure)
     - the per-lane saturation rule is built (see the specification,
       Saturated lanes), but the burst has not been simulated on a 144-lane
       build with it. On a 16-lane build at 0 ppm, tracking only, a 30-word
       burst at four times the gain left no bit error from word ``m_b + 2``
       on (0 in 19,136 bits from ``m_b + 3``) with the hold bits set and
       clear, and ``freq`` did not move. On the loop-design model at 144
       lanes with the lane rule added, the same burst moved the phase by at
       most 1.6 steps at +200 and -200 ppm, with ``cdr_hold_sat`` set or
       clear, and ``cdr_lock`` stayed high (without the lane rule and with
       ``cdr_hold_sat`` clear, 402 steps and 746 cycles without lock at
       +200 ppm)
   * - Capture margin
     - the capture test during the sweep now uses the signed mean of ``P``
       (``CDR_CAPTURE_THR``); it locks 2 dB below the floating-point 1e-4
       point with 0.04 UI of jitter at 0.25 MHz on the loop-design model of
       ``dv/model/cdr_linear.py`` with the new test added (681,840 UI at
       -200 ppm, 1,566,576 UI at +200 ppm), not yet on a 144-lane build
   * - Reference model
     - ``dv/model`` does not yet follow the saturated-lane rules or the
       signed capture test, so top-level tests that compare against it
       disagree on words with full-scale samples and during acquisition
   * - CDR defaults
     - the register defaults suit 144 lanes; the detector gain scales with
       the lane count, so reduced builds need a larger ``ki_shift`` (the
       16-lane tests use 11)
   * - Table updates from a dithering level
     - a level or ``alpha`` whose accumulator sits near a half unit flips
       between two values, and every flip is a table update; the 16-lane
       smoke run with ``level_shift`` 6 issues about one update per 10
       cycles with ``MLSE_EN`` = 0, and every update holds the threshold
       bank for ``OUT_LAT`` cycles
   * - Slip-blind error count
     - ``RxEnv.bit_errors``, which ``test_top_full.py`` uses, searches seven
       lags on every word, so a slip of the sampling clock by whole UI costs
       no errors there; the adaptation tests use ``RxEnv.aligned_errors``,
       which fixes the alignment once after lock and counts the slips
   * - MSE of the adaptation test
     - with ``MON_EN`` = 0 the test forms the MSE from the recorded ADC words
       and the taps, tables and baseline read back over APB every 1,024
       cycles, not from the error words inside the block; the 35 reads of one
       snapshot take about 70 cycles, so an update between them can mix two
       coefficient sets
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
   * - Eye opening against the floating-point receiver on the 16-lane
       build (``test_top_monitor.py`` ``test_monitor_eye_sim[ideal]``,
       expected failure)
     - at a channel SNR of 24 dB the 16-lane CDR (``ki_shift`` 11,
       ``cdr_tr_min`` 4) settles 0.067 UI before the pulse peak, where the
       floating-point receiver samples, so the scan opens 7 to 8 ``y`` units
       against 11 to 12 and the detector SNR is 17.3 dB against 19.1 dB; at
       the sampled phase the floating-point receiver opens 7 to 8 units and
       the scan agrees within one unit, and the 144-lane build samples at
       -0.011 UI and passes, so the loss is in the reduced CDR's lock point,
       not in the monitor
   * - AGC at a clipping start (``test_top_saturation.py``
       ``agc_clipping_start``, expected failure)
     - the AGC holds on every word with more full-scale samples than
       ``SAT_LANE_LIMIT`` and no such word forces a gain-down step, so a
       start-up gain that clips every word is never left (amplitude 30 on 16
       lanes: 11.8 full-scale samples per word against a limit of 4,
       ``afe_gain_code`` stays at 32 for 3,000 cycles)
   * - Saturated neighbour of an error term
     - ``e[n]`` uses ``d[n-1]``, but the baseline sum, ``NE`` and the offset
       and gain estimators leave out lane ``i`` only when lane ``i`` itself
       is marked; with ``alpha`` above 0 a sample clipped two symbols back
       can still reach them through a wrong ``d[n-1]``
   * - Estimator decimation on a word without contributing lanes
     - a word whose every lane is marked, with ``SAT_LANE_LIMIT`` at the lane
       count, adds nothing but still counts as one of the ``2**dec`` words
   * - Estimator convergence bounds
     - the specification states no bound for the converged offset, gain and
       skew; ``test_top_front_est.py`` takes a third of the injected mismatch
       (1 LSB, 1.7 % and 0.01 UI) until one is stated
   * - Tests that need both the saturation marks and the estimators
     - ``test_top_front_est.py`` ``estimators_with_marks`` needs both units
       in one build and has not been run
   * - Estimator updates at 144 lanes (``test_top_front_est.py``
       ``lane_writes_stream`` at 144 lanes, expected failure)
     - ``adc_skew_est`` leaves the model at cycle 675 in 3 lanes (first lane
       8) with steps 5, 5 and 6 and ``dec`` 0, before any software write; the
       same test is bit-exact at 16 lanes, where a lane update ``u`` never
       exceeds 32 in size, while at 144 lanes it reaches 194
   * - Exported skew and an integrating trim (``test_top_front_est.py``
       ``skew_trim_closed`` and ``skew_trim_common``, expected failures)
     - ``SKEW`` is the floor of its accumulator, so the mean of
       ``adc_skew_est`` over the lanes stays at -0.5 LSB and a trim that
       integrates it moves every sub-ADC together (mean residual skew 0.015
       to 0.125 UI in 11,000 cycles at 2e-5 UI per LSB per cycle and a delay
       of 16 cycles, CDR phase ramp of about one step per 1,000 cycles); the
       lane spread also grows from 0.05 to 0.18 UI, because a trim that
       integrates an integrated estimate has no damping
   * - Error rate with sub-ADC mismatch (``test_top_front_est.py``
       ``mismatch_convergence``, expected failure)
     - with offsets up to 3 LSB, gains up to 5 % and skews up to 0.03 UI, and
       the trim open, the converged residuals are 0.58 LSB and 2.08 %
       (bound 1.7 %), and the BER is 2.52e-4 against the floating-point
       receiver's 1.03e-4 at 23.2 dB (ratio 2.44)
   * - Saturation burst at +200 ppm with ``cdr_hold_sat`` set
       (``test_top_saturation.py`` ``burst_plus_200_hold_set`` on both
       builds, expected failures)
     - from 0.71 UI no lock comes within two million UI with the signed
       capture test, so the burst is never reached; the other three burst
       cases of each build leave no error from word ``m_b + 2`` on, and this
       case did too before the capture test changed (lock after 1,566,720
       UI, 0 errors in 200,448 bits after the burst)
   * - Lock from any phase at +200 ppm (``test_top_saturation.py``
       ``test_lock_eight_phases`` at +200 ppm from phases 0.499 and 0.871 UI,
       expected failures)
     - from two of eight initial phases the sweep misses capture on its
       first pass and no lock comes within two million UI; the other six
       lock after 1,548,288 to 1,622,016 UI, close to the limit, and every
       phase at -200 ppm locks within 737,280 UI
   * - Capture 2 dB below the 1e-4 point (``test_top_saturation.py``
       ``capture_margin``, expected failure)
     - at 21.2 dB with 0.04 UI of jitter at 0.25 MHz the loop at +200 ppm is
       not captured within two million UI, while -200 ppm locks after
       663,552 UI
   * - Gaps at +200 ppm (``test_top_full.py`` ``lock_plus_200_gaps_burst``,
       expected failure)
     - with the per-lane saturation rule the 30-word burst leaves no error
       from word ``m_b + 2`` on (see ``test_top_saturation.py``), but with the
       signed capture test 1 bit in 309,024 is wrong around the gaps of 1, 20
       and 200 cycles, while the model agrees with the block on every cycle
   * - Acquisition with scattered full-scale samples
       (``test_top_saturation.py`` ``scattered_full_scale``, expected
       failure)
     - with 1 in 200 samples driven to full scale at +200 ppm from 0.7 UI
       and ``cdr_hold_sat`` clear, no lock comes within two million UI; 1 in
       2,000 at +200 ppm locks after 1,695,744 UI and 1 in 200 at -200 ppm
       after 700,416 UI, without a false lock (RMS phase error 0.61 and 0.60
       steps)
