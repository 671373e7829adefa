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
   * - FFE and level adaptation (sign-sign LMS, level and alpha estimation)
     - not built; the FFE update port is tied off at the top, the adaptation
       registers are storage only, and the adaptation target (within 0.5 dB
       of the converged MSE in one million UI) is not measured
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
     - only ``jw_mlse_window`` (196,903 cells, +396 ps) and the register block
       were synthesized at full size; the FFE was compared at 16 lanes only
       (a run took about 37 minutes), the three-parallel fast FIR was not
       tried, and the final DFE prefix network was synthesized at 64 lanes
       only
   * - Unit timing before layout
     - ``syn/synth.sh`` reports negative slack on unbuffered high-fanout nets:
       ``jw_adc_front`` at 144 lanes -602 ps on the lane-select decode of the
       register read mux, ``jw_ffe`` -3,291 ps from ``tap_mark`` to the 216
       tap flops, ``jw_mlse`` at 16 lanes -1,105 ps on the table epoch, and
       ``jw_cdr`` -382 ps from ``cfg_i`` under the 540 ps unit input budget;
       none has been checked after buffering in a layout
   * - MLSE area
     - nine windows of 196,903 cells come to about 1.77 million cells at 144
       lanes, above the 0.7 to 1 million of the architecture's estimate
   * - CI run time
     - ``.ci/run`` takes about 45 minutes, above the 10-minute aim, mostly
       for the 144-lane build and its closed-loop tests and the mutant runs
   * - Mutants
     - 10 of the 29 drawn mutants survive (``dv/mutants_known.tsv``, each
       with its reason); the sign-off allows two waivers, and none has been
       proved equivalent with eqy yet

Weaknesses found by review or by the tests
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Capture margin
     - on the testbench channel the mean ``|P|`` while the loop tracks the
       sweep is about 4.6k against 6.4k while slipping, so a noisier channel
       can miss a pass of the sweep and take longer than two million UI
   * - CDR defaults
     - the register defaults suit 144 lanes; the detector gain scales with
       the lane count, so reduced builds need a larger ``ki_shift`` (the
       16-lane tests use 11)
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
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
