# Speculative DFE against a serial 1-tap DFE, N_LANES = 16
#
# A word crosses the three DFE stages S8 to S10, and the carry from one word to the next
# closes the loop at S9. The induction closes after five steps, the three-stage window plus
# the carry and the reset history, within depth 6.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 6
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang --top jw_dfe_formal rtl/jw_rxdsp_pkg.sv rtl/jw_dfe_prefix.sv rtl/jw_dfe.sv jw_dfe_formal.sv
prep -top jw_dfe_formal

[files]
rtl
dv/formal/jw_dfe_formal.sv
