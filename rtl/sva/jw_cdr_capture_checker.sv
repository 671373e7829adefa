// CDR capture checker

module jw_cdr_capture_checker
  import jw_rxdsp_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable_i,
    input logic                     acq_enable_i,
    input logic        [       7:0] lock_count_i,
    input logic        [       4:0] ki_shift_i,
    input logic        [       4:0] clip_shift_i,
    input logic        [      23:0] freq_thr_i,
    input logic                     ok_i,
    input logic                     turn_i,
    input logic signed [PULL_W-1:0] pull_i,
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
    input logic                     down_turn_next,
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
    end else if (!enable_i) begin
      window_q    <= '0;
      turn_seen_q <= 1'b0;
    end else if (window_last) begin
      window_q    <= '0;
      turn_seen_q <= restore_request;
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
      run_q <= run_q + 1'b1;
      run_sum_q <= run_total;
      small_q   <= small_q && (window_total < SMALL) && (window_total > -SMALL)
          && (run_total < SMALL) && (run_total > -SMALL);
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

  a_capture_needs_clean_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q && !(window_last && counted && clean)
      |=> !captured_q)
  else $error("capture declared in the acquisition mode on a window with a turn");

  a_capture_follows_run_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !captured_q && run_end && small_q
      && (window_total < SMALL) && (window_total > -SMALL)
      |=> captured_q == $past(
      expect_capture
  ))
  else $error("capture does not follow the sign of the run sum");

  a_tracking_needs_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && !tracking_q ##1 tracking_q |-> captured_q)
  else $error("detector form flag set by the lock detector without capture");

  a_state_changes_on_judge :
  assert property (@(posedge clk) disable iff (!rst_n) enable_i && !window_last |=> $stable(
      captured_q
  ) && $stable(
      lock_q
  ))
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
  assert property (@(posedge clk) disable iff (!rst_n) restore_o |-> $past(
      enable_i && acq_enable_i && window_last
  ))
  else $error("restore requested outside a judging cycle with acquisition enabled");

  a_down_turn_restores :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_i && acq_enable_i && window_last && down_turn_next |=> restore_o)
  else $error("window with a turn to downward did not request a restore");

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
    .lock_count_i   (lock_count_i),
    .ki_shift_i     (ki_shift_i),
    .clip_shift_i   (clip_shift_i),
    .freq_thr_i     (freq_thr_i),
    .ok_i           (ok_i),
    .turn_i         (turn_i),
    .pull_i         (pull_i),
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
    .down_turn_next (down_turn_next),
    .captured_q     (captured_q),
    .tracking_q     (tracking_q),
    .lock_q         (lock_q),
    .lock_lost_o    (lock_lost_o),
    .restore_o      (restore_o)
);
