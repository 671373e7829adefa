// CDR capture checker

module jw_cdr_capture_checker
  import jw_rxdsp_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable_i,
    input logic                     acq_enable_i,
    input logic        [       4:0] ki_shift_i,
    input logic        [       4:0] clip_shift_i,
    input logic        [      23:0] freq_thr_i,
    input logic                     ok_i,
    input logic signed [FREQ_W-1:0] freq_i,
    input logic signed [CLIP_W-1:0] clip_i,
    input logic                     window_last,
    input logic                     counted,
    input logic signed [FREQ_W-1:0] freq_start_q,
    input logic signed [ CNT_W-1:0] fclip_q,
    input logic signed [ CNT_W-1:0] run_clip_q,
    input logic        [      23:0] run_words_q,
    input logic        [      23:0] words_total_q,
    input logic                     freq_ok,
    input logic                     clip_ok,
    input logic                     run_extend,
    input logic                     restore_request,
    input logic                     fd_capture_i,
    input logic                     side_take,
    input logic        [       5:0] slew_load,
    input logic                     captured_q,
    input logic                     tracking_q,
    input logic                     lock_q,
    input logic                     lock_lost_o,
    input logic                     restore_o,
    input logic                     first_capture_o,
    input logic                     slew_request_q,
    input logic        [       5:0] slew_count_q,
    input logic                     slewing_o,
    input logic                     slew_stepping_o,
    input logic                     slew_holding_o
);

  localparam int WIDE_W = 64;

  // Note a capture since the enable or the last restore request
  logic seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (!enable_i || restore_request) begin
      seen_q <= 1'b0;
    end else if (captured_q) begin
      seen_q <= 1'b1;
    end
  end

  // Follow the clamp totals and both window tests in wide arithmetic
  // The shifted terms of c_ok reach 2**62, so they are compared as unsigned 64-bit values.
  localparam logic signed [WIDE_W-1:0] CLIP_MAX = WIDE_W'(2 ** (CNT_W - 1) - 1);
  localparam logic [23:0] WORDS_MAX = '1;

  logic signed [WIDE_W-1:0] fclip_free;
  logic signed [WIDE_W-1:0] fclip_total;
  logic signed [WIDE_W-1:0] run_clip_free;
  logic signed [WIDE_W-1:0] run_clip_total;
  logic [23:0] run_words_total;
  logic [WIDE_W-1:0] clip_scaled;
  logic [WIDE_W-1:0] words_scaled;
  logic signed [WIDE_W-1:0] move;
  logic expect_freq_ok;
  logic expect_clip_ok;

  assign fclip_free = WIDE_W'(fclip_q) + WIDE_W'(clip_i);
  assign fclip_total = (fclip_free > CLIP_MAX) ? CLIP_MAX :
      (fclip_free < -CLIP_MAX) ? -CLIP_MAX : fclip_free;
  assign run_clip_free = WIDE_W'(run_clip_q) + fclip_total;
  assign run_clip_total = (run_clip_free > CLIP_MAX) ? CLIP_MAX :
      (run_clip_free < -CLIP_MAX) ? -CLIP_MAX : run_clip_free;
  assign run_words_total = (ok_i && words_total_q != WORDS_MAX) ? words_total_q + 1'b1 :
      words_total_q;
  assign clip_scaled = ((run_clip_total < 0) ? -run_clip_total : run_clip_total) << ki_shift_i;
  assign words_scaled = WIDE_W'(run_words_total) << clip_shift_i;
  assign expect_clip_ok = clip_scaled <= words_scaled;
  assign move = WIDE_W'(freq_i) - WIDE_W'(freq_start_q);
  assign expect_freq_ok = ((move < 0) ? -move : move) <= WIDE_W'(freq_thr_i);

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_fclip_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !window_last |=> WIDE_W'(fclip_q) == $past(
      fclip_total
  ))
  else $error("clamp total does not add the clamp movement with saturation");

  a_fclip_restart :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i || window_last |=> fclip_q == '0)
  else $error("clamp total does not restart with the window");

  a_freq_ok :
  assert property (@(posedge clk) disable iff (!rst_n) freq_ok == expect_freq_ok)
  else $error("frequency test differs from |freq - f_start| <= lock_freq_thr");

  a_clip_ok :
  assert property (@(posedge clk) disable iff (!rst_n) clip_ok == expect_clip_ok)
  else $error("residue test differs from (|run_clip| << ki_shift) <= (run_words << clip_shift)");

  a_run_totals_extend :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && window_last && counted && run_extend
      |=> WIDE_W'(run_clip_q) == $past(
      run_clip_total
  ) && run_words_q == $past(
      run_words_total
  ))
  else $error("lock run totals do not add the window");

  a_run_totals_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable_i || (window_last && counted && !run_extend)
      |=> run_clip_q == '0 && run_words_q == '0)
  else $error("lock run totals do not restart with the lock run");

  a_lock_needs_clip_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !lock_q && !(window_last && counted && expect_freq_ok && expect_clip_ok)
      |=> !lock_q)
  else $error("lock declared without the frequency test and the residue test");

  a_capture_from_fd :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q && !fd_capture_i |=> !captured_q)
  else $error("capture declared in the acquisition mode without the frequency detector");

  a_fd_capture_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q && fd_capture_i && !restore_o |=> captured_q)
  else $error("capture pulse of the frequency detector was not taken");

  a_restore_wins_over_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q && restore_o |=> !captured_q)
  else $error("capture taken in a cycle with a restore request");

  a_capture_without_acq :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !acq_enable_i && !captured_q && !(window_last && counted && freq_ok)
      |=> !captured_q)
  else $error("capture declared without acquisition outside a judging cycle with f_ok");

  a_first_capture :
  assert property (@(posedge clk) disable iff (!rst_n) first_capture_o == ($rose(
      captured_q
  ) && !seen_q))
  else $error("first_capture differs from a capture after the enable or a restore");

  a_dropped_capture_slews :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      enable_i
  ) && $fell(
      captured_q
  ) |-> lock_lost_o != slew_request_q)
  else $error("dropped capture without exactly one of a slew and LOCK_LOST");

  a_slew_after_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) slew_request_q |-> ($fell(
      captured_q
  ) && restore_o) || $past(
      side_take
  ))
  else $error("slew requested without a capture timeout or a side pulse");

  a_side_slews :
  assert property (@(posedge clk) disable iff (!rst_n) side_take |=> slew_request_q)
  else $error("side pulse of the frequency detector did not request a slew");

  a_side_keeps_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_take && !restore_request |=> !restore_o && !captured_q)
  else $error("side pulse restored the banks or set capture");

  a_tracking_needs_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !tracking_q ##1 tracking_q |-> captured_q)
  else $error("detector form flag set by the lock detector without capture");

  a_state_changes_on_judge :
  assert property (@(posedge clk) disable iff (!rst_n) enable_i && !window_last |=> $stable(
      lock_q
  ) && (!$fell(
      captured_q
  )))
  else $error("lock changed or capture dropped outside a judging cycle");

  a_drop_is_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && captured_q ##1 enable_i && !captured_q |-> lock_lost_o || restore_o)
  else $error("capture dropped without loss of lock or a restore request");

  a_lock_fall_is_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && lock_q ##1 enable_i && !lock_q |-> lock_lost_o)
  else $error("lock cleared without LOCK_LOST");

  a_restore_needs_acq :
  assert property (@(posedge clk) disable iff (!rst_n) restore_o |-> $past(
      enable_i && acq_enable_i && window_last
  ))
  else $error("restore requested outside a judging cycle with acquisition enabled");

  // Load the slew counter with the steps and the wait, and count it down
  a_slew_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && slew_request_q |=> slew_count_q == $past(
      slew_load
  ))
  else $error("slew counter not loaded with the steps and the wait");

  a_slew_load_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      slew_load >= 6'(1 + CDR_SLEW_WAIT) && slew_load <= 6'(15 + CDR_SLEW_WAIT))
  else $error("slew length outside 1 to 15 steps and the wait");

  a_slew_count_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && !slew_request_q && slew_count_q != '0 |=> slew_count_q == $past(
      slew_count_q
  ) - 1'b1)
  else $error("slew counter did not count down");

  a_slew_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      slewing_o == (slew_request_q || slew_count_q != '0)
      && slew_stepping_o == (slew_count_q > 6'(CDR_SLEW_WAIT))
      && slew_holding_o == (slew_count_q != '0))
  else $error("slew flags differ from the pulse and the counter");

  a_slew_zero_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |=> slew_count_q == '0)
  else $error("slew counter kept with cdr_enable clear");

  a_restore_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) restore_o |=> !restore_o)
  else $error("restore request longer than one cycle");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr_lock jw_cdr_capture_checker u_capture_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable_i       (enable_i),
    .acq_enable_i   (acq_enable_i),
    .ki_shift_i     (ki_shift_i),
    .clip_shift_i   (clip_shift_i),
    .freq_thr_i     (freq_thr_i),
    .ok_i           (ok_i),
    .freq_i         (freq_i),
    .clip_i         (clip_i),
    .window_last    (window_last),
    .counted        (counted),
    .freq_start_q   (freq_start_q),
    .fclip_q        (fclip_q),
    .run_clip_q     (run_clip_q),
    .run_words_q    (run_words_q),
    .words_total_q  (words_total_q),
    .freq_ok        (freq_ok),
    .clip_ok        (clip_ok),
    .run_extend     (run_extend),
    .restore_request(restore_request),
    .fd_capture_i   (fd_capture_i),
    .side_take      (side_take),
    .slew_load      (slew_load),
    .captured_q     (captured_q),
    .tracking_q     (tracking_q),
    .lock_q         (lock_q),
    .lock_lost_o    (lock_lost_o),
    .restore_o      (restore_o),
    .first_capture_o(first_capture_o),
    .slew_request_q (slew_request_q),
    .slew_count_q   (slew_count_q),
    .slewing_o      (slewing_o),
    .slew_stepping_o(slew_stepping_o),
    .slew_holding_o (slew_holding_o)
);
