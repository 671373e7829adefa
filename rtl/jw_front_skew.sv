// Per-lane skew window

module jw_front_skew
  import jw_rxdsp_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         write_i,
    input  jw_skew_t     write_value_i,
    input  jw_est_step_t step_i,
    input  jw_est_term_e term_i,
    output jw_skew_t     estimate_o,
    output jw_skew_t     port_o
);

  localparam int WIDE_W = EST_SKEW_SUM_W + 1;
  localparam logic signed [WIDE_W-1:0] SUM_MAX = (WIDE_W'(1) <<< (EST_SKEW_SUM_W - 1)) - 1;
  localparam logic signed [WIDE_W-1:0] SUM_MIN = -(WIDE_W'(1) <<< (EST_SKEW_SUM_W - 1));
  localparam logic signed [EST_SKEW_SUM_W-1:0] SKEW_MAX = EST_SKEW_SUM_W'(2 ** (SKEW_W - 1) - 1);
  localparam logic signed [EST_SKEW_SUM_W-1:0] SKEW_MIN = -EST_SKEW_SUM_W'(2 ** (SKEW_W - 1));

  logic signed [EST_SKEW_SUM_W-1:0] sum_q;
  jw_skew_t                         estimate_q;
  logic                             live_q;

  // Select the candidate of this lane
  logic signed [    EST_CAND_W-1:0] delta;

  assign delta = jw_est_candidate(step_i, term_i);

  // Add the word with saturation
  logic signed [        WIDE_W-1:0] sum_wide;
  logic signed [EST_SKEW_SUM_W-1:0] sum_sat;

  assign sum_wide = WIDE_W'(sum_q) + WIDE_W'(delta);

  assign sum_sat = EST_SKEW_SUM_W'(jw_clamp(
      CLAMP_W'(sum_wide), CLAMP_W'(SUM_MIN), CLAMP_W'(SUM_MAX)
  ));

  // Divide by the window length, rounding down, and clamp to the estimate width
  // The low bits dropped by the shift stay in the sum, so the rounding error of a window is
  // carried into the next one instead of adding up across windows.
  logic signed [EST_SKEW_SUM_W-1:0] quotient;
  logic        [EST_SKEW_SUM_W-1:0] remainder_mask;
  logic signed [EST_SKEW_SUM_W-1:0] remainder;
  jw_skew_t                         estimate_close;

  assign quotient = sum_sat >>> step_i.dec;
  assign remainder_mask = (EST_SKEW_SUM_W'(1) << step_i.dec) - 1'b1;
  assign remainder = sum_sat & remainder_mask;

  assign estimate_close = SKEW_W'(jw_clamp(
      CLAMP_W'(quotient), CLAMP_W'(SKEW_MIN), CLAMP_W'(SKEW_MAX)
  ));

  // Update the window sum
  logic                             sum_load;
  logic signed [EST_SKEW_SUM_W-1:0] sum_next;

  always_comb begin
    sum_load = 1'b1;
    sum_next = sum_sat;
    if (!step_i.enable) begin
      sum_next = '0;
    end else if (!step_i.apply) begin
      sum_load = 1'b0;
    end else if (step_i.close) begin
      sum_next = remainder;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (sum_load) begin
      sum_q <= sum_next;
    end
  end

  // Take the estimate when the window closes, a write wins
  logic     estimate_load;
  jw_skew_t estimate_next;

  assign estimate_load = write_i || (step_i.enable && step_i.apply && step_i.close);
  assign estimate_next = write_i ? write_value_i : estimate_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q <= '0;
    end else if (estimate_load) begin
      estimate_q <= estimate_next;
    end
  end

  // Drive the port only after a word that the estimator took
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= step_i.enable && step_i.apply;
    end
  end

  assign estimate_o = estimate_q;
  assign port_o = live_q ? estimate_q : '0;

endmodule
