Coverage
========

Every simulation model that ``make test`` builds is compiled with Verilator
coverage, and every simulation run writes its own data file into its run
folder (``build/<build>/run_<module>_<case>_<settings>/coverage_<pid>_<n>.dat``), so the
tests run once for both targets. ``make coverage`` then merges all data files
with ``verilator_coverage`` and prints the line and branch coverage of every
shipped module, the total, and the count of every
cover property and covergroup bin of the bound checkers.

Running coverage
----------------

You run the tests first and then the target::

   make test
   make coverage

``make coverage`` runs ``scripts/coverage.py``. It reads every data file
under ``build/`` except the mutant copies in ``build/mutants``, and it writes
the merged data (``build/coverage/merged.dat``), the lcov file
(``build/coverage/merged.info``) and the table (``build/coverage/table.txt``).
To see which lines were missed, annotate the sources from the merged data::

   verilator_coverage --annotate build/coverage/annotated build/coverage/merged.dat

A line that no run reached is marked ``%000000`` in the annotated copy.

The first step of ``make test`` (``dv/tests/simrun.py``) deletes the data
files of earlier runs. A test that you run alone with pytest adds its file to
those already there, so run the whole of ``make test`` before you read the
figures.

The target fails, and names the cause, when:

* a shipped module or the total is below 90 % of its lines or of its
  branches,
* a cover point has a count of 0, or no cover point is found at all,
* there is no data file, a data file cannot be read or is older than the
  newest source under ``rtl/``,
* a shipped module with procedural code or a conditional operator has no
  coverage point,
* ``verilator_coverage`` fails or the lcov file holds a line that the script
  does not parse,
* an exclusion has no reason, matches no line or more than one, names an
  arm kind that its line does not hold, or excludes a line or arm that a run
  reached.

What is counted
---------------

The line figures come from the lcov file that ``verilator_coverage
--write-info`` writes. A line counts when Verilator 5.052 places a line or branch point on
it, which it does for the statements of procedural blocks, the arms of
``case`` statements and the conditional operator. A continuous assignment
without a conditional operator and an instance carry no point. The
branches are the two arms of every ``if`` (an ``if`` without ``else`` has an
implicit else arm) and of every conditional operator. Verilator 5.052 enables
both with ``--coverage-line``. The branch figures are read from the merged
data file, with the count of each arm summed over builds and instances,
because the lcov file lists an arm once per parameter set and hierarchy and
would count an arm as missed in a unit bench that a top-level run took.
Lines are merged per source line in the same way, so a line or an arm counts
as reached when any run of any build reached it.

The shipped modules are those of ``rtl/jw_rxdsp.f``. The packages, the bound
checkers of ``rtl/sva`` and the testbench tops of ``dv/tb`` are left out of
the figures. The cover points are read from the checkers. ``jw_apb_regs``
holds only instances and plain assignments, so it has no point and is listed
without figures.

Instrumented builds
-------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Builds
     - Verilator options
   * - Unit benches, 16- and 32-lane tops (every build of
       ``dv/tests/simrun.py`` with ``N_LANES`` of 32 or less)
     - ``--coverage-line --coverage-user``
   * - 144-lane tops (``vtop/n144_dfe``, ``vtop/n144_mlse``)
     - ``--coverage-user``
   * - Any build with ``JW_COVERAGE=0`` in the environment
     - none

The 16- and 32-lane builds stand for the 144-lane builds, which add only
their cover point counts. One line is the exception. The one-word form of
the tail register in ``jw_ffe_adapt`` (``g_tail_word``) is elaborated from 19
lanes up, and no build below 144 lanes contains it, so that line is not
measured. In a ``make test`` run with line points in every build, the
144-lane runs reached that line and added no other line or branch arm to
those of the smaller builds.

Exclusions
----------

``dv/coverage_exclusions.tsv`` lists every line or branch arm that is left
out of the figures, one row each, with the reason. A row gives the file, a
code pattern that must occur on exactly one line of it, the number of lines
from that line on (1 if empty), an arm kind, and the reason. With an empty
arm kind the lines are left out with all their arms. With an arm kind (such
as ``cond_then``) only the branch arms of that kind on the line are left out,
and the line itself stays counted. The target fails when an excluded line or
arm was reached, or when the line holds no arm of the named kind. Three
reasons are accepted: a line that cannot be reached in a given build, a
defensive default, and the saturation arm of a counter or accumulator that is
too wide for any simulation of the suite to fill. Code that cannot be reached
in any build is removed instead.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line or arm
     - Reason
   * - ``default`` arm of ``jw_mon_log_table``
     - defensive default, because the case lists all 64 values of the
       6-bit index
   * - Saturation arm of the lock window error total in ``jw_cdr_lock``, the
       error saturation counter in ``jw_dfe``, the PRBS error and
       loss-of-sync counters in ``jw_prbs_check``, the second-slicer counter
       in ``jw_mon_det`` and the counters of ``jw_monitor``
     - needs 2^32 events in one counter (``CNT_W`` = 32)
   * - Saturation arm of the histogram bins in ``jw_mon_hist``
     - needs 2^24 events in one bin (``MON_BIN_W`` = 24)
   * - Saturation arm of the accumulators of ``jw_monitor``
     - needs a total of 2^48 in one accumulator (``MON_ACC_W`` = 48)

