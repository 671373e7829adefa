jw_rxdsp_pkg.sv
jw_cdr_delay.sv
jw_cdr_detector.sv
jw_cdr_freq.sv
jw_cdr_loop.sv
jw_cdr_lock.sv
jw_cdr.sv
sva/jw_cdr_detector_checker.sv
sva/jw_cdr_freq_checker.sv
sva/jw_cdr_sat_checker.sv
sva/jw_cdr_capture_checker.sv
