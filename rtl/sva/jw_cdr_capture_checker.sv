// CDR capture checker

module jw_cdr_capture_checker
  import jw_rxdsp_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    enable_i,
    input logic                    acq_enable_i,
    input logic                    ok_i,
    input logic                    at_limit_i,
    input logic                    turn_i,
    input logic signed [PULL_W-1:0] pull_i,
    input logic                    window_last,
    input logic                    counted,
    input logic                    captured_q,
    input logic                    tracking_q,
    input logic                    lock_q,
    input logic                    lock_lost_o,
    input logic                    restore_o
);

  localparam int WIDE_W = 64;

  // Sum the pull of the window without saturation
  logic signed [WIDE_W-1:0] pull_total_q;
  logic signed [WIDE_W-1:0] pull_total;
  logic limit_seen_q;
  logic turn_seen_q;
  logic window_clean;

  assign pull_total = pull_total_q + (ok_i ? WIDE_W'(pull_i) : '0);
  assign window_clean = !(limit_seen_q || at_limit_i) && !(turn_seen_q || turn_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_total_q <= '0;
      limit_seen_q <= 1'b0;
      turn_seen_q  <= 1'b0;
    end else if (!enable_i || window_last) begin
      pull_total_q <= '0;
      limit_seen_q <= 1'b0;
      turn_seen_q  <= 1'b0;
    end else begin
      pull_total_q <= pull_total;
      limit_seen_q <= limit_seen_q || at_limit_i;
      turn_seen_q  <= turn_seen_q || turn_i;
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_capture_needs_pull :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q
      && !(window_last && counted && window_clean && pull_total >= 0) |=> !captured_q)
  else $error("capture declared in the acquisition mode without the pull against the sweep");

  a_tracking_needs_capture :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_q |-> captured_q)
  else $error("detector form flag set without capture");

  a_form_changes_on_judge :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !window_last |=> $stable(tracking_q) && $stable(captured_q) && $stable(lock_q))
  else $error("capture, form or lock changed outside a judging cycle");

  a_drop_is_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && captured_q ##1 enable_i && !captured_q |-> lock_lost_o || restore_o)
  else $error("capture dropped without loss of lock or a restore request");

  a_lock_fall_is_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && lock_q ##1 enable_i && !lock_q |-> lock_lost_o)
  else $error("lock cleared without LOCK_LOST");

  a_restore_needs_acq :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_o |-> $past(enable_i && acq_enable_i && window_last))
  else $error("restore requested outside a judging cycle with acquisition enabled");

  a_restore_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) restore_o |=> !restore_o)
  else $error("restore request longer than one cycle");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr_lock jw_cdr_capture_checker u_capture_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable_i    (enable_i),
    .acq_enable_i(acq_enable_i),
    .ok_i        (ok_i),
    .at_limit_i  (at_limit_i),
    .turn_i      (turn_i),
    .pull_i      (pull_i),
    .window_last (window_last),
    .counted     (counted),
    .captured_q  (captured_q),
    .tracking_q  (tracking_q),
    .lock_q      (lock_q),
    .lock_lost_o (lock_lost_o),
    .restore_o   (restore_o)
);
