// FFE sub-filter layout wrapper

module jw_ffe_subfilter_wrap
  import jw_rxdsp_pkg::*;
  import jw_ffe_pkg::*;
#(
    // Window samples that the three sub-filters of output pair 0 reach
    localparam int SPAN = N_TAPS + 1
) (
    input  logic                     clk,
    input  jw_x_t    [     SPAN-1:0] x_i,
    input  jw_taps_t                 taps_i,
    output logic     [FFE_SUM_W-1:0] odd_sum_o,
    output logic     [FFE_SUM_W-1:0] odd_carry_o,
    output logic     [FFE_SUM_W-1:0] even_sum_o,
    output logic     [FFE_SUM_W-1:0] even_carry_o,
    output logic     [FFE_SUM_W-1:0] cross_sum_o,
    output logic     [FFE_SUM_W-1:0] cross_carry_o
);

  localparam int ROUND = 2 ** (FFE_SHIFT - 1);

  jw_x_t [SPAN-1:0] x_s5;
  jw_tap_digits_t [N_HALF-1:0] even_digits_s5;
  jw_tap_digits_t [N_HALF-1:0] odd_digits_s5;
  jw_tap_digits_t [N_HALF-1:0] pair_digits_s5;

  // Register the samples and the recoded taps as the S5 flops of the unit
  always_ff @(posedge clk) begin
    x_s5 <= x_i;
    for (int k = 0; k < N_HALF; k++) begin
      even_digits_s5[k] <= jw_booth_recode(jw_pair_tap_t'(taps_i[2*k]));
      odd_digits_s5[k] <= jw_booth_recode(jw_pair_tap_t'(taps_i[2*k+1]));
      pair_digits_s5[k] <= jw_booth_recode(
          jw_pair_tap_t'(taps_i[2*k]) + jw_pair_tap_t'(taps_i[2*k+1])
      );
    end
  end

  // Form the sample and pair-sum multiples
  jw_multiples_t [N_HALF-1:0] odd_multiples;
  jw_multiples_t [N_HALF-1:0] even_multiples;
  jw_pair_multiples_t [N_HALF-1:0] pair_multiples;

  for (genvar k = 0; k < N_HALF; k++) begin : g_tap
    jw_pair_t pair_sum;

    assign pair_sum = jw_pair_t'(x_s5[2*k+1]) + jw_pair_t'(x_s5[2*k+2]);
    assign odd_multiples[k] = jw_sample_multiples(x_s5[22-2*k]);
    assign even_multiples[k] = jw_sample_multiples(x_s5[23-2*k]);
    assign pair_multiples[k] = jw_pair_multiples(pair_sum);
  end

  // Filter with one sub-filter of each kind
  logic [FFE_SUM_W-1:0] odd_sum;
  logic [FFE_SUM_W-1:0] odd_carry;
  logic [FFE_SUM_W-1:0] even_sum;
  logic [FFE_SUM_W-1:0] even_carry;
  logic [FFE_SUM_W-1:0] cross_sum;
  logic [FFE_SUM_W-1:0] cross_carry;

  jw_ffe_subfilter #(
      .MULTIPLES_T(jw_multiples_t),
      .BIAS       (0)
  ) u_odd (
      .multiples_i(odd_multiples),
      .digits_i   (odd_digits_s5),
      .sum_o      (odd_sum),
      .carry_o    (odd_carry)
  );

  jw_ffe_subfilter #(
      .MULTIPLES_T(jw_multiples_t),
      .BIAS       (ROUND)
  ) u_even (
      .multiples_i(even_multiples),
      .digits_i   (even_digits_s5),
      .sum_o      (even_sum),
      .carry_o    (even_carry)
  );

  jw_ffe_subfilter #(
      .MULTIPLES_T(jw_pair_multiples_t),
      .BIAS       (2 * ROUND + 4)
  ) u_cross (
      .multiples_i(pair_multiples),
      .digits_i   (pair_digits_s5),
      .sum_o      (cross_sum),
      .carry_o    (cross_carry)
  );

  // Register the carry-save pairs as the S6 flops of the unit
  always_ff @(posedge clk) begin
    odd_sum_o     <= odd_sum;
    odd_carry_o   <= odd_carry;
    even_sum_o    <= even_sum;
    even_carry_o  <= even_carry;
    cross_sum_o   <= cross_sum;
    cross_carry_o <= cross_carry;
  end

endmodule
