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
  localparam int ROUND_W = WIDE_W - EST_SKEW_SHIFT;
  localparam logic signed [ROUND_W-1:0] SKEW_MAX = ROUND_W'(2 ** (SKEW_W - 1) - 1);
  localparam logic signed [ROUND_W-1:0] SKEW_MIN = -ROUND_W'(2 ** (SKEW_W - 1));
  localparam logic signed [WIDE_W-1:0] HALF = WIDE_W'(1) <<< (EST_SKEW_SHIFT - 1);

  logic signed [EST_SKEW_SUM_W-1:0] sum_q;
  jw_skew_t                         estimate_q;
  logic                             live_q;

  // Select the candidate of this lane
  logic signed [    EST_CAND_W-1:0] delta;

  assign delta = jw_est_candidate(step_i, term_i);

  // Add the word, and in parallel the two rounding offsets of the estimate
  logic signed [WIDE_W-1:0] sum_wide;
  logic signed [WIDE_W-1:0] sum_up;
  logic signed [WIDE_W-1:0] sum_down;
  logic signed [EST_SKEW_SUM_W-1:0] sum_sat;

  assign sum_wide = WIDE_W'(sum_q) + WIDE_W'(delta);
  assign sum_up   = WIDE_W'(sum_q) + WIDE_W'(delta) + HALF;
  assign sum_down = WIDE_W'(sum_q) + WIDE_W'(delta) + HALF - 1'b1;

  always_comb begin
    if (sum_wide > SUM_MAX) begin
      sum_sat = SUM_MAX[EST_SKEW_SUM_W-1:0];
    end else if (sum_wide < SUM_MIN) begin
      sum_sat = SUM_MIN[EST_SKEW_SUM_W-1:0];
    end else begin
      sum_sat = sum_wide[EST_SKEW_SUM_W-1:0];
    end
  end

  // Round half away from zero and clamp to the estimate width
  // The estimate is taken from the sum before it saturates, which clamps to the same value.
  logic signed [ROUND_W-1:0] rounded;
  jw_skew_t                  estimate_close;

  assign rounded = sum_wide[WIDE_W-1] ? ROUND_W'(sum_down >>> EST_SKEW_SHIFT) :
      ROUND_W'(sum_up >>> EST_SKEW_SHIFT);

  always_comb begin
    if (rounded > SKEW_MAX) begin
      estimate_close = SKEW_W'(SKEW_MAX);
    end else if (rounded < SKEW_MIN) begin
      estimate_close = SKEW_W'(SKEW_MIN);
    end else begin
      estimate_close = SKEW_W'(rounded);
    end
  end

  // Update the window sum
  logic                             sum_load;
  logic signed [EST_SKEW_SUM_W-1:0] sum_next;

  always_comb begin
    sum_load = 1'b1;
    sum_next = sum_sat;
    if (!step_i.enable || (step_i.apply && step_i.close)) begin
      sum_next = '0;
    end else if (!step_i.apply) begin
      sum_load = 1'b0;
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
