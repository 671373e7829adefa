// ADC front full-scale checker

module jw_front_sat_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                    clk,
    input logic                    rst_n,
    input jw_adc_t   [N_LANES-1:0] adc_data_s1,
    input logic      [N_LANES-1:0] xc_fs_o,
    input jw_flags_t               xc_flags_o
);

  localparam jw_adc_t ADC_MIN = jw_adc_t'(-(2 ** (ADC_W - 1)));
  localparam jw_adc_t ADC_MAX = jw_adc_t'(2 ** (ADC_W - 1) - 1);

  // Recompute the full-scale bits of the S1 word
  logic [N_LANES-1:0] full_scale;
  logic [N_LANES-1:0] full_scale_q;
  logic started_q;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      full_scale[lane] = (adc_data_s1[lane] == ADC_MIN) || (adc_data_s1[lane] == ADC_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_scale_q <= '0;
      started_q    <= 1'b0;
    end else begin
      full_scale_q <= full_scale;
      started_q    <= 1'b1;
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  a_fs_bits :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> (xc_fs_o == full_scale_q))
  else $error("full-scale bits differ from the S1 samples");

  a_sat_is_any_fs :
  assert property (@(posedge clk) disable iff (!rst_n) xc_flags_o.sat == (|xc_fs_o))
  else $error("sat flag differs from the OR of the full-scale bits");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_adc_front jw_front_sat_checker #(
    .N_LANES(N_LANES)
) u_front_sat_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc_data_s1(adc_data_s1),
    .xc_fs_o    (xc_fs_o),
    .xc_flags_o (xc_flags_o)
);
