jw_rxdsp_pkg.sv
jw_add_tree.sv
jw_lane_sum.sv
jw_lane_set.sv
jw_front_acc.sv
jw_front_skew.sv
jw_adc_front.sv
jw_agc_baseline.sv
jw_level_adapt.sv
jw_alpha_search.sv
jw_level_est.sv
sva/jw_front_checker.sv
sva/jw_front_acc_checker.sv
sva/jw_front_agc_checker.sv
sva/jw_front_level_checker.sv
sva/jw_level_adapt_checker.sv
sva/jw_alpha_search_checker.sv
sva/jw_front_sat_checker.sv
sva/jw_agc_sat_checker.sv
