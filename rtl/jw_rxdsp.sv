// Jaworzno-RXDSP top level

module jw_rxdsp
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter bit MLSE_EN = 1'b1,
    parameter bit MON_EN  = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      presetn,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [    APB_ADDR_W-1:0] paddr,
    input  logic [    APB_DATA_W-1:0] pwdata,
    input  logic [  APB_DATA_W/8-1:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [    APB_DATA_W-1:0] prdata,
    output logic                      pslverr,
    input  logic                      adc_valid,
    input  logic [ N_LANES*ADC_W-1:0] adc_data,
    output logic [    AGC_CODE_W-1:0] afe_gain_code,
    output logic [          PI_W-1:0] pi_code,
    output logic [N_LANES*SKEW_W-1:0] adc_skew_est,
    output logic                      out_valid,
    output logic [     2*N_LANES-1:0] out_data,
    output logic                      cdr_lock,
    output logic                      irq
);

  // Build checks
  if (N_LANES % LANE_GROUP != 0) begin : g_lanes_check
    $error("N_LANES must be a multiple of %0d", LANE_GROUP);
  end

  // Resets
  logic both_resets_n;
  logic rst_dp_n;
  logic rst_apb_n;
  logic rst_phase_n;
  logic dp_released;
  logic apb_released;
  // The phase reset is never read as data
  /* verilator lint_off UNUSEDSIGNAL */
  logic phase_released;
  /* verilator lint_on UNUSEDSIGNAL */

  assign both_resets_n = rst_n | presetn;

  jw_reset_sync u_dp_reset_sync (
      .clk         (clk),
      .rst_pin_n   (rst_n),
      .por_n       (both_resets_n),
      .rst_sync_n  (rst_dp_n),
      .rst_released(dp_released)
  );

  jw_reset_sync u_apb_reset_sync (
      .clk         (clk),
      .rst_pin_n   (presetn),
      .por_n       (both_resets_n),
      .rst_sync_n  (rst_apb_n),
      .rst_released(apb_released)
  );

  jw_reset_sync u_phase_reset_sync (
      .clk         (clk),
      .rst_pin_n   (1'b1),
      .por_n       (both_resets_n),
      .rst_sync_n  (rst_phase_n),
      .rst_released(phase_released)
  );

  // Register block
  jw_cfg_t             regs_dp_cfg;
  jw_adapt_t           regs_adapt_cfg;
  jw_est_cfg_t         regs_est_cfg;
  jw_cmd_t             regs_dp_cmd;
  jw_status_t          dp_regs_status;
  jw_taps_t            regs_ffe_tap_stage;
  jw_thr_bank_t        regs_level_thr_stage;
  logic                regs_front_tap_swap;
  logic                regs_front_thr_swap;
  logic                level_regs_update;
  logic                regs_level_thr_busy;
  logic                regs_level_thr_pending;
  jw_level_cfg_t       regs_level_cfg;
  jw_taps_t            ffe_regs_taps;
  jw_thr_bank_t        level_regs_bank;
  logic                regs_front_lane_wr;
  logic          [1:0] regs_front_lane_sel;
  logic          [8:0] regs_front_lane_index;
  logic          [8:0] regs_front_lane_wdata;
  logic                regs_front_lane_rd;
  logic          [8:0] front_regs_lane_rdata;
  // The monitor port is left open when the monitors are not built
  /* verilator lint_off UNUSEDSIGNAL */
  jw_mon_req_t         regs_mon_req;
  /* verilator lint_on UNUSEDSIGNAL */
  jw_apb_word_t        mon_regs_rdata;
  logic                cdr_regs_restore;
  logic                cdr_level_first_capture;
  // Only the swap marks of the output flags are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  jw_flags_t           out_regs_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  jw_apb_regs #(
      .N_LANES(N_LANES),
      .MLSE_EN(MLSE_EN),
      .MON_EN (MON_EN)
  ) u_apb_regs (
      .clk            (clk),
      .rst_apb_n      (rst_apb_n),
      .rst_dp_n       (rst_dp_n),
      .apb_released_i (apb_released),
      .dp_released_i  (dp_released),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .cfg_o          (regs_dp_cfg),
      .adapt_cfg_o    (regs_adapt_cfg),
      .est_cfg_o      (regs_est_cfg),
      .cmd_o          (regs_dp_cmd),
      .status_i       (dp_regs_status),
      .tap_stage_o    (regs_ffe_tap_stage),
      .thr_stage_o    (regs_level_thr_stage),
      .tap_swap_o     (regs_front_tap_swap),
      .thr_swap_o     (regs_front_thr_swap),
      .thr_update_i   (level_regs_update),
      .restore_i      (cdr_regs_restore),
      .thr_busy_o     (regs_level_thr_busy),
      .thr_pending_o  (regs_level_thr_pending),
      .level_cfg_o    (regs_level_cfg),
      .tap_swap_done_i(out_regs_flags.tap_mark),
      .thr_swap_done_i(out_regs_flags.thr_mark || out_regs_flags.upd_mark),
      .tap_active_i   (ffe_regs_taps),
      .thr_active_i   (level_regs_bank),
      .lane_wr_o      (regs_front_lane_wr),
      .lane_sel_o     (regs_front_lane_sel),
      .lane_index_o   (regs_front_lane_index),
      .lane_wdata_o   (regs_front_lane_wdata),
      .lane_rd_o      (regs_front_lane_rd),
      .lane_rdata_i   (front_regs_lane_rdata),
      .mon_req_o      (regs_mon_req),
      .mon_rdata_i    (mon_regs_rdata),
      .irq_o          (irq)
  );

  // ADC front, S1 and S2
  jw_adc_t   [N_LANES-1:0] pin_front_adc_data;
  jw_xc_t    [N_LANES-1:0] front_agc_xc_s2;
  jw_flags_t               front_agc_flags_s2;
  logic      [N_LANES-1:0] front_agc_fs_s2;
  jw_skew_t  [N_LANES-1:0] front_pin_skew;
  logic      [  CNT_W-1:0] front_regs_sat_count;

  assign pin_front_adc_data = adc_data;
  assign adc_skew_est = front_pin_skew;

  jw_est_step_t [N_EST-1:0] est_front_step_s13;
  jw_est_term_e [N_LANES-1:0][N_EST-1:0] est_front_term_s13;

  jw_adc_front #(
      .N_LANES(N_LANES)
  ) u_adc_front (
      .clk         (clk),
      .rst_n       (rst_dp_n),
      .adc_valid_i (adc_valid),
      .adc_data_i  (pin_front_adc_data),
      .tap_swap_i  (regs_front_tap_swap),
      .thr_swap_i  (regs_front_thr_swap),
      .lane_wr_i   (regs_front_lane_wr),
      .lane_sel_i  (regs_front_lane_sel),
      .lane_index_i(regs_front_lane_index),
      .lane_wdata_i(regs_front_lane_wdata),
      .lane_rd_i   (regs_front_lane_rd),
      .lane_rdata_o(front_regs_lane_rdata),
      .est_step_i  (est_front_step_s13),
      .est_term_i  (est_front_term_s13),
      .xc_o        (front_agc_xc_s2),
      .xc_flags_o  (front_agc_flags_s2),
      .xc_fs_o     (front_agc_fs_s2),
      .skew_o      (front_pin_skew),
      .clear_sat_i (regs_dp_cmd.clear_adc_sat),
      .sat_count_o (front_regs_sat_count)
  );

  // AGC and baseline, S3
  jw_x_t       [ N_LANES-1:0] agc_ffe_x_s3;
  jw_flags_t                  agc_ffe_flags_s3;
  logic        [ N_LANES-1:0] agc_ffe_fs_s3;
  jw_e_t       [ N_LANES-1:0] dfe_dp_e_s10;
  jw_flags_t                  dfe_dp_flags_s10;
  logic        [ N_LANES-1:0] dfe_dp_sat_lane_s10;
  logic                       dfe_dp_sat_over_s10;
  logic signed [BL_ACC_W-1:0] agc_regs_bl_value;
  logic                       agc_regs_overload;

  jw_agc_baseline #(
      .N_LANES(N_LANES)
  ) u_agc_baseline (
      .clk           (clk),
      .rst_n         (rst_dp_n),
      .cfg_i         (regs_dp_cfg),
      .cmd_i         (regs_dp_cmd),
      .xc_i          (front_agc_xc_s2),
      .xc_flags_i    (front_agc_flags_s2),
      .xc_fs_i       (front_agc_fs_s2),
      .x_o           (agc_ffe_x_s3),
      .x_flags_o     (agc_ffe_flags_s3),
      .x_fs_o        (agc_ffe_fs_s3),
      .e_i           (dfe_dp_e_s10),
      .e_flags_i     (dfe_dp_flags_s10),
      .sat_lane_i    (dfe_dp_sat_lane_s10),
      .sat_over_i    (dfe_dp_sat_over_s10),
      .agc_code_o    (afe_gain_code),
      .agc_overload_o(agc_regs_overload),
      .bl_value_o    (agc_regs_bl_value)
  );

  // FFE, S7
  jw_y_t     [N_LANES-1:0] ffe_dfe_y_s7;
  jw_flags_t               ffe_dfe_flags_s7;
  logic      [N_LANES-1:0] ffe_dfe_sat_lane_s7;
  // The FFE's own epoch is read only by its checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    ffe_regs_tap_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  CNT_W-1:0] ffe_regs_sat_count;
  logic                    adapt_ffe_upd_valid;
  jw_taps_t                adapt_ffe_upd_taps;
  logic                    adapt_ffe_upd_epoch;

  jw_ffe #(
      .N_LANES(N_LANES)
  ) u_ffe (
      .clk        (clk),
      .rst_n      (rst_dp_n),
      .x_i        (agc_ffe_x_s3),
      .x_flags_i  (agc_ffe_flags_s3),
      .x_fs_i     (agc_ffe_fs_s3),
      .tap_stage_i(regs_ffe_tap_stage),
      .upd_valid_i(adapt_ffe_upd_valid),
      .upd_taps_i (adapt_ffe_upd_taps),
      .upd_epoch_i(adapt_ffe_upd_epoch),
      .y_o        (ffe_dfe_y_s7),
      .y_flags_o  (ffe_dfe_flags_s7),
      .sat_lane_o (ffe_dfe_sat_lane_s7),
      .taps_o     (ffe_regs_taps),
      .tap_epoch_o(ffe_regs_tap_epoch),
      .clear_sat_i(regs_dp_cmd.clear_ffe_sat),
      .sat_count_o(ffe_regs_sat_count)
  );

  // Level tables and adaptation
  jw_thr_tables_t                  level_dp_tables;
  jw_flags_t                       level_dfe_flags_s7;
  jw_d_t             [N_LANES-1:0] dfe_dp_d_s10;
  jw_d_t                           dfe_cdr_d_prev_s10;
  logic                            cdr_regs_captured;
  logic              [  CNT_W-1:0] level_regs_upd_count;

  logic                            level_adapt_search_on;
  jw_search_step_t                 level_adapt_search_step;
  jw_search_status_t               level_regs_search_status;

  jw_level_est #(
      .N_LANES(N_LANES)
  ) u_level_est (
      .clk            (clk),
      .rst_n          (rst_dp_n),
      .thr_stage_i    (regs_level_thr_stage),
      .thr_swap_i     (regs_front_thr_swap),
      .thr_busy_i     (regs_level_thr_busy),
      .thr_pending_i  (regs_level_thr_pending),
      .cfg_i          (regs_level_cfg),
      .cdr_enable_i   (regs_dp_cfg.cdr_enable),
      .captured_i     (cdr_regs_captured),
      .cdr_lock_i     (cdr_lock),
      .restore_i      (cdr_regs_restore),
      .first_capture_i(cdr_level_first_capture),
      .y_flags_i      (ffe_dfe_flags_s7),
      .y_flags_o      (level_dfe_flags_s7),
      .d_i            (dfe_dp_d_s10),
      .e_i            (dfe_dp_e_s10),
      .d_prev_i       (dfe_cdr_d_prev_s10),
      .flags_i        (dfe_dp_flags_s10),
      .sat_lane_i     (dfe_dp_sat_lane_s10),
      .sat_limit_i    (regs_dp_cfg.sat_lane_limit),
      .tables_o       (level_dp_tables),
      .bank_active_o  (level_regs_bank),
      .update_o       (level_regs_update),
      .clear_count_i  (regs_dp_cmd.clear_level_upd),
      .update_count_o (level_regs_upd_count),
      .search_on_o    (level_adapt_search_on),
      .search_step_o  (level_adapt_search_step),
      .search_status_o(level_regs_search_status)
  );

  // Speculative DFE, S10
  // The DFE copy of y feeds only the MLSE, which a build can leave out
  /* verilator lint_off UNUSEDSIGNAL */
  jw_y_t [N_LANES-1:0] dfe_mlse_y_s10;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [  CNT_W-1:0] dfe_regs_err_sat_count;

  jw_dfe #(
      .N_LANES(N_LANES)
  ) u_dfe (
      .clk            (clk),
      .rst_n          (rst_dp_n),
      .y_i            (ffe_dfe_y_s7),
      .y_flags_i      (level_dfe_flags_s7),
      .y_sat_lane_i   (ffe_dfe_sat_lane_s7),
      .sat_limit_i    (regs_dp_cfg.sat_lane_limit),
      .tables_i       (level_dp_tables),
      .d_o            (dfe_dp_d_s10),
      .e_o            (dfe_dp_e_s10),
      .y_o            (dfe_mlse_y_s10),
      .d_prev_o       (dfe_cdr_d_prev_s10),
      .flags_o        (dfe_dp_flags_s10),
      .sat_lane_o     (dfe_dp_sat_lane_s10),
      .sat_over_o     (dfe_dp_sat_over_s10),
      .clear_sat_i    (regs_dp_cmd.clear_err_sat),
      .err_sat_count_o(dfe_regs_err_sat_count)
  );

  // Clock recovery
  logic                        cdr_regs_freq_at_limit;
  logic                        cdr_regs_lock_lost;
  logic                        cdr_regs_tracking;
  logic signed [   FREQ_W-1:0] cdr_regs_freq;
  logic        [     PH_W-1:0] cdr_regs_phase;
  logic        [FD_GEAR_W-1:0] cdr_regs_fd_gear;
  logic                        cdr_regs_fd_running;
  logic                        cdr_regs_slewing;

  jw_cdr #(
      .N_LANES(N_LANES)
  ) u_cdr (
      .clk            (clk),
      .rst_n          (rst_dp_n),
      .rst_phase_n    (rst_phase_n),
      .dp_released_i  (dp_released),
      .cfg_i          (regs_dp_cfg),
      .x_i            (agc_ffe_x_s3),
      .d_i            (dfe_dp_d_s10),
      .e_i            (dfe_dp_e_s10),
      .d_prev_i       (dfe_cdr_d_prev_s10),
      .flags_i        (dfe_dp_flags_s10),
      .sat_lane_i     (dfe_dp_sat_lane_s10),
      .sat_over_i     (dfe_dp_sat_over_s10),
      .tables_i       (level_dp_tables),
      .pi_code_o      (pi_code),
      .lock_o         (cdr_lock),
      .captured_o     (cdr_regs_captured),
      .tracking_o     (cdr_regs_tracking),
      .freq_at_limit_o(cdr_regs_freq_at_limit),
      .lock_lost_o    (cdr_regs_lock_lost),
      .restore_o      (cdr_regs_restore),
      .freq_o         (cdr_regs_freq),
      .phase_o        (cdr_regs_phase),
      .first_capture_o(cdr_level_first_capture),
      .fd_gear_o      (cdr_regs_fd_gear),
      .fd_running_o   (cdr_regs_fd_running),
      .slewing_o      (cdr_regs_slewing)
  );

  // FFE adaptation, x from S3 and e from S10
  localparam int LOOP_COUNT_W = $clog2(N_LANES + 1);

  logic [LOOP_COUNT_W-1:0] regs_loop_sat_limit;

  // Clamp the lane limit to the lane count, which leaves every comparison with a count unchanged
  assign regs_loop_sat_limit = (regs_dp_cfg.sat_lane_limit > SAT_LIMIT_W'(N_LANES)) ?
      LOOP_COUNT_W'(N_LANES) : LOOP_COUNT_W'(regs_dp_cfg.sat_lane_limit);

  logic regs_adapt_alpha_on;

  // Hold c[5] while alpha adapts by sign-sign, before the search starts
  assign regs_adapt_alpha_on = regs_level_cfg.alpha_enable && !regs_level_cfg.alpha_freeze
      && !level_adapt_search_on;

  jw_ffe_adapt #(
      .N_LANES(N_LANES)
  ) u_ffe_adapt (
      .clk           (clk),
      .rst_n         (rst_dp_n),
      .cfg_i         (regs_adapt_cfg),
      .cdr_enable_i  (regs_dp_cfg.cdr_enable),
      .cdr_captured_i(cdr_regs_captured),
      .alpha_on_i    (regs_adapt_alpha_on),
      .c5_step_i     (level_adapt_search_step),
      .x_i           (agc_ffe_x_s3),
      .e_i           (dfe_dp_e_s10),
      .flags_i       (dfe_dp_flags_s10),
      .sat_lane_i    (dfe_dp_sat_lane_s10),
      .sat_limit_i   (regs_loop_sat_limit),
      .tap_stage_i   (regs_ffe_tap_stage),
      .upd_valid_o   (adapt_ffe_upd_valid),
      .upd_taps_o    (adapt_ffe_upd_taps),
      .upd_epoch_o   (adapt_ffe_upd_epoch)
  );

  // ADC-front estimators
  jw_front_est #(
      .N_LANES(N_LANES)
  ) u_front_est (
      .clk        (clk),
      .rst_n      (rst_dp_n),
      .cfg_i      (regs_est_cfg),
      .captured_i (cdr_regs_captured),
      .sat_limit_i(regs_loop_sat_limit),
      .d_i        (dfe_dp_d_s10),
      .e_i        (dfe_dp_e_s10),
      .valid_i    (dfe_dp_flags_s10.valid),
      .sat_lane_i (dfe_dp_sat_lane_s10),
      .step_o     (est_front_step_s13),
      .term_o     (est_front_term_s13)
  );

  // Data detector
  jw_d_t     [N_LANES-1:0] det_out_d;
  jw_flags_t               det_out_flags;

  if (MLSE_EN) begin : g_mlse
    jw_mlse #(
        .N_LANES(N_LANES)
    ) u_mlse (
        .clk     (clk),
        .rst_n   (rst_dp_n),
        .y_i     (dfe_mlse_y_s10),
        .d_i     (dfe_dp_d_s10),
        .flags_i (dfe_dp_flags_s10),
        .tables_i(level_dp_tables),
        .d_o     (det_out_d),
        .flags_o (det_out_flags)
    );
  end else begin : g_dfe_only
    assign det_out_d = dfe_dp_d_s10;
    assign det_out_flags = dfe_dp_flags_s10;
  end

  // Output
  logic             out_regs_prbs_sync;
  logic             out_regs_prbs_sync_lost;
  logic [CNT_W-1:0] out_regs_prbs_err_count;
  logic [CNT_W-1:0] out_regs_prbs_los_count;

  jw_output #(
      .N_LANES(N_LANES)
  ) u_output (
      .clk             (clk),
      .rst_n           (rst_dp_n),
      .cfg_i           (regs_dp_cfg),
      .d_i             (det_out_d),
      .flags_i         (det_out_flags),
      .out_valid_o     (out_valid),
      .out_data_o      (out_data),
      .out_flags_o     (out_regs_flags),
      .prbs_sync_o     (out_regs_prbs_sync),
      .prbs_sync_lost_o(out_regs_prbs_sync_lost),
      .clear_err_i     (regs_dp_cmd.clear_prbs_err),
      .clear_los_i     (regs_dp_cmd.clear_prbs_los),
      .prbs_err_count_o(out_regs_prbs_err_count),
      .prbs_los_count_o(out_regs_prbs_los_count)
  );

  // Monitors
  if (MON_EN) begin : g_monitor
    jw_monitor #(
        .N_LANES(N_LANES),
        .MLSE_EN(MLSE_EN)
    ) u_monitor (
        .clk        (clk),
        .rst_n      (rst_dp_n),
        .rst_apb_n  (rst_apb_n),
        .reg_req_i  (regs_mon_req),
        .reg_rdata_o(mon_regs_rdata),
        .y_i        (dfe_mlse_y_s10),
        .d_i        (dfe_dp_d_s10),
        .e_i        (dfe_dp_e_s10),
        .d_prev_i   (dfe_cdr_d_prev_s10),
        .flags_i    (dfe_dp_flags_s10),
        .tables_i   (level_dp_tables),
        .det_d_i    (det_out_d),
        .det_flags_i(det_out_flags),
        .at_limit_i (cdr_regs_freq_at_limit)
    );
  end else begin : g_no_monitor
    assign mon_regs_rdata = '0;
  end

  // Status
  always_comb begin
    dp_regs_status                   = '0;
    dp_regs_status.cdr_lock          = cdr_lock;
    dp_regs_status.cdr_captured      = cdr_regs_captured;
    dp_regs_status.cdr_tracking      = cdr_regs_tracking;
    dp_regs_status.cdr_freq_at_limit = cdr_regs_freq_at_limit;
    dp_regs_status.cdr_lock_lost     = cdr_regs_lock_lost;
    dp_regs_status.cdr_freq          = cdr_regs_freq;
    dp_regs_status.cdr_phase         = cdr_regs_phase;
    dp_regs_status.cdr_fd_gear       = cdr_regs_fd_gear;
    dp_regs_status.cdr_fd_running    = cdr_regs_fd_running;
    dp_regs_status.cdr_slewing       = cdr_regs_slewing;
    dp_regs_status.bl_value          = agc_regs_bl_value;
    dp_regs_status.agc_code          = afe_gain_code;
    dp_regs_status.agc_overload      = agc_regs_overload;
    dp_regs_status.prbs_sync         = out_regs_prbs_sync;
    dp_regs_status.prbs_sync_lost    = out_regs_prbs_sync_lost;
    dp_regs_status.adc_sat_count     = front_regs_sat_count;
    dp_regs_status.ffe_sat_count     = ffe_regs_sat_count;
    dp_regs_status.err_sat_count     = dfe_regs_err_sat_count;
    dp_regs_status.prbs_err_count    = out_regs_prbs_err_count;
    dp_regs_status.prbs_los_count    = out_regs_prbs_los_count;
    dp_regs_status.level_upd_count   = level_regs_upd_count;
    dp_regs_status.alpha_search      = level_regs_search_status;
  end

endmodule
