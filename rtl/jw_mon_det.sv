// DFE against MLSE disagreement counter

module jw_mon_det
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                clk,
    input  logic                rst_n,
    input  jw_d_t [N_LANES-1:0] dfe_d_s10_i,
    input  jw_d_t [N_LANES-1:0] det_d_i,
    input  logic                det_valid_i,
    input  logic                clear_i,
    output logic  [  CNT_W-1:0] count_o
);

  localparam int LANE_CNT_W = $clog2(N_LANES + 1);

  // Delay the DFE decisions to the MLSE output
  // The delay line has no reset, because a word only counts when the MLSE flags it valid,
  // and that needs MLSE_LAT clean cycles after reset.
  jw_d_t [MLSE_LAT-1:0][N_LANES-1:0] delay_q;

  always_ff @(posedge clk) begin
    delay_q <= {delay_q[MLSE_LAT-2:0], dfe_d_s10_i};
  end

  // Compare lane by lane
  logic [N_LANES-1:0] differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= '0;
    end else begin
      for (int i = 0; i < N_LANES; i++) begin
        differ_q[i] <= det_valid_i && (det_d_i[i] != delay_q[MLSE_LAT-1][i]);
      end
    end
  end

  // Count the differing lanes of the word
  logic [N_LANES-1:0][LANE_CNT_W-1:0] differ_rows;
  logic [LANE_CNT_W-1:0] differ_sum;
  logic [LANE_CNT_W-1:0] differ_carry;
  logic [LANE_CNT_W-1:0] differ_count_q;

  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      differ_rows[i] = LANE_CNT_W'(differ_q[i]);
    end
  end

  jw_csa_tree #(
      .N_ROWS(N_LANES),
      .WIDTH (LANE_CNT_W)
  ) u_differ_tree (
      .rows_i (differ_rows),
      .sum_o  (differ_sum),
      .carry_o(differ_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_count_q <= '0;
    end else begin
      differ_count_q <= differ_sum + differ_carry;
    end
  end

  // Accumulate, saturating
  logic [CNT_W:0] count_sum;

  assign count_sum = {1'b0, count_o} + (CNT_W + 1)'(differ_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_o <= '0;
    end else if (clear_i) begin
      count_o <= '0;
    end else if (differ_count_q != '0) begin
      count_o <= count_sum[CNT_W] ? '1 : count_sum[CNT_W-1:0];
    end
  end

endmodule
