// CDR phase detector

module jw_cdr_detector
  import jw_rxdsp_pkg::*;
#(
    parameter  int N_LANES      = N_LANES_DEFAULT,
    localparam int LANE_COUNT_W = $clog2(N_LANES + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic           [         E_W-2:0] e_thr_i,
    input  logic                              tracking_i,
    input  jw_d_t          [     N_LANES-1:0] d_i,
    input  jw_e_t          [     N_LANES-1:0] e_i,
    input  jw_d_t                             d_prev_i,
    // The sat and tap_mark flags take no part in the detector.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_flags_t                         flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [     N_LANES-1:0] sat_lane_i,
    // The detector uses only the level and tau_level tables.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_thr_tables_t                    tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed    [        PD_W-1:0] pd_sum_o,
    output logic           [LANE_COUNT_W-1:0] tr_count_o,
    output logic           [LANE_COUNT_W-1:0] err_count_o,
    output logic                              tracking_o,
    output logic                              valid_o
);

  localparam int DIFF_W = E_W + 2;
  localparam int TERM_W = DIFF_W + LEVEL_W;
  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int GROUP_W = TERM_W + $clog2(LANE_GROUP);
  localparam int GROUP_COUNT_W = $clog2(LANE_GROUP + 1);
  localparam jw_thr_tables_t TABLES_DEFAULT = jw_thr_tables(THR_BANK_DEFAULT);
  localparam jw_d_t D_LOW = '0;
  localparam jw_d_t D_HIGH = jw_d_t'(N_LEVELS - 1);

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;

  // Hold the active tables
  jw_level_t [N_LEVELS-1:0] level_q;
  jw_level_t [N_LEVELS-1:0] tau_level_q;
  jw_level_t [N_LEVELS-1:0] word_level;
  jw_level_t [N_LEVELS-1:0] word_tau_level;
  logic table_mark;

  assign table_mark = flags_i.thr_mark || flags_i.upd_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q     <= TABLES_DEFAULT.level;
      tau_level_q <= TABLES_DEFAULT.tau_level;
    end else if (table_mark) begin
      level_q     <= tables_i.level;
      tau_level_q <= tables_i.tau_level;
    end
  end

  // The marked word itself already uses the staged tables.
  assign word_level     = table_mark ? tables_i.level : level_q;
  assign word_tau_level = table_mark ? tables_i.tau_level : tau_level_q;

  // Keep the last error and saturation mark of the word
  jw_e_t e_last_q;
  logic  sat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_last_q   <= '0;
      sat_last_q <= 1'b0;
    end else begin
      e_last_q   <= e_i[N_LANES-1];
      sat_last_q <= sat_lane_i[N_LANES-1];
    end
  end

  // Add the outer levels once per word
  diff_t outer_levels;

  assign outer_levels = diff_t'(word_level[0]) + diff_t'(word_level[N_LEVELS-1]);

  // Select the lane factors, S10
  // The multiply waits for S11, so that the late table select and the wide fanout of the
  // table bits see only a select and an add in this cycle. The acquisition form is summed
  // without its minus sign, which the word sum puts back at S12. A lane counts toward NTR
  // when the word's form uses its term.
  jw_d_t [N_LANES:0] d_before;
  jw_e_t [N_LANES:0] e_before;
  logic [N_LANES:0] sat_before;
  diff_t [N_LANES-1:0] diff;
  jw_level_t [N_LANES-1:0] factor;
  logic [N_LANES-1:0] used;
  logic [N_LANES-1:0] err_large;

  assign d_before   = {d_i, d_prev_i};
  assign e_before   = {e_i, e_last_q};
  assign sat_before = {sat_lane_i, sat_last_q};

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      jw_d_t symbol;
      jw_d_t symbol_before;
      jw_e_t error;
      logic [E_W-1:0] magnitude;
      logic usable;
      logic change;
      logic outer;
      diff_t track_diff;
      diff_t acq_sum;

      symbol = d_i[lane];
      symbol_before = d_before[lane];
      usable = !sat_lane_i[lane] && !sat_before[lane];
      change = usable && (symbol != symbol_before);
      outer = usable && ((symbol == D_HIGH && symbol_before == D_LOW) ||
                         (symbol == D_LOW && symbol_before == D_HIGH));

      track_diff = diff_t'(word_tau_level[symbol]) - diff_t'(e_before[lane]);
      acq_sum = diff_t'(e_i[lane]) + diff_t'(e_before[lane]) + outer_levels;
      used[lane] = tracking_i ? change : outer;
      if (!used[lane]) begin
        diff[lane] = '0;
      end else if (tracking_i) begin
        diff[lane] = track_diff;
      end else begin
        diff[lane] = acq_sum;
      end
      factor[lane] = word_level[symbol];

      error = e_i[lane];
      magnitude = error[E_W-1] ? E_W'(-error) : E_W'(error);
      err_large[lane] = !sat_lane_i[lane] && (magnitude > {1'b0, e_thr_i});
    end
  end

  diff_t [N_LANES-1:0] diff_s11;
  jw_level_t [N_LANES-1:0] factor_s11;
  logic [N_LANES-1:0] used_s11;
  logic [N_LANES-1:0] err_large_s11;
  logic tracking_s11;
  logic valid_s11;

  always_ff @(posedge clk) begin
    diff_s11      <= diff;
    factor_s11    <= factor;
    used_s11      <= used;
    err_large_s11 <= err_large;
    tracking_s11  <= tracking_i;
  end

  // Multiply and add groups of 16 lanes, S11
  group_t [N_GROUPS-1:0] group_sum;
  group_count_t [N_GROUPS-1:0] group_tr;
  group_count_t [N_GROUPS-1:0] group_err;

  always_comb begin
    for (int group = 0; group < N_GROUPS; group++) begin
      group_sum[group] = '0;
      group_tr[group]  = '0;
      group_err[group] = '0;
      for (int k = 0; k < LANE_GROUP; k++) begin
        int lane;
        term_t term;

        lane = group * LANE_GROUP + k;
        term = term_t'(diff_s11[lane]) * term_t'(factor_s11[lane]);
        group_sum[group] = group_sum[group] + group_t'(term);
        group_tr[group] = group_tr[group] + group_count_t'(used_s11[lane]);
        group_err[group] = group_err[group] + group_count_t'(err_large_s11[lane]);
      end
    end
  end

  group_t [N_GROUPS-1:0] group_sum_s12;
  group_count_t [N_GROUPS-1:0] group_tr_s12;
  group_count_t [N_GROUPS-1:0] group_err_s12;
  logic tracking_s12;
  logic valid_s12;

  always_ff @(posedge clk) begin
    group_sum_s12 <= group_sum;
    group_tr_s12  <= group_tr;
    group_err_s12 <= group_err;
    tracking_s12  <= tracking_s11;
  end

  // Add the groups, S12
  // Form the negated sum beside the sum, so that the sign of the form costs a select.
  logic signed [PD_W-1:0] word_sum;
  logic signed [PD_W-1:0] word_sum_negated;
  logic [LANE_COUNT_W-1:0] word_tr;
  logic [LANE_COUNT_W-1:0] word_err;

  always_comb begin
    word_sum = '0;
    word_sum_negated = '0;
    word_tr = '0;
    word_err = '0;
    for (int group = 0; group < N_GROUPS; group++) begin
      word_sum = word_sum + PD_W'(group_sum_s12[group]);
      word_sum_negated = word_sum_negated - PD_W'(group_sum_s12[group]);
      word_tr = word_tr + LANE_COUNT_W'(group_tr_s12[group]);
      word_err = word_err + LANE_COUNT_W'(group_err_s12[group]);
    end
  end

  always_ff @(posedge clk) begin
    pd_sum_o    <= tracking_s12 ? word_sum : word_sum_negated;
    tr_count_o  <= word_tr;
    err_count_o <= word_err;
    tracking_o  <= tracking_s12;
  end

  // Delay the valid flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
      valid_o   <= 1'b0;
    end else begin
      valid_s11 <= flags_i.valid;
      valid_s12 <= valid_s11;
      valid_o   <= valid_s12;
    end
  end

endmodule
