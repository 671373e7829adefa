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
     - the 144-lane FFE was synthesized (772,940 cells before buffering) but
       its buffering and timing did not finish, so its slack and the
       tap-mark path after buffering are not measured; the whole top is
       timed at 16 lanes only (see :doc:`synthesis`); the three-parallel
       fast FIR was not tried; the units being added (adaptation, the
       adaptive level estimator, the front estimators, the monitors) are not
       in ``syn/modules.txt`` yet
   * - Unit timing before layout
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
   * - ADC saturation burst at +200 ppm (``test_top_full.py``
       ``lock_plus_200_gaps_burst``, expected failure)
     - after a 30-cycle burst at four times the gain, 12,007 of 109,440 bits
       are wrong from 200 cycles after the burst, because the CDR takes the
       saturated words as informative; with ``cdr_hold_sat`` set, one
       full-scale sample holds a whole word, and acquisition on the testbench
       channel ends in a false lock with an RMS phase error of 2,544 steps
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
