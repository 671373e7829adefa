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
   unbuffered, so the model keeps the real load of every input pin. A
   module with a ``clk`` port gets its clock on that port, so its model
   keeps the setup and hold checks of the inputs, the clock-to-output arcs
   and a clock pin. With a virtual clock the model keeps only the
   combinational arcs. The sub-filters have no flops and no clock.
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

   SYN_ABC_LIGHT=jw_cdr syn/synth.sh jw_cdr rtl/jw_rxdsp.f N_LANES=144
   SYN_MODELS='jw_ffe_subfilter*' syn/synth.sh jw_ffe rtl/jw_rxdsp.f N_LANES=144

``abc`` maps the modules that ``SYN_ABC_LIGHT`` names without the SAT sweep
(``&fraig -x``) of its default script. The 144-lane CDR needs this, because
the sweep had not finished after 88 minutes on the 144 multiplies of its
phase detector, while the rest of the script maps the module in about a
minute. On the 16-lane CDR both scripts give the same cell count within 10
cells and the light script has the better slacks.

With ``SYN_REUSE=1``, ``syn/synth.sh`` skips Yosys and times the netlist of
the earlier run in the same folder again. Logs, netlists, models and reports
go to ``build/syn/``. Plan on about 2 GB of memory for each MLSE window run
and about 2 GB for the 144-lane FFE with models, whose Yosys step took 10
minutes and whose parent timing took 22 minutes on the shared machine.

Constraints
-----------

The clock ``clk`` has a period of 2.71 ns. Every data input and output of a
unit has 540 ps outside the unit, a fifth of the cycle, and inputs are driven
by a ``BUFx2`` cell. A unit reset port (``rst_n``, ``rst_dp_n``,
``rst_apb_n`` or ``rst_phase_n``) is driven straight from a synchronizer flop
of the top, so it arrives at 100 ps, the clock-to-Q of that flop and its
output inverter at the slow corner (98 ps, rounded up). The block pins
``rst_n`` and ``presetn`` reach only the synchronizers, which take them
asynchronously, so they are not timed.

OpenSTA searches the paths through the preset and clear arcs of the flops
(``sta_preset_clear_arcs_enabled``, set in ``syn/repair.tcl`` and
``syn/model.tcl``). A reset that is asserted alone clears its flops within the
cycle, and the logic after them reaches flops of the other reset domain, so
such a path is timed like a data path, beside the recovery and removal checks
at the reset pins. Without the setting, OpenSTA reports no path through a
clear arc at all. Paths from a reset into flops that the same reset clears
are set false, as for the layouts (see Unit constraints). The timing models
of ``syn/model.tcl`` are written without that exception, so the reset pin of
a model keeps the setup check of those paths.

Results
-------

The figures below were measured with ``syn/synth.sh`` on the lines of
``syn/modules.txt``, one by one or through ``syn/synth_all.sh`` with part of
the list. The rows of ``jw_ffe``, ``jw_monitor`` and ``jw_dfe`` match the
RTL of these units on this revision. Every other unit has changed since its
run, as the table after the results lists, so its figures must be measured
again. Every row was measured while the reset ports were false paths, before
the resets were timed through the clear arcs. Cells and area include the
buffers that OpenROAD inserted, and slacks are in picoseconds at the slow
corner.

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
     - 142,821
     - 2,718
     - 17,193
     - +616
     - +166
     - +1,374
   * - ``jw_level_est``
     - N_LANES = 16
     - 28,237
     - 1,655
     - 3,616
     - +808
     - +329
     - +1,400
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
     - N_LANES = 144, ``SYN_ABC_LIGHT``
     - 232,127
     - 12,574
     - 30,645
     - +362
     - +186
     - +1,862
   * - ``jw_cdr``
     - N_LANES = 16, ``SYN_ABC_LIGHT``
     - 39,420
     - 2,551
     - 5,217
     - +451
     - +172
     - +1,850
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

Both ``jw_cdr`` rows were measured on the revision before the present capture rule, with the cursor sum
``Q``, the frequency detector with its restarts, side run and Qpeak floor,
and the slew with its wait, using ``SYN_ABC_LIGHT=jw_cdr syn/synth.sh jw_cdr
rtl/jw_rxdsp.f N_LANES=144`` (about 10 minutes) and the same command with
``N_LANES=16`` (about 2 minutes). The 7-cycle delay of ``x`` holds 7,056 of
the 12,574 flops at 144 lanes. At both sizes the worst
register-to-register path is the phase accumulator, from the registered
``freq`` term of the increment to ``phase_o``, and the worst input path runs
from a loop field of ``cfg_i`` into the integrator or the clamp residue
register of the lock detector. The worst output path is ``slewing_o`` from
the slew counter.

