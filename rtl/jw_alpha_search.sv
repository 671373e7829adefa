// Alpha search

module jw_alpha_search
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter bit MLSE_EN = 1'b1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Only the alpha and search fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_level_cfg_t                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            cdr_lock_i,
    input  logic                            restore_i,
    input  logic                            first_capture_i,
    input  logic                            reload_i,
    input  logic              [N_LANES-1:0] lane_ok_i,
    input  jw_e_t             [N_LANES-1:0] e_i,
    input  logic              [ALPHA_W-1:0] table_alpha_i,
    input  logic                            considered_i,
    output logic                            search_on_o,
    output logic              [ALPHA_W-1:0] value_o,
    output jw_search_status_t               status_o
);

  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int SQUARE_W = 2 * E_W - 1;
  localparam int GROUP_W = SQUARE_W + $clog2(LANE_GROUP);
  localparam int WORD_W = SQUARE_W + $clog2(N_LANES);
  localparam int SIDE_W = WORD_W + SEARCH_WORDS_W + 1;
  localparam int COUNT_W = SEARCH_WORDS_W + 1;
  localparam int WEIGHT_W = $clog2(SEARCH_WEIGHT_BASE + 2 ** (2 * ALPHA_W));
  localparam int PART_LOW_W = SIDE_W / 2;
  localparam int PART_HIGH_W = SIDE_W - PART_LOW_W;
  localparam int PRODUCT_W = SIDE_W + WEIGHT_W;
  localparam int REV_MAX = 2 ** SEARCH_REV_W - 1;
  localparam int GROUPS_MAX = 2 ** SEARCH_GROUPS_W - 1;
  localparam int TRIAL_W = ALPHA_W + 2;

  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SIDE_W-1:0] side_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [PART_LOW_W+WEIGHT_W-1:0] part_low_t;
  typedef logic [PART_HIGH_W+WEIGHT_W-1:0] part_high_t;
  typedef logic [PRODUCT_W-1:0] product_t;
  typedef logic signed [TRIAL_W-1:0] trial_t;

  typedef enum logic [1:0] {
    DIR_NONE = 2'd0,
    DIR_DOWN = 2'd1,
    DIR_UP   = 2'd2
  } dir_e;

  // Sums and weights of a finished group
  typedef struct packed {
    side_t   low_sum;
    side_t   high_sum;
    weight_t low_weight;
    weight_t high_weight;
  } compare_in_t;

  // Partial products, each sum split in two halves
  typedef struct packed {
    part_low_t  low_by_high_lo;
    part_high_t low_by_high_hi;
    part_low_t  high_by_low_lo;
    part_high_t high_by_low_hi;
  } compare_part_t;

  typedef struct packed {
    product_t low_product;
    product_t high_product;
  } compare_product_t;

  typedef struct packed {
    logic low_better;
    logic high_better;
  } compare_result_t;

  // Build check
  if (N_LANES % LANE_GROUP != 0) begin : g_lanes_check
    $error("N_LANES must be a multiple of %0d", LANE_GROUP);
  end

  // Weight of a trial value, 4096 + v**2 on the MLSE build and 1 on the DFE build
  function automatic weight_t weight_of(input logic [ALPHA_W-1:0] value);
    if (MLSE_EN) begin
      return weight_t'(SEARCH_WEIGHT_BASE) + weight_t'(value) * weight_t'(value);
    end
    return weight_t'(1);
  endfunction

  // Square the errors of the lane set and add groups of 16 lanes, S10
  logic [N_LANES-1:0][SQUARE_W-1:0] square;

  // The square of -128 is 2**14, so SQUARE_W bits hold every square as a signed product
  always_comb begin
    logic signed [SQUARE_W-1:0] error;
    for (int lane = 0; lane < N_LANES; lane++) begin
      error = SQUARE_W'(e_i[lane]);
      square[lane] = lane_ok_i[lane] ? error * error : '0;
    end
  end

  group_t [N_GROUPS-1:0] group_sum;

  for (genvar group = 0; group < N_GROUPS; group++) begin : g_group
    jw_add_tree #(
        .N_INPUTS(LANE_GROUP),
        .VALUE_W (SQUARE_W),
        .SUM_W   (GROUP_W),
        .SIGNED  (1'b0)
    ) u_square_tree (
        .values_i(square[group*LANE_GROUP+:LANE_GROUP]),
        .sum_o   (group_sum[group])
    );
  end

  group_t [N_GROUPS-1:0] group_sum_s11;
  logic   [ ALPHA_W-1:0] alpha_s11;

  always_ff @(posedge clk) begin
    group_sum_s11 <= group_sum;
    alpha_s11     <= table_alpha_i;
  end

  // Add the groups, S11
  word_t word_sum;

  jw_add_tree #(
      .N_INPUTS(N_GROUPS),
      .VALUE_W (GROUP_W),
      .SUM_W   (WORD_W),
      .SIGNED  (1'b0)
  ) u_word_tree (
      .values_i(group_sum_s11),
      .sum_o   (word_sum)
  );

  word_t word_sum_s12;
  logic [ALPHA_W-1:0] alpha_s12;

  always_ff @(posedge clk) begin
    word_sum_s12 <= word_sum;
    alpha_s12    <= alpha_s11;
  end

  // Search registers
  jw_search_state_e state_q;
  logic [ALPHA_W-1:0] centre_q;
  logic [1:0] block_q;
  count_t count_q;
  side_t low_sum_q;
  side_t high_sum_q;
  dir_e dir_q;
  logic [SEARCH_REV_W-1:0] rev_q;
  logic [SEARCH_GROUPS_W-1:0] groups_q;
  logic [3:0] compare_valid_q;

  // Decode the restarts
  logic restart;
  logic running;
  logic group_restart;
  logic in_flight;

  assign restart = !cfg_i.search_enable || !cfg_i.alpha_enable || restore_i || first_capture_i
      || reload_i;
  assign running = state_q == SEARCH_RUN;
  assign group_restart = running && (!cdr_lock_i || cfg_i.alpha_freeze);
  assign in_flight = |compare_valid_q;

  // Form the trial values and the search value
  trial_t trial_low_wide;
  trial_t trial_high_wide;
  logic [ALPHA_W-1:0] trial_low;
  logic [ALPHA_W-1:0] trial_high;
  logic [ALPHA_W-1:0] trial;
  logic [ALPHA_W-1:0] hold_value;
  logic high_side;

  assign trial_low_wide = trial_t'(centre_q) - trial_t'(cfg_i.delta);
  assign trial_high_wide = trial_t'(centre_q) + trial_t'(cfg_i.delta);
  assign trial_low = ALPHA_W'(jw_clamp(
      CLAMP_W'(trial_low_wide), CLAMP_W'(0), CLAMP_W'(cfg_i.alpha_max)
  ));
  assign trial_high = ALPHA_W'(jw_clamp(
      CLAMP_W'(trial_high_wide), CLAMP_W'(0), CLAMP_W'(cfg_i.alpha_max)
  ));
  assign high_side = block_q[0] ^ block_q[1];
  assign trial = high_side ? trial_high : trial_low;
  assign hold_value = (centre_q > cfg_i.alpha_max) ? cfg_i.alpha_max : centre_q;

  assign value_o = (running && !cfg_i.alpha_freeze) ? trial : hold_value;
  assign search_on_o = state_q != SEARCH_PRE;

  // Count the words of a block, S12
  logic   counts;
  logic   measured;
  logic   last;
  logic   group_end;
  count_t block_length;
  count_t block_measured;
  side_t  low_sum_next;
  side_t  high_sum_next;

  assign block_measured = (cfg_i.block_words == '0) ? count_t'(1) : count_t'(cfg_i.block_words);
  assign block_length = count_t'(cfg_i.settle_words) + block_measured;
  assign counts = running && !group_restart && !in_flight && considered_i && alpha_s12 == trial;
  assign measured = count_q >= count_t'(cfg_i.settle_words);
  assign last = count_q + 1'b1 >= block_length;
  assign group_end = counts && last && block_q == 2'd3;

  assign low_sum_next = low_sum_q + ((counts && measured && !high_side) ? side_t'(word_sum_s12) : '0);
  assign high_sum_next = high_sum_q + ((counts && measured && high_side) ? side_t'(word_sum_s12) : '0);

  // Step the centre after the compare, four cycles after the group end
  compare_result_t compare_result_q;
  logic step;
  logic step_down;
  logic step_up;
  logic blocked;
  logic reversal;
  trial_t centre_wide;
  logic [ALPHA_W-1:0] centre_stepped;
  logic [SEARCH_REV_W-1:0] rev_next;
  logic [SEARCH_REV_W-1:0] rev_needed;

  assign step = running && !group_restart && compare_valid_q[3];
  assign step_down = compare_result_q.low_better;
  assign step_up = compare_result_q.high_better;
  assign blocked = (step_down && centre_q == '0)
      || (step_up && trial_t'(centre_q) + trial_t'(1) > trial_t'(cfg_i.alpha_max));
  assign reversal = blocked || (dir_q == DIR_DOWN && step_up) || (dir_q == DIR_UP && step_down);
  assign centre_wide = trial_t'(centre_q) + (step_up ? trial_t'(1) : '0) - (step_down ? trial_t'(1) : '0);
  assign centre_stepped = ALPHA_W'(jw_clamp(
      CLAMP_W'(centre_wide), CLAMP_W'(0), CLAMP_W'(cfg_i.alpha_max)
  ));
  assign rev_next = (reversal && rev_q != SEARCH_REV_W'(REV_MAX)) ? rev_q + 1'b1 : rev_q;
  assign rev_needed = (cfg_i.reversals == '0) ? SEARCH_REV_W'(1) : cfg_i.reversals;

  // Advance the state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEARCH_PRE;
    end else if (restart) begin
      state_q <= SEARCH_PRE;
    end else if (state_q == SEARCH_PRE && cdr_lock_i && !cfg_i.alpha_freeze) begin
      state_q <= SEARCH_RUN;
    end else if (step && rev_next >= rev_needed) begin
      state_q <= SEARCH_HELD;
    end
  end

  // Load the centre at the start and step it after each group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_q <= '0;
    end else if (!restart && state_q == SEARCH_PRE && cdr_lock_i && !cfg_i.alpha_freeze) begin
      centre_q <= (table_alpha_i > cfg_i.alpha_max) ? cfg_i.alpha_max : table_alpha_i;
    end else if (!restart && step && (step_down || step_up)) begin
      centre_q <= centre_stepped;
    end
  end

  // Keep the direction, the reversals and the groups of the search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_q    <= DIR_NONE;
      rev_q    <= '0;
      groups_q <= '0;
    end else if (restart || state_q == SEARCH_PRE) begin
      dir_q    <= DIR_NONE;
      rev_q    <= '0;
      groups_q <= '0;
    end else if (step) begin
      if (step_down) dir_q <= DIR_DOWN;
      if (step_up) dir_q <= DIR_UP;
      rev_q <= rev_next;
      if (groups_q != SEARCH_GROUPS_W'(GROUPS_MAX)) groups_q <= groups_q + 1'b1;
    end
  end

  // Count the block and add the measured words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q    <= '0;
      count_q    <= '0;
      low_sum_q  <= '0;
      high_sum_q <= '0;
    end else if (restart || !running || group_restart || group_end) begin
      block_q    <= '0;
      count_q    <= '0;
      low_sum_q  <= '0;
      high_sum_q <= '0;
    end else if (counts) begin
      low_sum_q  <= low_sum_next;
      high_sum_q <= high_sum_next;
      if (last) begin
        block_q <= block_q + 1'b1;
        count_q <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Compare pipeline, one valid bit per stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= '0;
    end else if (restart || !running || group_restart) begin
      compare_valid_q <= '0;
    end else begin
      compare_valid_q <= {compare_valid_q[2:0], group_end};
    end
  end

  // Take the sums and weights at the group end
  compare_in_t compare_in_q;

  always_ff @(posedge clk) begin
    if (group_end) begin
      compare_in_q.low_sum     <= low_sum_next;
      compare_in_q.high_sum    <= high_sum_next;
      compare_in_q.low_weight  <= weight_of(trial_low);
      compare_in_q.high_weight <= weight_of(trial_high);
    end
  end

  // Multiply the halves of each sum by the weight of the other side
  compare_part_t compare_part_q;

  always_ff @(posedge clk) begin
    if (compare_valid_q[0]) begin
      compare_part_q.low_by_high_lo <= part_low_t'(compare_in_q.low_sum[PART_LOW_W-1:0])
          * part_low_t'(compare_in_q.high_weight);
      compare_part_q.low_by_high_hi <= part_high_t'(compare_in_q.low_sum[SIDE_W-1:PART_LOW_W])
          * part_high_t'(compare_in_q.high_weight);
      compare_part_q.high_by_low_lo <= part_low_t'(compare_in_q.high_sum[PART_LOW_W-1:0])
          * part_low_t'(compare_in_q.low_weight);
      compare_part_q.high_by_low_hi <= part_high_t'(compare_in_q.high_sum[SIDE_W-1:PART_LOW_W])
          * part_high_t'(compare_in_q.low_weight);
    end
  end

  // Join the halves
  compare_product_t compare_product_q;

  always_ff @(posedge clk) begin
    if (compare_valid_q[1]) begin
      compare_product_q.low_product <= (product_t'(compare_part_q.low_by_high_hi) << PART_LOW_W)
          + product_t'(compare_part_q.low_by_high_lo);
      compare_product_q.high_product <= (product_t'(compare_part_q.high_by_low_hi) << PART_LOW_W)
          + product_t'(compare_part_q.high_by_low_lo);
    end
  end

  // Compare the weighted figures
  always_ff @(posedge clk) begin
    if (compare_valid_q[2]) begin
      compare_result_q.low_better <= compare_product_q.low_product < compare_product_q.high_product;
      compare_result_q.high_better <= compare_product_q.low_product > compare_product_q.high_product;
    end
  end

  // Status
  always_comb begin
    status_o           = '0;
    status_o.centre    = centre_q;
    status_o.state     = state_q;
    status_o.reversals = rev_q;
    status_o.groups    = groups_q;
  end

endmodule
