// CDR capture checker

module jw_cdr_capture_checker
  import jw_rxdsp_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             enable_i,
    input logic [      4:0] lock_window_i,
    input logic [     23:0] capture_thr_i,
    input logic             sweep_on_i,
    input logic             window_last,
    input logic             counted,
    input logic [CNT_W-1:0] stall_total_next,
    input logic             limit_seen_next,
    input logic             captured_q
);

  localparam int WIDE_W = 64;

  // Recompute the stall test
  logic [WIDE_W-1:0] mean;
  logic stall_met;

  assign mean = WIDE_W'(stall_total_next) >> lock_window_i;
  assign stall_met = mean <= WIDE_W'(capture_thr_i);

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_capture_needs_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && sweep_on_i && !captured_q && !(window_last && counted && stall_met)
      |=> !captured_q)
  else $error("capture declared during the sweep without a stalled integrator");

  a_capture_not_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !captured_q && limit_seen_next |=> !captured_q)
  else $error("capture declared in a window that reached the frequency limit");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr_lock jw_cdr_capture_checker u_capture_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable_i        (enable_i),
    .lock_window_i   (lock_window_i),
    .capture_thr_i   (capture_thr_i),
    .sweep_on_i      (sweep_on_i),
    .window_last     (window_last),
    .counted         (counted),
    .stall_total_next(stall_total_next),
    .limit_seen_next (limit_seen_next),
    .captured_q      (captured_q)
);