Each group of 16 lanes reduces its products in carry-save form
(``jw_csa_tree``) and ends in one add, for the detector sum and for the
cursor sum. The chained sum that Yosys built from the plain sum of products
left the cursor group sum with +46 ps at 16 lanes. With the trees the
detector groups keep +458 ps (``group_sum_s12``) and +560 ps
(``group_cursor_s12``) at 144 lanes, and +490 ps and +724 ps at 16 lanes,
and the 16-lane run fell from 40,381 to 39,420 cells. The pipeline of the
detector is unchanged, so the phase path keeps its 6 cycles. At 144 lanes
the frequency detector keeps +660 ps between its registers, the lock
detector +449 ps and the loop filter +1,061 ps (a ``report_checks`` to the
registers of each unit on the buffered netlist of the same run). The
frequency detector builds every variable shift from fixed stages and its Q
fraction product from shifted terms. With plain shift operators Yosys shared
the drive shifter with the integral shift of the loop filter, because the
two are never active in the same cycle, and the shared shifter joined the
cross products to the integrator in one cycle (-533 ps).

The two ``jw_level_est`` rows were measured with ``syn/synth.sh
jw_level_est rtl/jw_rxdsp.f N_LANES=144`` and ``N_LANES=16`` on the revision
with the lag-1 alpha search (``jw_alpha_search``). The search forms two
products of errors in every lane, ``e[i] * e[i-1]`` and ``e[i]**2``, and
these with their adder trees are most of the 142,821 cells at 144 lanes.
The products and sums of 8 lanes share one stage, and the word sum of the
groups takes the next, because with sums of 16 lanes the path from the
``e`` input through the products to the group sums missed the 540 ps port
budget by 35 ps at 144 lanes. The worst register-to-register path now runs
from the block sums to the scaled figure terms (+616 ps), and the worst
input path from ``e`` to the group sums (+166 ps). The ``c[5]`` step of the
search adds one term to the sum of the ``c[5]`` accumulator, and
``syn/synth.sh jw_ffe_adapt rtl/jw_rxdsp.f N_LANES=16`` gives 33,536 cells
and +693 ps, +149 ps and +2,020 ps with it, against 33,084 cells and +667
ps, +190 ps and +2,030 ps on the revision before the search. The worst
input path of both runs ends in another tap.

The units below changed after the run of their row.

.. list-table::
   :header-rows: 1

   * - Module
     - Changes after the run
   * - ``jw_adc_front``
     - the estimator candidate function, the neighbour rule and lane minimum
       of the estimators, offsets at an eighth of an LSB, and the shared
       clamp and lane-group adder trees
   * - ``jw_ffe_adapt``
     - the neighbour rule, the c[5] hold, the packed lane set, the shared
       adder trees and the per-tap update in ``jw_ffe_adapt_tap``
   * - ``jw_front_est``
     - the windowed skew export, the estimator candidate function, the
       neighbour rule and lane minimum, and the rewritten clamp and decode
       functions
   * - ``jw_agc_baseline``
     - the shared clamp and lane-group adder trees, and the full-width
       compare of the lane limit
   * - ``jw_cdr``
     - the count of double quadrant steps and the capture run that counts
       down at the last gear
   * - ``jw_apb_regs``
     - the waits of data-path accesses through the data-path reset, the reset copies, the new CDR gain fields, new reset values of the
       CDR gains and the lock detector, the frequency detector registers in
       place of the sweep registers, and the slew and floor fields of
       ``CDR_FD_CAPTURE``
   * - ``jw_output``
     - the PRBS loss flag, now raised in the cycle that judges the word

Three of the changed units were synthesized again on this revision, before
the resets were timed through the clear arcs. Slacks are in picoseconds at
the slow corner.

.. list-table::
   :header-rows: 1

   * - Command
     - Cells
     - Register to register
     - Input to register
     - Register to output
   * - ``SYN_ABC_LIGHT=jw_cdr syn/synth.sh jw_cdr rtl/jw_rxdsp.f N_LANES=16``
     - 39,593
     - +493.6
     - +109.4
     - +1,855.1
   * - ``syn/synth.sh jw_agc_baseline rtl/jw_rxdsp.f N_LANES=16``
     - 4,204
     - +1,353.3
     - +918.1
     - +1,984.4
   * - ``syn/synth.sh jw_apb_regs rtl/jw_rxdsp.f N_LANES=144``
     - 8,738
     - +2,112.7
     - +1,551.2
     - +1,548.1

