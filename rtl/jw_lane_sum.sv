// Pipelined lane sum

module jw_lane_sum
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter int VALUE_W = 8,
    parameter int SUM_W   = VALUE_W + $clog2(N_LANES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   valid_i,
    input  logic        [N_LANES-1:0][VALUE_W-1:0] values_i,
    output logic                                   valid_o,
    output logic signed [  SUM_W-1:0]              sum_o
);

  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int GROUP_W = VALUE_W + $clog2(LANE_GROUP);

  // Add each group of lanes in a balanced tree
  logic [N_GROUPS-1:0][GROUP_W-1:0] group_sum;

  for (genvar group = 0; group < N_GROUPS; group++) begin : g_group
    jw_add_tree #(
        .N_INPUTS(LANE_GROUP),
        .VALUE_W (VALUE_W),
        .SUM_W   (GROUP_W),
        .SIGNED  (1'b1)
    ) u_group_tree (
        .values_i(values_i[group*LANE_GROUP+:LANE_GROUP]),
        .sum_o   (group_sum[group])
    );
  end

  // Register the group sums of valid words
  logic [N_GROUPS-1:0][GROUP_W-1:0] group_sum_q;
  logic                             group_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_sum_q <= '0;
    end else if (valid_i) begin
      group_sum_q <= group_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= valid_i;
    end
  end

  // Add the groups
  logic signed [SUM_W-1:0] word_sum;

  jw_add_tree #(
      .N_INPUTS(N_GROUPS),
      .VALUE_W (GROUP_W),
      .SUM_W   (SUM_W),
      .SIGNED  (1'b1)
  ) u_word_tree (
      .values_i(group_sum_q),
      .sum_o   (word_sum)
  );

  // Register the word sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_o <= '0;
    end else if (group_valid_q) begin
      sum_o <= word_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= group_valid_q;
    end
  end

endmodule