The saturation arms are kept in the RTL on purpose, so that a counter left
running on a chip stops at its top value instead of wrapping. The saturation
arm of the FFE clip counter (``jw_ffe``) is not excluded, because it shares
its line with the clear arm, which the tests reach.

Cost
----

Each configuration was built once with each option set below, without the
object cache (``CCACHE_DISABLE=1``), through ``simrun.build``, and the same
test case was run on each build through ``simrun.run``. The figures
are the CPU seconds of the child processes, pinned with ``taskset -c 2-7``
on a machine that ran other jobs at a load of 13 to 22. Under that load the
build figures show no consistent cost for either option set.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measurement, CPU s
     - No coverage
     - ``--coverage-user``
     - ``--coverage-line --coverage-user``
   * - Build of ``jw_rxdsp``, 16 lanes, ``MLSE_EN`` = 0
     - 114
     - 95
     - 137
   * - Build of ``jw_rxdsp``, 144 lanes, ``MLSE_EN`` = 0
     - 355
     - 293
     - 310
   * - ``test_top_stream`` ``random_config_stream``, 16 lanes
     - 12
     - 9
     - 12
   * - ``test_top_adapt`` ``cold_start_exact``, 16 lanes, two runs
     - 10.1, 14.0
     - 11.3, 13.5
     - 12.7, 15.8
   * - ``test_top_saturation`` ``lock_from_phase``, 144 lanes, two runs
     - 15.7, 15.8
     - 15.7, 15.6
     - 17.5, 23.5

Cover properties cost nothing measurable. Line and branch points add about
10 % to the run time of a 144-lane case (the second line run of
``lock_from_phase`` overlapped a model build) and 10 to 25 % on the 16-lane
case, so the 144-lane builds, which run the longest tests, carry cover
properties only. ``make coverage`` itself took 1.3 s on 150 data files
(``time taskset -c 2-7 make coverage``).

Two runs of ``taskset -c 2-7 make test TEST_JOBS=4`` were timed on the same
loaded machine (load 8 to 22 on its 8 cores).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - Model builds
     - Tests
     - Whole, CPU s
   * - Line points in every build, empty object cache
     - 23 min
     - 2,619 s
     - 7,370
   * - Options above, 144-lane builds rebuilt, the others found in the object
       cache of the first run
     - 10.6 min
     - 2,309 s
     - 5,780

On two free cores, ``make test`` took 2,305 s in a clean-clone CI run before
coverage and 2,712 s in the first run with it, 18 % more, of which four new
cases account for a part. The README gives both runs step by step.

The mutant copies are built with the same options, so that a mutant build
finds the objects of its unchanged files in the object cache of the test
builds. Their runs write data files under ``build/mutants``, which
``make coverage`` never reads.

Results
-------

