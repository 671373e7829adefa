jw_rxdsp_pkg.sv
jw_add_tree.sv
jw_lane_sum.sv
jw_lane_set.sv
jw_ffe_adapt_tap.sv
jw_ffe_adapt.sv
sva/jw_ffe_adapt_checker.sv
