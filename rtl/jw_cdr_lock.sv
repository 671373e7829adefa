// CDR capture and lock detector

module jw_cdr_lock
  import jw_rxdsp_pkg::*;
#(
    parameter int LANE_COUNT_W = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable_i,
    input  logic        [             4:0] lock_window_i,
    input  logic        [             7:0] lock_count_i,
    input  logic        [             7:0] loss_count_i,
    input  logic        [            15:0] min_words_i,
    input  logic        [            23:0] pd_thr_i,
    input  logic        [            23:0] e_max_i,
    input  logic        [            23:0] capture_thr_i,
    input  logic                           ok_i,
    input  logic        [        PD_W-2:0] pd_abs_i,
    input  logic signed [        PD_W-1:0] pd_sum_i,
    input  logic                           sweep_on_i,
    input  logic                           sweep_down_i,
    input  logic        [LANE_COUNT_W-1:0] err_count_i,
    input  logic signed [      FREQ_W-1:0] freq_next_i,
    input  logic                           freq_steady_i,
    input  logic                           at_limit_i,
    output logic signed [      FREQ_W-1:0] freq_start_o,
    output logic                           captured_o,
    output logic                           lock_o,
    output logic                           lock_lost_o
);

  localparam int RUN_W = 8;
  localparam int WORDS_W = 16;
  localparam int BOUND_W = CNT_W + 1;
  localparam int WIDE_W = 24 + 31 + 1;
  localparam int TEST_W = CNT_W + 3;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [WORDS_W-1:0] words_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic signed [TEST_W-1:0] test_t;
  typedef logic signed [TEST_W-1:0] signed_total_t;

  localparam signed_total_t SIGNED_MAX = signed_total_t'({CNT_W{1'b1}});

  count_t window_count_q;
  words_t words_q;
  count_t pd_total_q;
  count_t err_total_q;
  signed_total_t pd_signed_q;
  logic limit_seen_q;
  logic signed [FREQ_W-1:0] freq_start_q;
  run_t capture_run_q;
  run_t lock_run_q;
  logic captured_q;
  logic lock_q;
  logic lock_lost_q;

  // Find the window end
  // A window also ends when lock_window shrinks below the cycles already counted.
  count_t window_mask;
  logic window_last;

  assign window_mask = ~({CNT_W{1'b1}} << lock_window_i);
  assign window_last = window_count_q >= window_mask;

  // Add this cycle to the window totals
  // The word count saturates, because only its compare with lock_min_words matters.
  words_t words_next;
  logic [CNT_W:0] pd_total_sum;
  logic [CNT_W:0] err_total_sum;
  count_t pd_total_next;
  count_t err_total_next;
  logic limit_seen_next;

  assign words_next = (ok_i && (words_q != '1)) ? words_q + 1'b1 : words_q;
  assign pd_total_sum = {1'b0, pd_total_q} + (ok_i ? (CNT_W + 1)'(pd_abs_i) : '0);
  assign err_total_sum = {1'b0, err_total_q} + (ok_i ? (CNT_W + 1)'(err_count_i) : '0);
  assign pd_total_next = pd_total_sum[CNT_W] ? '1 : pd_total_sum[CNT_W-1:0];
  assign err_total_next = err_total_sum[CNT_W] ? '1 : err_total_sum[CNT_W-1:0];
  assign limit_seen_next = limit_seen_q || at_limit_i;

  // Add the signed detector output of the window
  signed_total_t pd_signed_sum;
  signed_total_t pd_signed_next;

  assign pd_signed_sum = pd_signed_q + (ok_i ? signed_total_t'(pd_sum_i) : '0);

  always_comb begin
    if (pd_signed_sum > SIGNED_MAX) begin
      pd_signed_next = SIGNED_MAX;
    end else if (pd_signed_sum < -SIGNED_MAX) begin
      pd_signed_next = -SIGNED_MAX;
    end else begin
      pd_signed_next = pd_signed_sum;
    end
  end

  // Form the detector bound
  // Compare the total with (pd_thr + 1) * 2**lock_window - 1 instead of shifting the total,
  // so that the bound depends on the configuration alone.
  logic [WIDE_W-1:0] bound_wide;
  logic [BOUND_W-1:0] bound;
  logic bound_over;

  assign bound_wide = (WIDE_W'(pd_thr_i) << lock_window_i) | ~({WIDE_W{1'b1}} << lock_window_i);
  assign bound = bound_wide[BOUND_W-1:0];
  assign bound_over = |bound_wide[WIDE_W-1:BOUND_W];

  // Judge the window
  // Form each test with and without this cycle's word and let ok pick one.
  test_t pd_room_word;
  test_t pd_room;
  test_t err_room_word;
  test_t err_room;
  logic  counted;
  logic  pd_ok;
  logic  freq_ok;
  logic  err_ok;
  logic  good;

  assign pd_room_word = test_t'(bound) - test_t'(pd_total_q) - test_t'(pd_abs_i);
  assign pd_room = test_t'(bound) - test_t'(pd_total_q);
  assign err_room_word = test_t'(e_max_i) - test_t'(err_total_q) - test_t'(err_count_i);
  assign err_room = test_t'(e_max_i) - test_t'(err_total_q);

  assign counted = words_next >= min_words_i;
  assign pd_ok = bound_over || (bound >= BOUND_W'({CNT_W{1'b1}})) ||
      !(ok_i ? pd_room_word[TEST_W-1] : pd_room[TEST_W-1]);
  assign freq_ok = freq_steady_i && !limit_seen_next;
  assign err_ok = !(ok_i ? err_room_word[TEST_W-1] : err_room[TEST_W-1]);

  // Test the pull against the sweep
  // While the loop tracks the sweep its integrator cancels the sweep step on every word, so the
  // window's signed sum stands against the sweep. Noise lifts the mean |P| of a slipping loop
  // toward the tracking level, but not this sum. The bound never exceeds the saturation value,
  // so the sum before saturation gives the same result and keeps the clamp off this path.
  logic [WIDE_W-1:0] capture_bound_wide;
  signed_total_t capture_bound;
  logic capture_bound_over;
  logic restore_ok;
  logic capture_ok;

  assign capture_bound_wide = WIDE_W'(capture_thr_i) << lock_window_i;
  assign capture_bound = signed_total_t'(capture_bound_wide[CNT_W-1:0]);
  assign capture_bound_over = |capture_bound_wide[WIDE_W-1:CNT_W];
  assign restore_ok = !capture_bound_over && (sweep_down_i ? (pd_signed_sum >= capture_bound)
      : (pd_signed_sum <= -capture_bound));
  assign capture_ok = sweep_on_i ? restore_ok : pd_ok;
  assign good = captured_q && pd_ok && freq_ok && err_ok;

  // Count the capture and lock runs
  // A count of 0 acts as 1 because run + 1 is never below 1.
  logic judge;
  logic capture_step;
  logic lock_step;
  logic capture_flip;
  logic lock_flip;
  run_t capture_limit;
  run_t lock_limit;
  run_t capture_run_next;
  run_t lock_run_next;

  assign judge = window_last && counted;
  assign capture_step = captured_q ? !pd_ok : capture_ok;
  assign lock_step = lock_q ? !good : good;
  assign capture_limit = captured_q ? loss_count_i : lock_count_i;
  assign lock_limit = lock_q ? loss_count_i : lock_count_i;
  assign capture_flip = capture_step && (int'(capture_run_q) + 1 >= int'(capture_limit));
  assign lock_flip = lock_step && (int'(lock_run_q) + 1 >= int'(lock_limit));
  assign capture_run_next = (capture_step && !capture_flip) ? capture_run_q + 1'b1 : '0;
  assign lock_run_next = (lock_step && !lock_flip) ? lock_run_q + 1'b1 : '0;

  // Register the window state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      words_q        <= '0;
      pd_total_q     <= '0;
      pd_signed_q    <= '0;
      err_total_q    <= '0;
      limit_seen_q   <= 1'b0;
      freq_start_q   <= '0;
    end else if (!enable_i) begin
      window_count_q <= '0;
      words_q        <= '0;
      pd_total_q     <= '0;
      pd_signed_q    <= '0;
      err_total_q    <= '0;
      limit_seen_q   <= 1'b0;
      freq_start_q   <= '0;
    end else if (window_last) begin
      window_count_q <= '0;
      words_q        <= '0;
      pd_total_q     <= '0;
      pd_signed_q    <= '0;
      err_total_q    <= '0;
      limit_seen_q   <= 1'b0;
      freq_start_q   <= freq_next_i;
    end else begin
      window_count_q <= window_count_q + 1'b1;
      words_q        <= words_next;
      pd_total_q     <= pd_total_next;
      pd_signed_q    <= pd_signed_next;
      err_total_q    <= err_total_next;
      limit_seen_q   <= limit_seen_next;
    end
  end

  // Register capture and lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_run_q <= '0;
      lock_run_q    <= '0;
      captured_q    <= 1'b0;
      lock_q        <= 1'b0;
    end else if (!enable_i) begin
      capture_run_q <= '0;
      lock_run_q    <= '0;
      captured_q    <= 1'b0;
      lock_q        <= 1'b0;
    end else if (judge) begin
      capture_run_q <= capture_run_next;
      lock_run_q    <= lock_run_next;
      captured_q    <= captured_q ^ capture_flip;
      lock_q        <= lock_q ^ lock_flip;
    end
  end

  // Pulse on loss of lock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_lost_q <= 1'b0;
    end else begin
      lock_lost_q <= enable_i && judge && lock_q && lock_flip;
    end
  end

  assign freq_start_o = freq_start_q;
  assign captured_o   = captured_q;
  assign lock_o       = lock_q;
  assign lock_lost_o  = lock_lost_q;

endmodule
