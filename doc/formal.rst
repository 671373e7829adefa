Formal proofs
=============

``make formal`` proves the properties that simulation reaches least easily:
the limits of the CDR loop, the equality of the parallel DFE with a serial one,
the completion cycle and the error response of every APB access, the swap
marks of the shadow banks, and the valid words of the data path. Each proof
runs SymbiYosys on a small build with a harness module from ``dv/formal``,
which drives the unit with free inputs, models what the specification states
and asserts the two are equal. Every proved property is also written as a
concurrent assertion in a bound checker of ``rtl/sva``, so that the Verilator
tests check it on the full-size builds.

Running the proofs
------------------

``make formal`` runs ``dv/formal/run.py``, which starts every task of every
``.sby`` file in ``dv/formal``, two at a time, and reports each task's outcome
and wall time. The target fails when a task fails, ends undecided, runs past
``FORMAL_TIMEOUT`` seconds (600 by default) or cannot start, and it names the
task. ``FORMAL_JOBS`` sets the number of tasks at a time. The work folders
and a log of each task are kept in ``build/formal``, and a failing task leaves
its counterexample there as a VCD trace.

Every proof uses the ``smtbmc`` engine with Yices and proves its properties by
k-induction (``mode prove``), so no proof is bounded. The depth of a proof is
the number of steps that its induction may use. Each proof task has a cover task next to it,
which must reach every ``cover`` statement of the harness. The covers show
that the cases the proof is about (a wrap of ``pi_code``, a swap that waits, a
request carried by the release load, an output word) can happen, so that no
assumption rules them out.

Proofs
------

The sizes are the smallest that keep the structure of each unit. The
16-lane DFE prefix network has all three parts of the 144-lane network, and
the 32-lane one has four Kogge-Stone levels.