The worst input path of ``jw_cdr`` runs from a field of ``cfg_i`` to the
capture run register of the frequency detector.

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
the path had +122 ps on that revision. The input path of
the level adaptation, from ``e_i`` to the group sums
(``u_adapt.group_sum_s11``), had -325 ps against the 540 ps input budget while
each group of 16 lane signs was added as a chain. The group sums are now
balanced trees in the same stage, and the path has +894 ps.

Layout
------

The units are laid out one at a time with the stock OpenROAD flow (ORFS)
from one flow configuration, ``syn/pnr/config.mk``, and one constraint file,
``syn/pnr/constraints.sdc``. ``FLOW_HOME`` must point at the flow scripts.
Then run:

.. code-block:: text

   make pnr

The target runs the flow on every word of ``PNR_UNITS`` in turn. A word is a
module and its top-level parameters joined by colons, for example
``jw_cdr:N_LANES=16``, and you can pass your own list on the command line.
The default list holds every unit that a release lays out, at the sizes of
Unit sizes below. The flow works in ``build/pnr/``, with one folder per unit
and size under ``logs/``, ``reports/``, ``results/`` and ``objects/``, and
one log per unit (``build/pnr/jw_cdr-nlanes16.log``). ``PNR_CORES`` sets the
threads of each step (default 2), and ``PNR_HOME`` sets another work folder.
Two runs of ``make pnr`` with different units can share one folder, because
every unit and size has folders of its own.

Before the flow of a unit starts, the target deletes the four folders of that
unit and size and writes a start stamp (``build/pnr/jw_cdr-nlanes16.start``).
With ``PNR_RESUME=1`` it keeps the folders and the stamp of a run that
stopped, and the flow goes on from the first step without a result. Use it
only on the revision and flow files of the stopped run, because the flow does
not redo a step when its scripts change. A unit whose flow fails is reported
as failed, the next unit still runs, and the target fails at the end.

At the end ``syn/pnr/report.py`` prints one line per unit, with the run time
and peak memory of the flow steps. It fails when a unit has a missing report,
a report or step log older than its start stamp, a line it cannot read,
corner figures timed without the preset and clear arcs, a router DRC
violation, an unrouted net or a negative slack. ``make pnr-report`` prints
the table again from the reports on disk. The target is not part of CI,
because a unit takes 20 to 80 minutes (see Results below).

``make pnr-retime`` times the final layouts of ``PNR_UNITS`` again with the
current ``syn/pnr/constraints.sdc`` and the preset and clear arcs
(``syn/pnr/retime.tcl``). It reads ``6_final.odb`` and the extracted
``6_final.spef`` of each unit, propagates the clock as the final report does,
writes ``6_retime.rpt`` beside ``6_corners.rpt`` and prints the table of
``syn/pnr/report.py --retime``, which takes the corner figures from
``6_retime.rpt`` and fails as above. On a layout made with the current flow
files it gives the figures of the final report, for example those of
``jw_front_est`` at 16 lanes to the tenth of a picosecond.

The flow reads the sources of ``rtl/jw_rxdsp.f`` with the slang front end
(``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, no full-adder map)
and maps them at the slow corner. Every step then times both corners:

.. list-table::
   :header-rows: 1

   * - Corner
     - Libraries
     - Supply and temperature
   * - ``WC`` (slow)
     - ASAP7 RVT, SS
     - 0.63 V, 100 °C
   * - ``BC`` (fast)
     - ASAP7 RVT, FF
     - 0.77 V, 25 °C

The core is placed at 40% utilization with a placement density of 0.6. Hold
is repaired to 30 ps above zero, because extraction after detailed routing
moved the hold slack of a ``jw_output`` port by 20 ps against the estimate of
global routing, which left -19.6 ps at the fast corner in a run without the
margin. Timing repair may add up to 60% new buffers (``syn/pnr/hold.tcl``),
against 20% in the stock flow. ``jw_front_est`` at 16 lanes has 3,447 cells
and 449 hold endpoints at ports wired straight to flops, and its hold repair
stopped at the default limit during CTS with -8.3 ps of slack left. With the
higher limit it inserted 1,390 buffers and met the margin.
Every step that repairs or reports timing (floorplan, global placement,
resizing, detailed placement, CTS, global routing and the final report)
first sources ``syn/pnr/reset_arcs.tcl``, through the ``PRE_*_TCL`` hooks of
the flow, which makes OpenSTA search the preset and clear arcs of the flops.
The repair of each step therefore sees the paths from a reset through a clear
arc into the logic after it. After the final report,
``syn/pnr/corners.tcl`` writes ``6_corners.rpt`` with the worst setup and
hold slack of each corner on the extracted parasitics, the number of signal
nets without a routed wire, and the state of the arc setting.
The DRC count is the number of violations in the router's
``5_route_drc.rpt``, checked against the router's own metric.

