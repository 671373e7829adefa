Cover points
============

The bound checkers in ``rtl/sva`` carry a named cover property for every
corner of the test plan, so that a coverage report lists each one by its
label. A point counts when its property holds in at least one cycle of a
``make test`` run. The table names the checker of each point and the test of
``make test`` that hits it.

``make coverage`` prints the count of every point after ``make test`` and
fails on a point that no run hit. The table names the 16-lane or unit-bench
test that hits each point. The 144-lane runs add their own counts, but no
point depends on them.

Loops and detectors
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Situation
     - Property (checker)
     - Test that hits it
   * - Long run of one level with the phase detector holding: 256 valid
       words in a row with no transition of the detector form in use, while
       ``freq`` stands still
     - ``c_single_level_hold`` (``jw_cdr_checker``)
     - ``test_top_cover.py`` ``single_level_hold``
   * - Frequency integrator at its limit with jitter: ``at_limit`` in a cycle
       with an informative word whose ``P`` is not 0
     - ``c_limit_with_jitter`` (``jw_cdr_checker``)
     - ``test_top_cover.py`` ``limit_with_jitter``; also the random words of
       ``test_cdr_unit.py``
   * - Saturation burst that drives the MLSE onto another path: a valid
       output word with the ``sat`` flag whose MLSE decisions differ from the
       DFE decisions of the same word
     - ``c_sat_burst_other_path`` (``jw_mlse_checker``)
     - ``test_top_stream.py`` ``gaps_bursts_precode`` on the ``MLSE_EN`` = 1
       build
   * - Precoding switched on between two valid words, with no reset between
       them
     - ``c_precode_on_in_traffic`` (``jw_output_checker``)
     - ``test_top_stream.py`` ``gaps_bursts_precode``
   * - Precoding switched off between two valid words
     - ``c_precode_off_in_traffic`` (``jw_output_checker``)
     - ``test_top_stream.py`` ``gaps_bursts_precode``

The specification defines no run of the block, so a precoding change between
runs is taken as a change of ``precode_enable`` between two valid words
without a reset.

Traffic, swaps and resets
-------------------------

A swap counts as under full traffic when its ``SWAP`` write completes while
``adc_valid`` and ``out_valid`` are high and every word of the last
``OUT_LAT`` plus the FFE and MLSE reach was valid.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Situation
     - Property (checker)
     - Test that hits it
   * - Gap of exactly 1 invalid cycle between two accepted words
     - ``c_gap_1`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``gaps_bursts_precode``
   * - Gap of exactly 20 cycles
     - ``c_gap_20`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``gaps_bursts_precode``
   * - Gap of exactly 200 cycles
     - ``c_gap_200`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``gaps_bursts_precode``
   * - Tap swap under full traffic
     - ``c_tap_swap_full_traffic`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``swap_exact_word``, ``test_top_adapt.py``
       ``swap_under_traffic``
   * - Threshold swap under full traffic
     - ``c_thr_swap_full_traffic`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``swap_exact_word``, ``test_top_adapt.py``
       ``swap_under_traffic``
   * - Swap of both banks in one write under full traffic
     - ``c_both_swap_full_traffic`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``swap_exact_word``
   * - Threshold swap request in its access phase in a cycle in which the
       level adaptation would issue an update (unit on, bank idle, epochs
       equal, candidate differs from the table), under full traffic
     - ``c_swap_meets_update`` (``jw_rxdsp_checker``)
     - ``test_top_adapt.py`` ``swap_against_update_exact``, where the count
       equals the model's count of blocked updates on both builds
   * - ``rst_n`` alone while words flow
     - ``c_dp_reset_in_traffic`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``resets_in_traffic``
   * - ``presetn`` alone while words flow
     - ``c_apb_reset_in_traffic`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``resets_in_traffic``
   * - APB access completing in the first cycle after the data-path reset
       ends
     - ``c_access_after_dp_reset`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``resets_in_traffic``
   * - Valid word in the first cycle after the data-path reset ends
     - ``c_word_after_dp_reset`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``resets_in_traffic``
   * - APB access phase completing in the first cycle after the
       register-block reset ends
     - ``c_access_after_apb_reset`` (``jw_rxdsp_checker``)
     - ``test_top_stream.py`` ``resets_in_traffic``
   * - APB setup phase in the first cycle after the register-block reset
       ends
     - ``c_setup_after_apb_reset`` (``jw_rxdsp_checker``)
     - ``test_top_regs.py`` ``swap_held_across_presetn``

Register errors and interrupts
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Situation
     - Property (checker)
     - Test that hits it
   * - PSLVERR for a read of an unmapped address
     - ``c_pslverr_unmapped_read`` (``jw_apb_checker``)
     - ``test_top_regs.py`` ``errors_and_counters``, ``test_apb_regs.py``
   * - PSLVERR for a write to an unmapped address
     - ``c_pslverr_unmapped_write`` (``jw_apb_checker``)
     - ``test_top_regs.py`` ``errors_and_counters``, ``test_apb_regs.py``
   * - PSLVERR for a lane index of ``N_LANES`` or more
     - ``c_pslverr_lane_index`` (``jw_apb_checker``)
     - ``test_top_regs.py`` ``errors_and_counters``, ``test_apb_regs.py``
   * - PSLVERR for the monitor space with ``MON_EN`` = 0
     - ``c_pslverr_monitor_absent`` (``jw_apb_checker``)
     - ``test_top_regs.py`` ``errors_and_counters``, ``test_apb_regs.py``
   * - PSLVERR for a write to a read-only register
     - ``c_pslverr_read_only`` (``jw_apb_checker``)
     - ``test_top_regs.py`` ``errors_and_counters``, ``test_apb_regs.py``
   * - PSLVERR for a ``SWAP`` write that met ``presetn``
     - ``c_pslverr_swap_after_reset`` (``jw_apb_checker``)
     - ``test_top_regs.py`` ``swap_held_across_presetn``,
       ``test_apb_regs.py``
   * - ``LOCK_LOST`` sets its status bit and raises ``irq``
     - ``c_irq_lock_lost`` (``jw_apb_checker``)
     - ``test_top_cover.py`` ``lock_loss_irq``, ``test_apb_regs.py``
   * - ``FREQ_LIMIT`` sets its status bit and raises ``irq``
     - ``c_irq_freq_limit`` (``jw_apb_checker``)
     - ``test_top_cover.py`` ``lock_loss_irq``, ``test_apb_regs.py``
   * - ``PRBS_LOS`` sets its status bit and raises ``irq``
     - ``c_irq_prbs_los`` (``jw_apb_checker``)
     - ``test_top_cover.py`` ``prbs_loss_irq``, ``test_apb_regs.py``
   * - ``AGC_OVERLOAD`` sets its status bit and raises ``irq``
     - ``c_irq_agc_overload`` (``jw_apb_checker``)
     - ``test_top_saturation.py`` ``agc_overload_step``,
       ``test_apb_regs.py``

An interrupt point needs the status bit to rise while its enable is set, so a
source that fires before software enables it does not count.
