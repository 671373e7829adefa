# CDR phase step and frequency integrator limit, N_LANES = 16
#
# The detector and the lock detector are cut, so the loop filter sees any detector output and
# any capture state. The induction needs two steps, from the loop input through the registered
# terms of the increment to the phase accumulator; depth 4 leaves a margin.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 4
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --best-effort-hierarchy --top jw_cdr_formal rtl/jw_rxdsp_pkg.sv rtl/jw_cdr*.sv jw_cdr_formal.sv
cutpoint t:jw_cdr_* t:jw_cdr_loop* %d
prep -top jw_cdr_formal

[files]
rtl
dv/formal/jw_cdr_formal.sv