Unit constraints
~~~~~~~~~~~~~~~~

The clock ``clk`` has a period of 2,710 ps. Every other port has a maximum
and a minimum delay. A reset port comes straight from a synchronizer flop of
the top, so its maximum delay is the arrival of that flop rather than the
data budget. The flow times the reset through the recovery and removal
checks of the reset pins and through the clear and preset arcs into the
logic after them.

The constraints hold one timing exception. A path from a reset port through
the clear arc of a flop into a flop that the same reset clears is not a real
path, because the end flop is held in reset by the same tree at the capture
edge. The constraint file follows each reset port through its buffers and
inverters to the reset and set pins that it drives, and sets the paths from
the falling edge of the port (the assertion) to the D pins of those flops
false. Recovery and removal, the release, and every path into a flop of
another reset or a flop without reset stay timed.

Each side of a unit boundary gets a fifth of the cycle (540 ps), as in the
synthesis runs. The neighbouring unit launches and captures on its own clock
tree, which the ports of a unit cannot see, because the real clock is
propagated only inside the unit. Every port delay therefore includes 100 ps
for that tree, three buffer levels of about 30 ps at the fast corner as in
the unit trees. Without it every input would arrive ahead of the whole tree
of the unit. The first run of ``jw_output`` failed this way, with 537
endpoints down to -150 ps of hold slack at the slow corner, until the repair
stopped at its buffer limit.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay (ps)
     - Minimum delay (ps)
     - Reason for the minimum
   * - Data inputs
     - 640 (540 + 100)
     - 100
     - a neighbour flop with no logic after it
   * - Resets (``rst_n``, ``rst_dp_n``, ``rst_apb_n``, ``rst_phase_n``)
     - 200 (100 + 100 for the synchronizer flop and its output inverter)
     - 100
     - the synchronizer flop
   * - Outputs
     - 440 (540 - 100)
     - -150 (-50 - 100)
     - the hold time of the receiving flop at the fast corner (under 10 ps)
       and 40 ps of clock skew between units

Inputs are driven by a ``BUFx2`` cell and every output drives 2 fF.

Unit sizes
~~~~~~~~~~

Each unit is laid out at the smallest build that keeps all of its structure.
For a unit with lanes that is 16 lanes, one lane group, because the lane
count must be a multiple of 16. The 16-lane build keeps every per-lane block
and every pipeline stage of the unit. The layouts run on a shared machine,
where a 16-lane unit already takes up to an hour and several GB in the
detailed router (see Results), so no unit is laid out larger than it needs to
be. The trees over the lanes are shallower at 16 lanes than at 144 lanes, so a
path through a lane sum is shorter there than in the block. The whole-top timing at 144
lanes (see Whole top) covers those paths, without wires. ``jw_output`` and
``jw_apb_regs`` were laid out at 144 lanes under an earlier rule and are kept
at that size. ``jw_apb_regs`` runs with ``MON_EN`` = 1, which adds the decode
of the monitor window. ``jw_monitor`` is sized with ``MLSE_EN`` = 1, which
adds the decision comparison.

A unit that is still past about 40,000 cells at 16 lanes is laid out as its
repeated sub-block alone. This holds for the FFE (101,924 cells at 16 lanes)
and the MLSE (166,035 cells in one window before buffering). Their
sub-blocks, ``jw_ffe_subfilter`` and ``jw_mlse_acs``, have no flops, so each
is laid out inside a register wrapper.

The monitor (45,664 cells at 16 lanes) is laid out in two parts. Its
histogram ``jw_mon_hist`` is laid out alone, and the rest of the monitor is
laid out as ``jw_monitor`` with ``HIST_EN`` = 0, a parameter that leaves the
histogram out and reads its data as 0. The block always builds the monitor
with ``HIST_EN`` = 1.

Register wrappers
~~~~~~~~~~~~~~~~~

