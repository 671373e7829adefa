// Monitor per-word terms

module jw_mon_terms
  import jw_rxdsp_pkg::*;
#(
    parameter  int N_LANES    = N_LANES_DEFAULT,
    localparam int N_GROUPS   = N_LANES / LANE_GROUP,
    localparam int SQ_W       = 2 * E_W - 1,
    localparam int SUM_W      = SQ_W + $clog2(N_LANES),
    localparam int LANE_CNT_W = $clog2(N_LANES + 1)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // The window length and the histogram read select are used elsewhere.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_mon_cfg_t                                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jw_y_t          [   N_LANES-1:0]                     y_i,
    input  jw_d_t          [   N_LANES-1:0]                     d_i,
    input  jw_e_t          [   N_LANES-1:0]                     e_i,
    input  jw_d_t                                               d_prev_i,
    // Only the valid flag and the threshold mark are measured.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_flags_t                                           flags_i,
    // The monitor uses the levels and the speculative thresholds only.
    input  jw_thr_tables_t                                      tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [  N_GROUPS-1:0][MON_HIST_SEL_W-1:0] bin_s11_o,
    output logic                                                valid_s12_o,
    output logic           [     SUM_W-1:0]                     noise_s12_o,
    output logic           [     SUM_W-1:0]                     signal_s12_o,
    output logic           [LANE_CNT_W-1:0]                     symbols_s12_o,
    output logic           [     N_THR-1:0][    LANE_CNT_W-1:0] miss_s12_o
);

  localparam jw_thr_tables_t TABLES_DEFAULT = jw_thr_tables(THR_BANK_DEFAULT);
  localparam int OFF_THR_W = REF_W + 1;
  localparam int RES_W = LEVEL_W + 2;
  localparam int BIN_W = $clog2(MON_BINS);
  localparam int LEVEL_SEL_W = MON_HIST_SEL_W - BIN_W;

  typedef logic [SQ_W-1:0] square_t;
  typedef logic signed [OFF_THR_W-1:0] off_thr_t;
  typedef logic signed [RES_W-1:0] residual_t;
  typedef logic signed [2*E_W-1:0] product_t;

  function automatic square_t square(input logic signed [E_W-1:0] value);
    // A square of an 8-bit value never reaches bit 15
    /* verilator lint_off UNUSEDSIGNAL */
    product_t product;
    /* verilator lint_on UNUSEDSIGNAL */
    product = value * value;
    return product[SQ_W-1:0];
  endfunction

  // Square the staged levels ahead of the mark
  // The staged tables settle within three cycles of a swap, long before the marked word
  // reaches S10, so a registered copy of their squares is current when the mark arrives.
  square_t [N_LEVELS-1:0] stage_square_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < N_LEVELS; a++) begin
        stage_square_q[a] <= square(TABLES_DEFAULT.level[a]);
      end
    end else begin
      for (int a = 0; a < N_LEVELS; a++) begin
        stage_square_q[a] <= square(tables_i.level[a]);
      end
    end
  end

  // Hold the active tables, taken on a swap mark or a table update mark as the DFE takes them
  logic table_mark;
  jw_level_t [N_LEVELS-1:0] level_q;
  jw_ref_t [N_THR-1:0][N_LEVELS-1:0] spec_thr_q;
  square_t [N_LEVELS-1:0] square_q;

  assign table_mark = flags_i.thr_mark || flags_i.upd_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= TABLES_DEFAULT.level;
      spec_thr_q <= TABLES_DEFAULT.spec_thr;
      for (int a = 0; a < N_LEVELS; a++) begin
        square_q[a] <= square(TABLES_DEFAULT.level[a]);
      end
    end else if (table_mark) begin
      level_q    <= tables_i.level;
      spec_thr_q <= tables_i.spec_thr;
      square_q   <= stage_square_q;
    end
  end

  // The marked word itself already uses the staged tables.
  jw_level_t [N_LEVELS-1:0] word_level;
  jw_ref_t [N_THR-1:0][N_LEVELS-1:0] word_spec_thr;
  square_t [N_LEVELS-1:0] word_square;

  assign word_level    = table_mark ? tables_i.level : level_q;
  assign word_spec_thr = table_mark ? tables_i.spec_thr : spec_thr_q;
  assign word_square   = table_mark ? stage_square_q : square_q;

  // Move the thresholds of the second slicer
  off_thr_t [N_THR-1:0][N_LEVELS-1:0] moved_thr;

  always_comb begin
    for (int j = 0; j < N_THR; j++) begin
      for (int b = 0; b < N_LEVELS; b++) begin
        moved_thr[j][b] = off_thr_t'(word_spec_thr[j][b]) + off_thr_t'(cfg_i.slicer_off[j]);
      end
    end
  end

  // Form the lane terms, S11
  logic [N_LANES-1:0] selected;
  square_t [N_LANES-1:0] noise;
  square_t [N_LANES-1:0] signal;
  logic [N_THR-1:0][N_LANES-1:0] miss;

  always_comb begin
    jw_d_t previous;
    logic  slicer;
    for (int i = 0; i < N_LANES; i++) begin
      previous = (i == 0) ? d_prev_i : d_i[(i+N_LANES-1)%N_LANES];
      selected[i] = cfg_i.lane_mask[i%LANE_GROUP];
      noise[i] = selected[i] ? square(e_i[i]) : '0;
      signal[i] = selected[i] ? word_square[d_i[i]] : '0;
      for (int j = 0; j < N_THR; j++) begin
        slicer = off_thr_t'(y_i[i]) > moved_thr[j][previous];
        miss[j][i] = selected[i] && (slicer != (d_i[i] > jw_d_t'(j)));
      end
    end
  end

  square_t [N_LANES-1:0] noise_q;
  square_t [N_LANES-1:0] signal_q;
  logic [N_THR-1:0][N_LANES-1:0] miss_q;
  logic [LANE_CNT_W-1:0] symbols_q;
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_q   <= '0;
      signal_q  <= '0;
      miss_q    <= '0;
      symbols_q <= '0;
      valid_q   <= 1'b0;
    end else begin
      noise_q   <= noise;
      signal_q  <= signal;
      miss_q    <= miss;
      symbols_q <= LANE_CNT_W'($countones(cfg_i.lane_mask) * N_GROUPS);
      valid_q   <= flags_i.valid;
    end
  end

  // Place the histogram lanes in their bins, S11
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_s11_o <= '0;
    end else begin
      for (int g = 0; g < N_GROUPS; g++) begin
        jw_y_t lane_y;
        jw_d_t lane_d;
        residual_t residual;
        residual_t shifted;
        lane_y   = y_i[g*LANE_GROUP+int'(cfg_i.hist_lane)];
        lane_d   = d_i[g*LANE_GROUP+int'(cfg_i.hist_lane)];
        residual = residual_t'(lane_y) - residual_t'(word_level[lane_d]);
        shifted  = (residual >>> cfg_i.hist_shift) + residual_t'(MON_BIN_CENTRE);
        if (shifted < 0) begin
          bin_s11_o[g] <= {LEVEL_SEL_W'(lane_d), BIN_W'(0)};
        end else if (shifted > residual_t'(MON_BINS - 1)) begin
          bin_s11_o[g] <= {LEVEL_SEL_W'(lane_d), BIN_W'(MON_BINS - 1)};
        end else begin
          bin_s11_o[g] <= {LEVEL_SEL_W'(lane_d), shifted[BIN_W-1:0]};
        end
      end
    end
  end

  // Sum the lanes, S12
  logic [N_LANES-1:0][SUM_W-1:0] noise_rows;
  logic [N_LANES-1:0][SUM_W-1:0] signal_rows;
  logic [SUM_W-1:0] noise_sum;
  logic [SUM_W-1:0] noise_carry;
  logic [SUM_W-1:0] signal_sum;
  logic [SUM_W-1:0] signal_carry;

  always_comb begin
    for (int i = 0; i < N_LANES; i++) begin
      noise_rows[i]  = SUM_W'(noise_q[i]);
      signal_rows[i] = SUM_W'(signal_q[i]);
    end
  end

  jw_csa_tree #(
      .N_ROWS(N_LANES),
      .WIDTH (SUM_W)
  ) u_noise_tree (
      .rows_i (noise_rows),
      .sum_o  (noise_sum),
      .carry_o(noise_carry)
  );

  jw_csa_tree #(
      .N_ROWS(N_LANES),
      .WIDTH (SUM_W)
  ) u_signal_tree (
      .rows_i (signal_rows),
      .sum_o  (signal_sum),
      .carry_o(signal_carry)
  );

  logic [N_THR-1:0][LANE_CNT_W-1:0] miss_count;

  for (genvar j = 0; j < N_THR; j++) begin : g_miss
    logic [N_LANES-1:0][LANE_CNT_W-1:0] miss_rows;
    logic [LANE_CNT_W-1:0] miss_sum;
    logic [LANE_CNT_W-1:0] miss_carry;

    always_comb begin
      for (int i = 0; i < N_LANES; i++) begin
        miss_rows[i] = LANE_CNT_W'(miss_q[j][i]);
      end
    end

    jw_csa_tree #(
        .N_ROWS(N_LANES),
        .WIDTH (LANE_CNT_W)
    ) u_miss_tree (
        .rows_i (miss_rows),
        .sum_o  (miss_sum),
        .carry_o(miss_carry)
    );

    assign miss_count[j] = miss_sum + miss_carry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_s12_o   <= '0;
      signal_s12_o  <= '0;
      symbols_s12_o <= '0;
      miss_s12_o    <= '0;
      valid_s12_o   <= 1'b0;
    end else begin
      noise_s12_o   <= noise_sum + noise_carry;
      signal_s12_o  <= signal_sum + signal_carry;
      symbols_s12_o <= symbols_q;
      miss_s12_o    <= miss_count;
      valid_s12_o   <= valid_q;
    end
  end

endmodule
