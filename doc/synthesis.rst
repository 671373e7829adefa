Synthesis and timing
====================

Every distinct module of the block is synthesized and timed on its own at
full size. ``syn/modules.txt`` lists the runs, one module and its parameters
per line. The FFE and the DFE run at 144 lanes, and one MLSE window
(``jw_mlse_window``) stands for the nine instances of a 144-lane build. The
MLSE shell around the windows runs at 16 lanes, because at 144 lanes it
contains all nine windows.

Each run has three steps:

#. Yosys reads the file list with ``read_slang`` and maps the module with
   ``dfflibmap`` and ``abc -D 2710`` to the ASAP7 RVT cells of the slow corner
   (SS).
#. OpenROAD reads the netlist on an unplaced floorplan at 40% utilization,
   buffers the ports (``buffer_ports``) and repairs fanout, slew and load
   (``repair_design -pre_placement``), as the stock flow does before global
   placement.
#. OpenSTA, inside OpenROAD, checks setup at 2.71 ns with
   ``syn/constraints.sdc`` and reports the worst register-to-register,
   input-to-register and register-to-output paths.

The netlist is not placed, so every wire counts as zero length. The figures
therefore show the logic depth of each stage with realistic buffer trees on
high-fanout nets, but not wire delay.

The FFE sub-filters and the MLSE add-compare-select steps are kept as
modules, and every group of identical instances is mapped once. The rest of
each module is flattened. Without this, ``abc`` works on one netlist of
several hundred thousand cells, and a 144-lane FFE does not finish in a
working day.

Running the flow
----------------

``FLOW_HOME`` must point at the OpenROAD flow scripts, whose ASAP7 platform
provides the libraries and LEF files. Then run:

.. code-block:: text

   make synth

This calls ``syn/synth_all.sh``, which runs the modules of
``syn/modules.txt`` three at a time and prints one line per module as it
starts and ends. At the end it prints a table with the cell and flop counts,
the area and the three worst slacks of every module, and it fails when any
module has no complete result. You can set ``SYN_JOBS`` to run more or fewer
at once, or pass another job file as the first argument. A single module runs
with ``syn/synth.sh``:

.. code-block:: text

   syn/synth.sh jw_cdr rtl/jw_rxdsp.f N_LANES=144

Logs, netlists and reports go to ``build/syn/``. Plan on about 2 GB of memory
for each MLSE window run and at least 5 GB for the 144-lane FFE.

Constraints
-----------

The clock ``clk`` has a period of 2.71 ns. Every data input and output of a
unit has 540 ps outside the unit, a fifth of the cycle, and inputs are driven
by a ``BUFx2`` cell. The resets are untimed, because their trees are built in
layout.

Results
-------

The figures below were measured with ``syn/synth.sh`` on every line of
``syn/modules.txt``, started by ``make synth`` or by ``syn/synth_all.sh`` with
part of the list, on the RTL of this revision. Cells and area include the
buffers that OpenROAD inserted, and slacks are in picoseconds at the slow
corner. The window inputs alone get about 6,400 port buffers, which a window
inside ``jw_mlse`` does not need. Synthesis also merges the symbol delay flops
that neighbouring words share, so the window alone has about 2,000 more
flops than it has inside the 16-lane shell.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters
     - Cells
     - Flops
     - Area (um²)
     - Register to register
     - Input to register
     - Register to output
   * - ``jw_mlse_window``
     - defaults
     - 187,064
     - 11,944
     - 25,112
     - +887
     - +452
     - +2,041
   * - ``jw_mlse``
     - N_LANES = 16
     - 198,357
     - 9,891
     - 25,624
     - +853
     - +1,924
     - +2,041
   * - ``jw_apb_regs``
     - N_LANES = 144
     - 7,460
     - 1,299
     - 1,065
     - +2,039
     - +1,565
     - +1,535
   * - ``jw_adc_front``
     - N_LANES = 144
     - 84,285
     - 5,806
     - 10,853
     - +1,185
     - +1,639
     - +1,984
   * - ``jw_agc_baseline``
     - N_LANES = 144
     - 24,623
     - 1,341
     - 3,131
     - +1,142
     - +884
     - +1,964
   * - ``jw_dfe``
     - N_LANES = 144
     - 119,163
     - 7,701
     - 15,132
     - +1,327
     - +1,367
     - +1,992
   * - ``jw_cdr``
     - N_LANES = 144
     - 102,600
     - 3,372
     - 12,686
     - +636
     - +118
     - +324
   * - ``jw_level_est``
     - defaults
     - 34,165
     - 1,644
     - 4,209
     - +227
     - -304
     - +1,391
   * - ``jw_output``
     - N_LANES = 144
     - 6,360
     - 798
     - 910
     - +1,258
     - +1,888
     - +1,992
   * - ``jw_rxdsp``
     - N_LANES = 16, MLSE_EN = 1, MON_EN = 0
     - 341,761
     - 16,671
     - 45,305
     - +644
     - +1,485
     - +232

Every module that finished has positive slack on every path group, so no
register-to-register path needed an RTL change. Of these modules, the worst
stage is the CDR detector sum (+636 ps), and the tightest unit input is the
configuration into the CDR lock counters (+118 ps against the 540 ps budget).
In the 16-lane top, where the configuration comes straight from the register
flops, that path has +644 ps. The top's register-to-output slack (+232 ps) is
the APB read path to ``prdata`` under the 540 ps output budget.

The ``jw_level_est`` row includes the level adaptation. Its input-to-register
path (-304 ps) runs from ``e_i`` into the 16-lane group sums of
``jw_level_adapt`` under the 540 ps input budget. In the top, ``e`` comes
straight from the DFE output register at S10, so the path fails only if that
register's clock-to-output delay and the wiring take more than 236 ps. It is
not fixed yet.

The 144-lane FFE (772,940 cells and 104,127 um² before buffering) did not
finish buffering and timing in the time that this revision had on a heavily
shared machine, so its row and its tap-mark path after buffering are
missing.

Paths before and after buffering
--------------------------------

Without buffering, four paths failed at 2.71 ns. Each of them ran through an
unbuffered net with hundreds of loads.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Slack without buffering (ps)
     - Slack after buffering (ps)
   * - ``jw_ffe``, 16 lanes
     - ``x_flags_i.tap_mark`` to the 216 tap flops
     - -3,291
     - not measured
   * - ``jw_mlse``, 16 lanes
     - table epoch to the trellis steps
     - -1,105
     - +853
   * - ``jw_adc_front``
     - lane-select decode of the register read mux
     - -602
     - +1,639
   * - ``jw_cdr``
     - ``cfg_i`` to the lock detector
     - -382
     - +118

Whole top
---------

The whole top at 144 lanes is not synthesized. Its netlist would hold about
2.4 million cells (the FFE about 0.77 million, nine windows about 1.49
million and the other units about 0.15 million). OpenROAD held about 4 GB for
the 144-lane FFE and about 1 GB for one window, so linking and buffering the
whole top would take about 14 GB. That is more than the 12 GB that one job may
use on the shared 24 GB machine, and at the measured run times it would take
several hours. The top is timed at 16 lanes with ``MLSE_EN`` = 1 instead,
where it holds one window. The paths between units (configuration, swap marks,
tables and the loop feedback) have the same depth at every lane count, so
this run covers them.
