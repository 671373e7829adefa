MLSE implementation
===================

``jw_mlse`` holds the symbol history and the two reference banks, and it runs
one ``jw_mlse_window`` per 16 lanes. A window lays its trellis along the
pipeline, one add-compare-select step (``jw_mlse_acs``) per stage. Every step
forms its 16 branch metrics from its own copy of ``y``, adds them to the four
path metrics and picks each survivor with six parallel comparisons
(``jw_mlse_min4``). Survivors are exchanged over the decided symbols only, and
the look-ahead steps carry 2-bit ancestors instead of whole survivors.

The add-compare-select steps are almost all of the window, so its area
follows the number of steps (W + 16 + T) and the metric widths.

Area reduction
--------------

Two changes were measured against the window as first built, each on a full
window synthesized with ``syn/synth.sh jw_mlse_window rtl/jw_rxdsp.f`` and
each against the serial Viterbi with ``dv/tests/test_mlse_windows.py`` (its
``--study`` option runs other window lengths and widths). The
cells, flops and area are the Yosys figures before buffering. The
disagreements are windowed symbols that differ from an unbounded serial
Viterbi on the same ``y``, at alpha 48/64 on seeds 11, 12 and 13, each over
two million symbols.

.. list-table::
   :header-rows: 1

   * - Window
     - W, T
     - ``BM_DIFF_W``, ``PM_W``
     - Cells
     - Flops
     - Area (um²)
     - Disagreements
     - Serial SER
   * - As first built, equal start
     - 16, 16
     - 7, 14
     - 212,565
     - 14,752
     - 28,754
     - 0, 0, 0
     - 4.24e-4
   * - Narrower metrics, equal start
     - 16, 16
     - 6, 12
     - 188,619
     - 14,368
     - 25,824
     - 0, 0, 0
     - 4.24e-4
   * - Narrower metrics, start from the DFE decision
     - 8, 16
     - 6, 12
     - 157,106
     - 11,200
     - 21,319
     - 0, 8, 2
     - 4.24e-4
   * - Narrower metrics, start from the DFE decision
     - 10, 16
     - 6, 12
     - 166,035
     - 11,944
     - 22,690
     - 0, 0, 0
     - 4.24e-4

The serial SER is the symbol error rate of the serial Viterbi with the same
clip, averaged over the three seeds. It is the same to three digits whether
differences are clipped at plus or minus 63 or at plus or minus 31. A clip of plus or minus 15 (``BM_DIFF_W`` = 5) raises it to
3.93e-3, so that width was not synthesized.

Starting the warm-up from the DFE decision lets W drop from 16 to 10 with the
same count. The DFE makes about 5.5e-3 symbol errors at alpha 48/64, and the
other states start only one largest branch metric behind, so a wrong start
is overruled within a few symbols. At W = 8 one seed gives 8 disagreeing
symbols, above the limit of 5, so 10 is the smallest W that keeps the margin
of the window test. At alpha 32/64 the same window gives 0, 0 and 0.

The last row is built. Nine windows come to about 1.49 million cells, against
1.91 million for the window as first built with the same flow. This is still
above the 0.7 to 1 million of the architecture's estimate, and the known
issues list it.

Branch metrics shared between windows were not tried. The three windows that
use a symbol reach it at steps 16 cycles apart, so sharing its 16 metrics
needs two delay lines of 16 metrics each, which cost more flops than the
subtract, clip and square that they replace.