.. list-table::
   :header-rows: 1
   :widths: 18 18 40 12 12

   * - Task
     - Build
     - Properties
     - Depth
     - Time, s
   * - ``cdr_loop_prove``
     - ``jw_cdr``, 16 lanes
     - Every ``pi_code`` step ``((c' - c + 64) mod 128) - 64`` lies within
       -6 to +6, and every phase accumulator step within -6 * 2^16 to
       +6 * 2^16 modulo 2^23, except while the phase reset acts. ``freq``
       lies within ``-freq_limit`` to ``+freq_limit`` of the cycle before.
       The slew, lock-detector and frequency-detector properties described
       under How each proof is built.
     - 4 (2)
     - 7
   * - ``dfe_serial_prove``
     - ``jw_dfe``, 16 lanes
     - ``d`` and ``d_prev`` of every word equal a serial 1-tap DFE that runs
       its own carry from reset with the tables of each word. ``e`` equals
       ``sat_8(y - ref[d][d_prev])``, and ``y`` and the flags are those of the
       word three cycles before.
     - 6 (5)
     - 41
   * - ``dfe_prefix``
     - ``jw_dfe_prefix``, 32 lanes
     - Every lane map of the prefix network equals the serial composition of
       the lane maps up to it.
     - 1 (0)
     - 22
   * - ``apb_access_prove_mon0``, ``apb_access_prove_mon1``
     - ``jw_apb_regs``, 16 lanes, ``MON_EN`` = 0 and 1
     - PREADY rises in the first access cycle, in the third for a per-lane
       read and a ``GAIN`` write with one strobe that is not an error, and
       for a ``SWAP`` write in
       the first cycle in which no requested bank is in flight. It stays low
       while ``presetn`` acts, and while ``rst_n`` acts for an access to
       data-path state. PSLVERR is asserted with PREADY exactly for an
       unmapped address, a write to a read-only register and a ``SWAP`` write
       that met ``presetn``, and PRDATA is 0 except in a completing read that
       is not an error. An errored access
       and ``presetn`` send no lane, monitor or command pulse and leave the
       configuration unchanged. No swap mark, lane access, data-path command
       or monitor state access leaves while ``rst_n`` acts.
     - 6 (4)
     - 5 and 5
   * - ``shadow_swap_prove``
     - ``jw_apb_regs``, 16 lanes
     - A bank's mark is sent exactly in the completion cycle of a ``SWAP``
       write with its bit and ``PSTRB[0]`` while the data path runs, and in
       the cycle of the release load, and never while the bank is in flight.
       The staging copies hold the shadow of the last request, or the
       committed bank after a release load, and ``presetn`` resets the
       committed banks only. A ``SWAP`` write that met ``presetn`` changes no
       copy, sends no mark and holds off no update. A threshold mark never
       meets a level update, and no update is issued while a threshold swap
       request waits.
     - 6 (2)
     - 5
   * - ``datapath_valid_prove_dfe``, ``datapath_valid_prove_mlse``
     - ``jw_rxdsp``, 16 lanes, ``MLSE_EN`` = 0 and 1
     - ``out_valid`` is high exactly ``OUT_LAT`` cycles after a word whose
       neighbours were also accepted (words ``m-2`` to ``m+1``, and ``m-3``
       to ``m+2`` with the MLSE). A word is accepted when ``adc_valid`` is
       high and the synchronized ``rst_n`` has ended, and none survives a
       data-path reset. A swap of either bank is done exactly ``OUT_LAT``
       cycles after its mark, and an update ``OUT_LAT - 4`` cycles after it
       is issued. The internal ``rst_n`` follows the pin at the second rising
       edge, or at once when both pins are low.
     - 16 (14) and 64 (60)
     - 13 and 24
   * - ``alpha_search_prove``
     - ``jw_alpha_search``, 16 lanes
     - The search value never exceeds ``alpha_max``. The state moves only
       from PRE to RUN to HELD or back to PRE. ``a`` changes only when the
       search starts, to a value within ``alpha_max`` of the cycle before,
       and at an unblocked step, by exactly one grid step with a ``c[5]``
       pulse of the same sign in the next cycle, and no pulse comes without
       a step. At most one block is in the compare, and no word counts while
       it runs. In HELD the value holds while ``alpha_max`` does.
     - 6 (2)
     - 2

The times are the wall times of the tasks in one run of
``time taskset -c 0,1 make formal``, which took 75 seconds on two cores for
all thirteen tasks, cover tasks included, on a shared machine with a load
average of about 12 on its 8 cores. The two ``alpha_search`` tasks were added
after that run, and their times come from a later ``make formal`` with
``FORMAL_JOBS=2``, which passed all fifteen tasks in 123 seconds. The depth column gives the depth of
each proof and, in parentheses, the number of steps after which its induction
closed in that run. The depth covers the longest pipeline that a property
crosses with a margin: the increment and phase registers of the CDR, the three
DFE stages with the carry, the three-cycle lane read, and for the data path
``OUT_LAT`` plus the neighbouring words that the FFE and the MLSE combine (15
cycles with ``MLSE_EN`` = 0 and 62 with ``MLSE_EN`` = 1).

The cover tasks run the same harnesses as bounded searches and must reach
every cover statement within their depth.

.. list-table::
   :header-rows: 1
   :widths: 25 55 10 10

   * - Task
     - Reaches
     - Depth
     - Time, s
   * - ``cdr_loop_cover``
     - a +6 and a -6 step of ``pi_code`` across its wrap, ``freq`` at both
       limits, a slew step and a wait step, and a drive, a gear above 0, a
       capture pulse and a side pulse of the frequency detector
     - 12
     - 8
   * - ``dfe_serial_cover``
     - a word with a threshold mark, a carry of 3 and decisions of 0 and 2
       at its ends
     - 10
     - 1
   * - ``apb_access_cover_mon0``
     - a per-lane read, a one-strobe ``GAIN`` write, a ``SWAP`` write that
       waited, an errored write, a per-lane read held across ``presetn``, a
       ``SWAP`` write that met ``presetn``, and a per-lane read, a one-strobe
       ``GAIN`` write and another write held across ``rst_n``, each completing
     - 12
     - 2
   * - ``shadow_swap_cover``
     - a request made during the data-path reset and carried by the release
       load, a request in the release cycle, a threshold request waiting on a
       bank in flight, a level update, and a request of both banks that met
       ``presetn``
     - 12
     - 2
   * - ``datapath_valid_cover_dfe``
     - an output word, a tap swap done and an update done
     - 24
     - 13
   * - ``alpha_search_cover``
     - a step down, a step that a bound blocks, and the change from RUN to
       HELD
     - 24
     - 3

How each proof is built
-----------------------

The CDR harness cuts every submodule of ``jw_cdr`` except ``jw_cdr_loop``, so
the detector sums, the transition count and the capture state are free in
every cycle, and so is the whole configuration. The proof therefore depends
only on the increment clamp, the frequency integrator and the phase
accumulator, and it holds for any detector and lock logic.

The same task binds a checker into the loop filter that proves the movement
past the clamp (``clip``) is 0 unless the clamp acted and has the sign of the
limit it set. A second loop filter on free detector terms and free slew flags
proves that acquisition starts from 0, that the integrator holds during a
slew except for the clamp to a lowered ``freq_limit``, that a slew step adds
4 steps against the sign of ``freq`` and that the wait after the steps adds
``freq`` alone. An uncut lock detector on free loop
terms carries the proofs of the saturating clamp residue totals of the window
and the lock run, of the frequency test of the window, of the load and the
flags of the slew counter, and of a restore request winning over a capture in
the same cycle. The comparison of the residue of the lock run with its bound
(``c_ok``) is not proved, because its induction did not finish within five
minutes, and it is asserted in every simulation by ``a_clip_ok`` of
``jw_cdr_capture_checker``. An uncut frequency detector on free inputs proves
that a restart (a stop, a marked word or a field change) clears it and writes
``Qpeak`` to its floor, that the gear steps by one at a window end and never
passes ``fd_last_gear``, that the capture and side pulses come only from still
windows at the last gear and never together, that a capture follows
``fd_capture_count`` windows of its run and a side pulse
``fd_capture_count`` windows of the side run, that the capture run counts down
by one on a window at the last gear that is not still and clears on a low
window and below the last gear, that the side run restarts on any window that
is not low, that a still window holds
at most ``dmax`` double steps (``(FD_DOUBLE_FRAC << fd_window) >> 4``) and
keeps the gear, that a window with more double steps at the last gear, or
with any below it, steps the gear down from above 0, that an unusable
sub-window breaks the chain of vectors, that a sub-window keeps the length it started with, that the
sub-window sums, averages and running means stay in the range of ``P``, so
that F2 needs no clamp, and that the drive is the rounded, negated and
saturated cross product.

The DFE harness checks its serial model through two lemmas on internal
signals of ``jw_dfe``: the thresholds that the comparators use
(``compare_spec_thr``) equal those in effect for the word, and the error-stage
table (``ref_s9``) equals the references of the word at S9. The model's
slicers read the compared thresholds and its error formula reads the
error-stage table, so that the solver compares identical comparators, and the
lemmas tie both to the model. The harness assumes, as the level estimator
guarantees, that the tables do not change in the cycle after a marked word.

The APB and swap harnesses assume the APB4 master rules (module
``jw_apb_master_formal``): an access phase follows a setup or wait cycle, and
the address, direction, data and strobes hold until the access completes. The
master has no reset, so the rules hold across ``presetn``. The map of mapped
and read-only addresses is written out from the register tables of
:doc:`interface` once, in the package ``jw_apb_map_pkg``, which the APB
checker uses as well. Lemmas tie the decode registered in the setup phase, the
flag of a transfer that met ``presetn``, the lane-read step counter, the
committed copies, the pending threshold request and the in-flight flags to
the model, because an access phase can wait for
any number of cycles. The swap harness assumes the level estimator's side of
the handshake: an update is issued only while the data path runs and is past
its release cycle, with ``SWAP`` bit 1 reading 0, no threshold request pending
and the level or ``alpha`` adaptation enabled.

An access phase held across ``presetn``, or an access to data-path state held
across ``rst_n``, is counted from the first cycle after the reset ends, as the
reset rules of :doc:`interface` state, so a per-lane read held across the
reset completes in the third cycle after it. The package also lists the
data-path targets (``jw_apb_is_datapath``). A ``SWAP``
write whose setup phase or any access cycle fell in a ``presetn`` cycle is an
error and completes in the first cycle after the reset.

The data-path harness reads the whole block. Its script cuts the update
decision of the level estimator (``u_level_est.issue``), so updates are issued
at any time, and deletes every cell outside the cone of the properties, which
leaves the flags of the words, the reset synchronizers and the register
block. The APB pins are free, so any register writes and swap requests are
covered.

Assertions in simulation
------------------------

The checkers below carry the proved properties as concurrent assertions.
They are compiled into every top-level build (``rtl/top_tb.f``) and into the
unit benches whose file lists name them. In simulation an assertion on a model
register is disabled while its own reset acts, where the formal harness starts
from reset and checks every cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Checker assertions
   * - ``cdr_loop``
     - ``a_code_step``, ``a_phase_step``, ``a_freq_within_limit``,
       ``a_slew_step``, ``a_slew_wait_at_freq`` and ``a_slew_holds_freq`` of
       ``jw_cdr_checker``; ``a_slew_load``, ``a_slew_flags`` and
       ``a_restore_wins_over_capture`` of ``jw_cdr_capture_checker``;
       ``a_restart_clears``, ``a_gear_never_rises_above_last``,
       ``a_gear_steps_by_one_at_window_end``, ``a_capture_at_last_gear``,
       ``a_capture_needs_run``, ``a_capture_run_rule``,
       ``a_still_within_doubles``, ``a_still_keeps_gear``,
       ``a_doubles_step_down``,
       ``a_side_at_last_gear``, ``a_one_pulse``, ``a_chain_break_clears_prev``,
       ``a_length_latched``, ``a_average_fits``, ``a_mean_fits`` and
       ``a_drive_is_rounded_product`` of ``jw_cdr_freq_checker``.
   * - ``dfe_serial``, ``dfe_prefix``
     - ``a_serial_word``, ``a_serial_decision``, ``a_serial_error``,
       ``a_y_delay`` and ``a_flags_delay`` of ``jw_dfe_checker``, with the
       lemmas ``a_compare_tables`` and ``a_error_tables``. The assumption is
       ``a_tables_still_s8``.
   * - ``apb_access``
     - ``ast_ready_as_stated``, ``ast_no_pready_in_reset``,
       ``ast_pslverr_exact``, ``ast_prdata_zero_on_error``,
       ``ast_quiet_no_effect``, ``ast_quiet_config_held`` and
       ``ast_datapath_quiet_in_reset`` of ``jw_apb_checker``, with the lemmas ``ast_decode_held``,
       ``ast_reset_met_as_stated``, ``ast_lane_step_counts`` and
       ``ast_bank_state_as_stated``, and
       ``ast_quiet_in_reset`` of ``jw_swap_checker``. The master rules are the
       protocol assertions of ``jw_apb_checker`` and
       ``ast_access_after_setup``.
   * - ``shadow_swap``
     - ``ast_mark_on_request``, ``ast_no_update_while_request_waits``,
       ``ast_no_pending_after_reset`` and ``ast_stage_as_stated`` of
       ``jw_apb_checker``, with the lemmas
       ``ast_commit_as_stated``, ``ast_pending_is_request`` and
       ``ast_unpending_request_after_presetn``, and ``ast_tap_swap_idle``,
       ``ast_thr_swap_idle`` and ``ast_thr_update_idle`` of
       ``jw_swap_checker``. The assumption is ``ast_update_handshake`` of
       ``jw_rxdsp_checker``.
   * - ``datapath_valid``
     - ``ast_out_valid_as_stated``, ``ast_tap_done_as_stated``,
       ``ast_thr_done_as_stated`` and ``ast_dp_reset_as_stated`` of
       ``jw_rxdsp_checker``.
   * - ``alpha_search``
     - ``a_value_bound``, ``a_state_legal``, ``a_pre_to_held``,
       ``a_held_to_run``, ``a_centre_change``, ``a_centre_bound``,
       ``a_step_one``, ``a_pulse_step``, ``a_one_block`` and ``a_held_steady`` of
       ``jw_alpha_search_checker``. ``a_held_no_alpha_update`` of
       ``jw_front_level_checker`` adds that a held search whose value is in
       the tables asks for no ``alpha`` update.

Limits
------

The alpha search proof leaves every input free, the errors and the
configuration included, so it shows nothing about the direction of a
step. The direction, the block order and the timing are left to the
comparison with the cycle-accurate model.

The proofs cover the sizes in the table. The prefix proof did not finish within
15 minutes at 48 lanes or at 144 lanes (``dfe_prefix.sby`` with ``N_LANES``
changed, outside the suite), so the 144-lane network is checked by simulation
only. The data values of the FFE and the MLSE are not part of any proof. The register block
proof shows that no mark, lane access or command enters the data path while it
is in reset. That the data-path units take such an access in the first cycle
after their reset is left to simulation. The assumptions of the DFE and swap proofs are checked in
simulation only, by the assertions named above.

The bank restores that the CDR requests are left out of the APB, swap and
data-path proofs. The APB and swap harnesses tie ``restore_i`` to 0 and
assert, as a lemma for the induction, that no restore is then pending. The
data-path script cuts the restore wire of the block and assumes it low,
which keeps the CDR outside the cone of the proof. Without that cut the
induction did not close within 10 minutes. The restore rules are checked in
simulation by ``jw_swap_checker`` and by the exact cases of
``test_top_cdr.py``, which compare the block with the model while restores
meet swap requests.