A wrapper puts a register stage in front of and behind its sub-block, so that
every path of the sub-block runs from a flop to a flop. Its registers stand
for the pipeline flops around the sub-block in the unit. The wrappers are
kept in ``syn/pnr/`` and are not part of the block. ``syn/pnr/config.mk``
adds the file of a wrapper to the sources of ``rtl/jw_rxdsp.f`` only when the
name in ``PNR_UNITS`` ends in ``_wrap``, for example
``make pnr PNR_UNITS=jw_mlse_acs_wrap``.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Contents
     - Flops in front, as in the unit
     - Flops behind, as in the unit
   * - ``jw_ffe_subfilter_wrap``
     - one sub-filter of each kind (odd, even and cross) of output pair 0,
       with the sample multiples of 25 window samples and the pair sums of
       the cross kind
     - the window samples (``x_s5``) and the Booth digits of the taps
       (``even_digits_s5``, ``odd_digits_s5``, ``pair_digits_s5``), recoded
       from the tap ports
     - the carry-save pair of each sub-filter, where the unit has ``sum_s6``
       and ``carry_s6``
   * - ``jw_mlse_acs_wrap``
     - one add-compare-select step
     - the path metrics, the symbol and the references, where the window
       has ``pm_q`` and ``y_q`` of the step before and the reference bank of
       ``jw_mlse``
     - the new path metrics (``pm_q`` of the step) and the survivor selects

The FFE wrapper contains the same logic from the S5 flops to the carry-save
pairs as the unit. In the unit, each pair then passes a carry-save step of
four or six rows (``u_first``, ``u_second``) before the S6 flops, which the
wrapper leaves out. Each digit flop of the wrapper drives one sub-filter,
where in the 144-lane unit it drives 72 or 73 of them through a buffer tree,
and the window samples come from flops of the wrapper rather than from the
previous word and the look-ahead lanes. The synthesis timing of the FFE with
sub-filter models covers the whole stage, without wires.

In the MLSE wrapper, the new path metrics go straight to a flop, as they do
in the window. In the window, the selects also drive the survivor exchange or
the ancestor select (an AND-OR of four inputs per bit) before a flop, and the
references pass the bank select of ``jw_mlse`` after their flop. The wrapper
leaves both out.

The two parts of the monitor are laid out at 16 lanes with this command:

.. code-block:: text

   make pnr PNR_UNITS="jw_mon_hist:N_LANES=16 jw_monitor:N_LANES=16:MLSE_EN=1:HIST_EN=0"

``jw_monitor`` with ``HIST_EN`` = 0 keeps the port budgets of the whole
monitor. A register wrapper that held a copy of the monitor logic outside the
histogram gave 22,885 cells in the synthesis step of the flow and 20,020
cells after buffering with ``syn/synth.sh`` (+656 ps for the worst
register-to-register path, the saturating add of the 48-bit symbol
accumulator ``symbols_q``), and was replaced by the parameter so that the
logic exists once.

Results
~~~~~~~

The figures below are the output of ``make pnr-retime``
(``syn/pnr/report.py --retime``), which times each final layout with the
current constraints and the preset and clear arcs. Cells and area are the
standard cells of the final layout, fill and tap cells excluded. Slacks are in
picoseconds on the parasitics extracted after detailed routing. The run time
adds up the steps of the flow's own logs, and the memory is the largest peak
of any step. Each unit ran on its own with ``make pnr
PNR_UNITS=UNIT:SIZE PNR_CORES=2``, the word of the row, two or three units at
a time on the shared machine, and ``jw_cdr`` with ``PNR_CORES=3``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Area (um²)
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
     - DRC
     - Unrouted
     - Run time, peak memory
   * - ``jw_output``
     - N_LANES = 144
     - 8,039
     - 1,060
     - +1,426.0
     - +40.7
     - +1,784.1
     - +8.4
     - 0
     - 0
     - 11 min, 2.7 GB
   * - ``jw_front_est``
     - N_LANES = 16
     - 6,148
     - 662
     - +1,232.4
     - +37.2
     - +1,688.0
     - +16.3
     - 0
     - 0
     - 9 min, 1.9 GB
   * - ``jw_mlse_acs_wrap``
     - defaults
     - 8,378
     - 940
     - +912.6
     - +46.2
     - +1,867.1
     - +15.4
     - 0
     - 0
     - 16 min, 2.8 GB
   * - ``jw_agc_baseline``
     - N_LANES = 16
     - 5,996
     - 649
     - +849.0
     - +31.9
     - +1,521.7
     - +11.3
     - 0
     - 0
     - 9 min, 2.1 GB
   * - ``jw_apb_regs``
     - N_LANES = 144, MON_EN = 1
     - 13,044
     - 1,476
     - +911.4
     - +55.8
     - +1,299.3
     - +4.4
     - 0
     - 0
     - 41 min, 4.1 GB
   * - ``jw_cdr``
     - N_LANES = 16
     - 50,915
     - 6,007
     - +135.4
     - +62.3
     - +1,215.3
     - +30.2
     - 0
     - 0
     - 72 min, 13.2 GB
   * - ``jw_ffe_adapt``
     - N_LANES = 16
     - 45,021
     - 5,121
     - +231.4
     - +64.4
     - +1,155.2
     - +30.1
     - 0
     - 0
     - 80 min, 11.4 GB

