// Feed-forward equalizer

module jw_ffe
  import jw_rxdsp_pkg::*;
  import jw_ffe_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                    clk,
    // The bound checker reads rst_n in disable iff, which is not a second reset domain
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  jw_x_t     [N_LANES-1:0] x_i,
    input  jw_flags_t               x_flags_i,
    input  logic      [N_LANES-1:0] x_fs_i,
    input  jw_taps_t                tap_stage_i,
    input  logic                    upd_valid_i,
    input  jw_taps_t                upd_taps_i,
    input  logic                    upd_epoch_i,
    output jw_y_t     [N_LANES-1:0] y_o,
    output jw_flags_t               y_flags_o,
    output logic      [N_LANES-1:0] sat_lane_o,
    output jw_taps_t                taps_o,
    output logic                    tap_epoch_o,
    input  logic                    clear_sat_i,
    output logic      [  CNT_W-1:0] sat_count_o
);

  // Samples before the word that its lanes reach, and the words that hold them
  localparam int TAIL = N_TAPS - 1 - N_PRE;
  localparam int TAIL_WORDS = (TAIL + N_LANES - 1) / N_LANES;
  localparam int WINDOW = TAIL + N_LANES + N_PRE;
  localparam int COUNT_W = $clog2(N_LANES + 1);
  localparam int QUOTIENT_W = FFE_SUM_W - FFE_SHIFT;
  localparam int N_PAIRS = N_LANES / 2;
  localparam int N_SUMS = N_PAIRS + N_HALF - 1;
  localparam int ROUND = 2 ** (FFE_SHIFT - 1);

  // Active tap set and epoch
  jw_taps_t taps_active;
  logic tap_epoch;
  logic tap_load;
  logic tap_update;
  logic taps_enable;
  jw_taps_t taps_next;

  // Sample history
  jw_x_t [N_LANES-1:0] x_s4;
  jw_x_t [N_LANES-1:0] x_s5;
  jw_x_t [TAIL-1:0] tail_s5;
  jw_flags_t flags_s4;
  jw_flags_t flags_s5;
  logic [TAIL_WORDS-1:0] tail_valid_s5;
  jw_tap_digits_t [N_HALF-1:0] even_digits_s5;
  jw_tap_digits_t [N_HALF-1:0] odd_digits_s5;
  jw_tap_digits_t [N_HALF-1:0] pair_digits_s5;

  // Products and tree
  jw_x_t [WINDOW-1:0] window;
  jw_multiples_t [WINDOW-1:0] multiples;
  jw_pair_multiples_t [N_SUMS-1:0] sum_multiples;
  logic [N_PAIRS:0][FFE_SUM_W-1:0] odd_sum;
  logic [N_PAIRS:0][FFE_SUM_W-1:0] odd_carry;
  logic [N_LANES-1:0][FFE_SUM_W-1:0] sum_s5;
  logic [N_LANES-1:0][FFE_SUM_W-1:0] carry_s5;
  logic [N_LANES-1:0][FFE_SUM_W-1:0] sum_s6;
  logic [N_LANES-1:0][FFE_SUM_W-1:0] carry_s6;
  jw_flags_t flags_s6;

  // Final add and saturation
  jw_y_t [N_LANES-1:0] y_s6;
  logic [N_LANES-1:0] clip_s6;
  jw_y_t [N_LANES-1:0] y_s7;
  logic [N_LANES-1:0] clip_s7;
  jw_flags_t flags_s7;

  // Saturation count
  logic [COUNT_W-1:0] clip_count_s7;
  logic [COUNT_W-1:0] clip_count_s8;
  logic [CNT_W:0] sat_sum;
  logic [CNT_W-1:0] sat_count;
  logic sat_enable;
  logic [CNT_W-1:0] sat_next;

  // Take the staged set on a marked word, else an update of the current epoch
  // The mark wins so that an update computed from the old set never follows a swap.
  assign tap_load = x_flags_i.tap_mark;
  assign tap_update = upd_valid_i && (upd_epoch_i == tap_epoch) && !tap_load;
  assign taps_enable = tap_load || tap_update;
  assign taps_next = tap_load ? tap_stage_i : upd_taps_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_active <= jw_taps_default();
      tap_epoch   <= 1'b0;
    end else begin
      if (taps_enable) taps_active <= taps_next;
      if (tap_load) tap_epoch <= ~tap_epoch;
    end
  end

  assign taps_o = taps_active;
  assign tap_epoch_o = tap_epoch;

  // Shift the sample history and recode the taps of the word at S4
  // The tap sums of the cross sub-filter are registered with the plain taps, so every
  // sub-filter of a word changes set in the same cycle.
  if (N_LANES >= TAIL) begin : g_tail_word
    always_ff @(posedge clk) tail_s5 <= x_s5[N_LANES-1:N_LANES-TAIL];
  end else begin : g_tail_words
    always_ff @(posedge clk) tail_s5 <= {x_s5, tail_s5[TAIL-1:N_LANES]};
  end

  always_ff @(posedge clk) begin
    x_s4 <= x_i;
    x_s5 <= x_s4;
    for (int k = 0; k < N_HALF; k++) begin
      even_digits_s5[k] <= jw_booth_recode(jw_pair_tap_t'(taps_active[2*k]));
      odd_digits_s5[k] <= jw_booth_recode(jw_pair_tap_t'(taps_active[2*k+1]));
      pair_digits_s5[k] <= jw_booth_recode(
          jw_pair_tap_t'(taps_active[2*k]) + jw_pair_tap_t'(taps_active[2*k+1])
      );
    end
  end

  // Shift the word flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s4 <= '0;
      flags_s5 <= '0;
      tail_valid_s5 <= '0;
    end else begin
      flags_s4 <= x_flags_i;
      flags_s5 <= flags_s4;
      tail_valid_s5[0] <= flags_s5.valid;
      for (int w = 1; w < TAIL_WORDS; w++) begin
        tail_valid_s5[w] <= tail_valid_s5[w-1];
      end
    end
  end

  // Mark every lane whose own or neighbouring sample was at full scale
  logic [N_LANES-1:0] full_scale_s4;
  logic [N_LANES-1:0] full_scale_s5;
  logic full_scale_last_s5;
  logic [N_LANES+1:0] full_scale_span;
  logic [N_LANES-1:0] sat_lane_s5;
  logic [N_LANES-1:0] sat_lane_s6;
  logic [N_LANES-1:0] sat_lane_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_scale_s4      <= '0;
      full_scale_s5      <= '0;
      full_scale_last_s5 <= 1'b0;
      sat_lane_s6        <= '0;
      sat_lane_s7        <= '0;
    end else begin
      full_scale_s4      <= x_fs_i;
      full_scale_s5      <= full_scale_s4;
      full_scale_last_s5 <= full_scale_s5[N_LANES-1];
      sat_lane_s6        <= sat_lane_s5;
      sat_lane_s7        <= sat_lane_s6;
    end
  end

  assign full_scale_span = {full_scale_s4[0], full_scale_s5, full_scale_last_s5};

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      sat_lane_s5[lane] = |full_scale_span[lane+:3];
    end
  end

  assign sat_lane_o = sat_lane_s7;

  // Lay out the samples from the oldest tail sample to the last look-ahead sample
  assign window = {x_s4[N_PRE-1:0], x_s5, tail_s5};

  for (genvar p = 0; p < WINDOW; p++) begin : g_window
    assign multiples[p] = jw_sample_multiples(window[p]);
  end

  // Form the pair sums s[q] = x[2q+1] + x[2q+2] of the window
  for (genvar q = 0; q < N_SUMS; q++) begin : g_sum
    jw_pair_t pair_sum;

    assign pair_sum = jw_pair_t'(window[2*q+1]) + jw_pair_t'(window[2*q+2]);
    assign sum_multiples[q] = jw_pair_multiples(pair_sum);
  end

  // Filter the odd samples with the odd taps, B[j] for j = -1 to N_PAIRS-1
  // Output pair 0 needs B[-1], so it is formed here again rather than taken from the
  // previous word, which may have used another tap set.
  for (genvar b = 0; b <= N_PAIRS; b++) begin : g_odd
    jw_multiples_t [N_HALF-1:0] odd_multiples;

    for (genvar k = 0; k < N_HALF; k++) begin : g_tap
      assign odd_multiples[k] = multiples[2*b+22-2*k];
    end

    jw_ffe_subfilter #(
        .MULTIPLES_T(jw_multiples_t),
        .BIAS       (0)
    ) u_odd (
        .multiples_i(odd_multiples),
        .digits_i   (odd_digits_s5),
        .sum_o      (odd_sum[b]),
        .carry_o    (odd_carry[b])
    );
  end

  // Filter the even samples with the even taps and the pair sums with the tap sums
  for (genvar j = 0; j < N_PAIRS; j++) begin : g_pair
    jw_multiples_t [N_HALF-1:0] even_multiples;
    jw_pair_multiples_t [N_HALF-1:0] pair_multiples;
    logic [FFE_SUM_W-1:0] even_sum;
    logic [FFE_SUM_W-1:0] even_carry;
    logic [FFE_SUM_W-1:0] cross_sum;
    logic [FFE_SUM_W-1:0] cross_carry;
    logic [3:0][FFE_SUM_W-1:0] first_rows;
    logic [5:0][FFE_SUM_W-1:0] second_rows;

    for (genvar k = 0; k < N_HALF; k++) begin : g_tap
      assign even_multiples[k] = multiples[2*j+23-2*k];
      assign pair_multiples[k] = sum_multiples[j-k+N_HALF-1];
    end

    jw_ffe_subfilter #(
        .MULTIPLES_T(jw_multiples_t),
        .BIAS       (ROUND)
    ) u_even (
        .multiples_i(even_multiples),
        .digits_i   (even_digits_s5),
        .sum_o      (even_sum),
        .carry_o    (even_carry)
    );

    // Add the rounding term of y[2j+1], cancel the one that A[j] carries, and add 4
    // because the two inverted carry-save pairs below each fall short by 2
    jw_ffe_subfilter #(
        .MULTIPLES_T(jw_pair_multiples_t),
        .BIAS       (2 * ROUND + 4)
    ) u_cross (
        .multiples_i(pair_multiples),
        .digits_i   (pair_digits_s5),
        .sum_o      (cross_sum),
        .carry_o    (cross_carry)
    );

    // Combine into y[2j] = A[j] + B[j-1] and y[2j+1] = C[j] - A[j] - B[j]
    assign first_rows = {odd_carry[j], odd_sum[j], even_carry, even_sum};
    assign second_rows = {
      ~odd_carry[j+1], ~odd_sum[j+1], ~even_carry, ~even_sum, cross_carry, cross_sum
    };

    jw_csa_tree #(
        .N_ROWS(4),
        .WIDTH (FFE_SUM_W)
    ) u_first (
        .rows_i (first_rows),
        .sum_o  (sum_s5[2*j]),
        .carry_o(carry_s5[2*j])
    );

    jw_csa_tree #(
        .N_ROWS(6),
        .WIDTH (FFE_SUM_W)
    ) u_second (
        .rows_i (second_rows),
        .sum_o  (sum_s5[2*j+1]),
        .carry_o(carry_s5[2*j+1])
    );
  end

  always_ff @(posedge clk) begin
    sum_s6   <= sum_s5;
    carry_s6 <= carry_s5;
  end

  // Mark the word valid only when every word it reaches was valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s6 <= '0;
    end else begin
      flags_s6 <= flags_s5;
      flags_s6.valid <= flags_s4.valid && flags_s5.valid && (&tail_valid_s5);
    end
  end

  // Add the pair, shift out the fraction and saturate
  for (genvar i = 0; i < N_LANES; i++) begin : g_output
    // The fraction bits of the total only carry into the quotient
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FFE_SUM_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [QUOTIENT_W-1:0] quotient;
    logic in_range;

    assign total = sum_s6[i] + carry_s6[i];
    assign quotient = total[FFE_SUM_W-1:FFE_SHIFT];
    assign in_range = (&quotient[QUOTIENT_W-1:Y_W-1]) || !(|quotient[QUOTIENT_W-1:Y_W-1]);
    assign clip_s6[i] = !in_range;
    always_comb begin
      if (in_range) y_s6[i] = quotient[Y_W-1:0];
      else if (quotient[QUOTIENT_W-1]) y_s6[i] = {1'b1, {(Y_W - 1) {1'b0}}};
      else y_s6[i] = {1'b0, {(Y_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    y_s7 <= y_s6;
    clip_s7 <= clip_s6;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flags_s7 <= '0;
    else flags_s7 <= flags_s6;
  end

  assign y_o = y_s7;
  assign y_flags_o = flags_s7;

  // Count the clipped lanes of a valid word
  always_comb begin
    clip_count_s7 = '0;
    for (int i = 0; i < N_LANES; i++) begin
      clip_count_s7 = clip_count_s7 + COUNT_W'(clip_s7[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clip_count_s8 <= '0;
    else if (flags_s7.valid) clip_count_s8 <= clip_count_s7;
    else clip_count_s8 <= '0;
  end

  // Accumulate with saturation, a clear taking precedence
  assign sat_sum = {1'b0, sat_count} + (CNT_W + 1)'(clip_count_s8);
  assign sat_enable = clear_sat_i || (clip_count_s8 != '0);
  assign sat_next = clear_sat_i ? '0 : (sat_sum[CNT_W] ? '1 : sat_sum[CNT_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_count <= '0;
    else if (sat_enable) sat_count <= sat_next;
  end

  assign sat_count_o = sat_count;

endmodule
