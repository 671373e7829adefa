// CDR phase detector checker

module jw_cdr_detector_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter int LANE_COUNT_W = $clog2(N_LANES + 1),
    parameter int WORD_W = CDR_TERM_W + $clog2(N_LANES),
    parameter int NORM_W = WORD_W + CDR_NORM_SHIFT,
    parameter int SHIFT_W = $clog2(LANE_COUNT_W)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic signed [      WORD_W-1:0] word_sum_s13,
    input logic signed [      WORD_W-1:0] word_cursor_s13,
    input logic        [LANE_COUNT_W-1:0] word_tr_s13,
    input logic        [     SHIFT_W-1:0] norm_shift,
    input logic signed [      NORM_W-1:0] norm_wide,
    input logic signed [      NORM_W-1:0] cursor_wide,
    input logic signed [        PD_W-1:0] pd_o,
    input logic signed [        PD_W-1:0] q_o,
    input logic        [LANE_COUNT_W-1:0] tr_count_o,
    input logic                           valid_s13
);

  // Largest lane term, from a 9-bit factor on x[i] and a level on x[i-1]
  localparam int TERM_MAX = 2 ** (X_W - 1) * 2 ** (CDR_FACTOR_W - 1)
      + 2 ** (X_W - 1) * 2 ** (LEVEL_W - 1);
  localparam int CURSOR_MAX = 2 ** (X_W - 1) * 2 ** (LEVEL_W - 1);
  localparam int WIDE_W = 48;

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic  started_q;
  wide_t sum_bound;
  wide_t cursor_bound;
  wide_t pd_low;
  wide_t pd_high;

  // Skip the first cycles, whose data registers are not reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (valid_s13) begin
      started_q <= 1'b1;
    end
  end

  assign sum_bound = wide_t'(TERM_MAX) * wide_t'({1'b0, word_tr_s13});
  assign cursor_bound = wide_t'(CURSOR_MAX) * wide_t'({1'b0, word_tr_s13});
  assign pd_low = -(wide_t'(1) <<< (PD_W - 1));
  assign pd_high = (wide_t'(1) <<< (PD_W - 1)) - 1;

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_shift_is_leading_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && word_tr_s13 >= LANE_COUNT_W'(2 ** CDR_NORM_MSB_MIN)
      |-> (word_tr_s13 >> norm_shift) == LANE_COUNT_W'(1))
  else $error("normalization shift is not the leading one of the count");

  a_shift_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && word_tr_s13 < LANE_COUNT_W'(2 ** CDR_NORM_MSB_MIN)
      |-> norm_shift == SHIFT_W'(CDR_NORM_MSB_MIN))
  else $error("normalization shift of a word with few transitions is not the floor");

  a_word_sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> (wide_t'(word_sum_s13) <= sum_bound) && (wide_t'(word_sum_s13) >= -sum_bound))
  else $error("word sum exceeds the count times the largest lane term");

  a_pd_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && word_tr_s13 != '0 |-> (wide_t'(norm_wide) >= pd_low) && (wide_t'(norm_wide) <= pd_high))
  else $error("normalized sum does not fit PD_W");

  a_pd_zero_without_transitions :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && tr_count_o == '0 |-> pd_o == '0)
  else $error("P is not 0 on a word without counted transitions");

  a_cursor_sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> (wide_t'(word_cursor_s13) <= cursor_bound)
      && (wide_t'(word_cursor_s13) >= -cursor_bound))
  else $error("cursor sum exceeds the count times the largest cursor term");

  a_q_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && word_tr_s13 != '0 |-> (wide_t'(cursor_wide) >= pd_low)
      && (wide_t'(cursor_wide) <= pd_high))
  else $error("normalized cursor sum does not fit PD_W");

  a_q_zero_without_transitions :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && tr_count_o == '0 |-> q_o == '0)
  else $error("Q is not 0 on a word without counted transitions");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr_detector jw_cdr_detector_checker #(
    .N_LANES(N_LANES)
) u_detector_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .word_sum_s13   (word_sum_s13),
    .word_cursor_s13(word_cursor_s13),
    .word_tr_s13    (word_tr_s13),
    .norm_shift     (norm_shift),
    .norm_wide      (norm_wide),
    .cursor_wide    (cursor_wide),
    .pd_o           (pd_o),
    .q_o            (q_o),
    .tr_count_o     (tr_count_o),
    .valid_s13      (valid_s13)
);
