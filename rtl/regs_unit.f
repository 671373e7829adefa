jw_rxdsp_pkg.sv
jw_reset_sync.sv
jw_reg_banks.sv
jw_apb_regs.sv
sva/jw_apb_checker.sv
sva/jw_swap_checker.sv
