// AGC and baseline loop

module jw_agc_baseline
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // The unit reads only the AGC and baseline fields and the AGC code write
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_cfg_t                      cfg_i,
    input  jw_cmd_t                      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jw_xc_t      [   N_LANES-1:0] xc_i,
    input  jw_flags_t                    xc_flags_i,
    input  logic        [   N_LANES-1:0] xc_fs_i,
    output jw_x_t       [   N_LANES-1:0] x_o,
    output jw_flags_t                    x_flags_o,
    output logic        [   N_LANES-1:0] x_fs_o,
    input  jw_e_t       [   N_LANES-1:0] e_i,
    // The baseline loop reads only the valid flag of the error word
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_flags_t                    e_flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [   N_LANES-1:0] sat_lane_i,
    input  logic                         sat_over_i,
    output logic        [AGC_CODE_W-1:0] agc_code_o,
    output logic                         agc_overload_o,
    output logic signed [  BL_ACC_W-1:0] bl_value_o
);

  localparam int BL_INT_W = BL_ACC_W - BL_FRAC;
  localparam int DIFF_W = XC_W + 1;
  localparam int X_MAX = 2 ** (X_W - 1) - 1;
  localparam int X_MIN = -(2 ** (X_W - 1));
  localparam int MAGNITUDE_W = X_W + 1;
  localparam int AMPLITUDE_W = MAGNITUDE_W + $clog2(N_LANES);
  localparam int E_SUM_W = E_W + $clog2(N_LANES);
  localparam int AGC_WINDOW_MAX = 2 ** $bits(cfg_i.agc_window) - 1;
  localparam int AGC_ACC_W = AMPLITUDE_W + AGC_WINDOW_MAX;
  localparam int AGC_CNT_W = AGC_WINDOW_MAX + 1;
  localparam int AGC_LIMIT_W = AGC_ACC_W + 1;
  localparam int AGC_LEVEL_W = $bits(cfg_i.agc_target) + 1;
  localparam int AGC_CODE_MAX = 2 ** AGC_CODE_W - 1;
  localparam int BL_MAX = 2 ** (BL_ACC_W - 1) - 1;
  localparam int BL_MIN = -(2 ** (BL_ACC_W - 1));
  localparam int FULL_SCALE_VALUE_W = 2;
  localparam int FULL_SCALE_COUNT_W = FULL_SCALE_VALUE_W + $clog2(N_LANES);
  localparam int FULL_SCALE_COMPARE_W =
      (FULL_SCALE_COUNT_W > SAT_LIMIT_W) ? FULL_SCALE_COUNT_W : SAT_LIMIT_W;

  // Subtract the baseline
  logic signed [BL_INT_W-1:0] bl_subtract;
  jw_x_t       [ N_LANES-1:0] x_subtracted;

  assign bl_subtract = cfg_i.bl_enable ? BL_INT_W'(bl_value_o >>> BL_FRAC) : '0;

  always_comb begin
    logic signed [DIFF_W-1:0] diff;
    for (int lane = 0; lane < N_LANES; lane++) begin
      diff = DIFF_W'(xc_i[lane]) - DIFF_W'(bl_subtract);
      if (diff > DIFF_W'(X_MAX)) begin
        x_subtracted[lane] = X_W'(X_MAX);
      end else if (diff < DIFF_W'(X_MIN)) begin
        x_subtracted[lane] = X_W'(X_MIN);
      end else begin
        x_subtracted[lane] = X_W'(diff);
      end
    end
  end

  // S3 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_o       <= '0;
      x_flags_o <= '0;
    end else begin
      x_o       <= x_subtracted;
      x_flags_o <= xc_flags_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_fs_o <= '0;
    end else begin
      x_fs_o <= xc_fs_i;
    end
  end

  // Sum the magnitudes of the S3 word
  logic        [    N_LANES-1:0][MAGNITUDE_W-1:0] x_magnitude;
  logic                                           amplitude_valid_s5;
  logic signed [AMPLITUDE_W-1:0]                  amplitude_s5;

  always_comb begin
    logic signed [MAGNITUDE_W-1:0] x_wide;
    for (int lane = 0; lane < N_LANES; lane++) begin
      x_wide = MAGNITUDE_W'(x_o[lane]);
      x_magnitude[lane] = (x_wide < 0) ? -x_wide : x_wide;
    end
  end

  jw_lane_sum #(
      .N_LANES(N_LANES),
      .VALUE_W(MAGNITUDE_W),
      .SUM_W  (AMPLITUDE_W)
  ) u_amplitude_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (x_flags_o.valid),
      .values_i(x_magnitude),
      .valid_o (amplitude_valid_s5),
      .sum_o   (amplitude_s5)
  );

  // Count the full-scale samples of the S3 word
  logic        [           N_LANES-1:0][FULL_SCALE_VALUE_W-1:0] full_scale_value;
  // The count of a valid word is never negative, and only valid words are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                         full_scale_valid_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [FULL_SCALE_COUNT_W-1:0]                         full_scale_count_s5;
  logic                                                         full_scale_over_s5;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      full_scale_value[lane] = FULL_SCALE_VALUE_W'(x_fs_o[lane]);
    end
  end

  jw_lane_sum #(
      .N_LANES(N_LANES),
      .VALUE_W(FULL_SCALE_VALUE_W),
      .SUM_W  (FULL_SCALE_COUNT_W)
  ) u_full_scale_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (x_flags_o.valid),
      .values_i(full_scale_value),
      .valid_o (full_scale_valid_s5),
      .sum_o   (full_scale_count_s5)
  );

  assign full_scale_over_s5 = FULL_SCALE_COMPARE_W'(unsigned'(full_scale_count_s5))
      > FULL_SCALE_COMPARE_W'(cfg_i.sat_lane_limit);

  // Accumulate the AGC window
  logic                 agc_considered;
  logic [AGC_ACC_W-1:0] agc_acc_q;
  logic [AGC_CNT_W-1:0] agc_cnt_q;
  logic [AGC_ACC_W-1:0] agc_acc_next;
  logic [AGC_CNT_W-1:0] agc_cnt_next;
  logic                 agc_window_end;

  assign agc_considered = amplitude_valid_s5 && cfg_i.agc_enable && !cfg_i.agc_freeze
      && !(cfg_i.agc_hold_sat && full_scale_over_s5);
  assign agc_acc_next = agc_acc_q + AGC_ACC_W'(unsigned'(amplitude_s5));
  assign agc_cnt_next = agc_cnt_q + 1'b1;
  assign agc_window_end = (agc_cnt_next >> cfg_i.agc_window) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_acc_q <= '0;
      agc_cnt_q <= '0;
    end else if (!cfg_i.agc_enable || (agc_considered && agc_window_end)) begin
      agc_acc_q <= '0;
      agc_cnt_q <= '0;
    end else if (agc_considered) begin
      agc_acc_q <= agc_acc_next;
      agc_cnt_q <= agc_cnt_next;
    end
  end

  // Mark the first complete window after an enable or a code write
  logic agc_settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_settled_q <= 1'b0;
    end else if (!cfg_i.agc_enable || cmd_i.agc_code_write) begin
      agc_settled_q <= 1'b0;
    end else if (agc_considered && agc_window_end) begin
      agc_settled_q <= 1'b1;
    end
  end

  // Count the run of clipped words
  // A held word never reaches the window, so a gain that clips every word would hold the AGC
  // for ever. Before the first window closes a run of 2**agc_window such words steps the gain
  // down; after it only a run longer than agc_overload_run does, so that a burst leaves it alone.
  logic                 agc_clipped;
  logic [AGC_RUN_W-1:0] agc_clip_run_q;
  logic [  AGC_RUN_W:0] agc_clip_run_next;
  logic                 agc_clip_full;
  logic                 agc_clip_end;
  logic                 agc_overload;

  assign agc_clipped = amplitude_valid_s5 && cfg_i.agc_enable && !cfg_i.agc_freeze
      && cfg_i.agc_hold_sat && full_scale_over_s5;
  assign agc_clip_run_next = (AGC_RUN_W + 1)'(agc_clip_run_q) + 1'b1;
  assign agc_clip_full = agc_settled_q
      ? agc_clip_run_next > (AGC_RUN_W + 1)'(cfg_i.agc_overload_run)
      : (agc_clip_run_next >> cfg_i.agc_window) != '0;
  assign agc_clip_end = agc_clipped && agc_clip_full;
  assign agc_overload = agc_clip_end && agc_settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_clip_run_q <= '0;
    end else if (!cfg_i.agc_enable || cmd_i.agc_code_write || agc_considered || agc_clip_end) begin
      agc_clip_run_q <= '0;
    end else if (agc_clipped) begin
      agc_clip_run_q <= agc_clip_run_next[AGC_RUN_W-1:0];
    end
  end

  // Flag the overload step for the interrupt status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_overload_o <= 1'b0;
    end else begin
      agc_overload_o <= agc_overload;
    end
  end

  // Compare the window mean with the target band
  // The band limits are shifted up by the window instead of shifting the sum down, which keeps
  // the shifter off the accumulator path. acc >> w > hi is acc >= (hi + 1) << w, and
  // acc >> w < lo is acc < lo << w.
  logic        [AGC_LEVEL_W-1:0] agc_high_level;
  logic signed [  AGC_LEVEL_W:0] agc_low_level;
  logic        [AGC_LIMIT_W-1:0] agc_high_limit;
  logic        [AGC_LIMIT_W-1:0] agc_low_limit;
  logic                          agc_above;
  logic                          agc_below;

  assign agc_high_level = AGC_LEVEL_W'(cfg_i.agc_target) + AGC_LEVEL_W'(cfg_i.agc_tolerance);
  assign agc_low_level = (AGC_LEVEL_W + 1)'(cfg_i.agc_target)
      - (AGC_LEVEL_W + 1)'(cfg_i.agc_tolerance);
  assign agc_high_limit = (AGC_LIMIT_W'(agc_high_level) * AGC_LIMIT_W'(N_LANES) + 1'b1)
      << cfg_i.agc_window;
  assign agc_low_limit = (AGC_LIMIT_W'(unsigned'(agc_low_level)) * AGC_LIMIT_W'(N_LANES))
      << cfg_i.agc_window;
  assign agc_above = AGC_LIMIT_W'(agc_acc_next) >= agc_high_limit;
  assign agc_below = (agc_low_level > 0) && (AGC_LIMIT_W'(agc_acc_next) < agc_low_limit);

  // Step the gain code
  logic [AGC_CODE_W-1:0] agc_code_down;
  logic [  AGC_CODE_W:0] agc_code_sum;
  logic [AGC_CODE_W-1:0] agc_code_up;
  logic                  agc_code_step;

  assign agc_code_down = (agc_code_o >= AGC_CODE_W'(cfg_i.agc_step))
      ? agc_code_o - AGC_CODE_W'(cfg_i.agc_step) : '0;
  assign agc_code_sum = (AGC_CODE_W + 1)'(agc_code_o) + (AGC_CODE_W + 1)'(cfg_i.agc_step);
  assign agc_code_up = (agc_code_sum > (AGC_CODE_W + 1)'(AGC_CODE_MAX))
      ? AGC_CODE_W'(AGC_CODE_MAX) : agc_code_sum[AGC_CODE_W-1:0];
  assign agc_code_step = agc_considered && agc_window_end && (agc_above || agc_below);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_code_o <= AGC_CODE_W'(AGC_CODE_RESET);
    end else if (cmd_i.agc_code_write) begin
      agc_code_o <= cmd_i.agc_code_value;
    end else if (agc_code_step) begin
      agc_code_o <= agc_above ? agc_code_down : agc_code_up;
    end else if (agc_clip_end) begin
      agc_code_o <= agc_code_down;
    end
  end

  // Keep the mark of the last lane of the S10 word before
  logic bl_sat_last_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bl_sat_last_s11 <= 1'b0;
    end else begin
      bl_sat_last_s11 <= sat_lane_i[N_LANES-1];
    end
  end

  // Sum the errors of the S10 lanes whose own and previous marks are clear
  // The error of a lane is formed with the decision of the lane before, so its mark counts too.
  logic        [N_LANES-1:0] sat_before;
  jw_e_t       [N_LANES-1:0] e_kept;
  logic                      bl_valid_s12;
  logic signed [E_SUM_W-1:0] e_sum_s12;
  logic                      bl_over_s11;
  logic                      bl_over_s12;

  assign sat_before = {sat_lane_i[N_LANES-2:0], bl_sat_last_s11};

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      e_kept[lane] = (sat_lane_i[lane] || sat_before[lane]) ? '0 : e_i[lane];
    end
  end

  jw_lane_sum #(
      .N_LANES(N_LANES),
      .VALUE_W(E_W),
      .SUM_W  (E_SUM_W)
  ) u_error_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (e_flags_i.valid),
      .values_i(e_kept),
      .valid_o (bl_valid_s12),
      .sum_o   (e_sum_s12)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bl_over_s11 <= 1'b0;
      bl_over_s12 <= 1'b0;
    end else begin
      bl_over_s11 <= sat_over_i;
      bl_over_s12 <= bl_over_s11;
    end
  end

  // Integrate the baseline with saturation
  logic                     bl_considered;
  logic signed [BL_ACC_W:0] bl_sum;

  assign bl_considered = bl_valid_s12 && cfg_i.bl_enable && !cfg_i.bl_freeze
      && !(cfg_i.bl_hold_sat && bl_over_s12);
  assign bl_sum = (BL_ACC_W + 1)'(bl_value_o) + (BL_ACC_W + 1)'(e_sum_s12 >>> cfg_i.bl_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bl_value_o <= '0;
    end else if (!cfg_i.bl_enable) begin
      bl_value_o <= '0;
    end else if (bl_considered) begin
      if (bl_sum > (BL_ACC_W + 1)'(BL_MAX)) begin
        bl_value_o <= BL_ACC_W'(BL_MAX);
      end else if (bl_sum < (BL_ACC_W + 1)'(BL_MIN)) begin
        bl_value_o <= BL_ACC_W'(BL_MIN);
      end else begin
        bl_value_o <= BL_ACC_W'(bl_sum);
      end
    end
  end

endmodule
