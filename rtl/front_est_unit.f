jw_rxdsp_pkg.sv
jw_add_tree.sv
jw_lane_sum.sv
jw_front_acc.sv
jw_front_skew.sv
jw_adc_front.sv
jw_front_est.sv
sva/jw_front_est_checker.sv
sva/jw_front_checker.sv
sva/jw_front_acc_checker.sv
