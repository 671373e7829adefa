// FFE saturation mark checker

module jw_ffe_sat_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
    input logic [N_LANES-1:0] x_fs_i,
    input logic [N_LANES-1:0] sat_lane_o
);

  localparam int DEPTH = 5;

  // Keep the full-scale bits of the last S3 words
  logic [DEPTH:1][N_LANES-1:0] history_q;
  logic [DEPTH:1] started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      started_q <= '0;
    end else begin
      history_q <= {history_q[DEPTH-1:1], x_fs_i};
      started_q <= {started_q[DEPTH-1:1], 1'b1};
    end
  end

  // Spread the word at S7 over its neighbours
  // The y word leaving now is the S3 word of four cycles ago, between its two neighbours.
  logic [N_LANES-1:0] expected;

  always_comb begin
    logic [N_LANES-1:0] word;
    logic [N_LANES-1:0] next_word;
    logic [N_LANES-1:0] last_word;
    word      = history_q[4];
    next_word = history_q[3];
    last_word = history_q[5];
    for (int lane = 0; lane < N_LANES; lane++) begin
      expected[lane] = word[lane]
          || ((lane == 0) ? last_word[N_LANES-1] : word[(lane+N_LANES-1)%N_LANES])
          || ((lane == N_LANES - 1) ? next_word[0] : word[(lane+1)%N_LANES]);
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_sat_lane_spread :
  assert property (@(posedge clk) disable iff (!rst_n) started_q[DEPTH] |-> (sat_lane_o == expected))
  else $error("saturation marks of the y word differ from the spread full-scale bits");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_ffe jw_ffe_sat_checker #(
    .N_LANES(N_LANES)
) u_ffe_sat_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .x_fs_i    (x_fs_i),
    .sat_lane_o(sat_lane_o)
);
