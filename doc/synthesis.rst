Synthesis and timing
====================

Every distinct module of the block is synthesized and timed on its own at
full size. ``syn/modules.txt`` lists the runs, one module and its parameters
per line. The FFE, the DFE, the estimators, the adaptation and the monitors
run at 144 lanes, and one MLSE window (``jw_mlse_window``) stands for the
nine instances of a 144-lane build. The MLSE shell around the windows runs at
16 lanes, because at 144 lanes it contains all nine windows. The level
estimator run includes its adaptive part (``jw_level_adapt``), the ADC front
run includes its estimator accumulators (``jw_front_acc``), and the monitor
runs with ``MLSE_EN`` = 1, which adds the decision comparison to the
``MLSE_EN`` = 0 monitor. The whole top runs at 16 lanes, once without and once
with the monitors.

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

Timing models of the FFE sub-filters
------------------------------------

The 144-lane FFE has 774,226 cells before buffering, of which 217 sub-filter
instances hold about 708,000. OpenROAD did not finish buffering the flat
netlist on the shared machine, so the FFE is timed hierarchically.
The line of ``syn/modules.txt`` sets ``SYN_MODELS``, and ``syn/synth.sh`` then
does the following after Yosys:

#. Each of the three kinds of sub-filter (odd, even and cross) is linked on
   its own, repaired with ``repair_design`` and written as a timing model
   with ``write_timing_model`` (``syn/model.tcl``). Its ports are left
   unbuffered, so the model keeps the real load of every input pin.
#. The FFE without the sub-filters is linked with the three models as
   cells, buffered and timed as above (``syn/repair.tcl``). The buffer trees
   of the tap digits and the sample multiples, which reach every sub-filter,
   are built in this step against the input loads of the models.

A path that crosses a sub-filter is timed through the arcs of its model, which
hold the delay of the repaired logic inside as a function of input slew and
output load. The cell, flop and area figures add up the parent and every
model instance.

The method was checked on the 16-lane FFE, timed both flat and with models
from the same netlist. The worst register-to-register slack was +819 ps flat
and +784 ps with models, on the same stage (sample multiples through a
sub-filter to the carry-save pair at S6), and the input-to-register and
register-to-output slacks were equal (+1,881 ps and +1,984 ps). The models
were therefore 35 ps pessimistic in this comparison. The cell counts differ by
1.1% (101,924 flat, 103,075 with models), because the models count the
buffers that each instance got inside.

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
at once, or pass another job file as the first argument. A word of the form
``SYN_NAME=VALUE`` on a line of the job file is a setting of
``syn/synth.sh`` for that module, and the other words are parameters. A single
module runs with ``syn/synth.sh``:

.. code-block:: text

   syn/synth.sh jw_cdr rtl/jw_rxdsp.f N_LANES=144
   SYN_MODELS='jw_ffe_subfilter*' syn/synth.sh jw_ffe rtl/jw_rxdsp.f N_LANES=144

With ``SYN_REUSE=1``, ``syn/synth.sh`` skips Yosys and times the netlist of
the earlier run in the same folder again. Logs, netlists, models and reports
go to ``build/syn/``. Plan on about 2 GB of memory for each MLSE window run
and about 2 GB for the 144-lane FFE with models, whose Yosys step took 10
minutes and whose parent timing took 22 minutes on the shared machine.

Constraints
-----------

The clock ``clk`` has a period of 2.71 ns. Every data input and output of a
unit has 540 ps outside the unit, a fifth of the cycle, and inputs are driven
by a ``BUFx2`` cell. The resets are untimed, because their trees are built in
layout.

Results
-------

The figures below were measured with ``syn/synth.sh`` on the lines of
``syn/modules.txt``, one by one or through ``syn/synth_all.sh`` with part of
the list, on the RTL of this revision. Cells and area include the buffers
that OpenROAD inserted, and slacks are in picoseconds at the slow corner.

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
   * - ``jw_ffe``
     - N_LANES = 144, sub-filter models
     - 852,635
     - 10,552
     - 115,420
     - +785
     - +1,881
     - +1,984
   * - ``jw_monitor``
     - N_LANES = 144, MLSE_EN = 1
     - 141,189
     - 22,330
     - 22,293
     - +546
     - +1,101
     - +1,631
   * - ``jw_adc_front``
     - N_LANES = 144
     - 223,956
     - 14,591
     - 29,251
     - +1,173
     - +727
     - +1,885
   * - ``jw_ffe_adapt``
     - N_LANES = 144
     - 92,376
     - 6,101
     - 12,273
     - +753
     - +236
     - +2,030
   * - ``jw_level_est``
     - N_LANES = 144
     - 25,601
     - 1,644
     - 3,245
     - +995
     - +894
     - +1,410
   * - ``jw_front_est``
     - N_LANES = 144
     - 19,637
     - 3,036
     - 2,844
     - +1,467
     - +1,505
     - +2,045
   * - ``jw_agc_baseline``
     - N_LANES = 144
     - 28,210
     - 1,557
     - 3,511
     - +1,120
     - +737
     - +1,986
   * - ``jw_apb_regs``
     - N_LANES = 144
     - 8,218
     - 1,400
     - 1,167
     - +2,064
     - +1,583
     - +1,616
   * - ``jw_cdr``
     - N_LANES = 16
     - 18,842
     - 782
     - 2,365
     - +114
     - +122
     - +163
   * - ``jw_output``
     - N_LANES = 144
     - 6,340
     - 800
     - 910
     - +1,258
     - +1,888
     - +1,993
   * - ``jw_dfe``
     - N_LANES = 144
     - 122,023
     - 8,190
     - 15,480
     - +1,327
     - +1,326
     - +1,992
   * - ``jw_rxdsp``
     - N_LANES = 16, MLSE_EN = 1, MON_EN = 1
     - 440,836
     - 27,630
     - 59,282
     - +218
     - +1,395
     - +161

