// CDR saturation checker

module jw_cdr_sat_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter int LANE_COUNT_W = $clog2(N_LANES + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    hold_sat,
    input logic [     N_LANES-1:0] sat_lane_i,
    input logic                    sat_over_i,
    input logic [LANE_COUNT_W-1:0] tr_count_s14,
    input logic [LANE_COUNT_W-1:0] err_count_s14,
    input logic                    ok_s14
);

  localparam int DEPTH = 4;

  // Count the lanes that may still carry a term or an error
  logic sat_last_q;
  logic [N_LANES-1:0] term_free;
  logic [DEPTH:1][LANE_COUNT_W-1:0] term_free_count_q;
  logic [DEPTH:1][LANE_COUNT_W-1:0] error_free_count_q;
  logic [DEPTH:1] held_q;
  logic [DEPTH:1] started_q;

  assign term_free = ~sat_lane_i & ~{sat_lane_i[N_LANES-2:0], sat_last_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_last_q         <= 1'b0;
      term_free_count_q  <= '0;
      error_free_count_q <= '0;
      held_q             <= '0;
      started_q          <= '0;
    end else begin
      sat_last_q <= sat_lane_i[N_LANES-1];
      term_free_count_q <= {term_free_count_q[DEPTH-1:1], LANE_COUNT_W'($countones(term_free))};
      error_free_count_q <= {error_free_count_q[DEPTH-1:1], LANE_COUNT_W'($countones(~sat_lane_i))};
      held_q <= {held_q[DEPTH-1:1], hold_sat && sat_over_i};
      started_q <= {started_q[DEPTH-1:1], 1'b1};
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_terms_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q[DEPTH] |-> (tr_count_s14 <= term_free_count_q[DEPTH]))
  else $error("a marked lane pair contributed a transition");

  a_errors_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q[DEPTH] |-> (err_count_s14 <= error_free_count_q[DEPTH]))
  else $error("a marked lane contributed to the error count");

  a_hold_over_limit :
  assert property (@(posedge clk) disable iff (!rst_n) held_q[DEPTH] |-> !ok_s14)
  else $error("the loop took a word over the saturation limit");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr jw_cdr_sat_checker #(
    .N_LANES(N_LANES)
) u_cdr_sat_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .hold_sat     (cfg_i.cdr_hold_sat),
    .sat_lane_i   (sat_lane_i),
    .sat_over_i   (sat_over_i),
    .tr_count_s14 (detector_loop_tr_count_s14),
    .err_count_s14(detector_loop_err_count_s14),
    .ok_s14       (loop_ok_s14)
);
