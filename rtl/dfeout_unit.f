// Speculative DFE and output unit
jw_rxdsp_pkg.sv
jw_dfe_prefix.sv
jw_dfe.sv
jw_prbs_gen.sv
jw_prbs_check.sv
jw_output.sv
