// Level and alpha adaptation

module jw_level_adapt
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // The search fields of the configuration are read by jw_alpha_search
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_level_cfg_t                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            cdr_enable_i,
    input  logic                            captured_i,
    input  logic                            thr_busy_i,
    input  jw_d_t         [    N_LANES-1:0] d_i,
    input  jw_e_t         [    N_LANES-1:0] e_i,
    input  jw_d_t                           d_prev_i,
    // Only the valid flag and the threshold mark of the S10 word are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_flags_t                       flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    N_LANES-1:0] sat_lane_i,
    input  logic          [SAT_LIMIT_W-1:0] sat_limit_i,
    // Only the levels and alpha of the table bank are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_thr_bank_t                    table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            search_on_i,
    input  logic          [    ALPHA_W-1:0] search_value_i,
    output logic          [    N_LANES-1:0] lane_set_o,
    output logic                            alpha_considered_o,
    output logic                            reload_o,
    output jw_level_t     [   N_LEVELS-1:0] cand_level_o,
    output logic          [    ALPHA_W-1:0] cand_alpha_o,
    output logic                            cand_epoch_o
);

  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int N_SUMS = N_LEVELS + 1;
  localparam int ALPHA_SUM = N_LEVELS;
  localparam int TERM_W = 2;
  localparam int GROUP_W = TERM_W + $clog2(LANE_GROUP);
  localparam int GROUP_COUNT_W = $clog2(LANE_GROUP + 1);
  localparam int LANE_COUNT_W = $clog2(N_LANES + 1);
  localparam int WORD_W = LANE_COUNT_W + 1;
  localparam int LIMIT_W = (LANE_COUNT_W > SAT_LIMIT_W) ? LANE_COUNT_W : SAT_LIMIT_W;
  localparam int DEC_COUNT_W = 2 ** LVL_DEC_W - 1;
  localparam int SHIFT_TOP = 2 ** LVL_SHIFT_W;
  localparam int SHIFT_AMOUNT_W = LVL_SHIFT_W + 1;
  localparam int INC_W = LVL_STEP_W + SHIFT_TOP;
  localparam int WIDE_W = INC_W + 1;
  localparam int ROUND = 2 ** (LVL_FRAC - 1);
  localparam int ACC_SUM_W = LVL_ACC_W + 2;
  localparam int DIST_W = LVL_ACC_W + 1;
  localparam int BAND = 3 * 2 ** (LVL_FRAC - 2);

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;
  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [LVL_SUM_W-1:0] block_t;
  typedef logic signed [LVL_STEP_W-1:0] step_t;
  typedef logic signed [INC_W-1:0] inc_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [LVL_ACC_W-1:0] acc_t;
  typedef logic signed [ACC_SUM_W-1:0] acc_sum_t;
  typedef logic signed [DIST_W-1:0] dist_t;

  localparam wide_t LEVEL_LOW = wide_t'(-(2 ** (LEVEL_W - 1))) <<< LVL_FRAC;
  localparam wide_t LEVEL_HIGH = wide_t'(2 ** (LEVEL_W - 1) - 1) <<< LVL_FRAC;

  // Build checks
  if (N_LANES % LANE_GROUP != 0) begin : g_lanes_check
    $error("N_LANES must be a multiple of %0d", LANE_GROUP);
  end
  if (N_LANES * 2 ** DEC_COUNT_W >= 2 ** (LVL_SUM_W - 1)) begin : g_block_check
    $error("LVL_SUM_W cannot hold a block of the largest decimation");
  end

  // Keep the saturation mark of the last lane for lane 0 of the next word
  logic sat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_last_q <= 1'b0;
    end else begin
      sat_last_q <= sat_lane_i[N_LANES-1];
    end
  end

  // Lane set, taken one cycle ahead of the S10 word
  logic [N_LANES-1:0] lane_in_set;

  jw_lane_set #(
      .N_LANES(N_LANES)
  ) u_lane_set (
      .clk     (clk),
      .rst_n   (rst_n),
      .first_i (cfg_i.lanes.first),
      .stride_i(cfg_i.lanes.stride),
      .mask_o  (lane_in_set)
  );

  // Votes of a zero error, the sign of the table value less the accumulator
  // A lane whose y lies on the table value otherwise adds nothing, and the accumulator of a level
  // between two integers would integrate the table error for ever.
  acc_t  [N_SUMS-1:0] acc_q;
  acc_t  [N_SUMS-1:0] acc_reload;
  term_t [N_SUMS-1:0] zero_vote_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_vote_q <= '0;
    end else begin
      for (int s = 0; s < N_SUMS; s++) begin
        if (acc_reload[s] > acc_q[s]) begin
          zero_vote_q[s] <= term_t'(1);
        end else if (acc_reload[s] < acc_q[s]) begin
          zero_vote_q[s] <= -term_t'(1);
        end else begin
          zero_vote_q[s] <= '0;
        end
      end
    end
  end

  // Form the lane terms, S10
  term_t [N_LANES-1:0] lane_sign;
  jw_d_t [  N_LANES:0] d_before;
  logic  [  N_LANES:0] sat_before;

  assign d_before   = {d_i, d_prev_i};
  assign sat_before = {sat_lane_i, sat_last_q};

  logic [N_LANES-1:0] lane_zero;

  always_comb begin
    jw_e_t error;
    for (int lane = 0; lane < N_LANES; lane++) begin
      error = e_i[lane];
      lane_zero[lane] = error == '0;
      if (error[E_W-1]) begin
        lane_sign[lane] = -term_t'(1);
      end else begin
        lane_sign[lane] = error != '0 ? term_t'(1) : '0;
      end
    end
  end

  // Select the lane terms of every sum
  logic  [N_LANES-1:0]              lane_ok;
  term_t [ N_SUMS-1:0][N_LANES-1:0] lane_term;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane_ok
    assign lane_ok[lane] = lane_in_set[lane] && !sat_before[lane+1] && !sat_before[lane];
  end

  assign lane_set_o = lane_in_set;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      for (int a = 0; a < N_LEVELS; a++) begin
        if (!lane_ok[lane] || d_i[lane] != D_W'(a)) begin
          lane_term[a][lane] = '0;
        end else begin
          lane_term[a][lane] = lane_zero[lane] ? zero_vote_q[a] : lane_sign[lane];
        end
      end
      if (!lane_ok[lane]) begin
        lane_term[ALPHA_SUM][lane] = '0;
      end else if (lane_zero[lane]) begin
        lane_term[ALPHA_SUM][lane] = zero_vote_q[ALPHA_SUM];
      end else if (d_before[lane][D_W-1]) begin
        lane_term[ALPHA_SUM][lane] = lane_sign[lane];
      end else begin
        lane_term[ALPHA_SUM][lane] = -lane_sign[lane];
      end
    end
  end

  // Add groups of 16 lanes in balanced trees
  group_t       [N_GROUPS-1:0][N_SUMS-1:0] group_sum;
  group_count_t [N_GROUPS-1:0]             group_sat;

  for (genvar group = 0; group < N_GROUPS; group++) begin : g_group
    for (genvar sum = 0; sum < N_SUMS; sum++) begin : g_sum
      jw_add_tree #(
          .N_INPUTS(LANE_GROUP),
          .VALUE_W (TERM_W),
          .SUM_W   (GROUP_W),
          .SIGNED  (1'b1)
      ) u_sum_tree (
          .values_i(lane_term[sum][group*LANE_GROUP+:LANE_GROUP]),
          .sum_o   (group_sum[group][sum])
      );
    end

    jw_add_tree #(
        .N_INPUTS(LANE_GROUP),
        .VALUE_W (1),
        .SUM_W   (GROUP_COUNT_W),
        .SIGNED  (1'b0)
    ) u_sat_tree (
        .values_i(sat_lane_i[group*LANE_GROUP+:LANE_GROUP]),
        .sum_o   (group_sat[group])
    );
  end

  group_t       [N_GROUPS-1:0][N_SUMS-1:0] group_sum_s11;
  group_count_t [N_GROUPS-1:0]             group_sat_s11;
  logic                                    word_ok_s11;
  logic                                    mark_s11;

  always_ff @(posedge clk) begin
    group_sum_s11 <= group_sum;
    group_sat_s11 <= group_sat;
  end

  // Hold on invalid words, while the threshold bank is in flight and while the CDR is closed but
  // not captured
  // Words in flight are left out, because the accumulators would otherwise run on past tables that
  // cannot change until the mark leaves the output unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_ok_s11 <= 1'b0;
      mark_s11    <= 1'b0;
    end else begin
      word_ok_s11 <= flags_i.valid && !thr_busy_i && !(cdr_enable_i && !captured_i);
      mark_s11    <= flags_i.thr_mark;
    end
  end

  // Add the groups and compare the saturated lanes with the limit, S11
  word_t [N_SUMS-1:0] word_sum;
  logic [LANE_COUNT_W-1:0] word_sat;
  logic sat_ok;

  always_comb begin
    word_sum = '0;
    word_sat = '0;
    for (int group = 0; group < N_GROUPS; group++) begin
      for (int sum = 0; sum < N_SUMS; sum++) begin
        word_sum[sum] = word_sum[sum] + word_t'(group_sum_s11[group][sum]);
      end
      word_sat = word_sat + LANE_COUNT_W'(group_sat_s11[group]);
    end
  end

  assign sat_ok = LIMIT_W'(word_sat) <= LIMIT_W'(sat_limit_i);

  word_t [N_SUMS-1:0] word_sum_s12;

  always_ff @(posedge clk) begin
    word_sum_s12 <= word_sum;
  end

  // Collect a decimation block, S12
  // Every sum keeps its own copy of the block controls, so no control flop drives all five. A
  // threshold mark restarts the block, so no word decided with the old tables reaches the
  // accumulators after their reload.
  logic unit_on;
  logic [DEC_COUNT_W-1:0] block_end;
  block_t [N_SUMS-1:0] block_s13;
  logic [N_SUMS-1:0] apply_s13;
  logic mark_s12;
  logic mark_s13;

  assign unit_on   = cfg_i.level_enable || cfg_i.alpha_enable;
  assign block_end = DEC_COUNT_W'((1 << cfg_i.dec_shift) - 1);

  for (genvar s = 0; s < N_SUMS; s++) begin : g_block
    logic mark_q;
    logic considered_q;
    logic [DEC_COUNT_W-1:0] count_q;
    logic [DEC_COUNT_W-1:0] count_base;
    logic last;
    block_t partial_q;
    block_t partial_base;
    block_t block_sum;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_q       <= 1'b0;
        considered_q <= 1'b0;
      end else begin
        mark_q       <= mark_s11;
        considered_q <= word_ok_s11 && sat_ok;
      end
    end

    assign count_base = mark_q ? '0 : count_q;
    assign partial_base = mark_q ? '0 : partial_q;
    assign block_sum = partial_base + block_t'(word_sum_s12[s]);
    assign last = count_base >= block_end;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q      <= '0;
        partial_q    <= '0;
        apply_s13[s] <= 1'b0;
      end else if (!unit_on) begin
        count_q      <= '0;
        partial_q    <= '0;
        apply_s13[s] <= 1'b0;
      end else if (considered_q && last) begin
        count_q      <= '0;
        partial_q    <= '0;
        apply_s13[s] <= 1'b1;
      end else if (considered_q) begin
        count_q      <= count_base + 1'b1;
        partial_q    <= block_sum;
        apply_s13[s] <= 1'b0;
      end else begin
        count_q      <= count_base;
        partial_q    <= partial_base;
        apply_s13[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (considered_q && last) begin
        block_s13[s] <= block_sum;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_s12 <= 1'b0;
      mark_s13 <= 1'b0;
    end else begin
      mark_s12 <= mark_s11;
      mark_s13 <= mark_s12;
    end
  end

  // Pull the level accumulators toward four times the programmed mean
  // The pull is registered a cycle ahead of S13, so the level sum stays out of the step arithmetic.
  acc_sum_t acc_sum;
  acc_sum_t mean_target;
  step_t    pull_q;

  assign mean_target = acc_sum_t'(cfg_i.level_mean) <<< (LVL_FRAC + 2);

  always_comb begin
    acc_sum = '0;
    for (int a = 0; a < N_LEVELS; a++) begin
      acc_sum = acc_sum + acc_sum_t'(acc_q[a]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_q <= '0;
    end else if (mean_target > acc_sum) begin
      pull_q <= step_t'(4);
    end else if (mean_target < acc_sum) begin
      pull_q <= -step_t'(4);
    end else begin
      pull_q <= '0;
    end
  end

  // Remove the common part and scale by the step, S13
  step_t                      block_total;
  step_t [        N_SUMS-1:0] step_value;
  inc_t  [        N_SUMS-1:0] increment;
  logic  [SHIFT_AMOUNT_W-1:0] level_amount;
  logic  [SHIFT_AMOUNT_W-1:0] alpha_amount;

  assign level_amount = SHIFT_AMOUNT_W'(SHIFT_TOP) - SHIFT_AMOUNT_W'(cfg_i.level_shift);
  assign alpha_amount = SHIFT_AMOUNT_W'(SHIFT_TOP) - SHIFT_AMOUNT_W'(cfg_i.alpha_shift);

  always_comb begin
    block_total = '0;
    for (int a = 0; a < N_LEVELS; a++) begin
      block_total = block_total + step_t'(block_s13[a]);
    end
    for (int a = 0; a < N_LEVELS; a++) begin
      step_value[a] = (step_t'(block_s13[a]) <<< 2) - block_total + pull_q;
      increment[a]  = inc_t'(step_value[a]) <<< level_amount;
    end
    step_value[ALPHA_SUM] = step_t'(block_s13[ALPHA_SUM]) <<< 2;
    increment[ALPHA_SUM]  = inc_t'(step_value[ALPHA_SUM]) <<< alpha_amount;
  end

  inc_t [N_SUMS-1:0] increment_s14;
  logic mark_s14;

  for (genvar s = 0; s < N_SUMS; s++) begin : g_increment
    always_ff @(posedge clk) begin
      if (apply_s13[s]) begin
        increment_s14[s] <= increment[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_s14 <= 1'b0;
    end else begin
      mark_s14 <= mark_s13;
    end
  end

  assign alpha_considered_o = g_block[ALPHA_SUM].considered_q;
  assign reload_o = mark_s14;

  // Step the accumulators, S14
  // A reload from the table bank comes first, so the marked word itself may step the new values.
  // Each accumulator keeps its own copy of the mark and step flops, because one copy would drive
  // every select of all five accumulators. Alpha steps only before the search starts, and the
  // search value replaces it afterwards, except while the CDR is closed without capture.
  wide_t alpha_high;
  acc_t  search_load;
  logic  search_loads;
  logic  acc_epoch_q;

  assign alpha_high   = wide_t'({1'b0, cfg_i.alpha_max}) <<< LVL_FRAC;
  assign search_load  = acc_t'({1'b0, search_value_i}) <<< LVL_FRAC;
  assign search_loads = search_on_i && !(cdr_enable_i && !captured_i);

  always_comb begin
    for (int a = 0; a < N_LEVELS; a++) begin
      acc_reload[a] = acc_t'(table_i.level[a]) <<< LVL_FRAC;
    end
    acc_reload[ALPHA_SUM] = acc_t'({1'b0, table_i.alpha}) <<< LVL_FRAC;
  end

  for (genvar s = 0; s < N_SUMS; s++) begin : g_acc
    localparam bit IsAlpha = s == ALPHA_SUM;
    localparam acc_t AccReset = IsAlpha ?
        acc_t'({1'b0, THR_BANK_DEFAULT.alpha}) <<< LVL_FRAC :
        acc_t'(THR_BANK_DEFAULT.level[s%N_LEVELS]) <<< LVL_FRAC;
    logic  mark_q;
    logic  step_q;
    acc_t  base;
    wide_t sum;
    wide_t low;
    wide_t high;
    acc_t  stepped;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_q <= 1'b0;
        step_q <= 1'b0;
      end else begin
        mark_q <= mark_s13;
        step_q <= apply_s13[s] && (IsAlpha ? cfg_i.alpha_enable && !cfg_i.alpha_freeze
            && !search_on_i : cfg_i.level_enable && !cfg_i.level_freeze);
      end
    end

    assign base = mark_q ? acc_reload[s] : acc_q[s];
    assign sum = wide_t'(base) + wide_t'(increment_s14[s]);
    assign low = IsAlpha ? '0 : LEVEL_LOW;
    assign high = IsAlpha ? alpha_high : LEVEL_HIGH;

    assign stepped = acc_t'(jw_clamp(CLAMP_W'(sum), CLAMP_W'(low), CLAMP_W'(high)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_q[s] <= AccReset;
      end else if (!unit_on) begin
        acc_q[s] <= acc_reload[s];
      end else if (step_q) begin
        acc_q[s] <= stepped;
      end else if (mark_q) begin
        acc_q[s] <= acc_reload[s];
      end else if (IsAlpha && search_loads) begin
        acc_q[s] <= search_load;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_epoch_q <= 1'b0;
    end else if (mark_s14) begin
      acc_epoch_q <= !acc_epoch_q;
    end
  end

  // Round the candidate once an accumulator is three quarters of a unit from its table value
  // The band keeps a value that wanders about a half unit from flipping on every update.
  acc_t [N_SUMS-1:0] rounded;
  logic [N_SUMS-1:0] moved;

  always_comb begin
    for (int s = 0; s < N_SUMS; s++) begin
      dist_t distance;
      distance   = dist_t'(acc_q[s]) - dist_t'(acc_reload[s]);
      moved[s]   = distance >= dist_t'(BAND) || distance <= -dist_t'(BAND);
      rounded[s] = (acc_q[s] + acc_t'(ROUND)) >>> LVL_FRAC;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_level_o <= THR_BANK_DEFAULT.level;
      cand_alpha_o <= THR_BANK_DEFAULT.alpha;
      cand_epoch_o <= 1'b0;
    end else begin
      for (int a = 0; a < N_LEVELS; a++) begin
        cand_level_o[a] <= moved[a] ? LEVEL_W'(rounded[a]) : table_i.level[a];
      end
      cand_alpha_o <= moved[ALPHA_SUM] ? ALPHA_W'(rounded[ALPHA_SUM]) : table_i.alpha;
      cand_epoch_o <= acc_epoch_q;
    end
  end

endmodule
