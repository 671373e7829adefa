// FFE tap adaptation

module jw_ffe_adapt
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter int COUNT_W = $clog2(N_LANES + 1)
) (
    input  logic                          clk,
    // The bound checker reads rst_n in disable iff, which is not a second reset domain
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  jw_adapt_t                     cfg_i,
    input  logic                          cdr_enable_i,
    input  logic                          cdr_captured_i,
    input  logic                          alpha_on_i,
    input  jw_search_step_t               c5_step_i,
    input  jw_x_t           [N_LANES-1:0] x_i,
    input  jw_e_t           [N_LANES-1:0] e_i,
    // Only the valid flag and the tap mark of the S10 word are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_flags_t                     flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [N_LANES-1:0] sat_lane_i,
    input  logic            [COUNT_W-1:0] sat_limit_i,
    input  jw_taps_t                      tap_stage_i,
    output logic                          upd_valid_o,
    output jw_taps_t                      upd_taps_o,
    output logic                          upd_epoch_o
);

  localparam int TAIL = N_TAPS - 1 - N_PRE;
  localparam int WINDOW = TAIL + N_LANES + N_PRE;
  localparam int LINE_DEPTH = STAGE_DFE - STAGE_X;
  localparam int PRODUCT_W = 2;
  localparam int SUM_W = PRODUCT_W + $clog2(N_LANES);
  localparam int DECIM_MAX = 2 ** ADAPT_SHIFT_W - 1;
  localparam int PART_W = SUM_W + DECIM_MAX;
  localparam int PERIOD_W = DECIM_MAX + 1;
  localparam int SCALED_W = PART_W + ADAPT_FRAC;
  localparam int DELTA_W = ADAPT_ACC_W + 1;
  localparam int LEAK_AMOUNT_W = $clog2(ADAPT_ACC_W);
  localparam logic signed [SCALED_W-1:0] DELTA_MAX = SCALED_W'(2 ** (DELTA_W - 1) - 1);
  localparam logic signed [SCALED_W-1:0] DELTA_MIN = -SCALED_W'(2 ** (DELTA_W - 1));

  typedef struct packed {
    logic negative;
    logic nonzero;
  } sign_t;

  typedef struct packed {
    logic counted;
    logic restart;
    logic mark;
  } word_ctl_t;

  typedef logic signed [SUM_W-1:0] tap_sum_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // Build check
  if (SCALED_W > CLAMP_W) begin : g_clamp_check
    $error("SCALED_W exceeds the clamp width %0d", CLAMP_W);
  end

  function automatic sign_t sign_of(input logic signed [E_W-1:0] value);
    sign_t sign;
    sign.negative = value[E_W-1];
    sign.nonzero  = value != '0;
    return sign;
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] product(input sign_t error, input sign_t sample,
                                                          input logic lane_on);
    logic nonzero;
    nonzero = error.nonzero && sample.nonzero && lane_on;
    return {nonzero && (error.negative ^ sample.negative), nonzero};
  endfunction

  // Sign history of x, from S3 to the S10 word
  sign_t [N_LANES-1:0] x_sign;
  sign_t [LINE_DEPTH:1][N_LANES-1:0] sign_line;
  sign_t [TAIL-1:0] tail_sign;
  sign_t [WINDOW-1:0] window;

  for (genvar i = 0; i < N_LANES; i++) begin : g_x_sign
    assign x_sign[i] = sign_of(E_W'(x_i[i]));
  end

  always_ff @(posedge clk) begin
    sign_line[1] <= x_sign;
    for (int j = 2; j <= LINE_DEPTH; j++) begin
      sign_line[j] <= sign_line[j-1];
    end
  end

  if (N_LANES >= TAIL) begin : g_tail_word
    always_ff @(posedge clk) tail_sign <= sign_line[LINE_DEPTH][N_LANES-1:N_LANES-TAIL];
  end else begin : g_tail_words
    always_ff @(posedge clk) tail_sign <= {sign_line[LINE_DEPTH], tail_sign[TAIL-1:N_LANES]};
  end

  // Lay out the samples from the oldest tail sample to the last look-ahead sample
  assign window = {sign_line[LINE_DEPTH-1][N_PRE-1:0], sign_line[LINE_DEPTH], tail_sign};

  // Lane set, taken one cycle ahead of the S10 word
  logic [N_LANES-1:0] lane_mask;

  jw_lane_set #(
      .N_LANES(N_LANES)
  ) u_lane_set (
      .clk     (clk),
      .rst_n   (rst_n),
      .first_i (cfg_i.lanes.first),
      .stride_i(cfg_i.lanes.stride),
      .mask_o  (lane_mask)
  );

  // Keep the mark of the last lane for lane 0 of the next word
  logic sat_last_q;
  logic [N_LANES-1:0] sat_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_last_q <= 1'b0;
    else sat_last_q <= sat_lane_i[N_LANES-1];
  end

  if (N_LANES > 1) begin : g_sat_before
    assign sat_before = {sat_lane_i[N_LANES-2:0], sat_last_q};
  end else begin : g_sat_before_one
    assign sat_before = sat_last_q;
  end

  // Sign products of the S10 word
  // The error of a lane depends on the decision before it, so a marked neighbour leaves it out too.
  sign_t [N_LANES-1:0] e_sign;
  logic [N_LANES-1:0] lane_on;
  logic signed [N_TAPS-1:0][N_LANES-1:0][PRODUCT_W-1:0] tap_products;

  for (genvar i = 0; i < N_LANES; i++) begin : g_lane
    assign e_sign[i]  = sign_of(e_i[i]);
    assign lane_on[i] = lane_mask[i] && !sat_lane_i[i] && !sat_before[i];

    for (genvar k = 0; k < N_TAPS; k++) begin : g_tap
      assign tap_products[k][i] = product(e_sign[i], window[TAIL+N_PRE+i-k], lane_on[i]);
    end
  end

  // Sum the products of every tap and count the marked lanes, two stages each
  tap_sum_t [N_TAPS-1:0] tap_sum_s12;
  tap_sum_t nsat_s12;
  logic [N_LANES-1:0][PRODUCT_W-1:0] sat_values;
  // The sums carry their own valid, and the word control below is used instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_TAPS:0] sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < N_TAPS; k++) begin : g_tap_sum
    jw_lane_sum #(
        .N_LANES(N_LANES),
        .VALUE_W(PRODUCT_W),
        .SUM_W  (SUM_W)
    ) u_sum (
        .clk     (clk),
        .rst_n   (rst_n),
        .valid_i (flags_i.valid),
        .values_i(tap_products[k]),
        .valid_o (sum_valid[k]),
        .sum_o   (tap_sum_s12[k])
    );
  end

  for (genvar i = 0; i < N_LANES; i++) begin : g_sat_value
    assign sat_values[i] = PRODUCT_W'(sat_lane_i[i]);
  end

  jw_lane_sum #(
      .N_LANES(N_LANES),
      .VALUE_W(PRODUCT_W),
      .SUM_W  (SUM_W)
  ) u_nsat (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (flags_i.valid),
      .values_i(sat_values),
      .valid_o (sum_valid[N_TAPS]),
      .sum_o   (nsat_s12)
  );

  // Carry the hold decision and the mark beside the sums
  word_ctl_t ctl_s10;
  word_ctl_t ctl_s11;
  word_ctl_t ctl_s12;
  logic [COUNT_W-1:0] limit_s11;
  logic [COUNT_W-1:0] limit_s12;

  assign ctl_s10.counted = flags_i.valid && cfg_i.ffe_adapt && (!cdr_enable_i || cdr_captured_i);
  assign ctl_s10.restart = !cfg_i.ffe_adapt;
  assign ctl_s10.mark = flags_i.tap_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_s11   <= '0;
      ctl_s12   <= '0;
      limit_s11 <= '0;
      limit_s12 <= '0;
    end else begin
      ctl_s11   <= ctl_s10;
      ctl_s12   <= ctl_s11;
      limit_s11 <= sat_limit_i;
      limit_s12 <= limit_s11;
    end
  end

  // Accumulate counted words over the decimation period
  part_t [N_TAPS-1:0] part;
  part_t [N_TAPS-1:0] part_next;
  part_t [N_TAPS-1:0] part_d;
  part_t [N_TAPS-1:0] period_sum;
  logic [PERIOD_W-1:0] count;
  logic [PERIOD_W-1:0] count_next;
  logic [PERIOD_W-1:0] count_d;
  logic [PERIOD_W-1:0] period_length;
  logic counted_s12;
  logic period_clear;
  logic period_end;
  logic part_enable;
  logic done_s13;
  logic mark_s13;

  assign counted_s12 = ctl_s12.counted && ($unsigned(nsat_s12) <= SUM_W'(limit_s12));
  assign period_clear = ctl_s12.mark || ctl_s12.restart;
  assign period_length = PERIOD_W'(1) << cfg_i.decim_shift;
  assign count_next = (period_clear ? '0 : count) + 1'b1;
  assign period_end = counted_s12 && (count_next >= period_length);
  assign part_enable = counted_s12 || period_clear;
  assign count_d = (counted_s12 && !period_end) ? count_next : '0;

  for (genvar k = 0; k < N_TAPS; k++) begin : g_part
    assign part_next[k] = (period_clear ? '0 : part[k]) + PART_W'(tap_sum_s12[k]);
    assign part_d[k] = (counted_s12 && !period_end) ? part_next[k] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part  <= '0;
      count <= '0;
    end else if (part_enable) begin
      part  <= part_d;
      count <= count_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) period_sum <= '0;
    else if (period_end) period_sum <= part_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s13 <= 1'b0;
      mark_s13 <= 1'b0;
    end else begin
      done_s13 <= period_end;
      mark_s13 <= ctl_s12.mark;
    end
  end

  // Scale the period sums by the step
  // Sixteen zero bits below the sum make the right shift exact for every step shift.
  delta_t [N_TAPS-1:0] delta;
  delta_t [N_TAPS-1:0] delta_d;
  logic done_s14;
  logic mark_s14;

  for (genvar k = 0; k < N_TAPS; k++) begin : g_delta
    logic signed [SCALED_W-1:0] scaled;

    assign scaled = $signed({period_sum[k], {ADAPT_FRAC{1'b0}}}) >>> cfg_i.step_shift;
    assign delta_d[k] = delta_t'(jw_clamp(
        CLAMP_W'(scaled), CLAMP_W'(DELTA_MIN), CLAMP_W'(DELTA_MAX)
    ));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) delta <= '0;
    else if (done_s13) delta <= delta_d;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s14 <= 1'b0;
      mark_s14 <= 1'b0;
    end else begin
      done_s14 <= done_s13;
      mark_s14 <= mark_s13;
    end
  end

  // Update the accumulators, or reload them on the tap mark
  logic epoch;
  logic leak_on;
  logic [LEAK_AMOUNT_W-1:0] leak_amount;

  assign leak_on = cfg_i.leak_shift != '0;
  assign leak_amount = (cfg_i.leak_shift >= ADAPT_LEAK_W'(ADAPT_ACC_W - 1)) ?
      LEAK_AMOUNT_W'(ADAPT_ACC_W - 1) : LEAK_AMOUNT_W'(cfg_i.leak_shift);

  for (genvar k = 0; k < N_TAPS; k++) begin : g_acc
    // Pin the main cursor at its anchor
    // The first postcursor holds while alpha adapts, because alpha keeps it in the target.
    jw_ffe_adapt_tap #(
        .RESET_TAP(k == MAIN_TAP ? jw_tap_t'(TAP_ONE) : '0)
    ) u_tap (
        .clk          (clk),
        .rst_n        (rst_n),
        .mark_i       (mark_s14),
        .done_i       (done_s14),
        .stage_i      (tap_stage_i[k]),
        .delta_i      (delta[k]),
        .leak_on_i    (leak_on),
        .leak_amount_i(leak_amount),
        .pin_i        (k == MAIN_TAP),
        .anchor_i     (cfg_i.anchor),
        .freeze_i     (cfg_i.freeze[k]),
        .hold_i       (k == MAIN_TAP + 1 && alpha_on_i),
        .follow_i     (k == MAIN_TAP + 1 && c5_step_i.valid),
        .follow_up_i  (c5_step_i.up),
        .tap_o        (upd_taps_o[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch       <= 1'b0;
      upd_valid_o <= 1'b0;
    end else begin
      if (mark_s14) epoch <= ~epoch;
      upd_valid_o <= done_s14;
    end
  end

  assign upd_epoch_o = epoch;

endmodule
