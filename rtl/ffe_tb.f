jw_rxdsp_pkg.sv
jw_ffe_pkg.sv
jw_csa_tree.sv
jw_ffe_subfilter.sv
jw_ffe.sv
sva/jw_ffe_checker.sv
sva/jw_ffe_sat_checker.sv