The table gives the figures of ``make coverage`` in the last run of
``.ci/run`` in a clean clone with an empty HOME on eight cores (the run of
the README). Its ``make test`` had 390 passed and 15 expected failures.
Lines and branches give hit and total, after the exclusions.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Module
     - Lines
     - Branches
   * - ``jw_reset_sync``
     - 7 / 7 (100.0 %)
     - 2 / 2 (100.0 %)
   * - ``jw_reg_banks``
     - 45 / 45 (100.0 %)
     - 22 / 22 (100.0 %)
   * - ``jw_reg_access``
     - 94 / 94 (100.0 %)
     - 24 / 24 (100.0 %)
   * - ``jw_reg_config``
     - 101 / 101 (100.0 %)
     - 4 / 4 (100.0 %)
   * - ``jw_reg_status``
     - 51 / 51 (100.0 %)
     - 8 / 8 (100.0 %)
   * - ``jw_reg_shadow``
     - 29 / 29 (100.0 %)
     - 6 / 6 (100.0 %)
   * - ``jw_reg_lane``
     - 22 / 22 (100.0 %)
     - 8 / 8 (100.0 %)
   * - ``jw_front_acc``
     - 41 / 41 (100.0 %)
     - 6 / 6 (100.0 %)
   * - ``jw_front_skew``
     - 26 / 26 (100.0 %)
     - 12 / 12 (100.0 %)
   * - ``jw_adc_front``
     - 81 / 81 (100.0 %)
     - 22 / 22 (100.0 %)
   * - ``jw_front_est``
     - 157 / 157 (100.0 %)
     - 28 / 28 (100.0 %)
   * - ``jw_add_tree``
     - 10 / 10 (100.0 %)
     - 2 / 2 (100.0 %)
   * - ``jw_lane_sum``
     - 20 / 20 (100.0 %)
     - 8 / 8 (100.0 %)
   * - ``jw_agc_baseline``
     - 100 / 100 (100.0 %)
     - 34 / 34 (100.0 %)
   * - ``jw_csa_tree``
     - 1 / 1 (100.0 %)
     - 0 / 0 (100.0 %)
   * - ``jw_ffe_subfilter``
     - 6 / 6 (100.0 %)
     - 0 / 0 (100.0 %)
   * - ``jw_ffe``
     - 77 / 77 (100.0 %)
     - 21 / 22 (95.4 %)
   * - ``jw_lane_set``
     - 4 / 4 (100.0 %)
     - 4 / 4 (100.0 %)
   * - ``jw_ffe_adapt_tap``
     - 15 / 15 (100.0 %)
     - 10 / 10 (100.0 %)
   * - ``jw_ffe_adapt``
     - 67 / 67 (100.0 %)
     - 24 / 24 (100.0 %)
   * - ``jw_level_adapt``
     - 178 / 178 (100.0 %)
     - 46 / 46 (100.0 %)
   * - ``jw_alpha_search``
     - 121 / 121 (100.0 %)
     - 47 / 48 (97.9 %)
   * - ``jw_level_est``
     - 89 / 89 (100.0 %)
     - 24 / 24 (100.0 %)
   * - ``jw_dfe_prefix``
     - 19 / 19 (100.0 %)
     - 6 / 6 (100.0 %)
   * - ``jw_dfe``
     - 120 / 120 (100.0 %)
     - 21 / 21 (100.0 %)
   * - ``jw_cdr_delay``
     - 4 / 4 (100.0 %)
     - 0 / 0 (100.0 %)
   * - ``jw_cdr_detector``
     - 127 / 127 (100.0 %)
     - 24 / 24 (100.0 %)
   * - ``jw_cdr_freq``
     - 240 / 240 (100.0 %)
     - 66 / 70 (94.2 %)
   * - ``jw_cdr_loop``
     - 66 / 66 (100.0 %)
     - 32 / 32 (100.0 %)
   * - ``jw_cdr_lock``
     - 163 / 168 (97.0 %)
     - 55 / 61 (90.1 %)
   * - ``jw_cdr``
     - 8 / 8 (100.0 %)
     - 2 / 2 (100.0 %)
   * - ``jw_mlse_min4``
     - 15 / 15 (100.0 %)
     - 2 / 2 (100.0 %)
   * - ``jw_mlse_acs``
     - 17 / 17 (100.0 %)
     - 4 / 4 (100.0 %)
   * - ``jw_mlse_window``
     - 37 / 37 (100.0 %)
     - 2 / 2 (100.0 %)
   * - ``jw_mlse``
     - 42 / 42 (100.0 %)
     - 10 / 10 (100.0 %)
   * - ``jw_prbs_gen``
     - 8 / 8 (100.0 %)
     - 0 / 0 (100.0 %)
   * - ``jw_prbs_check``
     - 55 / 55 (100.0 %)
     - 16 / 16 (100.0 %)
   * - ``jw_output``
     - 31 / 31 (100.0 %)
     - 10 / 10 (100.0 %)
   * - ``jw_mon_log_table``
     - 66 / 66 (100.0 %)
     - 0 / 0 (100.0 %)
   * - ``jw_mon_snr``
     - 41 / 41 (100.0 %)
     - 12 / 12 (100.0 %)
   * - ``jw_mon_hist``
     - 23 / 23 (100.0 %)
     - 7 / 7 (100.0 %)
   * - ``jw_mon_terms``
     - 92 / 92 (100.0 %)
     - 22 / 22 (100.0 %)
   * - ``jw_mon_det``
     - 23 / 23 (100.0 %)
     - 7 / 7 (100.0 %)
   * - ``jw_monitor``
     - 114 / 114 (100.0 %)
     - 22 / 22 (100.0 %)
   * - ``jw_rxdsp``
     - 26 / 26 (100.0 %)
     - 2 / 2 (100.0 %)
   * - Total
     - 2,679 / 2,684 (99.8 %)
     - 684 / 696 (98.2 %)

All 43 cover points of the checkers were hit. The branch arms left are the
saturation arms of the clamp residue totals of ``jw_cdr_lock`` (with their
lines), which need a residue of 2^31 in one run, four arms of
``jw_cdr_freq`` and one of ``jw_alpha_search`` that no test reaches, and the
saturation arm of the clip counter of ``jw_ffe``, which shares its line with
the clear arm.

Two groups of arms needed a change before the target was met:

* The saturation arm of a counter (``sum[CNT_W] ? '1 : ...``) is reached
  only after the counter has seen 2^CNT_W events. These arms are excluded
  (see Exclusions).
* Verilator 5.052 never counts an ``if`` arm that ends in ``return`` inside a
  function, nor the lines of that arm. The functions of ``jw_front_est``,
  ``jw_cdr_lock``, ``jw_level_est`` and the package set a default and
  override it with plain ``if`` statements, so their arms are counted. You
  should not write an early ``return`` in a function of the RTL for the same
  reason.

The cases ``level_count_clear`` (``test_top_regs.py``) and
``hist_sel_strobes`` (``test_top_monitor.py``) reach the clear of the update
count in ``jw_level_est`` and a
``MON_HIST_SEL`` write with ``PSTRB[0]`` low in ``jw_monitor``.