The ``jw_cdr`` row was measured at 16 lanes with ``syn/synth.sh jw_cdr
rtl/jw_rxdsp.f N_LANES=16``. The 144-lane run of the same revision had not
finished its ``abc`` mapping after 60 minutes on the shared machine and was
not measured. The loop and the lock detector do not depend on the lane
count, so the 16-lane run covers them, but the word sum of the phase
detector at S12 adds nine group sums at 144 lanes and one at 16, so that
stage is not covered.

The two ``jw_rxdsp`` rows were measured before the register block was split
into one module per register group, and were not measured again. The split
changed the ``jw_apb_regs`` run from 8,216 to 8,200 cells and each of its
slacks by less than 30 ps.

``make synth`` was not run as a whole on this revision, because the list
takes several hours on a shared machine. The
modules below were measured on the revision before the FFE adaptation, the
level adaptation, the front estimators and the monitors were merged. The RTL
of every one of them except ``jw_mlse_window`` has changed since, so their
figures must be measured again.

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
   * - ``jw_cdr``
     - N_LANES = 144
     - 102,600
     - 3,372
     - 12,686
     - +636
     - +118
     - +324
   * - ``jw_rxdsp``
     - N_LANES = 16, MLSE_EN = 1, MON_EN = 0
     - 341,761
     - 16,671
     - 45,305
     - +644
     - +1,485
     - +232

The window inputs alone get about 6,400 port buffers, which a window inside
``jw_mlse`` does not need. Synthesis also merges the symbol delay flops that
neighbouring words share, so the window alone has about 2,000 more flops than
it has inside the 16-lane shell.

Paths before and after buffering
--------------------------------

Without buffering, the paths below failed at 2.71 ns. Each of them ran
through an unbuffered net with hundreds or thousands of loads. A slack after
buffering that is marked "at least" is the worst slack of that path group in
the module, which bounds the named path.

.. list-table::
   :header-rows: 1

   * - Module
     - Path
     - Slack without buffering (ps)
     - Slack after buffering (ps)
   * - ``jw_ffe``
     - ``x_flags_i.tap_mark`` to the 216 tap flops
     - -3,291 at 16 lanes
     - at least +1,881 at 144 lanes
   * - ``jw_monitor``
     - window enable and clear, 2,814 loads
     - -18,723
     - at least +546 from the window state, at least +1,101 from the register
       port
   * - ``jw_level_est``
     - threshold mark at the accumulator stage
     - -475
     - at least +995
   * - ``jw_adc_front``
     - S1 load enable of the estimator accumulators, 1,729 loads
     - -2,899
     - at least +956
   * - ``jw_mlse``, 16 lanes
     - table epoch to the trellis steps
     - -1,105
     - +853 (earlier revision)
   * - ``jw_cdr``
     - ``cfg_i`` to the lock detector
     - -382
     - +118 (earlier revision)

Failing paths
-------------

No measured path fails after buffering on this revision. The 16-lane run of
``jw_cdr`` first had -207 ps from ``sweep_step`` to the frequency integrator,
because the negated step of a downward sweep was a carry chain ahead of the
integrator sums. The step now enters those sums inverted with a carry, and
the path has +122 ps. The input path of
the level adaptation, from ``e_i`` to the group sums
(``u_adapt.group_sum_s11``), had -325 ps against the 540 ps input budget while
each group of 16 lane signs was added as a chain. The group sums are now
balanced trees in the same stage, and the path has +894 ps.

Whole top
---------

The whole top at 144 lanes is not synthesized. After buffering its flat
netlist would hold about 2.9 million cells (the FFE 0.85 million, nine
windows about 1.5 million and the other units about 0.58 million without the
monitors). A flat run of the 144-lane FFE held 3.3 GB in OpenROAD before
buffering had finished, when it was stopped to keep to three runs at once. At
that rate the whole top needs more than 12 GB, the share of one job on the
shared 24 GB machine, and several hours. Timing the top with the windows and
the sub-filters as models would fit, but it was not run.

The top is timed at 16 lanes with ``MLSE_EN`` = 1, with the monitors on this
revision and without them on the earlier one. The paths between units
(configuration, swap and update marks, tables, the loop feedback and the
monitor inputs) have the same depth at every lane count, so these runs cover
them. With the monitors, the worst register-to-register path of the top is
the one named under Failing paths, from the DFE error flops
(``dfe_dp_e_s10``) to the group sums of the level adaptation, with +218 ps.
Every other register-to-register path, including those into the monitors,
has more slack. The worst register-to-output path is the APB read data
(``prdata``) with +161 ps under the 540 ps output budget.
