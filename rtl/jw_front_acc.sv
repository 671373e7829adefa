// Per-lane correction accumulator

module jw_front_acc
  import jw_rxdsp_pkg::*;
#(
    parameter int VALUE_W      = OFFSET_W,
    parameter bit SIGNED_VALUE = 1'b1,
    parameter int RESET_VALUE  = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       write_i,
    input  logic         [VALUE_W-1:0] write_value_i,
    // The close bit belongs to the skew window
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_est_step_t               step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jw_est_term_e               term_i,
    output logic         [VALUE_W-1:0] value_o
);

  localparam int ACC_W = VALUE_W + EST_FRAC_W;
  localparam int WIDE_W = ((ACC_W + 1 > EST_CAND_W) ? ACC_W + 1 : EST_CAND_W) + 1;
  localparam int VALUE_MAX = SIGNED_VALUE ? 2 ** (VALUE_W - 1) - 1 : 2 ** VALUE_W - 1;
  localparam int VALUE_MIN = SIGNED_VALUE ? -(2 ** (VALUE_W - 1)) : 0;
  localparam logic signed [WIDE_W-1:0] ACC_MAX = WIDE_W'(VALUE_MAX) <<< EST_FRAC_W;
  localparam logic signed [WIDE_W-1:0] ACC_MIN = WIDE_W'(VALUE_MIN) <<< EST_FRAC_W;
  localparam logic [EST_FRAC_W-1:0] FRAC_HALF = EST_FRAC_W'(1) << (EST_FRAC_W - 1);

  logic [  ACC_W-1:0] acc_q;
  logic [VALUE_W-1:0] value_q;

  // Round half away from zero
  function automatic logic [VALUE_W-1:0] round_value(input logic [ACC_W-1:0] acc);
    logic [EST_FRAC_W-1:0] frac;
    logic                  negative;
    logic                  up;
    frac = acc[EST_FRAC_W-1:0];
    negative = SIGNED_VALUE && acc[ACC_W-1];
    up = (frac > FRAC_HALF) || ((frac == FRAC_HALF) && !negative);
    return acc[ACC_W-1:EST_FRAC_W] + VALUE_W'(up);
  endfunction

  // Select the candidate of this lane
  logic signed [EST_CAND_W-1:0] delta;

  assign delta = jw_est_candidate(step_i, term_i);

  // Add and clamp to whole values at the ends of the range
  logic signed [ WIDE_W-1:0] acc_wide;
  logic signed [ WIDE_W-1:0] sum;
  logic        [  ACC_W-1:0] acc_sum;
  logic        [VALUE_W-1:0] value_sum;

  assign acc_wide = SIGNED_VALUE ? WIDE_W'($signed(acc_q)) : WIDE_W'($signed({1'b0, acc_q}));
  assign sum = acc_wide + WIDE_W'(delta);

  always_comb begin
    if (sum > ACC_MAX) begin
      acc_sum   = ACC_MAX[ACC_W-1:0];
      value_sum = VALUE_W'(VALUE_MAX);
    end else if (sum < ACC_MIN) begin
      acc_sum   = ACC_MIN[ACC_W-1:0];
      value_sum = VALUE_W'(VALUE_MIN);
    end else begin
      acc_sum   = sum[ACC_W-1:0];
      value_sum = round_value(sum[ACC_W-1:0]);
    end
  end

  // Write wins, then a disabled estimator clears the fraction, then the update
  logic               acc_load;
  logic [  ACC_W-1:0] acc_next;
  logic [VALUE_W-1:0] value_next;

  always_comb begin
    acc_load   = 1'b0;
    acc_next   = acc_q;
    value_next = value_q;
    if (write_i) begin
      acc_load   = 1'b1;
      acc_next   = {write_value_i, {EST_FRAC_W{1'b0}}};
      value_next = write_value_i;
    end else if (!step_i.enable) begin
      acc_load = |acc_q[EST_FRAC_W-1:0];
      acc_next = {value_q, {EST_FRAC_W{1'b0}}};
    end else if (step_i.apply && term_i != EST_TERM_NONE) begin
      acc_load   = 1'b1;
      acc_next   = acc_sum;
      value_next = value_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q   <= {VALUE_W'(RESET_VALUE), {EST_FRAC_W{1'b0}}};
      value_q <= VALUE_W'(RESET_VALUE);
    end else if (acc_load) begin
      acc_q   <= acc_next;
      value_q <= value_next;
    end
  end

  assign value_o = value_q;

endmodule
