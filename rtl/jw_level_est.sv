// Level tables and table updates

module jw_level_est
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  jw_thr_bank_t                        thr_stage_i,
    input  logic                                thr_swap_i,
    input  logic                                thr_busy_i,
    input  logic                                thr_pending_i,
    input  jw_level_cfg_t                       cfg_i,
    input  logic                                cdr_enable_i,
    input  logic                                captured_i,
    input  logic                                cdr_lock_i,
    input  logic                                restore_i,
    input  logic                                first_capture_i,
    input  jw_flags_t                           y_flags_i,
    output jw_flags_t                           y_flags_o,
    input  jw_d_t             [    N_LANES-1:0] d_i,
    input  jw_e_t             [    N_LANES-1:0] e_i,
    input  jw_d_t                               d_prev_i,
    input  jw_flags_t                           flags_i,
    input  logic              [    N_LANES-1:0] sat_lane_i,
    input  logic              [SAT_LIMIT_W-1:0] sat_limit_i,
    output jw_thr_tables_t                      tables_o,
    output jw_thr_bank_t                        bank_active_o,
    output logic                                update_o,
    input  logic                                clear_count_i,
    output logic              [      CNT_W-1:0] update_count_o,
    output logic                                search_on_o,
    output jw_search_step_t                     search_step_o,
    output jw_search_status_t                   search_status_o
);

  localparam int ALPHA_PRODUCT_W = LEVEL_W + ALPHA_W + 2;
  localparam int WIDE_W = LEVEL_W + TAU_W + 1;
  localparam int PRODUCT_SHIFT = 6;
  localparam int PRODUCT_ROUND = 2 ** (PRODUCT_SHIFT - 1);

  // Products and thresholds, the first half of the table pipeline
  typedef struct packed {
    jw_level_t [N_LEVELS-1:0] level;
    jw_ref_t   [N_LEVELS-1:0] alpha_level;
    jw_level_t [N_THR-1:0]    threshold;
    jw_level_t [N_LEVELS-1:0] tau_level;
  } level_products_t;

  function automatic jw_level_t sat_level(input logic signed [WIDE_W-1:0] value);
    jw_level_t level;
    level = jw_level_t'(value);
    if (value > WIDE_W'(2 ** (LEVEL_W - 1) - 1)) begin
      level = jw_level_t'(2 ** (LEVEL_W - 1) - 1);
    end
    if (value < WIDE_W'(-(2 ** (LEVEL_W - 1)))) begin
      level = jw_level_t'(-(2 ** (LEVEL_W - 1)));
    end
    return level;
  endfunction

  function automatic level_products_t level_products(input jw_thr_bank_t bank);
    level_products_t products;
    logic signed [ALPHA_PRODUCT_W-1:0] alpha_product;
    logic signed [WIDE_W-1:0] tau_product;
    logic signed [REF_W-1:0] level_sum;
    for (int a = 0; a < N_LEVELS; a++) begin
      products.level[a] = bank.level[a];
      alpha_product = $signed({1'b0, bank.alpha}) * bank.level[a] + ALPHA_PRODUCT_W'(PRODUCT_ROUND);
      products.alpha_level[a] = REF_W'(alpha_product >>> PRODUCT_SHIFT);
      tau_product = bank.tau * bank.level[a] + WIDE_W'(PRODUCT_ROUND);
      products.tau_level[a] = sat_level(tau_product >>> PRODUCT_SHIFT);
    end
    for (int j = 0; j < N_THR; j++) begin
      level_sum = REF_W'(bank.level[j]) + REF_W'(bank.level[j+1]);
      if (bank.thr_manual) begin
        products.threshold[j] = bank.thr_offset[j];
      end else begin
        products.threshold[j] = sat_level(WIDE_W'(level_sum >>> 1) + WIDE_W'(bank.thr_offset[j]));
      end
    end
    return products;
  endfunction

  // Sums with alpha, the second half
  function automatic jw_thr_tables_t level_tables(input level_products_t products);
    jw_thr_tables_t tables;
    for (int a = 0; a < N_LEVELS; a++) begin
      for (int b = 0; b < N_LEVELS; b++) begin
        tables.ref_val[a][b] = REF_W'(products.level[a]) + products.alpha_level[b];
      end
      tables.level[a] = products.level[a];
      tables.tau_level[a] = products.tau_level[a];
    end
    for (int j = 0; j < N_THR; j++) begin
      for (int b = 0; b < N_LEVELS; b++) begin
        tables.spec_thr[j][b] = REF_W'(products.threshold[j]) + products.alpha_level[b];
      end
    end
    return tables;
  endfunction

  localparam level_products_t PRODUCTS_DEFAULT = level_products(THR_BANK_DEFAULT);
  localparam jw_thr_tables_t TABLES_DEFAULT = level_tables(PRODUCTS_DEFAULT);

  // Adapt the levels and alpha
  jw_thr_bank_t table_bank;
  jw_level_t [N_LEVELS-1:0] cand_level;
  logic [ALPHA_W-1:0] cand_alpha;
  logic cand_epoch;
  logic [N_LANES-1:0] adapt_search_lane_set;
  logic adapt_search_considered;
  logic adapt_search_reload;
  logic search_adapt_on;
  logic [ALPHA_W-1:0] search_adapt_value;

  jw_level_adapt #(
      .N_LANES(N_LANES)
  ) u_adapt (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_i             (cfg_i),
      .cdr_enable_i      (cdr_enable_i),
      .captured_i        (captured_i),
      .thr_busy_i        (thr_busy_i),
      .d_i               (d_i),
      .e_i               (e_i),
      .d_prev_i          (d_prev_i),
      .flags_i           (flags_i),
      .sat_lane_i        (sat_lane_i),
      .sat_limit_i       (sat_limit_i),
      .table_i           (table_bank),
      .search_on_i       (search_adapt_on),
      .search_value_i    (search_adapt_value),
      .lane_set_o        (adapt_search_lane_set),
      .alpha_considered_o(adapt_search_considered),
      .reload_o          (adapt_search_reload),
      .cand_level_o      (cand_level),
      .cand_alpha_o      (cand_alpha),
      .cand_epoch_o      (cand_epoch)
  );

  // Search alpha after lock
  jw_alpha_search #(
      .N_LANES(N_LANES)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_i          (cfg_i),
      .cdr_lock_i     (cdr_lock_i),
      .restore_i      (restore_i),
      .first_capture_i(first_capture_i),
      .reload_i       (adapt_search_reload),
      .lane_set_i     (adapt_search_lane_set),
      .e_i            (e_i),
      .sat_lane_i     (sat_lane_i),
      .tap_mark_i     (flags_i.tap_mark),
      .table_alpha_i  (table_bank.alpha),
      .considered_i   (adapt_search_considered),
      .search_on_o    (search_adapt_on),
      .value_o        (search_adapt_value),
      .step_o         (search_step_o),
      .status_o       (search_status_o)
  );

  assign search_on_o = search_adapt_on;

  // Issue an update when the candidate changes and the threshold bank is idle
  // The candidate of the epoch before a swap is never issued, and no update starts while a swap
  // request waits, so the swap always wins.
  logic upd_valid_q;
  jw_level_t [N_LEVELS-1:0] upd_level_q;
  logic [ALPHA_W-1:0] upd_alpha_q;
  logic table_epoch_q;
  logic cand_changed;
  logic issue;

  assign cand_changed = cand_level != table_bank.level || cand_alpha != table_bank.alpha;
  assign issue = (cfg_i.level_enable || cfg_i.alpha_enable) && !thr_busy_i && !thr_pending_i
      && cand_epoch == table_epoch_q && cand_changed;
  assign update_o = issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_epoch_q <= 1'b0;
    end else if (thr_swap_i) begin
      table_epoch_q <= !table_epoch_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else if (thr_swap_i || issue) begin
      upd_valid_q <= !thr_swap_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_level_q <= THR_BANK_DEFAULT.level;
      upd_alpha_q <= THR_BANK_DEFAULT.alpha;
    end else if (issue) begin
      upd_level_q <= cand_level;
      upd_alpha_q <= cand_alpha;
    end
  end

  // Replace the staged levels and alpha by the last update
  always_comb begin
    table_bank = thr_stage_i;
    if (upd_valid_q) begin
      table_bank.level = upd_level_q;
      table_bank.alpha = upd_alpha_q;
    end
  end

  // Mark the S7 word three cycles after the issue, when the tables have settled
  localparam int MARK_DELAY = 3;
  logic [MARK_DELAY-1:0] issue_delay_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_delay_q <= '0;
    end else begin
      issue_delay_q <= {issue_delay_q[MARK_DELAY-2:0], issue};
    end
  end

  always_comb begin
    y_flags_o = y_flags_i;
    y_flags_o.upd_mark = issue_delay_q[MARK_DELAY-1];
  end

  // Derive the staged tables over two cycles
  level_products_t stage_products_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_products_q <= PRODUCTS_DEFAULT;
    end else begin
      stage_products_q <= level_products(table_bank);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tables_o <= TABLES_DEFAULT;
    end else begin
      tables_o <= level_tables(stage_products_q);
    end
  end

  // Load the active bank on a marked S7 word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_o <= THR_BANK_DEFAULT;
    end else if (y_flags_o.thr_mark || y_flags_o.upd_mark) begin
      bank_active_o <= table_bank;
    end
  end

  // Count the updates, a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_count_o <= '0;
    end else if (clear_count_i) begin
      update_count_o <= '0;
    end else if (issue && update_count_o != '1) begin
      update_count_o <= update_count_o + 1'b1;
    end
  end

endmodule
