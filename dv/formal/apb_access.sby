# APB completion cycles, PSLVERR and resets of the register block, N_LANES = 16
#
# The registered decode, the lane step counter and the in-flight flags are tied to the model
# by lemmas, so every access phase is covered however long it waits. The induction closes
# after four steps, one past the three-cycle lane read; depth 6 leaves a margin.

[tasks]
prove_mon0 prove mon0
prove_mon1 prove mon1
cover_mon0 cover mon0

[options]
prove: mode prove
cover: mode cover
prove: depth 6
cover: depth 12

[engines]
smtbmc yices

[script]
mon0: read_slang --top jw_apb_formal -G MON_EN=0 rtl/jw_rxdsp_pkg.sv rtl/jw_reg_pkg.sv rtl/jw_reg_banks.sv rtl/jw_reg_access.sv rtl/jw_reg_config.sv rtl/jw_reg_status.sv rtl/jw_reg_shadow.sv rtl/jw_reg_lane.sv rtl/jw_apb_regs.sv jw_apb_master_formal.sv rtl/sva/jw_apb_map_pkg.sv jw_apb_formal.sv
mon1: read_slang --top jw_apb_formal -G MON_EN=1 rtl/jw_rxdsp_pkg.sv rtl/jw_reg_pkg.sv rtl/jw_reg_banks.sv rtl/jw_reg_access.sv rtl/jw_reg_config.sv rtl/jw_reg_status.sv rtl/jw_reg_shadow.sv rtl/jw_reg_lane.sv rtl/jw_apb_regs.sv jw_apb_master_formal.sv rtl/sva/jw_apb_map_pkg.sv jw_apb_formal.sv
prep -top jw_apb_formal

[files]
rtl
dv/formal/jw_apb_master_formal.sv
dv/formal/jw_apb_formal.sv
