// CDR capture and lock detector

module jw_cdr_lock
  import jw_rxdsp_pkg::*;
#(
    parameter int LANE_COUNT_W = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable_i,
    input  logic                           acq_enable_i,
    input  logic        [             4:0] lock_window_i,
    input  logic        [             7:0] lock_count_i,
    input  logic        [             7:0] loss_count_i,
    input  logic        [             7:0] form_count_i,
    input  logic        [             7:0] capture_timeout_i,
    input  logic        [             7:0] relock_timeout_i,
    input  logic        [            15:0] min_words_i,
    input  logic        [             4:0] ki_shift_i,
    input  logic        [             4:0] clip_shift_i,
    input  logic        [            23:0] freq_thr_i,
    input  logic        [            23:0] e_max_i,
    input  logic        [   FD_SLEW_W-1:0] slew_cycles_i,
    input  logic                           ok_i,
    input  logic        [LANE_COUNT_W-1:0] err_count_i,
    input  logic signed [      FREQ_W-1:0] freq_i,
    input  logic signed [      CLIP_W-1:0] clip_i,
    input  logic                           fd_capture_i,
    input  logic                           fd_side_i,
    output logic                           captured_o,
    output logic                           tracking_o,
    output logic                           lock_o,
    output logic                           lock_lost_o,
    output logic                           restore_o,
    output logic                           first_capture_o,
    output logic                           slewing_o,
    output logic                           slew_stepping_o,
    output logic                           slew_holding_o
);

  localparam int RUN_W = 8;
  localparam int WORDS_W = 24;
  localparam int TEST_W = CNT_W + 3;
  localparam int CLIP_TOTAL_W = CNT_W;
  localparam int SUM_W = CLIP_TOTAL_W + 2;
  localparam int MOVE_W = FREQ_W + 3;
  localparam int CHECK_W = SUM_W + 1;
  localparam int SCALE_W = WORDS_W + 32;
  localparam int SLEW_W = $clog2(2 ** FD_SLEW_W + CDR_SLEW_WAIT);

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [WORDS_W-1:0] words_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic signed [TEST_W-1:0] test_t;
  typedef logic signed [CLIP_TOTAL_W-1:0] clip_total_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [MOVE_W-1:0] move_t;
  typedef logic signed [CHECK_W-1:0] check_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [CLIP_TOTAL_W-1:0] bound_t;
  typedef logic [SLEW_W-1:0] slew_t;

  // The clamp totals saturate symmetrically, so that their magnitude always fits.
  localparam sum_t CLIP_MAX = sum_t'(2 ** (CLIP_TOTAL_W - 1) - 1);
  localparam sum_t CLIP_MIN = -CLIP_MAX;

  function automatic clip_total_t saturate(input sum_t value, input sum_t low, input sum_t high);
    clip_total_t result;
    result = clip_total_t'(value);
    if (value > high) begin
      result = clip_total_t'(high);
    end
    if (value < low) begin
      result = clip_total_t'(low);
    end
    return result;
  endfunction

  count_t window_count_q;
  words_t words_q;
  count_t err_total_q;
  clip_total_t fclip_q;
  words_t words_total_q;
  logic signed [FREQ_W-1:0] freq_start_q;
  run_t capture_run_q;
  run_t form_run_q;
  run_t lock_run_q;
  clip_total_t run_clip_q;
  words_t run_words_q;
  run_t capture_timer_q;
  run_t relock_timer_q;
  logic relock_on_q;
  logic captured_q;
  logic tracking_q;
  logic lock_q;
  logic lock_lost_q;
  logic restore_q;
  logic fresh_q;
  logic first_capture_q;
  logic slew_request_q;
  slew_t slew_count_q;

  // Find the window end
  // A window also ends when lock_window shrinks below the cycles already counted.
  count_t window_mask;
  logic window_last;
  logic judge;

  assign window_mask = ~({CNT_W{1'b1}} << lock_window_i);
  assign window_last = window_count_q >= window_mask;
  assign judge = enable_i && window_last;

  // Add this cycle's terms to the window totals
  // The word counts saturate, because only the compare with lock_min_words and the saturated
  // word total of the lock run read them.
  words_t words_next;
  logic [CNT_W:0] err_total_sum;
  count_t err_total_next;
  sum_t fclip_sum;
  logic fclip_high;
  logic fclip_low;
  clip_total_t fclip_next;
  words_t words_total_next;

  assign words_next = (ok_i && (words_q != '1)) ? words_q + 1'b1 : words_q;
  assign err_total_sum = {1'b0, err_total_q} + (ok_i ? (CNT_W + 1)'(err_count_i) : '0);
  assign err_total_next = err_total_sum[CNT_W] ? '1 : err_total_sum[CNT_W-1:0];
  assign fclip_sum = sum_t'(fclip_q) + sum_t'(clip_i);
  assign fclip_high = fclip_sum > CLIP_MAX;
  assign fclip_low = fclip_sum < CLIP_MIN;
  assign fclip_next = saturate(fclip_sum, CLIP_MIN, CLIP_MAX);
  assign words_total_next = (ok_i && (words_total_q != '1)) ? words_total_q + 1'b1 : words_total_q;

  // Judge the window
  // The error test compares the room left under lock_e_max, so it needs no saturated total.
  test_t err_room;
  move_t move_thr;
  move_t move_high_sum;
  move_t move_low_sum;
  logic  counted;
  logic  freq_ok;
  logic  err_ok;
  logic  good;

  assign err_room = test_t'(e_max_i) - test_t'(err_total_q) - (ok_i ? test_t'(err_count_i) : '0);
  assign move_thr = move_t'(freq_thr_i);
  assign move_high_sum = move_t'(freq_i) - move_t'(freq_start_q) - move_thr - move_t'(1);
  assign move_low_sum = move_t'(freq_i) - move_t'(freq_start_q) + move_thr;

  assign counted = words_next >= words_t'(min_words_i);
  assign freq_ok = move_high_sum[MOVE_W-1] && !move_low_sum[MOVE_W-1];
  assign err_ok = !err_room[TEST_W-1];
  assign good = captured_q && tracking_q && freq_ok && err_ok;

  // Judge the clamp residue of the lock run
  // c_ok = (|run_clip| << ki_shift) <= (run_words << clip_shift) is tested as |run_clip| <= bound,
  // with bound = run_words * 2**(clip_shift - ki_shift) rounded down, which is exact for an integer
  // run_clip. run_clip takes this cycle's clip through two saturations, so each saturation case
  // has its own compare sums, and only their sign bits are selected late.
  logic signed [5:0] scale_shift;
  scale_t scaled_words;
  bound_t bound;
  logic bound_full;
  sum_t run_free_clip;
  sum_t run_high_clip;
  sum_t run_low_clip;
  check_t free_above_sum;
  check_t free_below_sum;
  check_t high_above_sum;
  check_t low_below_sum;
  logic free_saturated;
  logic free_clip_ok;
  logic high_clip_ok;
  logic low_clip_ok;
  logic clip_ok;
  clip_total_t run_clip_next;

  assign scale_shift = $signed({1'b0, clip_shift_i}) - $signed({1'b0, ki_shift_i});
  assign scaled_words = scale_shift[5] ? scale_t'(words_total_next) >> (-scale_shift) :
      scale_t'(words_total_next) << scale_shift;
  assign bound_full = scaled_words >= scale_t'(CLIP_MAX);
  assign bound = bound_full ? bound_t'(CLIP_MAX) : bound_t'(scaled_words);

  assign run_free_clip = sum_t'(run_clip_q) + sum_t'(fclip_q) + sum_t'(clip_i);
  assign run_high_clip = sum_t'(run_clip_q) + CLIP_MAX;
  assign run_low_clip = sum_t'(run_clip_q) + CLIP_MIN;
  assign free_above_sum = check_t'(run_clip_q) + check_t'(fclip_q) + check_t'(clip_i)
      - check_t'(bound) - check_t'(1);
  assign free_below_sum = check_t'(run_clip_q) + check_t'(fclip_q) + check_t'(clip_i)
      + check_t'(bound);
  assign high_above_sum = check_t'(run_clip_q) + check_t'(CLIP_MAX) - check_t'(bound) - check_t'(1);
  assign low_below_sum = check_t'(run_clip_q) + check_t'(CLIP_MIN) + check_t'(bound);

  assign free_saturated = (run_free_clip > CLIP_MAX) || (run_free_clip < CLIP_MIN);
  assign free_clip_ok = free_saturated ? bound_full :
      free_above_sum[CHECK_W-1] && !free_below_sum[CHECK_W-1];
  assign high_clip_ok = (run_clip_q > 0) ? bound_full : high_above_sum[CHECK_W-1];
  assign low_clip_ok = (run_clip_q < 0) ? bound_full : !low_below_sum[CHECK_W-1];
  assign clip_ok = fclip_high ? high_clip_ok : fclip_low ? low_clip_ok : free_clip_ok;

  always_comb begin
    if (fclip_high) begin
      run_clip_next = saturate(run_high_clip, CLIP_MIN, CLIP_MAX);
    end else if (fclip_low) begin
      run_clip_next = saturate(run_low_clip, CLIP_MIN, CLIP_MAX);
    end else begin
      run_clip_next = saturate(run_free_clip, CLIP_MIN, CLIP_MAX);
    end
  end

  // Count the runs of a counted window
  // A count of 0 acts as 1 because run + 1 is never below 1. With acquisition on, capture comes
  // from the frequency detector and the capture run stays at 0. A lock run that reaches
  // lock_count sets cdr_lock only with c_ok, and restarts either way.
  logic score;
  logic capture_step;
  logic capture_end;
  logic form_active;
  logic form_flip;
  logic lock_step;
  logic lock_reach;
  logic lock_flip;
  logic lock_extend;
  logic run_extend;
  run_t lock_limit;

  assign score = judge && counted;
  assign capture_step = score && !captured_q && !acq_enable_i && freq_ok;
  assign capture_end = capture_step && (int'(capture_run_q) + 1 >= int'(lock_count_i));
  assign form_active = score && captured_q && !tracking_q && acq_enable_i;
  assign form_flip = form_active && err_ok && (int'(form_run_q) + 1 >= int'(form_count_i));
  assign lock_step = score && (lock_q ? !good : good);
  assign lock_limit = lock_q ? loss_count_i : lock_count_i;
  assign lock_reach = lock_step && (int'(lock_run_q) + 1 >= int'(lock_limit));
  assign lock_flip = lock_reach && (lock_q || clip_ok);
  assign lock_extend = lock_step && !lock_reach;
  assign run_extend = lock_extend && !lock_q;

  // Take a capture of the frequency detector in any enabled cycle
  // A restore request wins over a capture of the same cycle, because the banks that the capture
  // would adapt from are about to be replaced.
  logic fd_take;
  logic capture_set;

  assign fd_take = enable_i && acq_enable_i && fd_capture_i && !captured_q && !restore_q;
  assign capture_set = fd_take || capture_end;

  // Advance the timeouts on every judging cycle
  // A judging cycle that sets captured or cdr_lock expires neither timer, because what the
  // timer waits for has come.
  logic lock_rise;
  logic lock_fall;
  logic capture_timing;
  logic relock_timing;
  logic capture_expire;
  logic relock_expire;

  assign lock_rise = lock_flip && !lock_q;
  assign lock_fall = lock_flip && lock_q;
  assign capture_timing = judge && acq_enable_i && captured_q && !lock_q;
  assign relock_timing = judge && acq_enable_i && relock_on_q && !captured_q;
  assign capture_expire = capture_timing && !lock_rise && capture_timeout_i != '0
      && (int'(capture_timer_q) + 1 >= int'(capture_timeout_i));
  assign relock_expire = relock_timing && !capture_set && relock_timeout_i != '0
      && (int'(relock_timer_q) + 1 >= int'(relock_timeout_i));

  // Request a bank restore, and a slew after a dropped capture or at a side zero
  // A side pulse of the frequency detector asks for a slew alone, with no restore.
  logic restore_request;
  logic side_take;
  logic slew_request;

  assign restore_request = capture_expire || relock_expire;
  assign side_take = enable_i && acq_enable_i && fd_side_i && !captured_q;
  assign slew_request = capture_expire || side_take;

  // Change the detector state
  // Loss of lock and a capture timeout take precedence over the form run.
  logic drop;
  logic captured_next;
  logic tracking_next;
  logic capture_change;

  assign drop = (lock_fall && acq_enable_i) || capture_expire;

  always_comb begin
    captured_next = captured_q;
    tracking_next = tracking_q;
    if (capture_set) begin
      captured_next = 1'b1;
    end
    if (form_flip) begin
      tracking_next = 1'b1;
    end
    if (drop) begin
      captured_next = 1'b0;
      tracking_next = 1'b0;
    end
  end

  // The flag written to 1 with acquisition off also restarts the runs that it drives.
  logic run_restart;

  assign capture_change = (captured_next != captured_q) || (tracking_next != tracking_q);
  assign run_restart = capture_change || (!acq_enable_i && !tracking_q);

  // Register the window totals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      words_q        <= '0;
      err_total_q    <= '0;
      fclip_q        <= '0;
      freq_start_q   <= '0;
    end else if (!enable_i) begin
      window_count_q <= '0;
      words_q        <= '0;
      err_total_q    <= '0;
      fclip_q        <= '0;
      freq_start_q   <= '0;
    end else if (window_last) begin
      window_count_q <= '0;
      words_q        <= '0;
      err_total_q    <= '0;
      fclip_q        <= '0;
      freq_start_q   <= freq_i;
    end else begin
      window_count_q <= window_count_q + 1'b1;
      words_q        <= words_next;
      err_total_q    <= err_total_next;
      fclip_q        <= fclip_next;
    end
  end

  // Register the runs
  // Every run restarts at 0 when the flag it drives changes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_run_q <= '0;
      form_run_q    <= '0;
      lock_run_q    <= '0;
    end else if (!enable_i) begin
      capture_run_q <= '0;
      form_run_q    <= '0;
      lock_run_q    <= '0;
    end else begin
      if (run_restart || (score && !captured_q && (!capture_step || capture_end))) begin
        capture_run_q <= '0;
      end else if (capture_step) begin
        capture_run_q <= capture_run_q + 1'b1;
      end
      if (run_restart || (form_active && (!err_ok || form_flip))) begin
        form_run_q <= '0;
      end else if (form_active) begin
        form_run_q <= form_run_q + 1'b1;
      end
      if (score) begin
        lock_run_q <= lock_extend ? lock_run_q + 1'b1 : '0;
      end
    end
  end

  // Register the clamp residue and the word total of the lock run
  // words_total_q holds run_words with the words of the window in progress, so that the bound
  // of the judging cycle needs no sum of the two. The lock run and both totals restart together.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_clip_q    <= '0;
      run_words_q   <= '0;
      words_total_q <= '0;
    end else if (!enable_i) begin
      run_clip_q    <= '0;
      run_words_q   <= '0;
      words_total_q <= '0;
    end else if (score) begin
      run_clip_q    <= run_extend ? run_clip_next : '0;
      run_words_q   <= run_extend ? words_total_next : '0;
      words_total_q <= run_extend ? words_total_next : '0;
    end else if (window_last) begin
      words_total_q <= run_words_q;
    end else begin
      words_total_q <= words_total_next;
    end
  end

  // Register the timers
  // The timers stop at their top value, so a timeout lowered below them expires at once. A
  // capture of the frequency detector restarts the capture timer and stops the relock timer in
  // any cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_timer_q <= '0;
      relock_timer_q  <= '0;
      relock_on_q     <= 1'b0;
    end else if (!enable_i) begin
      capture_timer_q <= '0;
      relock_timer_q  <= '0;
      relock_on_q     <= 1'b0;
    end else begin
      if (capture_set) begin
        capture_timer_q <= '0;
      end else if (capture_timing && capture_timer_q != '1) begin
        capture_timer_q <= capture_timer_q + 1'b1;
      end
      if (lock_fall) begin
        relock_on_q    <= 1'b1;
        relock_timer_q <= '0;
      end else if (capture_set || relock_expire) begin
        relock_on_q <= 1'b0;
      end else if (relock_timing && relock_timer_q != '1) begin
        relock_timer_q <= relock_timer_q + 1'b1;
      end
    end
  end

  // Register capture, the detector form and lock
  // With acquisition off the form flag is written to 1 in every cycle, also while the loop is
  // off, so that the tracking form stays in use if acquisition is turned on later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (!acq_enable_i) begin
      tracking_q <= 1'b1;
    end else if (!enable_i) begin
      tracking_q <= 1'b0;
    end else if (judge) begin
      tracking_q <= tracking_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
      lock_q     <= 1'b0;
    end else if (!enable_i) begin
      captured_q <= 1'b0;
      lock_q     <= 1'b0;
    end else begin
      captured_q <= captured_next;
      if (judge) begin
        lock_q <= lock_q ^ lock_flip;
      end
    end
  end

  // Mark the first capture after the enable or a restore
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else if (!enable_i || restore_request) begin
      fresh_q <= 1'b1;
    end else if (capture_set) begin
      fresh_q <= 1'b0;
    end
  end

  // Pulse on loss of lock, a bank restore, a slew request and the first capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_lost_q     <= 1'b0;
      restore_q       <= 1'b0;
      slew_request_q  <= 1'b0;
      first_capture_q <= 1'b0;
    end else begin
      lock_lost_q     <= lock_fall;
      restore_q       <= restore_request;
      slew_request_q  <= slew_request;
      first_capture_q <= capture_set && fresh_q;
    end
  end

  // Count the slew down, the steps first and then the wait
  // A slew length of 0 acts as 1.
  slew_t slew_load;

  assign slew_load = (slew_cycles_i == '0) ? slew_t'(1 + CDR_SLEW_WAIT) :
      slew_t'(slew_cycles_i) + slew_t'(CDR_SLEW_WAIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_count_q <= '0;
    end else if (!enable_i) begin
      slew_count_q <= '0;
    end else if (slew_request_q) begin
      slew_count_q <= slew_load;
    end else if (slew_count_q != '0) begin
      slew_count_q <= slew_count_q - 1'b1;
    end
  end

  assign captured_o      = captured_q;
  assign tracking_o      = tracking_q;
  assign lock_o          = lock_q;
  assign lock_lost_o     = lock_lost_q;
  assign restore_o       = restore_q;
  assign first_capture_o = first_capture_q;
  assign slewing_o       = slew_request_q || (slew_count_q != '0);
  assign slew_stepping_o = slew_count_q > slew_t'(CDR_SLEW_WAIT);
  assign slew_holding_o  = slew_count_q != '0;

endmodule
