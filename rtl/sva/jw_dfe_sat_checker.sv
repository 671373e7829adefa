// DFE saturation mark checker

module jw_dfe_sat_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic          [N_LANES-1:0] y_sat_lane_i,
    input jw_sat_limit_t               sat_limit_i,
    input logic          [N_LANES-1:0] sat_lane_o,
    input logic                        sat_over_o
);

  localparam int DEPTH = 3;
  localparam int COUNT_W = SAT_LIMIT_W + 1;

  // Keep the marks of the last three y words and the limit of the last cycle
  logic [DEPTH:1][N_LANES-1:0] history_q;
  logic [DEPTH:1] started_q;
  jw_sat_limit_t limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      started_q <= '0;
      limit_q   <= '0;
    end else begin
      history_q <= {history_q[DEPTH-1:1], y_sat_lane_i};
      started_q <= {started_q[DEPTH-1:1], 1'b1};
      limit_q   <= sat_limit_i;
    end
  end

  // Count the marks of the S10 word
  logic [COUNT_W-1:0] marked;

  assign marked = COUNT_W'($countones(history_q[DEPTH]));

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_sat_lane_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q[DEPTH] |-> (sat_lane_o == history_q[DEPTH]))
  else $error("saturation marks changed between S7 and S10");

  a_sat_over_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q[DEPTH] |-> (sat_over_o == (marked > COUNT_W'(limit_q))))
  else $error("over-limit bit differs from the count of marked lanes");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_dfe jw_dfe_sat_checker #(
    .N_LANES(N_LANES)
) u_dfe_sat_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .y_sat_lane_i(y_sat_lane_i),
    .sat_limit_i (sat_limit_i),
    .sat_lane_o  (sat_lane_o),
    .sat_over_o  (sat_over_o)
);
