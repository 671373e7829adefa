// CDR sample alignment checker

module jw_cdr_align_checker
  import jw_rxdsp_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input jw_flags_t x_flags_s3,
    input jw_flags_t d_flags_s10
);

  localparam int FILL_W = $clog2(CDR_X_DELAY + 1);

  logic [FILL_W-1:0] fill_q;

  // Count the cycles since the data-path reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (fill_q != FILL_W'(CDR_X_DELAY)) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_x_delay_meets_decisions :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_q == FILL_W'(CDR_X_DELAY) && d_flags_s10.valid |-> $past(
      x_flags_s3.valid, CDR_X_DELAY
  ))
  else $error("a valid decision word meets x of an invalid word in the CDR");

  c_valid_after_gap :
  cover property (@(posedge clk) disable iff (!rst_n) d_flags_s10.valid && !$past(
      d_flags_s10.valid
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_rxdsp jw_cdr_align_checker u_cdr_align_checker (
    .clk        (clk),
    .rst_n      (rst_dp_n),
    .x_flags_s3 (agc_ffe_flags_s3),
    .d_flags_s10(dfe_dp_flags_s10)
);
