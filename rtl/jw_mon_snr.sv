// Monitor SNR estimate

module jw_mon_snr
  import jw_rxdsp_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [MON_ACC_W-1:0] signal_i,
    input  logic        [MON_ACC_W-1:0] noise_i,
    output logic signed [MON_SNR_W-1:0] snr_o
);

  localparam int POS_W = $clog2(MON_ACC_W);
  localparam int INDEX_W = 6;
  localparam int FRAC_W = 8;
  localparam int LOG_W = POS_W + FRAC_W;
  localparam int DIFF_W = LOG_W + 1;
  localparam int SCALE_W = 11;
  localparam int PRODUCT_W = DIFF_W + SCALE_W + 1;
  localparam int ROUND_SHIFT = 12;

  // 10 log10(2) / 16 in units of 2^-12, so the result is in 1/16 dB
  localparam logic signed [SCALE_W-1:0] DB_SCALE = SCALE_W'(771);

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Find the leading one
  function automatic pos_t leading_one(input logic [MON_ACC_W-1:0] value);
    pos_t position;
    position = '0;
    for (int b = 0; b < MON_ACC_W; b++) begin
      if (value[b]) position = pos_t'(b);
    end
    return position;
  endfunction

  // Take the six bits below the leading one
  function automatic index_t mantissa(input logic [MON_ACC_W-1:0] value, input pos_t position);
    // Only the bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MON_ACC_W+INDEX_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    scaled = {value, {INDEX_W{1'b0}}} >> position;
    return scaled[INDEX_W-1:0];
  endfunction

  // Locate the leading ones
  logic [1:0][MON_ACC_W-1:0] value_q;
  pos_t [1:0] position_q;
  logic [1:0] zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value_q    <= '0;
      position_q <= '0;
      zero_q     <= 2'b11;
    end else begin
      value_q    <= {noise_i, signal_i};
      position_q <= {leading_one(noise_i), leading_one(signal_i)};
      zero_q     <= {noise_i == '0, signal_i == '0};
    end
  end

  // Index the table
  index_t [1:0] index_q;
  pos_t   [1:0] position_s2_q;
  logic   [1:0] zero_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q       <= '0;
      position_s2_q <= '0;
      zero_s2_q     <= 2'b11;
    end else begin
      for (int k = 0; k < 2; k++) begin
        index_q[k] <= mantissa(value_q[k], position_q[k]);
      end
      position_s2_q <= position_q;
      zero_s2_q     <= zero_q;
    end
  end

  // Subtract the logarithms
  logic  [1:0][FRAC_W-1:0] fraction;
  logic  [1:0][ LOG_W-1:0] log_value;
  diff_t                   diff_q;

  for (genvar k = 0; k < 2; k++) begin : g_log
    jw_mon_log_table u_table (
        .index_i   (index_q[k]),
        .fraction_o(fraction[k])
    );

    assign log_value[k] = zero_s2_q[k] ? '0 : {position_s2_q[k], fraction[k]};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_q <= '0;
    end else begin
      diff_q <= diff_t'({1'b0, log_value[0]}) - diff_t'({1'b0, log_value[1]});
    end
  end

  // Scale to 1/16 dB with rounding
  product_t product;

  assign product = product_t'(diff_q) * product_t'(DB_SCALE) + product_t'(2 ** (ROUND_SHIFT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snr_o <= '0;
    end else begin
      snr_o <= MON_SNR_W'(product >>> ROUND_SHIFT);
    end
  end

endmodule
