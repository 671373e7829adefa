// CDR loop proof harness

module jw_cdr_formal
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = 16,
    parameter int COUNT_W = $clog2(N_LANES + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rst_phase_n,
    input jw_cfg_t                      cfg_i,
    input jw_x_t          [N_LANES-1:0] x_i,
    input jw_d_t          [N_LANES-1:0] d_i,
    input jw_e_t          [N_LANES-1:0] e_i,
    input logic           [    D_W-1:0] d_prev_i,
    input jw_flags_t                    flags_i,
    input logic           [N_LANES-1:0] sat_lane_i,
    input logic                         sat_over_i,
    input jw_thr_tables_t               tables_i,
    input logic                         loop_valid_i,
    input logic signed    [   PD_W-1:0] loop_pd_i,
    input logic           [COUNT_W-1:0] loop_tr_count_i,
    input logic           [COUNT_W-1:0] loop_err_count_i,
    input logic                         loop_tracking_i,
    input logic                         loop_captured_i,
    input logic                         loop_slew_stepping_i,
    input logic                         loop_slew_holding_i,
    input logic                         loop_drive_valid_i,
    input logic signed    [ FREQ_W-1:0] loop_drive_i,
    input logic                         lock_ok_i,
    input logic           [COUNT_W-1:0] lock_err_count_i,
    input logic signed    [ FREQ_W-1:0] lock_freq_i,
    input logic signed    [ CLIP_W-1:0] lock_clip_i,
    input logic                         lock_fd_capture_i,
    input logic                         lock_fd_side_i,
    input logic                         fd_captured_i,
    input logic                         fd_slewing_i,
    input logic                         fd_ok_i,
    input logic                         fd_mark_i,
    input logic signed    [   PD_W-1:0] fd_pd_i,
    input logic signed    [   PD_W-1:0] fd_q_i
);

  localparam int STEP_MAX = PI_STEP_MAX * (2 ** PH_FRAC);

  logic [PI_W-1:0] cdr_formal_pi_code;
  logic signed [FREQ_W-1:0] cdr_formal_freq;
  logic [PH_W-1:0] cdr_formal_phase;

  jw_cdr #(
      .N_LANES(N_LANES)
  ) u_cdr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_phase_n    (rst_phase_n),
      .dp_released_i  (rst_n),
      .cfg_i          (cfg_i),
      .x_i            (x_i),
      .d_i            (d_i),
      .e_i            (e_i),
      .d_prev_i       (d_prev_i),
      .flags_i        (flags_i),
      .sat_lane_i     (sat_lane_i),
      .sat_over_i     (sat_over_i),
      .tables_i       (tables_i),
      .pi_code_o      (cdr_formal_pi_code),
      .lock_o         (),
      .captured_o     (),
      .freq_at_limit_o(),
      .lock_lost_o    (),
      .freq_o         (cdr_formal_freq),
      .phase_o        (cdr_formal_phase),
      .first_capture_o(),
      .fd_gear_o      (),
      .fd_running_o   (),
      .slewing_o      ()
  );

  // Start from both resets
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n && !rst_phase_n);
    end
  end

  // Keep the previous code, phase and limit
  logic [  PI_W-1:0] code_q;
  logic [  PH_W-1:0] phase_q;
  logic [FREQ_W-2:0] freq_limit_q;

  always_ff @(posedge clk) begin
    code_q       <= cdr_formal_pi_code;
    phase_q      <= cdr_formal_phase;
    freq_limit_q <= cfg_i.cdr_freq_limit;
  end

  // Measure the steps modulo the code and phase ranges
  logic signed [  PI_W-1:0] code_step;
  logic signed [  PH_W-1:0] phase_step;
  logic signed [FREQ_W-1:0] freq_bound;

  assign code_step  = cdr_formal_pi_code - code_q;
  assign phase_step = cdr_formal_phase - phase_q;
  assign freq_bound = $signed({1'b0, freq_limit_q});

  always_comb begin
    if (started_q && rst_phase_n) begin
      assert ((code_step <= PI_W'(PI_STEP_MAX)) && (code_step >= -PI_W'(PI_STEP_MAX)));
      assert ((phase_step <= PH_W'(STEP_MAX)) && (phase_step >= -PH_W'(STEP_MAX)));
    end
    if (started_q && rst_n) begin
      assert ((cdr_formal_freq <= freq_bound) && (cdr_formal_freq >= -freq_bound));
    end
  end

  // Drive a second loop filter from free detector, lock and frequency detector terms
  logic signed [FREQ_W-1:0] loop_freq;
  logic signed [  PH_W-1:0] loop_inc;

  jw_cdr_loop #(
      .LANE_COUNT_W(COUNT_W)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .released_i      (rst_n),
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
      .valid_i         (loop_valid_i),
      .pd_sum_i        (loop_pd_i),
      .tr_count_i      (loop_tr_count_i),
      .err_count_i     (loop_err_count_i),
      .tracking_i      (loop_tracking_i),
      .captured_i      (loop_captured_i),
      .slew_stepping_i (loop_slew_stepping_i),
      .slew_holding_i  (loop_slew_holding_i),
      .drive_valid_i   (loop_drive_valid_i),
      .drive_i         (loop_drive_i),
      .ok_o            (),
      .inc_o           (loop_inc),
      .freq_o          (loop_freq),
      .at_limit_o      (),
      .lock_ok_o       (),
      .lock_err_count_o(),
      .lock_freq_o     (),
      .lock_clip_o     ()
  );

  // Step only inside a slew, as the lock detector does
  always_comb begin
    assume (!loop_slew_stepping_i || loop_slew_holding_i);
  end

  // Keep the terms of the cycle before
  // A cycle in which neither the integral term nor a drive acts only clamps freq to the limit of
  // that cycle, a slew step adds 4 steps against the sign of freq, and the wait after the steps
  // adds freq alone.
  localparam int SLEW_STEP = CDR_SLEW_STEP * (2 ** PH_FRAC);
  localparam int SLEW_LIMIT = 2 * SLEW_STEP;

  logic signed [FREQ_W-1:0] limit;
  logic enable_q;
  logic first;
  logic signed [FREQ_W-1:0] freq_clamped;
  logic first_acq_q;
  logic held_q;
  logic slew_q;
  logic wait_q;
  logic slew_small_q;
  logic signed [FREQ_W-1:0] loop_freq_q;
  logic signed [FREQ_W-1:0] freq_clamped_q;
  logic slew_clamped_q;
  logic signed [PH_W-1:0] slew_inc_q;
  logic signed [PH_W-1:0] wait_inc_q;
  int slew_sum;

  assign slew_sum = int'(loop_freq) + ((loop_freq >= 0) ? -SLEW_STEP : SLEW_STEP);

  assign first = cfg_i.cdr_enable && !enable_q;
  assign freq_clamped = (loop_freq > limit) ? limit : (loop_freq < -limit) ? -limit : loop_freq;
  assign limit = FREQ_W'(cfg_i.cdr_freq_limit);

  always_ff @(posedge clk) begin
    enable_q <= rst_n && cfg_i.cdr_enable;
    first_acq_q <= rst_n && first && cfg_i.cdr_acq_enable && !loop_captured_i
        && !loop_drive_valid_i;
    held_q <= rst_n && cfg_i.cdr_enable && !loop_drive_valid_i
        && (loop_slew_holding_i || (cfg_i.cdr_acq_enable && !loop_captured_i));
    slew_clamped_q <= rst_n && cfg_i.cdr_enable && !loop_drive_valid_i && loop_slew_holding_i
        && (freq_clamped != loop_freq);
    slew_q <= rst_n && cfg_i.cdr_enable && loop_slew_stepping_i;
    wait_q <= rst_n && cfg_i.cdr_enable && loop_slew_holding_i && !loop_slew_stepping_i;
    wait_inc_q <= (int'(loop_freq) > STEP_MAX) ? PH_W'(STEP_MAX) : (int'(loop_freq) < -STEP_MAX) ?
        -PH_W'(STEP_MAX) : PH_W'(loop_freq);
    slew_small_q <= (int'(loop_freq) <= SLEW_LIMIT) && (int'(loop_freq) >= -SLEW_LIMIT);
    slew_inc_q <= (slew_sum > STEP_MAX) ? PH_W'(STEP_MAX) : (slew_sum < -STEP_MAX) ?
        -PH_W'(STEP_MAX) : PH_W'(slew_sum);
    loop_freq_q <= loop_freq;
    freq_clamped_q <= freq_clamped;
  end

  // Start from 0, keep the integral term off in acquisition and during a slew, and bound the slew
  always_comb begin
    if (started_q && rst_n && first_acq_q) begin
      assert (loop_freq == '0);
    end
    if (started_q && rst_n && held_q) begin
      assert (loop_freq == freq_clamped_q);
    end
    if (started_q && rst_n && slew_q && slew_small_q) begin
      assert ((loop_inc <= PH_W'(SLEW_STEP)) && (loop_inc >= -PH_W'(SLEW_STEP)));
    end
    if (started_q && rst_n && slew_q) begin
      assert (loop_inc == slew_inc_q);
    end
    if (started_q && rst_n && wait_q) begin
      assert (loop_inc == wait_inc_q);
    end
  end

  // Drive a lock detector from free loop terms
  // The detector inside the CDR is cut, so this one carries the checks of the lock detector.
  jw_cdr_lock #(
      .LANE_COUNT_W(COUNT_W)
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
      .ok_i             (lock_ok_i),
      .err_count_i      (lock_err_count_i),
      .freq_i           (lock_freq_i),
      .clip_i           (lock_clip_i),
      .fd_capture_i     (lock_fd_capture_i),
      .fd_side_i        (lock_fd_side_i),
      .captured_o       (),
      .tracking_o       (),
      .lock_o           (),
      .lock_lost_o      (),
      .restore_o        (),
      .first_capture_o  (),
      .slewing_o        (),
      .slew_stepping_o  (),
      .slew_holding_o   ()
  );

  // Drive a frequency detector from free detector terms
  // The detector inside the CDR is cut, so this one carries the checks of jw_cdr_freq_formal.
  logic fd_drive_valid;
  logic fd_capture;
  logic fd_side;
  logic [FD_GEAR_W-1:0] fd_gear;

  jw_cdr_freq u_freq (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable_i       (cfg_i.cdr_enable),
      .acq_enable_i   (cfg_i.cdr_acq_enable),
      .captured_i     (fd_captured_i),
      .slewing_i      (fd_slewing_i),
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
      .ok_i           (fd_ok_i),
      .mark_i         (fd_mark_i),
      .pd_i           (fd_pd_i),
      .q_i            (fd_q_i),
      .drive_valid_o  (fd_drive_valid),
      .drive_o        (),
      .capture_o      (fd_capture),
      .side_o         (fd_side),
      .gear_o         (fd_gear),
      .running_o      ()
  );

  // Reach both wraps and both limits
  always_comb begin
    if (started_q && rst_phase_n) begin
      cover (code_q == 7'd125 && cdr_formal_pi_code == 7'd3);
      cover (code_q == 7'd2 && cdr_formal_pi_code == 7'd124);
    end
    if (started_q && rst_n && freq_bound != '0) begin
      cover (cdr_formal_freq == freq_bound);
      cover (cdr_formal_freq == -freq_bound);
    end
    if (started_q && rst_n) begin
      cover (slew_q && loop_inc != '0);
      cover (wait_q && loop_inc != '0);
      cover (held_q && loop_freq != '0);
      cover (slew_clamped_q && loop_freq != loop_freq_q);
      cover (fd_drive_valid);
      cover (fd_gear != '0);
      cover (fd_capture);
      cover (fd_side);
    end
  end

endmodule
