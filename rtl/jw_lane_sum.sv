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
  localparam int WORD_LEVELS = (N_GROUPS > 1) ? $clog2(N_GROUPS) : 1;
  localparam int WORD_LEAVES = 2 ** WORD_LEVELS;

  // Add each group of lanes in a balanced tree
  logic [N_GROUPS-1:0][GROUP_W-1:0] group_sum;

  always_comb begin
    logic signed [GROUP_W-1:0] node[2*LANE_GROUP];
    for (int group = 0; group < N_GROUPS; group++) begin
      node[0] = '0;
      for (int lane = 0; lane < LANE_GROUP; lane++) begin
        node[LANE_GROUP+lane] = GROUP_W'($signed(values_i[group*LANE_GROUP+lane]));
      end
      for (int k = LANE_GROUP - 1; k >= 1; k--) begin
        node[k] = node[2*k] + node[2*k+1];
      end
      group_sum[group] = node[1];
    end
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

  // Add the groups, padding the tree with zeros
  logic signed [SUM_W-1:0] word_sum;

  always_comb begin
    logic signed [SUM_W-1:0] node[2*WORD_LEAVES];
    node[0] = '0;
    for (int group = 0; group < WORD_LEAVES; group++) begin
      node[WORD_LEAVES+group] = '0;
    end
    for (int group = 0; group < N_GROUPS; group++) begin
      node[WORD_LEAVES+group] = SUM_W'($signed(group_sum_q[group]));
    end
    for (int k = WORD_LEAVES - 1; k >= 1; k--) begin
      node[k] = node[2*k] + node[2*k+1];
    end
    word_sum = node[1];
  end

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
