jw_rxdsp_pkg.sv
jw_dfe_prefix.sv
jw_dfe.sv
sva/jw_dfe_checker.sv
sva/jw_dfe_sat_checker.sv
