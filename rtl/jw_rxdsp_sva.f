// Bound assertion checkers, compiled with the design in simulation
sva/jw_apb_map_pkg.sv
sva/jw_apb_checker.sv
sva/jw_swap_checker.sv
sva/jw_front_checker.sv
sva/jw_front_acc_checker.sv
sva/jw_front_est_checker.sv
sva/jw_front_agc_checker.sv
sva/jw_front_level_checker.sv
sva/jw_level_adapt_checker.sv
sva/jw_alpha_search_checker.sv
sva/jw_ffe_checker.sv
sva/jw_ffe_adapt_checker.sv
sva/jw_dfe_checker.sv
sva/jw_cdr_checker.sv
sva/jw_cdr_detector_checker.sv
sva/jw_cdr_freq_checker.sv
sva/jw_cdr_align_checker.sv
sva/jw_front_sat_checker.sv
sva/jw_agc_sat_checker.sv
sva/jw_ffe_sat_checker.sv
sva/jw_dfe_sat_checker.sv
sva/jw_cdr_sat_checker.sv
sva/jw_cdr_capture_checker.sv
sva/jw_mlse_window_checker.sv
sva/jw_mlse_checker.sv
sva/jw_output_checker.sv
sva/jw_monitor_checker.sv
sva/jw_rxdsp_checker.sv
