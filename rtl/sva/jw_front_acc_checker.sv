// Correction accumulator checker

module jw_front_acc_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int VALUE_W      = OFFSET_W,
    parameter bit SIGNED_VALUE = 1'b1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [VALUE_W+EST_FRAC_W-1:0] acc_q,
    input logic [           VALUE_W-1:0] value_q
);

  localparam int ACC_W = VALUE_W + EST_FRAC_W;

  // Round half away from zero, written as the specification states it
  logic signed [ACC_W+1:0] acc_signed;
  logic signed [ACC_W+1:0] rounded;

  assign acc_signed = SIGNED_VALUE ? (ACC_W + 2)'($signed(acc_q)) : (ACC_W + 2)'({1'b0, acc_q});
  assign rounded = (acc_signed + (ACC_W + 2)'(2 ** (EST_FRAC_W - 1)) - (acc_signed < 0 ? 1 : 0))
      >>> EST_FRAC_W;

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_rounded_value :
  assert property (@(posedge clk) disable iff (!rst_n) value_q == VALUE_W'(rounded))
  else $error("lane value is not the rounded accumulator");

  a_whole_range :
  assert property (@(posedge clk) disable iff (!rst_n) acc_q[EST_FRAC_W-1:0] == '0 || (
      SIGNED_VALUE ? (acc_signed < ((ACC_W + 2)'(2 ** (VALUE_W - 1) - 1) <<< EST_FRAC_W)
      && acc_signed > -((ACC_W + 2)'(2 ** (VALUE_W - 1)) <<< EST_FRAC_W))
      : (acc_signed < ((ACC_W + 2)'(2 ** VALUE_W - 1) <<< EST_FRAC_W))))
  else $error("accumulator left the range of whole values");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_front_acc jw_front_acc_checker #(
    .VALUE_W     (VALUE_W),
    .SIGNED_VALUE(SIGNED_VALUE)
) u_front_acc_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .acc_q  (acc_q),
    .value_q(value_q)
);
