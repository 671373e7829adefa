# DFE prefix network against a serial composition of the lane maps, N_LANES = 32
#
# The network is combinational, so the proof is a single step. At 32 lanes it has all
# three parts of the 144-lane network and four Kogge-Stone levels.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top jw_dfe_prefix_formal -G N_LANES=32 rtl/jw_rxdsp_pkg.sv rtl/jw_dfe_prefix.sv jw_dfe_prefix_formal.sv
prep -top jw_dfe_prefix_formal

[files]
rtl
dv/formal/jw_dfe_prefix_formal.sv
