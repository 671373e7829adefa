jw_rxdsp_pkg.sv
jw_front_est.sv
sva/jw_front_est_checker.sv
