// CDR capture checker

module jw_cdr_capture_checker
  import jw_rxdsp_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enable_i,
    input logic        [      4:0] lock_window_i,
    input logic        [     23:0] capture_thr_i,
    input logic                    sweep_on_i,
    input logic                    sweep_down_i,
    input logic                    window_last,
    input logic                    counted,
    input logic signed [CNT_W+2:0] pd_signed_next,
    input logic                    captured_q
);

  localparam int WIDE_W = 64;

  // Recompute the pull against the sweep
  logic signed [WIDE_W-1:0] pull;
  logic signed [WIDE_W-1:0] bound;
  logic pull_met;

  assign pull = sweep_down_i ? WIDE_W'(pd_signed_next) : -WIDE_W'(pd_signed_next);
  assign bound = WIDE_W'(capture_thr_i) << lock_window_i;
  assign pull_met = pull >= bound;

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_capture_needs_pull :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && sweep_on_i && !captured_q && !(window_last && counted && pull_met) |=> !captured_q)
  else $error("capture declared during the sweep without the pull against it");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr_lock jw_cdr_capture_checker u_capture_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable_i      (enable_i),
    .lock_window_i (lock_window_i),
    .capture_thr_i (capture_thr_i),
    .sweep_on_i    (sweep_on_i),
    .sweep_down_i  (sweep_down_i),
    .window_last   (window_last),
    .counted       (counted),
    .pd_signed_next(pd_signed_next),
    .captured_q    (captured_q)
);
