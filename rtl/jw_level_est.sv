// Level tables

module jw_level_est
  import jw_rxdsp_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  jw_thr_bank_t   thr_stage_i,
    // Only the threshold mark of the S7 word is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_flags_t      y_flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output jw_thr_tables_t tables_o,
    output jw_thr_bank_t   bank_active_o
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
    if (value > WIDE_W'(2 ** (LEVEL_W - 1) - 1)) begin
      return jw_level_t'(2 ** (LEVEL_W - 1) - 1);
    end
    if (value < WIDE_W'(-(2 ** (LEVEL_W - 1)))) begin
      return jw_level_t'(-(2 ** (LEVEL_W - 1)));
    end
    return jw_level_t'(value);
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

  // Derive the staged tables over two cycles
  level_products_t stage_products_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_products_q <= PRODUCTS_DEFAULT;
    end else begin
      stage_products_q <= level_products(thr_stage_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tables_o <= TABLES_DEFAULT;
    end else begin
      tables_o <= level_tables(stage_products_q);
    end
  end

  // Load the active bank on the marked S7 word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_o <= THR_BANK_DEFAULT;
    end else if (y_flags_i.thr_mark) begin
      bank_active_o <= thr_stage_i;
    end
  end

endmodule