Every layout of the table has the RTL of this revision. The rows of
``jw_output``, ``jw_front_est`` and ``jw_mlse_acs_wrap`` were laid out from
commit ab43b23, whose RTL of these units is the same. The layouts of the
first six rows were made with the reset arcs and the synchronizer arrival of
the resets, before the same-domain exception was added, so under stricter
constraints. ``make pnr-retime`` gives the figures of their own final reports
to the tenth of a picosecond, except for ``jw_cdr``. Its final report gave
+67.0 ps for slow setup, on the same-domain path from ``rst_n`` through a
cleared flop into the capture run counter of the lock detector
(``u_lock.capture_run_q``). With the exception its worst setup path runs from
``cfg_i[158]`` into the gear flops of the frequency detector, with +135.4 ps.
The CDR holds 50,915 cells at 16 lanes, because the frequency detector and
the capture logic replaced the sweep of its earlier layout (35,728 cells),
and its detailed routing took 13.2 GB.

The ``jw_ffe_adapt`` layout was made with the flow before the reset arcs, in
which the reset ports had the 640 ps data budget and no path through a clear
arc was timed, and then timed again with ``make pnr-retime``. Without the
same-domain exception it failed setup at the slow corner on 64 endpoints,
down to -82.5 ps, all on the path from ``rst_n`` through the clear arc of the
tap mark flop ``mark_s14`` and the tap update into the accumulators
``g_acc[*].u_tap.acc``, which ``rst_n`` also clears. The ten hold buffers
that the earlier flow put on ``rst_n`` take about 300 ps of that path, and the
buffer tree of the mark flop, which drives every tap, about 520 ps. With the
exception every endpoint has positive slack, and the worst setup path runs
from ``cfg_i[49]`` into an accumulator.

Every slack of the table is positive at both corners, and every router DRC
count and unrouted count is 0. The worst setup path of ``jw_front_est`` and
``jw_agc_baseline`` starts at the input port ``sat_lane_i``, that of
``jw_apb_regs`` runs from ``pstrb`` to the output ``thr_swap_o``, and that of
``jw_output`` from the PRBS error flops to ``prbs_sync_lost_o``. The worst
fast hold path of most units ends at an output port that is driven straight
from a flop, against the -150 ps minimum delay.

The worst setup path of ``jw_mlse_acs_wrap`` runs from the symbol flop
``y_q`` through the branch metric, the add and the compare to a new path
metric, with +912.6 ps. In the window the selects of that step also pass the
survivor exchange before a flop, and the synthesis of one window, without
wires, gives +887 ps for its worst register-to-register path.

Layouts of the earlier flow
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below were laid out with the flow before the reset arcs, in which
the reset ports had the 640 ps data budget and no path through a clear arc
was timed, on earlier revisions, and have not been laid out again. The
figures are those of ``make pnr-report`` at the time. ``jw_adc_front`` was
laid out alone with ``PNR_CORES=4``, because its detailed routing needs
10.5 GB. The other rows used ``PNR_CORES`` of 2 or 3.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Area (um²)
     - Slow setup
     - Slow hold
     - Fast setup
     - Fast hold
     - DRC
     - Unrouted
     - Run time, peak memory
   * - ``jw_dfe``
     - N_LANES = 16
     - 14,630
     - 1,723
     - +1,096.9
     - +46.0
     - +1,652.2
     - +7.5
     - 0
     - 0
     - 75 min, 4.5 GB
   * - ``jw_level_est``
     - N_LANES = 16
     - 18,734
     - 2,190
     - +944.0
     - +55.6
     - +1,329.3
     - +4.7
     - 0
     - 0
     - 64 min, 5.2 GB
   * - ``jw_ffe_subfilter_wrap``
     - defaults
     - 17,523
     - 2,209
     - +1,270.7
     - +44.3
     - +1,821.0
     - +9.6
     - 0
     - 0
     - 74 min, 5.5 GB
   * - ``jw_mon_hist``
     - N_LANES = 16
     - 24,842
     - 3,132
     - +1,173.2
     - +75.4
     - +1,650.7
     - +29.8
     - 0
     - 0
     - 44 min, 7.5 GB
   * - ``jw_monitor``, ``HIST_EN`` = 0
     - N_LANES = 16, MLSE_EN = 1
     - 25,114
     - 3,214
     - +759.6
     - +59.6
     - +1,306.8
     - +29.2
     - 0
     - 0
     - 40 min, 7.5 GB
   * - ``jw_adc_front``
     - N_LANES = 16
     - 38,090
     - 4,261
     - +701.5
     - +69.9
     - +1,488.3
     - +23.0
     - 0
     - 0
     - 65 min, 10.5 GB

