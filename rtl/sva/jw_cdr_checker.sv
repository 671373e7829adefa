// CDR assertions

module jw_cdr_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter int LANE_COUNT_W = $clog2(N_LANES + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rst_phase_n,
    input logic                           enable_i,
    input logic                           acq_enable_i,
    input logic        [             4:0] ki_shift_i,
    input logic        [             4:0] acq_ki_shift_i,
    input logic        [      FREQ_W-2:0] freq_limit_i,
    input logic        [        PI_W-1:0] pi_code_i,
    input logic signed [      FREQ_W-1:0] freq_i,
    input logic signed [        PH_W-1:0] inc_i,
    input logic        [        PH_W-1:0] phase_i,
    input logic                           lock_i,
    input logic                           captured_i,
    input logic                           lock_lost_i,
    input logic                           at_limit_i,
    input logic                           valid_s14,
    input logic                           ok_s14,
    input logic signed [      CLIP_W-1:0] clip_s15,
    input logic signed [        PD_W-1:0] pd_s14,
    input logic        [LANE_COUNT_W-1:0] tr_count_s14,
    input logic                           tracking_s14,
    input logic                           slewing,
    input logic                           slew_stepping,
    input logic                           slew_holding,
    input logic                           drive_valid,
    input logic signed [      FREQ_W-1:0] drive,
    input logic                           fd_running,
    input jw_x_t       [     N_LANES-1:0] x_i,
    input jw_x_t       [     N_LANES-1:0] x_s10
);

  localparam int FILL = CDR_X_DELAY + STAGE_PI - STAGE_DFE;
  localparam int FILL_W = $clog2(FILL + 1);

  // Count the cycles since the data-path reset, up to the depth of the delays
  logic [FILL_W-1:0] fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (fill_q != FILL_W'(FILL)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // Keep the previous code, phase, limit and lock
  logic [PI_W-1:0] code_q;
  logic [PH_W-1:0] phase_q;
  logic [FREQ_W-2:0] freq_limit_q;
  logic lock_q;

  always_ff @(posedge clk or negedge rst_phase_n) begin
    if (!rst_phase_n) begin
      code_q  <= '0;
      phase_q <= '0;
    end else begin
      code_q  <= pi_code_i;
      phase_q <= phase_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_limit_q <= '0;
      lock_q       <= 1'b0;
    end else begin
      freq_limit_q <= freq_limit_i;
      lock_q       <= lock_i;
    end
  end

  // Sampling the resets in disable iff is intended, because they are asynchronous in the design.
  /* verilator lint_off SYNCASYNCNET */

  // Measure the code step modulo 128
  logic signed [  PI_W-1:0] code_step;
  logic signed [FREQ_W-1:0] freq_bound;

  assign code_step  = pi_code_i - code_q;
  assign freq_bound = $signed({1'b0, freq_limit_q});

  a_code_step :
  assert property (@(posedge clk) disable iff (!rst_phase_n)
    (code_step <= PI_W'(PI_STEP_MAX)) && (code_step >= -PI_W'(PI_STEP_MAX)));

  // Measure the phase step modulo 2^23
  localparam logic signed [PH_W-1:0] PHASE_STEP_MAX = PH_W'(PI_STEP_MAX * (2 ** PH_FRAC));

  logic signed [PH_W-1:0] phase_step;

  assign phase_step = phase_i - phase_q;

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_phase_n)
    (phase_step <= PHASE_STEP_MAX) && (phase_step >= -PHASE_STEP_MAX));

  a_freq_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (freq_i <= freq_bound) && (freq_i >= -freq_bound));

  // Move past the clamp only at the limit that the clamp set
  a_clip_above_limit :
  assert property (@(posedge clk) disable iff (!rst_n) clip_s15 > 0 |-> freq_i == freq_bound);

  a_clip_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) clip_s15 < 0 |-> freq_i == -freq_bound);

  a_clip_zero_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |=> (clip_s15 == '0));

  a_lock_needs_capture :
  assert property (@(posedge clk) disable iff (!rst_n) lock_i |-> captured_i);

  a_inc_zero_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |=> (inc_i == '0));

  a_freq_zero_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |=> (freq_i == '0));

  a_loss_restarts_fd :
  assert property (@(posedge clk) disable iff (!rst_n) lock_lost_i && acq_enable_i && $past(
      acq_enable_i
  ) && enable_i |-> !captured_i)
  else $error("loss of lock with acquisition on left capture set");

  a_lock_lost_on_fall :
  assert property (@(posedge clk) disable iff (!rst_n) lock_lost_i |-> (lock_q && !lock_i));

  // The detector sees x of the word whose decisions it takes
  a_x_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_q >= FILL_W'(CDR_X_DELAY) |-> x_s10 == $past(
      x_i, CDR_X_DELAY
  ));

  a_pd_zero_without_transitions :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_q == FILL_W'(FILL) && tr_count_s14 == '0 |-> pd_s14 == '0);


  // Count valid words without a transition while the integrator stands still
  // A run of 256 words is well past the loop delay and the lock window at the reset values.
  localparam int HOLD_WORDS = 256;
  localparam int HOLD_W = $clog2(HOLD_WORDS + 1);

  logic signed [FREQ_W-1:0] freq_q;
  logic [HOLD_W-1:0] hold_run_q;
  logic hold_word;

  assign hold_word = enable_i && valid_s14 && (tr_count_s14 == '0) && (freq_i == freq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q     <= '0;
      hold_run_q <= '0;
    end else begin
      freq_q <= freq_i;
      if (!hold_word) begin
        hold_run_q <= '0;
      end else if (hold_run_q != HOLD_W'(HOLD_WORDS)) begin
        hold_run_q <= hold_run_q + 1'b1;
      end
    end
  end

  c_single_level_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      hold_word && hold_run_q == HOLD_W'(HOLD_WORDS - 1));

  // Integrator at its limit while the detector still drives the proportional term
  // The limit flag is registered with the update, so it meets the drive of the cycle before.
  logic drive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drive_q <= 1'b0;
    end else begin
      drive_q <= enable_i && ok_s14 && (pd_s14 != '0);
    end
  end

  c_limit_with_jitter :
  cover property (@(posedge clk) disable iff (!rst_n) enable_i && at_limit_i && drive_q);

  // Start every acquisition from 0
  // The disabled cycle before wrote 0, and neither the integral term nor a drive acts in the
  // first enabled cycle of an acquisition.
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  a_first_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !enable_q && acq_enable_i |=> freq_i == '0)
  else $error("acquisition did not start from freq = 0");

  // Slew against the learned frequency, then wait at freq
  localparam logic signed [PH_W-1:0] SLEW_STEP = PH_W'(CDR_SLEW_STEP * (2 ** PH_FRAC));
  localparam int SLEW_SHORTEST = 2 + CDR_SLEW_WAIT;

  logic signed [PH_W+1:0] slew_sum;
  logic signed [PH_W-1:0] slew_inc;
  logic signed [PH_W-1:0] wait_inc;

  assign slew_sum = (PH_W + 2)'(freq_i) + (freq_i >= 0 ? -(PH_W + 2)'(SLEW_STEP) :
      (PH_W + 2)'(SLEW_STEP));
  assign slew_inc = (slew_sum > (PH_W + 2)'(PHASE_STEP_MAX)) ? PHASE_STEP_MAX :
      (slew_sum < -(PH_W + 2)'(PHASE_STEP_MAX)) ? -PHASE_STEP_MAX : PH_W'(slew_sum);
  assign wait_inc = (freq_i > FREQ_W'(PHASE_STEP_MAX)) ? PHASE_STEP_MAX :
      (freq_i < -FREQ_W'(PHASE_STEP_MAX)) ? -PHASE_STEP_MAX : PH_W'(freq_i);

  a_slew_length :
  assert property (@(posedge clk) disable iff (!rst_n || !enable_i) $rose(
      slewing
  ) |-> slewing [* SLEW_SHORTEST])
  else $error("slew shorter than the pulse, one step and the wait");

  a_slew_step :
  assert property (@(posedge clk) disable iff (!rst_n) enable_i && slew_stepping |=> inc_i == $past(
      slew_inc
  ))
  else $error("slew step is not 4 steps against the sign of freq");

  a_slew_wait_at_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && slew_holding && !slew_stepping |=> inc_i == $past(
      wait_inc
  ))
  else $error("phase moved other than at freq in the wait after a slew");

  // Hold freq through a slew, or clamp it to a limit written during the slew
  logic signed [FREQ_W-1:0] limit_now;
  logic signed [FREQ_W-1:0] freq_held;

  assign limit_now = $signed({1'b0, freq_limit_i});
  assign freq_held = (freq_i > limit_now) ? limit_now : (freq_i < -limit_now) ? -limit_now : freq_i;

  a_slew_holds_freq :
  assert property (@(posedge clk) disable iff (!rst_n) enable_i && slew_holding |=> freq_i == $past(
      freq_held
  ))
  else $error("integrator moved during a slew other than by the clamp to freq_limit");

  a_slew_stops_drive :
  assert property (@(posedge clk) disable iff (!rst_n) slew_holding |-> !drive_valid)
  else $error("frequency detector drive during a slew");

  a_slew_stops_fd :
  assert property (@(posedge clk) disable iff (!rst_n) slewing |=> !fd_running)
  else $error("frequency detector ran during a slew");

  a_captured_stops_fd :
  assert property (@(posedge clk) disable iff (!rst_n) captured_i ##1 captured_i |-> !fd_running)
  else $error("frequency detector ran while captured");

  // Follow the integrator sum f1 with a rounding shift of its own
  localparam int WIDE_W = 40;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic [4:0] int_shift;
  wide_t int_half;
  wide_t int_term;
  wide_t drive_term;
  logic int_on;
  wide_t f1;
  wide_t f1_clamped;

  assign int_shift = tracking_s14 ? ki_shift_i : acq_ki_shift_i;
  assign int_half = (int_shift == '0) ? '0 : (wide_t'(1) <<< (int_shift - 5'd1));
  assign int_term = (wide_t'(pd_s14) + int_half) >>> int_shift;
  assign int_on = ok_s14 && !slew_holding && (captured_i || !acq_enable_i);
  assign drive_term = drive_valid ? wide_t'(drive) : '0;
  assign f1 = wide_t'(freq_i) + (int_on ? int_term : '0) + drive_term;
  assign f1_clamped = (f1 > wide_t'(freq_limit_i)) ? wide_t'(freq_limit_i) :
      (f1 < -wide_t'(freq_limit_i)) ? -wide_t'(freq_limit_i) : f1;

  // Clamp f1 into freq and register what the clamp took away
  a_freq_is_clamped_sum :
  assert property (@(posedge clk) disable iff (!rst_n) enable_i |=> wide_t'(freq_i) == $past(
      f1_clamped
  ));

  a_clip_is_clamp_movement :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i |=> wide_t'(freq_i) + wide_t'(clip_s15) == $past(
      f1
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr jw_cdr_checker #(
    .N_LANES(N_LANES)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rst_phase_n   (rst_phase_n),
    .enable_i      (cfg_i.cdr_enable),
    .acq_enable_i  (cfg_i.cdr_acq_enable),
    .ki_shift_i    (cfg_i.cdr_ki_shift),
    .acq_ki_shift_i(cfg_i.cdr_acq_ki_shift),
    .freq_limit_i  (cfg_i.cdr_freq_limit),
    .pi_code_i     (pi_code_o),
    .freq_i        (freq_o),
    .inc_i         (loop_phase_inc_s15),
    .phase_i       (phase_o),
    .lock_i        (lock_o),
    .captured_i    (captured_o),
    .lock_lost_i   (lock_lost_o),
    .at_limit_i    (freq_at_limit_o),
    .valid_s14     (detector_loop_valid_s14),
    .ok_s14        (loop_ok_s14),
    .clip_s15      (loop_lock_clip_s15),
    .pd_s14        (detector_loop_pd_s14),
    .tr_count_s14  (detector_loop_tr_count_s14),
    .tracking_s14  (detector_loop_tracking_s14),
    .slewing       (lock_freq_slewing),
    .slew_stepping (lock_loop_slew_stepping),
    .slew_holding  (lock_loop_slew_holding),
    .drive_valid   (freq_loop_drive_valid),
    .drive         (freq_loop_drive),
    .fd_running    (fd_running_o),
    .x_i           (x_i),
    .x_s10         (delay_detector_x_s10)
);
