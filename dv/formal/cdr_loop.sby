# CDR phase step and frequency integrator limit, N_LANES = 16
#
# The detector, the frequency detector and the lock detector are cut, so the loop filter sees
# any detector output, any drive and any capture and slew state. The induction needs two steps,
# from the loop input through the registered terms of the increment to the phase accumulator;
# depth 4 leaves a margin. A second loop filter on free inputs checks that acquisition starts
# from 0, that the integrator moves only by the drive in acquisition and during a slew only by
# the clamp to a lowered limit, that a slew steps by at most 4 steps against the sign of freq
# and then moves at freq alone through its wait, and a checker bound into both loop filters
# checks that the movement past the clamp (clip) is 0 unless the clamp acted and has the sign of
# the limit it set. A lock detector on free loop terms, outside the CDR and left uncut, checks
# the saturating totals of clip over the window and the lock run, the frequency test of the
# window, the load and flags of the slew counter, and that a restore request wins over a
# capture. A frequency detector on free inputs, also uncut, checks that a restart clears it,
# that the gear steps by one at a window end and never above fd_last_gear, that the capture and
# side pulses come only from a passing or low window at the last gear after fd_capture_count
# windows of their run, that the capture run counts down on a window at the last gear that is
# not still and clears on a low one, that the side run restarts on any window that is not low,
# that a window at the last gear tolerates double steps on FD_DOUBLE_FRAC/16 of its products and
# keeps the gear when still, that an unusable sub-window breaks the chain of vectors, that a
# sub-window keeps the length it started with, that the sub-window sums, averages and running
# means stay within the range of P, and that the drive is the rounded, negated and saturated
# cross product.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 4
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --best-effort-hierarchy --top jw_cdr_formal rtl/jw_rxdsp_pkg.sv rtl/jw_csa_tree.sv rtl/jw_cdr*.sv jw_cdr_loop_formal.sv jw_cdr_lock_formal.sv jw_cdr_freq_formal.sv jw_cdr_formal.sv
cutpoint jw_cdr$jw_cdr_formal.u_cdr/t:jw_cdr_* jw_cdr$jw_cdr_formal.u_cdr/t:jw_cdr_loop* %d
prep -top jw_cdr_formal

[files]
rtl
dv/formal/jw_cdr_loop_formal.sv
dv/formal/jw_cdr_lock_formal.sv
dv/formal/jw_cdr_freq_formal.sv
dv/formal/jw_cdr_formal.sv
