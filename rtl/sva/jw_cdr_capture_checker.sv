// CDR capture checker

module jw_cdr_capture_checker
  import jw_rxdsp_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable_i,
    input logic                     acq_enable_i,
    input logic        [       7:0] lock_count_i,
    input logic                     ok_i,
    input logic                     turn_i,
    input logic signed [PULL_W-1:0] pull_i,
    input logic                     window_last,
    input logic                     counted,
    input logic                     captured_q,
    input logic                     tracking_q,
    input logic                     lock_q,
    input logic                     lock_lost_o,
    input logic                     restore_o
);

  localparam int WIDE_W = 64;
  localparam int RUN_W = 9;
  localparam logic signed [WIDE_W-1:0] SMALL = WIDE_W'(2 ** 30);

  // Follow the capture run with a wide sum of its own
  // The run sum of the design saturates, so the sign is compared only while every total of
  // the run stays small.
  logic signed [WIDE_W-1:0] window_q;
  logic signed [WIDE_W-1:0] window_total;
  logic signed [WIDE_W-1:0] run_sum_q;
  logic signed [WIDE_W-1:0] run_total;
  logic [RUN_W-1:0] run_q;
  logic turn_seen_q;
  logic small_q;
  logic clean;
  logic run_step;
  logic run_end;
  logic expect_capture;

  assign window_total = window_q + (ok_i ? WIDE_W'(pull_i) : '0);
  assign run_total = run_sum_q + window_total;
  assign clean = !(turn_seen_q || turn_i);
  assign run_step = window_last && counted && !captured_q && clean;
  assign run_end = run_step && (int'(run_q) + 1 >= int'(lock_count_i));
  assign expect_capture = run_end && run_total > 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q    <= '0;
      turn_seen_q <= 1'b0;
    end else if (!enable_i || window_last) begin
      window_q    <= '0;
      turn_seen_q <= 1'b0;
    end else begin
      window_q    <= window_total;
      turn_seen_q <= turn_seen_q || turn_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q     <= '0;
      run_sum_q <= '0;
      small_q   <= 1'b1;
    end else if (!enable_i || !acq_enable_i || captured_q
                 || (window_last && counted && (!clean || run_end))) begin
      run_q     <= '0;
      run_sum_q <= '0;
      small_q   <= 1'b1;
    end else if (run_step) begin
      run_q     <= run_q + 1'b1;
      run_sum_q <= run_total;
      small_q   <= small_q && (window_total < SMALL) && (window_total > -SMALL)
          && (run_total < SMALL) && (run_total > -SMALL);
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_capture_needs_clean_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q && !(window_last && counted && clean)
      |=> !captured_q)
  else $error("capture declared in the acquisition mode on a window with a turn");

  a_capture_follows_run_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q && run_end && small_q
      && (window_total < SMALL) && (window_total > -SMALL)
      |=> captured_q == $past(expect_capture))
  else $error("capture does not follow the sign of the run sum");

  a_tracking_needs_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !tracking_q ##1 tracking_q |-> captured_q)
  else $error("detector form flag set by the lock detector without capture");

  a_state_changes_on_judge :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !window_last |=> $stable(captured_q) && $stable(lock_q))
  else $error("capture or lock changed outside a judging cycle");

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
    .lock_count_i(lock_count_i),
    .ok_i        (ok_i),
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