The worst setup path of ``jw_ffe_subfilter_wrap`` at the slow corner runs
from a sample flop through the pair sum and the cross sub-filter to
``cross_sum_o``, with +1,270.7 ps. In the unit the same path continues
through the six-row carry-save step ahead of the S6 flops. The synthesis of
the FFE, without wires, gives +785 ps for its worst register-to-register
path, which at 16 lanes is this stage.

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason it has no layout with the current flow
   * - ``jw_level_est``
     - the first run stopped in detailed routing, at 9.5 GB, when the shared
       machine ran out of memory beside the ``jw_cdr`` layout and the
       whole-top timing, and the second had not finished
   * - ``jw_dfe``, ``jw_ffe_subfilter_wrap``, ``jw_mon_hist``,
       ``jw_monitor``, ``jw_adc_front``
     - not run, because the machine had memory for one large layout at a
       time beside the ``jw_cdr`` layout and the whole-top timing

Gate-level simulation
---------------------

``make gate`` maps the 16-lane block with ``MLSE_EN`` = 1 and
``MON_EN`` = 0 through ``syn/synth.tcl`` (the Yosys script of ``make synth``,
without the OpenROAD buffering), compiles the netlist in Icarus Verilog 13
with the ASAP7 RVT cell models (``*RVT*.v`` and ``empty.v`` of the
platform's ``verilog/stdcell``) and runs the two cocotb cases of
``dv/gate/test_gate.py``. The netlist is written to ``build/gate/`` and is
not committed. Icarus starts every flop at X, and no initial value is
loaded.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``reset_from_x``
     - Before reset some control outputs must be X, which shows that the run
       starts from X. Both resets are then held for four cycles and released,
       and random ADC words flow from cycle 12. In every cycle from the
       release to cycle 99, ``out_valid``, ``pready``, ``pslverr``,
       ``cdr_lock``, ``irq``, ``pi_code`` and ``afe_gain_code`` must be
       known, and the last word must be valid and known.
   * - ``stream_against_model``
     - Closed-loop traffic on the testbench channel (+150 ppm), with the 24
       taps loaded and swapped, the CDR started, precoding switched on and
       reads of ``STATUS``, ``CDR_FREQ`` and ``ADC_SAT_CNT``, for 320
       cycles. The top-level environment of the RTL tests scores every port
       against the model on every cycle. A port read with an X or Z bit in a
       compared cycle fails the case, except ``out_data`` in a cycle without
       ``out_valid``.

The mapping flattens the CDR into the top and maps the whole top with the
default ``abc`` script. Its SAT sweep finishes at 16 lanes (52 s of ``abc``
in the run below), so the gate run does not use ``SYN_ABC_LIGHT``. To write the netlist without running the cases, you
can run this:

.. code-block:: text

   python3 dv/gate/run_gate.py --synth-only

``make gate`` passed both cases on an earlier revision, pinned to two cores of the
shared machine (``taskset -c 0,1 make gate``). Yosys took 204 s and gave
373,998 cells and 49,827 um² at the slow corner, and Icarus compiled the
netlist in 33 s. A ``--synth-only`` run of an earlier commit of this round
took 181 s on one core.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Run time
   * - ``reset_from_x``
     - ``out_valid``, ``cdr_lock``, ``irq``, ``pi_code`` and
       ``afe_gain_code`` were X before reset (``pready`` and ``pslverr``
       already known), and every control output was known from the first
       cycle of reset to cycle 99
     - 115 s
   * - ``stream_against_model``
     - 320 cycles, 248 valid words and 31 APB accesses with no mismatch and
       no unknown bit; ``pi_code`` stayed at 0 over the run, so the case
       checks the data path, the registers and the loop state, not a moving
       phase
     - 407 s

Whole top
---------

The whole top at 144 lanes (``MLSE_EN`` = 1, ``MON_EN`` = 0) is synthesized
hierarchically and timed whole at the slow corner with this command:

.. code-block:: text

   SYN_KEEP='jw_adc_front$* jw_front_est$* jw_agc_baseline$* jw_ffe_adapt$*
     jw_level_est$* jw_dfe$* jw_cdr$* jw_mlse_window$* jw_output$* jw_apb_regs$*
     jw_ffe_subfilter$* jw_mlse_acs$*'
   SYN_MODELS='jw_adc_front$* jw_front_est$* jw_agc_baseline$* jw_ffe_adapt$*
     jw_level_est$* jw_dfe$* jw_cdr$* jw_mlse_window$* jw_output$* jw_apb_regs$*
     jw_ffe_subfilter$*'
   SYN_ABC_LIGHT='jw_cdr$*'
   syn/synth.sh jw_rxdsp rtl/jw_rxdsp.f N_LANES=144 MLSE_EN=1 MON_EN=0

Each unit, the MLSE window and the three kinds of FFE sub-filter are kept as
a block and mapped once, so the nine windows share one netlist and the 217
sub-filters three. Each block is then buffered on its own and written as a
timing model (``syn/model.tcl``), and OpenSTA times the top, with the FFE
and MLSE shells flat and every block as its model, against
``syn/constraints.sdc`` (``syn/repair.tcl``). A unit model has its clock on
the ``clk`` port, so it keeps the setup and hold checks of its inputs, its
clock-to-output arcs and a clock pin, and the paths between units are timed
through them. Every input of a unit is buffered inside its model, so the
model presents one buffer per pin and the tree behind each port lies inside
its checks. The sub-filters have no clock and keep their real input loads,
because the top builds one tree across their instances. With ``SYN_REUSE=1``
the netlist of an earlier run is timed again, and only the models without a
``.figures`` file are written again. A run without ``SYN_ABC_LIGHT`` was
stopped after 112 minutes, 85 of them in the ``abc`` mapping of ``jw_cdr``.

The first run on this revision, with the unit inputs still unbuffered inside
the models, took 52.6 minutes (Yosys 1,405 s) and 4.4 GB, and gave 3,338,370
cells, 171,267 flops and 448,889 um². Its timing failed by tens of
nanoseconds at the model pins. The data-path reset net of the top reached
19 pF through the reset pin of the ``jw_adc_front`` model, whose load was
the whole unbuffered reset tree of the unit (-51,842 ps register to
register), and ``adc_valid_i`` of the same model was one pin of 1.27 pF with
a setup time of 5.1 ns (-3,352 ps input to register). These failures come
from the model inputs, which is why the inputs are now buffered.

The same command with ``SYN_REUSE=1``, which kept the netlist and wrote the
unit models again with buffered inputs, took 27.5 minutes and 1.7 GB. It gave
3,413,856 cells, 171,267 flops and 454,338 um², +955.2 ps input to register
(``pstrb[0]`` through the register block to ``lane_wr_i`` of the ADC front)
and +1,017.5 ps register to output. One endpoint fails, so the total negative
slack is -66.9 ps: the reset pin of the ``jw_cdr`` model, from the data-path
reset synchronizer flop through the reset buffer tree of the top. The model
gives that pin a setup time of 2,339.8 ps for a falling reset, from the paths
through the clear arcs inside the CDR. The models are written without the
same-domain exception, and in the 16-lane CDR layout the longest such path,
from ``rst_n`` through a cleared flop into ``u_lock.capture_run_q``, which
``rst_n`` also clears, is set false by it. The run does not show which path
sets the model check, so the whole top is not clean on this revision.

The register block and the CDR read the synchronized resets as data in a few
places: PREADY, the per-lane read strobe, the release load and the swap marks
of the banks, and the frequency limit flag. Each of them takes a copy of its
reset from a flop of its own in ``jw_reset_sync`` (``rst_released``), so the
reset nets drive only reset pins. The synchronizer flops carry a ``keep``
attribute, because Yosys would otherwise merge the copy into the equal reset
flop.

The top is also timed flat at 16 lanes with ``MLSE_EN`` = 1, with the
monitors before the register block was split and without them on an earlier
revision (the two ``jw_rxdsp`` rows under Results). The paths between units
(configuration, swap and update marks, tables, the loop feedback and the
monitor inputs) have the same depth at every lane count, so these runs cover
them without wires. With the monitors, the worst register-to-register path of
the top is the one named under Failing paths, from the DFE error flops
(``dfe_dp_e_s10``) to the group sums of the level adaptation, with +218 ps.
The worst register-to-output path is the APB read data (``prdata``) with
+161 ps under the 540 ps output budget.

The top was not placed, so wires count as zero length, and the fast corner
was not timed.
