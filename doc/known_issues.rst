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
       ``jw_cdr`` -382 ps from ``cfg_i`` under the 540 ps unit input budget,
       and ``jw_level_est`` at 144 lanes (28,529 cells) -475 ps from the
       threshold mark at the accumulator stage, whose per-accumulator copies
       synthesis merges into one flop with a fanout of 132 (1.27 ns of
       unbuffered net delay); none has been checked after buffering in a
       layout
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
   * - Table updates from a dithering level
     - a level or ``alpha`` whose accumulator sits near a half unit flips
       between two values, and every flip is a table update; the 16-lane
       smoke run with ``level_shift`` 6 issues about one update per 10
       cycles with ``MLSE_EN`` = 0, and every update holds the threshold
       bank for ``OUT_LAT`` cycles
   * - Both-resets detection
     - ``rst_n | presetn`` is formed from the two asynchronous pins without a
       synchronizer, so a glitch where one pin rises as the other falls can
       clear the phase accumulator; the reset tree of a layout must treat it
       as an asynchronous reset
