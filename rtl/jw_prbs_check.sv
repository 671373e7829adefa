// PRBS checker

module jw_prbs_check
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES   = N_LANES_DEFAULT,
    parameter int ORDER     = 31,
    parameter int TAP       = 28,
    parameter int LOS_THR_W = 9
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [2*N_LANES-1:0] bits_i,
    input  logic                 valid_i,
    input  logic                 enable_i,
    input  logic [LOS_THR_W-1:0] los_thr_i,
    input  logic                 clear_err_i,
    input  logic                 clear_los_i,
    output logic                 sync_o,
    output logic                 sync_lost_o,
    output logic [    CNT_W-1:0] err_count_o,
    output logic [    CNT_W-1:0] los_count_o
);

  localparam int WIDTH = 2 * N_LANES;
  localparam int GROUP_BITS = 2 * LANE_GROUP;
  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int GROUP_COUNT_W = $clog2(GROUP_BITS + 1);
  localparam int WORD_COUNT_W = $clog2(WIDTH + 1);

  // Predict every bit from the received ones
  logic [ORDER-1:0] history;
  logic [ORDER+WIDTH-1:0] check_sequence;
  logic [WIDTH-1:0] mismatch;

  assign check_sequence = {bits_i, history};

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      mismatch[k] = check_sequence[ORDER+k] ^ check_sequence[ORDER+k-TAP] ^ check_sequence[k];
    end
  end

  // Keep the last bits of every valid word
  // A word is checked only when the word before it was valid with the checker enabled, so the
  // first word after a gap, a reset or a disabled checker only loads the history.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else begin
      armed <= valid_i & enable_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      history <= check_sequence[WIDTH+:ORDER];
    end
  end

  // Count mismatches per group
  logic [ N_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [ N_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_det2;
  logic                                    check_det2;
  logic [LOS_THR_W-1:0]                    los_thr_det2;

  always_comb begin
    for (int group = 0; group < N_GROUPS; group++) begin
      group_count[group] = '0;
      for (int bit_index = 0; bit_index < GROUP_BITS; bit_index++) begin
        group_count[group] += GROUP_COUNT_W'(mismatch[group*GROUP_BITS+bit_index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    group_count_det2 <= group_count;
    los_thr_det2     <= los_thr_i;
  end

  // Add the groups
  logic [WORD_COUNT_W-1:0] word_errors;
  logic [WORD_COUNT_W-1:0] word_errors_det3;
  logic                    check_det3;
  logic [   LOS_THR_W-1:0] los_thr_det3;

  always_comb begin
    word_errors = '0;
    for (int group = 0; group < N_GROUPS; group++) begin
      word_errors += WORD_COUNT_W'(group_count_det2[group]);
    end
  end

  always_ff @(posedge clk) begin
    word_errors_det3 <= word_errors;
    los_thr_det3     <= los_thr_det2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_det2 <= 1'b0;
      check_det3 <= 1'b0;
    end else begin
      check_det2 <= valid_i & enable_i & armed;
      check_det3 <= check_det2;
    end
  end

  // Judge the word
  logic word_lost;
  logic word_clean;

  assign word_lost  = check_det3 && (32'(word_errors_det3) > 32'(los_thr_det3));
  assign word_clean = check_det3 && (word_errors_det3 == '0);

  // Flag the loss in the cycle the sync bit drops, so that PRBS_LOS is set with the counter
  assign sync_lost_o = word_lost && sync_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_o <= 1'b0;
    end else begin
      if (word_lost) begin
        sync_o <= 1'b0;
      end else if (word_clean) begin
        sync_o <= 1'b1;
      end
    end
  end

  // Count errors and losses, a clear wins
  logic [CNT_W:0] err_sum;
  logic [CNT_W:0] los_sum;

  assign err_sum = {1'b0, err_count_o} + (CNT_W + 1)'(word_errors_det3);
  assign los_sum = {1'b0, los_count_o} + (CNT_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count_o <= '0;
    end else if (clear_err_i) begin
      err_count_o <= '0;
    end else if (check_det3) begin
      err_count_o <= err_sum[CNT_W] ? '1 : err_sum[CNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_count_o <= '0;
    end else if (clear_los_i) begin
      los_count_o <= '0;
    end else if (word_lost && sync_o) begin
      los_count_o <= los_sum[CNT_W] ? '1 : los_sum[CNT_W-1:0];
    end
  end

endmodule
