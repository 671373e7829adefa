// Monitor per-level histograms

module jw_mon_hist
  import jw_rxdsp_pkg::*;
#(
    parameter  int N_LANES  = N_LANES_DEFAULT,
    localparam int N_GROUPS = N_LANES / LANE_GROUP
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic [      N_GROUPS-1:0][MON_HIST_SEL_W-1:0] bin_s11_i,
    input  logic                                          clear_i,
    input  logic                                          accumulate_i,
    input  logic [MON_HIST_SEL_W-1:0]                     sel_i,
    output logic [     MON_BIN_W-1:0]                     data_o
);

  localparam int N_BINS = N_LEVELS * MON_BINS;
  localparam int COUNT_W = $clog2(N_GROUPS + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MON_BIN_W-1:0] bin_t;

  // Count the histogram lanes of each bin, S12
  count_t [N_BINS-1:0] count;
  count_t [N_BINS-1:0] count_q;

  always_comb begin
    for (int b = 0; b < N_BINS; b++) begin
      count[b] = '0;
      for (int g = 0; g < N_GROUPS; g++) begin
        count[b] = count[b] + count_t'(bin_s11_i[g] == MON_HIST_SEL_W'(b));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count;
    end
  end

  // Add the counts, saturating
  bin_t [N_BINS-1:0] bin_q;

  for (genvar b = 0; b < N_BINS; b++) begin : g_bin
    logic [MON_BIN_W:0] bin_sum;

    assign bin_sum = {1'b0, bin_q[b]} + (MON_BIN_W + 1)'(count_q[b]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bin_q[b] <= '0;
      end else if (clear_i) begin
        bin_q[b] <= '0;
      end else if (accumulate_i) begin
        bin_q[b] <= bin_sum[MON_BIN_W] ? '1 : bin_sum[MON_BIN_W-1:0];
      end
    end
  end

  // Keep the selected bin ready for a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_o <= '0;
    end else begin
      data_o <= bin_q[sel_i];
    end
  end

endmodule
