// Jaworzno-RXDSP sources, package first
jw_rxdsp_pkg.sv
jw_ffe_pkg.sv
jw_reg_pkg.sv
jw_reset_sync.sv
jw_reg_banks.sv
jw_reg_access.sv
jw_reg_config.sv
jw_reg_status.sv
jw_reg_shadow.sv
jw_reg_lane.sv
jw_apb_regs.sv
jw_front_acc.sv
jw_front_skew.sv
jw_adc_front.sv
jw_front_est.sv
jw_add_tree.sv
jw_lane_sum.sv
jw_agc_baseline.sv
jw_csa_tree.sv
jw_ffe_subfilter.sv
jw_ffe.sv
jw_lane_set.sv
jw_ffe_adapt_tap.sv
jw_ffe_adapt.sv
jw_level_adapt.sv
jw_alpha_search.sv
jw_level_est.sv
jw_dfe_prefix.sv
jw_dfe.sv
jw_cdr_delay.sv
jw_cdr_detector.sv
jw_cdr_freq.sv
jw_cdr_loop.sv
jw_cdr_lock.sv
jw_cdr.sv
jw_mlse_min4.sv
jw_mlse_acs.sv
jw_mlse_window.sv
jw_mlse.sv
jw_prbs_gen.sv
jw_prbs_check.sv
jw_output.sv
jw_mon_log_table.sv
jw_mon_snr.sv
jw_mon_hist.sv
jw_mon_terms.sv
jw_mon_det.sv
jw_monitor.sv
jw_rxdsp.sv
