// FFE sub-filter products and reduction

module jw_ffe_subfilter
  import jw_rxdsp_pkg::*;
  import jw_ffe_pkg::*;
#(
    parameter type MULTIPLES_T = jw_multiples_t,
    parameter int  BIAS        = 0
) (
    input  MULTIPLES_T     [   N_HALF-1:0] multiples_i,
    input  jw_tap_digits_t [   N_HALF-1:0] digits_i,
    output logic           [FFE_SUM_W-1:0] sum_o,
    output logic           [FFE_SUM_W-1:0] carry_o
);

  localparam int ROW_WIDTH = $bits(MULTIPLES_T) / 4;
  localparam int N_ROWS = N_HALF * BOOTH_DIGITS + 1;

  // Sum the sign offsets of every row once
  // Each row enters with its sign bit inverted, which adds 2^(ROW_WIDTH-1) at the row's weight.
  // The constant row takes those offsets back out and adds BIAS.
  function automatic logic [FFE_SUM_W-1:0] row_bias();
    logic [FFE_SUM_W-1:0] bias;
    bias = FFE_SUM_W'(BIAS);
    for (int j = 0; j < BOOTH_DIGITS; j++) begin
      bias = bias - FFE_SUM_W'(N_HALF * (2 ** (ROW_WIDTH - 1 + 2 * j)));
    end
    return bias;
  endfunction

  logic [N_ROWS-1:0][FFE_SUM_W-1:0] rows;

  // Select the partial products, ordered by digit weight
  for (genvar j = 0; j < BOOTH_DIGITS; j++) begin : g_digit
    for (genvar k = 0; k < N_HALF; k++) begin : g_tap
      jw_booth_t digit;
      logic [ROW_WIDTH-1:0] product;

      assign digit = digits_i[k][j];
      assign product = ({ROW_WIDTH{digit.plus_one}} & multiples_i[k].plus_one)
          | ({ROW_WIDTH{digit.plus_two}} & multiples_i[k].plus_two)
          | ({ROW_WIDTH{digit.minus_one}} & multiples_i[k].minus_one)
          | ({ROW_WIDTH{digit.minus_two}} & multiples_i[k].minus_two);
      assign rows[j*N_HALF+k] = FFE_SUM_W'({~product[ROW_WIDTH-1], product[ROW_WIDTH-2:0]})
          << (2 * j);
    end
  end

  assign rows[N_ROWS-1] = row_bias();

  // Reduce to one carry-save pair
  jw_csa_tree #(
      .N_ROWS(N_ROWS),
      .WIDTH (FFE_SUM_W)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (sum_o),
      .carry_o(carry_o)
  );

endmodule
