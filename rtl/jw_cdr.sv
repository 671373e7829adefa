// Clock and data recovery

module jw_cdr
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rst_phase_n,
    input  logic                           dp_released_i,
    // The unit reads only the CDR and lock fields of the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_cfg_t                        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jw_x_t          [  N_LANES-1:0] x_i,
    input  jw_d_t          [  N_LANES-1:0] d_i,
    input  jw_e_t          [  N_LANES-1:0] e_i,
    input  logic           [      D_W-1:0] d_prev_i,
    input  jw_flags_t                      flags_i,
    input  logic           [  N_LANES-1:0] sat_lane_i,
    input  logic                           sat_over_i,
    input  jw_thr_tables_t                 tables_i,
    output logic           [     PI_W-1:0] pi_code_o,
    output logic                           lock_o,
    output logic                           captured_o,
    output logic                           tracking_o,
    output logic                           freq_at_limit_o,
    output logic                           lock_lost_o,
    output logic                           restore_o,
    output logic signed    [   FREQ_W-1:0] freq_o,
    output logic           [     PH_W-1:0] phase_o,
    output logic                           first_capture_o,
    output logic           [FD_GEAR_W-1:0] fd_gear_o,
    output logic                           fd_running_o,
    output logic                           slewing_o
);

  localparam int LANE_COUNT_W = $clog2(N_LANES + 1);

  // Check the lane count
  if (N_LANES % LANE_GROUP != 0) begin : g_lanes_check
    $error("N_LANES must be a multiple of %0d", LANE_GROUP);
  end

  // Hold on a word over the saturation limit when software asks for it
  jw_flags_t detector_flags_s10;

  always_comb begin
    detector_flags_s10 = flags_i;
    detector_flags_s10.valid = flags_i.valid && !(cfg_i.cdr_hold_sat && sat_over_i);
  end

  // Delay x to meet the decisions of its word, S3 to S10
  jw_x_t [N_LANES-1:0] delay_detector_x_s10;

  jw_cdr_delay #(
      .WIDTH($bits(jw_x_t) * N_LANES),
      .DEPTH(CDR_X_DELAY)
  ) u_x_delay (
      .clk   (clk),
      .data_i(x_i),
      .data_o(delay_detector_x_s10)
  );

  // Detect the phase error, S10 to S14
  logic                           lock_detector_tracking;
  logic signed [        PD_W-1:0] detector_loop_pd_s14;
  logic signed [        PD_W-1:0] detector_freq_q_s14;
  logic        [LANE_COUNT_W-1:0] detector_loop_tr_count_s14;
  logic        [LANE_COUNT_W-1:0] detector_loop_err_count_s14;
  logic                           detector_loop_tracking_s14;
  logic                           detector_freq_mark_s14;
  logic                           detector_loop_valid_s14;

  jw_cdr_detector #(
      .N_LANES(N_LANES)
  ) u_detector (
      .clk        (clk),
      .rst_n      (rst_n),
      .e_thr_i    (cfg_i.lock_e_thr),
      .tracking_i (lock_detector_tracking),
      .x_i        (delay_detector_x_s10),
      .d_i        (d_i),
      .e_i        (e_i),
      .d_prev_i   (d_prev_i),
      .flags_i    (detector_flags_s10),
      .sat_lane_i (sat_lane_i),
      .tables_i   (tables_i),
      .pd_o       (detector_loop_pd_s14),
      .q_o        (detector_freq_q_s14),
      .tr_count_o (detector_loop_tr_count_s14),
      .err_count_o(detector_loop_err_count_s14),
      .tracking_o (detector_loop_tracking_s14),
      .mark_o     (detector_freq_mark_s14),
      .valid_o    (detector_loop_valid_s14)
  );

  // Detect the frequency error, S15 to S20
  logic                     lock_freq_captured;
  logic                     lock_freq_slewing;
  logic                     lock_loop_slew_stepping;
  logic                     lock_loop_slew_holding;
  logic                     loop_ok_s14;
  logic                     freq_loop_drive_valid;
  logic signed [FREQ_W-1:0] freq_loop_drive;
  logic                     freq_lock_capture;
  logic                     freq_lock_side;

  jw_cdr_freq u_freq (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable_i       (cfg_i.cdr_enable),
      .acq_enable_i   (cfg_i.cdr_acq_enable),
      .captured_i     (lock_freq_captured),
      .slewing_i      (lock_freq_slewing),
      .m_shift_i      (cfg_i.fd_m_shift),
      .last_gear_i    (cfg_i.fd_last_gear),
      .window_i       (cfg_i.fd_window),
      .mean_shift_i   (cfg_i.fd_mean_shift),
      .gain_i         (cfg_i.fd_gain),
      .shift_i        (cfg_i.fd_shift),
      .hyst_i         (cfg_i.fd_hyst),
      .gear_turns_i   (cfg_i.fd_gear_turns),
      .capture_count_i(cfg_i.fd_capture_count),
      .q_frac_i       (cfg_i.fd_q_frac),
      .slew_cycles_i  (cfg_i.fd_slew_cycles),
      .q_floor_i      (cfg_i.fd_q_floor),
      .ok_i           (loop_ok_s14),
      .mark_i         (detector_freq_mark_s14),
      .pd_i           (detector_loop_pd_s14),
      .q_i            (detector_freq_q_s14),
      .drive_valid_o  (freq_loop_drive_valid),
      .drive_o        (freq_loop_drive),
      .capture_o      (freq_lock_capture),
      .side_o         (freq_lock_side),
      .gear_o         (fd_gear_o),
      .running_o      (fd_running_o)
  );

  // Run the loop filter, S14 to S15
  logic signed [        PH_W-1:0] loop_phase_inc_s15;
  logic                           loop_lock_ok_s15;
  logic        [LANE_COUNT_W-1:0] loop_lock_err_count_s15;
  logic signed [      FREQ_W-1:0] loop_lock_freq_s15;
  logic signed [      CLIP_W-1:0] loop_lock_clip_s15;

  jw_cdr_loop #(
      .LANE_COUNT_W(LANE_COUNT_W)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .released_i      (dp_released_i),
      .enable_i        (cfg_i.cdr_enable),
      .acq_enable_i    (cfg_i.cdr_acq_enable),
      .kp_shift_i      (cfg_i.cdr_kp_shift),
      .ki_shift_i      (cfg_i.cdr_ki_shift),
      .acq_ki_shift_i  (cfg_i.cdr_acq_ki_shift),
      .acq_kp_gain_i   (cfg_i.cdr_acq_kp_gain),
      .acq_kp_shift_i  (cfg_i.cdr_acq_kp_shift),
      .kp_gain_i       (cfg_i.cdr_kp_gain),
      .tr_min_i        (cfg_i.cdr_tr_min),
      .freq_limit_i    (cfg_i.cdr_freq_limit),
      .valid_i         (detector_loop_valid_s14),
      .pd_sum_i        (detector_loop_pd_s14),
      .tr_count_i      (detector_loop_tr_count_s14),
      .err_count_i     (detector_loop_err_count_s14),
      .tracking_i      (detector_loop_tracking_s14),
      .captured_i      (lock_freq_captured),
      .slew_stepping_i (lock_loop_slew_stepping),
      .slew_holding_i  (lock_loop_slew_holding),
      .drive_valid_i   (freq_loop_drive_valid),
      .drive_i         (freq_loop_drive),
      .ok_o            (loop_ok_s14),
      .inc_o           (loop_phase_inc_s15),
      .freq_o          (freq_o),
      .at_limit_o      (freq_at_limit_o),
      .lock_ok_o       (loop_lock_ok_s15),
      .lock_err_count_o(loop_lock_err_count_s15),
      .lock_freq_o     (loop_lock_freq_s15),
      .lock_clip_o     (loop_lock_clip_s15)
  );

  // Detect capture and lock, one cycle behind the loop
  jw_cdr_lock #(
      .LANE_COUNT_W(LANE_COUNT_W)
  ) u_lock (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable_i         (cfg_i.cdr_enable),
      .acq_enable_i     (cfg_i.cdr_acq_enable),
      .lock_window_i    (cfg_i.lock_window),
      .lock_count_i     (cfg_i.lock_count),
      .loss_count_i     (cfg_i.loss_count),
      .form_count_i     (cfg_i.form_count),
      .capture_timeout_i(cfg_i.capture_timeout),
      .relock_timeout_i (cfg_i.relock_timeout),
      .min_words_i      (cfg_i.lock_min_words),
      .ki_shift_i       (cfg_i.cdr_ki_shift),
      .clip_shift_i     (cfg_i.lock_clip_shift),
      .freq_thr_i       (cfg_i.lock_freq_thr),
      .e_max_i          (cfg_i.lock_e_max),
      .slew_cycles_i    (cfg_i.fd_slew_cycles),
      .ok_i             (loop_lock_ok_s15),
      .err_count_i      (loop_lock_err_count_s15),
      .freq_i           (loop_lock_freq_s15),
      .clip_i           (loop_lock_clip_s15),
      .fd_capture_i     (freq_lock_capture),
      .fd_side_i        (freq_lock_side),
      .captured_o       (lock_freq_captured),
      .tracking_o       (lock_detector_tracking),
      .lock_o           (lock_o),
      .lock_lost_o      (lock_lost_o),
      .restore_o        (restore_o),
      .first_capture_o  (first_capture_o),
      .slewing_o        (lock_freq_slewing),
      .slew_stepping_o  (lock_loop_slew_stepping),
      .slew_holding_o   (lock_loop_slew_holding)
  );

  assign captured_o = lock_freq_captured;
  assign tracking_o = lock_detector_tracking;
  assign slewing_o  = lock_freq_slewing;

  // Accumulate the phase, S16
  // Only the reset of both pins clears the phase, so a data-path reset alone holds pi_code.
  logic [PH_W-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_phase_n) begin
    if (!rst_phase_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + loop_phase_inc_s15;
    end
  end

  assign pi_code_o = phase_q[PH_W-1:PH_FRAC];
  assign phase_o   = phase_q;

endmodule
