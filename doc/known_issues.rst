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
