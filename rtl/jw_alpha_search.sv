// Alpha search

module jw_alpha_search
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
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
    input  logic              [N_LANES-1:0] lane_set_i,
    input  jw_e_t             [N_LANES-1:0] e_i,
    input  logic              [N_LANES-1:0] sat_lane_i,
    input  logic                            tap_mark_i,
    input  logic              [ALPHA_W-1:0] table_alpha_i,
    input  logic                            considered_i,
    output logic                            search_on_o,
    output logic              [ALPHA_W-1:0] value_o,
    output jw_search_step_t                 step_o,
    output jw_search_status_t               status_o
);

  localparam int PART_LANES = LANE_GROUP / 2;
  localparam int N_GROUPS = N_LANES / PART_LANES;
  localparam int TERM_W = 2 * E_W;
  localparam int GROUP_W = TERM_W + $clog2(PART_LANES);
  localparam int WORD_W = TERM_W + $clog2(N_LANES);
  localparam int CORR_W = WORD_W + SEARCH_WORDS_W;
  localparam int POWER_W = WORD_W + SEARCH_WORDS_W - 1;
  localparam int FIGURE_W = CORR_W + 7;
  localparam int BIASED_W = POWER_W + SEARCH_BIAS_W;
  localparam int COUNT_W = SEARCH_WORDS_W + 1;
  localparam int REV_MAX = 2 ** SEARCH_REV_W - 1;
  localparam int BLOCKS_MAX = 2 ** SEARCH_BLOCKS_W - 1;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic signed [FIGURE_W-1:0] figure_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    DIR_NONE = 2'd0,
    DIR_DOWN = 2'd1,
    DIR_UP   = 2'd2
  } dir_e;

  // Sums of a finished block
  typedef struct packed {
    corr_t  corr;
    power_t power;
  } block_sums_t;

  // Scaled terms of the figure
  typedef struct packed {
    figure_t corr_scaled;
    figure_t power_scaled;
  } figure_parts_t;

  typedef struct packed {
    logic positive;
    logic negative;
  } figure_sign_t;

  // Build check
  if (N_LANES % LANE_GROUP != 0) begin : g_lanes_check
    $error("N_LANES must be a multiple of %0d", LANE_GROUP);
  end

  // Keep the error and the marks of the last lanes for lanes 0 and 1 of the next word
  jw_e_t       error_last_q;
  logic  [1:0] sat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_last_q <= '0;
      sat_last_q   <= '0;
    end else begin
      error_last_q <= e_i[N_LANES-1];
      sat_last_q   <= sat_lane_i[N_LANES-1-:2];
    end
  end

  // Form the lag-1 products and the squares of the lane set, S10
  jw_e_t [  N_LANES:0] error_before;
  logic  [N_LANES+1:0] sat_before;
  term_t [N_LANES-1:0] corr_term;
  term_t [N_LANES-1:0] power_term;

  assign error_before = {e_i, error_last_q};
  assign sat_before   = {sat_lane_i, sat_last_q};

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      logic usable;
      usable = lane_set_i[lane] && !sat_before[lane+2] && !sat_before[lane+1] && !sat_before[lane];
      corr_term[lane] = usable ? term_t'(e_i[lane]) * term_t'(error_before[lane]) : '0;
      power_term[lane] = usable ? term_t'(e_i[lane]) * term_t'(e_i[lane]) : '0;
    end
  end

  // Add groups of 8 lanes
  // The products leave too little of the cycle for a tree of 16 lanes behind the port budget of
  // the error input, so the groups are half the usual size and the word sum takes the rest.
  group_t [N_GROUPS-1:0] corr_group;
  group_t [N_GROUPS-1:0] power_group;

  for (genvar group = 0; group < N_GROUPS; group++) begin : g_group
    jw_add_tree #(
        .N_INPUTS(PART_LANES),
        .VALUE_W (TERM_W),
        .SUM_W   (GROUP_W),
        .SIGNED  (1'b1)
    ) u_corr_tree (
        .values_i(corr_term[group*PART_LANES+:PART_LANES]),
        .sum_o   (corr_group[group])
    );

    jw_add_tree #(
        .N_INPUTS(PART_LANES),
        .VALUE_W (TERM_W),
        .SUM_W   (GROUP_W),
        .SIGNED  (1'b1)
    ) u_power_tree (
        .values_i(power_term[group*PART_LANES+:PART_LANES]),
        .sum_o   (power_group[group])
    );
  end

  group_t [N_GROUPS-1:0] corr_group_s11;
  group_t [N_GROUPS-1:0] power_group_s11;
  logic [ALPHA_W-1:0] alpha_s11;
  logic tap_mark_s11;

  always_ff @(posedge clk) begin
    corr_group_s11  <= corr_group;
    power_group_s11 <= power_group;
    alpha_s11       <= table_alpha_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_mark_s11 <= 1'b0;
    end else begin
      tap_mark_s11 <= tap_mark_i;
    end
  end

  // Add the groups, S11
  word_t corr_word;
  word_t power_word;

  jw_add_tree #(
      .N_INPUTS(N_GROUPS),
      .VALUE_W (GROUP_W),
      .SUM_W   (WORD_W),
      .SIGNED  (1'b1)
  ) u_corr_word_tree (
      .values_i(corr_group_s11),
      .sum_o   (corr_word)
  );

  jw_add_tree #(
      .N_INPUTS(N_GROUPS),
      .VALUE_W (GROUP_W),
      .SUM_W   (WORD_W),
      .SIGNED  (1'b1)
  ) u_power_word_tree (
      .values_i(power_group_s11),
      .sum_o   (power_word)
  );

  word_t corr_word_s12;
  word_t power_word_s12;
  logic [ALPHA_W-1:0] alpha_s12;
  logic tap_mark_s12;

  always_ff @(posedge clk) begin
    corr_word_s12  <= corr_word;
    power_word_s12 <= power_word;
    alpha_s12      <= alpha_s11;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_mark_s12 <= 1'b0;
    end else begin
      tap_mark_s12 <= tap_mark_s11;
    end
  end

  // Search registers
  jw_search_state_e state_q;
  logic [ALPHA_W-1:0] centre_q;
  logic [SEARCH_WORDS_W-1:0] start_count_q;
  count_t count_q;
  corr_t corr_q;
  power_t power_q;
  dir_e dir_q;
  logic [SEARCH_REV_W-1:0] rev_q;
  logic [SEARCH_BLOCKS_W-1:0] blocks_q;
  logic [2:0] compare_valid_q;

  // Decode the restarts
  logic restart;
  logic running;
  logic block_restart;
  logic in_flight;
  logic entering;

  assign restart = !cfg_i.search_enable || !cfg_i.alpha_enable || restore_i || first_capture_i
      || reload_i;
  assign running = state_q == SEARCH_RUN;
  assign block_restart = running && (!cdr_lock_i || cfg_i.alpha_freeze);
  assign in_flight = |compare_valid_q;
  assign entering = state_q == SEARCH_PRE && !restart && cdr_lock_i && !cfg_i.alpha_freeze;

  // Present the centre within alpha_max
  assign value_o = (centre_q > cfg_i.alpha_max) ? cfg_i.alpha_max : centre_q;
  assign search_on_o = state_q != SEARCH_PRE;

  // Count the words of the start and of a block, S12
  logic   counts;
  logic   starting;
  logic   measured;
  logic   last;
  logic   block_end;
  count_t block_length;
  count_t block_measured;

  assign block_measured = (cfg_i.block_words == '0) ? count_t'(1) : count_t'(cfg_i.block_words);
  assign block_length = count_t'(cfg_i.settle_words) + block_measured;
  assign counts = running && !tap_mark_s12 && !block_restart && !in_flight && considered_i
      && alpha_s12 == value_o;
  assign starting = start_count_q < cfg_i.start_words;
  assign measured = count_q >= count_t'(cfg_i.settle_words);
  assign last = count_q + 1'b1 >= block_length;
  assign block_end = counts && !starting && last;

  // Add the word before the decision to take it, so the count logic reaches only the select
  corr_t  corr_added;
  power_t power_added;
  corr_t  corr_next;
  power_t power_next;

  assign corr_added  = corr_q + corr_t'(corr_word_s12);
  assign power_added = power_q + power_t'(power_word_s12);
  assign corr_next   = (counts && !starting && measured) ? corr_added : corr_q;
  assign power_next  = (counts && !starting && measured) ? power_added : power_q;

  // Step the centre three cycles after the block end
  figure_sign_t figure_sign_q;
  logic step;
  logic step_down;
  logic step_up;
  logic blocked;
  logic reversal;
  logic [SEARCH_REV_W-1:0] rev_next;
  logic [SEARCH_REV_W-1:0] rev_needed;

  assign step = running && !block_restart && compare_valid_q[2];
  assign step_down = figure_sign_q.positive;
  assign step_up = figure_sign_q.negative;
  assign blocked = (step_down && centre_q == '0) || (step_up && centre_q >= cfg_i.alpha_max);
  assign reversal = blocked || (dir_q == DIR_DOWN && step_up) || (dir_q == DIR_UP && step_down);
  assign rev_next = (reversal && rev_q != SEARCH_REV_W'(REV_MAX)) ? rev_q + 1'b1 : rev_q;
  assign rev_needed = (cfg_i.reversals == '0) ? SEARCH_REV_W'(1) : cfg_i.reversals;

  // Advance the state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEARCH_PRE;
    end else if (restart) begin
      state_q <= SEARCH_PRE;
    end else if (entering) begin
      state_q <= SEARCH_RUN;
    end else if (step && rev_next >= rev_needed) begin
      state_q <= SEARCH_HELD;
    end
  end

  // Load the centre at the start and step it after each block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_q <= '0;
    end else if (entering) begin
      centre_q <= (table_alpha_i > cfg_i.alpha_max) ? cfg_i.alpha_max : table_alpha_i;
    end else if (!restart && step && step_down && !blocked) begin
      centre_q <= centre_q - 1'b1;
    end else if (!restart && step && step_up && !blocked) begin
      centre_q <= centre_q + 1'b1;
    end
  end

  // Pulse the step to the c[5] accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_o <= '0;
    end else begin
      step_o.valid <= !restart && step && (step_down || step_up) && !blocked;
      step_o.up    <= step_up;
    end
  end

  // Keep the direction, the reversals and the blocks of the search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_q    <= DIR_NONE;
      rev_q    <= '0;
      blocks_q <= '0;
    end else if (restart || state_q == SEARCH_PRE) begin
      dir_q    <= DIR_NONE;
      rev_q    <= '0;
      blocks_q <= '0;
    end else if (step) begin
      if (step_down) dir_q <= DIR_DOWN;
      if (step_up) dir_q <= DIR_UP;
      rev_q <= rev_next;
      if (blocks_q != SEARCH_BLOCKS_W'(BLOCKS_MAX)) blocks_q <= blocks_q + 1'b1;
    end
  end

  // Count the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_count_q <= '0;
    end else if (restart || !running || tap_mark_s12) begin
      start_count_q <= '0;
    end else if (counts && starting) begin
      start_count_q <= start_count_q + 1'b1;
    end
  end

  // Count the block and add the measured words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      corr_q  <= '0;
      power_q <= '0;
    end else if (restart || !running || tap_mark_s12 || block_restart || block_end) begin
      count_q <= '0;
      corr_q  <= '0;
      power_q <= '0;
    end else if (counts && !starting) begin
      count_q <= count_q + 1'b1;
      corr_q  <= corr_next;
      power_q <= power_next;
    end
  end

  // Compare pipeline, one valid bit per stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= '0;
    end else if (restart || !running || block_restart) begin
      compare_valid_q <= '0;
    end else begin
      compare_valid_q <= {compare_valid_q[1:0], block_end};
    end
  end

  // Take the sums at the block end
  block_sums_t block_sums_q;

  always_ff @(posedge clk) begin
    if (block_end) begin
      block_sums_q.corr  <= corr_next;
      block_sums_q.power <= power_next;
    end
  end

  // Scale the correlation and the power
  figure_parts_t figure_parts_q;

  always_ff @(posedge clk) begin
    if (compare_valid_q[0]) begin
      figure_parts_q.corr_scaled <= figure_t'(block_sums_q.corr) <<< 6;
      figure_parts_q.power_scaled <= figure_t'(BIASED_W'(block_sums_q.power)
          * BIASED_W'(cfg_i.lag_bias));
    end
  end

  // Take the sign of the figure
  figure_t figure;

  assign figure = figure_parts_q.corr_scaled + figure_parts_q.power_scaled;

  always_ff @(posedge clk) begin
    if (compare_valid_q[1]) begin
      figure_sign_q.positive <= figure > 0;
      figure_sign_q.negative <= figure < 0;
    end
  end

  // Status
  always_comb begin
    status_o           = '0;
    status_o.centre    = centre_q;
    status_o.state     = state_q;
    status_o.reversals = rev_q;
    status_o.blocks    = blocks_q;
  end

endmodule
