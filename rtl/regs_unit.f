jw_rxdsp_pkg.sv
jw_reg_pkg.sv
jw_reset_sync.sv
jw_reg_banks.sv
jw_reg_access.sv
jw_reg_config.sv
jw_reg_status.sv
jw_reg_shadow.sv
jw_reg_lane.sv
jw_apb_regs.sv
sva/jw_apb_map_pkg.sv
sva/jw_apb_checker.sv
sva/jw_swap_checker.sv
