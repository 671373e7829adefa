jw_rxdsp_pkg.sv
jw_mlse_min4.sv
jw_mlse_acs.sv
jw_mlse_window.sv
jw_mlse.sv
sva/jw_mlse_window_checker.sv
sva/jw_mlse_checker.sv
