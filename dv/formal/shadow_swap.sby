# Swap requests, marks, staging copies and level updates, N_LANES = 16
#
# The committed copies and the in-flight flags are tied to the model by lemmas, so the
# induction closes after two steps; depth 6 leaves a margin.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 6
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top jw_swap_formal rtl/jw_rxdsp_pkg.sv rtl/jw_reg_pkg.sv rtl/jw_reg_banks.sv rtl/jw_reg_access.sv rtl/jw_reg_config.sv rtl/jw_reg_status.sv rtl/jw_reg_shadow.sv rtl/jw_reg_lane.sv rtl/jw_apb_regs.sv jw_apb_master_formal.sv rtl/sva/jw_apb_map_pkg.sv jw_swap_formal.sv
prep -top jw_swap_formal

[files]
rtl
dv/formal/jw_apb_master_formal.sv
dv/formal/jw_swap_formal.sv
