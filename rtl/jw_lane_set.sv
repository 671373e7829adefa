// Adaptation lane set

module jw_lane_set
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [LANE_FIELD_W-1:0] first_i,
    input  logic [LANE_FIELD_W-1:0] stride_i,
    output logic [     N_LANES-1:0] mask_o
);

  logic [LANE_FIELD_W-1:0] stride;
  logic [N_LANES-1:1] stride_is;
  logic [N_LANES-1:0] multiple;
  logic [N_LANES-1:0] mask;

  // Decode the stride, zero acting as one
  assign stride = (stride_i == '0) ? LANE_FIELD_W'(1) : stride_i;

  for (genvar v = 1; v < N_LANES; v++) begin : g_stride
    assign stride_is[v] = stride == LANE_FIELD_W'(v);
  end

  // Mark the offsets that are multiples of the stride
  // The divisors of each offset are constants, so the test is an OR of stride decodes.
  assign multiple[0] = 1'b1;

  for (genvar d = 1; d < N_LANES; d++) begin : g_offset
    logic [d:1] divisor_hit;

    for (genvar v = 1; v <= d; v++) begin : g_divisor
      if (d % v == 0) begin : g_hit
        assign divisor_hit[v] = stride_is[v];
      end else begin : g_miss
        assign divisor_hit[v] = 1'b0;
      end
    end

    assign multiple[d] = |divisor_hit;
  end

  // Move the pattern up to the first lane
  assign mask = multiple << first_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_o <= '0;
    else mask_o <= mask;
  end

endmodule
