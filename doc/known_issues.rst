Known issues
============

Each line names a feature not yet built, a target not yet met, or a test that
fails, with its reason.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - FFE and level adaptation (``jw_ffe_adapt``, adaptive part of
       ``jw_level_est``)
     - not built yet; the FFE update port is tied off at the top and the
       adaptation registers are storage only
   * - ADC-front background estimators (offset, gain, skew)
     - not built yet; ``adc_skew_est`` carries the software-written ``SKEW``
       registers, which reset to 0
   * - Monitors (``MON_EN`` = 1)
     - not built yet; a build with ``MON_EN`` = 1 stops at elaboration and
       the monitor addresses answer PSLVERR
   * - ``make pnr``, ``make coverage``, ``make formal``
     - not written yet; no layout has been run
