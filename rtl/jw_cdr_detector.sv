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
    input  jw_x_t          [     N_LANES-1:0] x_i,
    input  jw_d_t          [     N_LANES-1:0] d_i,
    input  jw_e_t          [     N_LANES-1:0] e_i,
    input  jw_d_t                             d_prev_i,
    // The sat flag takes no part in the detector.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_flags_t                         flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [     N_LANES-1:0] sat_lane_i,
    // The detector uses only the level and tau_level tables.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_thr_tables_t                    tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic signed    [        PD_W-1:0] pd_o,
    output logic signed    [        PD_W-1:0] q_o,
    output logic           [LANE_COUNT_W-1:0] tr_count_o,
    output logic           [LANE_COUNT_W-1:0] err_count_o,
    output logic                              tracking_o,
    output logic                              mark_o,
    output logic                              valid_o
);

  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int GROUP_W = CDR_TERM_W + $clog2(LANE_GROUP);
  localparam int WORD_W = CDR_TERM_W + $clog2(N_LANES);
  localparam int NORM_W = WORD_W + CDR_NORM_SHIFT;
  localparam int GROUP_COUNT_W = $clog2(LANE_GROUP + 1);
  localparam int SHIFT_W = $clog2(LANE_COUNT_W);
  localparam jw_thr_tables_t TABLES_DEFAULT = jw_thr_tables(THR_BANK_DEFAULT);
  localparam jw_d_t D_LOW = '0;
  localparam jw_d_t D_HIGH = jw_d_t'(N_LEVELS - 1);

  typedef logic signed [CDR_FACTOR_W-1:0] factor_t;
  typedef logic signed [CDR_TERM_W-1:0] term_t;
  typedef logic signed [GROUP_W-1:0] group_t;
  typedef logic signed [WORD_W-1:0] word_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;
  typedef logic [LANE_COUNT_W-1:0] count_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // Find the leading one of a count
  function automatic shift_t leading_one(input count_t count);
    shift_t position;
    position = '0;
    for (int bit_index = 0; bit_index < LANE_COUNT_W; bit_index++) begin
      if (count[bit_index]) position = shift_t'(bit_index);
    end
    return position;
  endfunction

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

  // Keep the last sample and saturation mark of the word
  jw_x_t x_last_q;
  logic  sat_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_last_q   <= '0;
      sat_last_q <= 1'b0;
    end else begin
      x_last_q   <= x_i[N_LANES-1];
      sat_last_q <= sat_lane_i[N_LANES-1];
    end
  end

  // Select the lane factors, S10
  // A lane whose term the word's form leaves out gets two zero factors, and a lane that the
  // form uses counts toward NTR.
  jw_d_t [N_LANES:0] d_before;
  logic [N_LANES:0] sat_before;
  jw_level_t [N_LANES:0] lane_level;
  factor_t [N_LANES-1:0] factor;
  jw_level_t [N_LANES-1:0] factor_before;
  logic [N_LANES-1:0] used;
  logic [N_LANES-1:0] err_large;

  assign d_before   = {d_i, d_prev_i};
  assign sat_before = {sat_lane_i, sat_last_q};

  always_comb begin
    for (int lane = 0; lane <= N_LANES; lane++) begin
      lane_level[lane] = word_level[d_before[lane]];
    end
  end

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      jw_d_t symbol;
      jw_d_t symbol_before;
      jw_e_t error;
      logic [E_W-1:0] magnitude;
      logic usable;
      logic change;
      logic outer;
      factor_t track_factor;

      symbol = d_i[lane];
      symbol_before = d_before[lane];
      usable = !sat_lane_i[lane] && !sat_before[lane];
      change = usable && (symbol != symbol_before);
      outer = usable && ((symbol == D_HIGH && symbol_before == D_LOW) ||
                         (symbol == D_LOW && symbol_before == D_HIGH));

      track_factor = factor_t'(lane_level[lane]) + factor_t'(word_tau_level[symbol]);
      used[lane] = tracking_i ? change : outer;
      if (!used[lane]) begin
        factor[lane] = '0;
      end else if (tracking_i) begin
        factor[lane] = track_factor;
      end else begin
        factor[lane] = factor_t'(lane_level[lane]);
      end
      factor_before[lane] = used[lane] ? lane_level[lane+1] : '0;

      error = e_i[lane];
      magnitude = error[E_W-1] ? E_W'(-error) : E_W'(error);
      err_large[lane] = !sat_lane_i[lane] && (magnitude > {1'b0, e_thr_i});
    end
  end

  jw_x_t [N_LANES-1:0] x_s11;
  jw_x_t x_first_before_s11;
  factor_t [N_LANES-1:0] factor_s11;
  jw_level_t [N_LANES-1:0] factor_before_s11;
  logic [N_LANES-1:0] used_s11;
  logic [N_LANES-1:0] err_large_s11;
  logic tracking_s11;
  logic valid_s11;

  always_ff @(posedge clk) begin
    x_s11              <= x_i;
    x_first_before_s11 <= x_last_q;
    factor_s11         <= factor;
    factor_before_s11  <= factor_before;
    used_s11           <= used;
    err_large_s11      <= err_large;
    tracking_s11       <= tracking_i;
  end

  // Multiply and add groups of 16 lanes, S11
  // The cursor term x[i]*A[i] reuses the factor of x[i-1], which is A[i] on a used lane.
  jw_x_t [N_LANES:0] x_before_s11;
  group_t [N_GROUPS-1:0] group_sum;
  group_t [N_GROUPS-1:0] group_cursor;
  group_count_t [N_GROUPS-1:0] group_tr;
  group_count_t [N_GROUPS-1:0] group_err;

  assign x_before_s11 = {x_s11, x_first_before_s11};

  always_comb begin
    for (int group = 0; group < N_GROUPS; group++) begin
      group_sum[group]    = '0;
      group_cursor[group] = '0;
      group_tr[group]     = '0;
      group_err[group]    = '0;
      for (int k = 0; k < LANE_GROUP; k++) begin
        int lane;
        term_t term;
        term_t cursor;

        lane = group * LANE_GROUP + k;
        term = term_t'(x_s11[lane]) * term_t'(factor_s11[lane])
            - term_t'(x_before_s11[lane]) * term_t'(factor_before_s11[lane]);
        cursor = term_t'(x_s11[lane]) * term_t'(factor_before_s11[lane]);
        group_sum[group] = group_sum[group] + group_t'(term);
        group_cursor[group] = group_cursor[group] + group_t'(cursor);
        group_tr[group] = group_tr[group] + group_count_t'(used_s11[lane]);
        group_err[group] = group_err[group] + group_count_t'(err_large_s11[lane]);
      end
    end
  end

  group_t [N_GROUPS-1:0] group_sum_s12;
  group_t [N_GROUPS-1:0] group_cursor_s12;
  group_count_t [N_GROUPS-1:0] group_tr_s12;
  group_count_t [N_GROUPS-1:0] group_err_s12;
  logic tracking_s12;
  logic valid_s12;

  always_ff @(posedge clk) begin
    group_sum_s12    <= group_sum;
    group_cursor_s12 <= group_cursor;
    group_tr_s12  <= group_tr;
    group_err_s12 <= group_err;
    tracking_s12  <= tracking_s11;
  end

  // Add the groups, S12
  word_t  word_sum;
  word_t  word_cursor;
  count_t word_tr;
  count_t word_err;

  always_comb begin
    word_sum    = '0;
    word_cursor = '0;
    word_tr     = '0;
    word_err    = '0;
    for (int group = 0; group < N_GROUPS; group++) begin
      word_sum    = word_sum + word_t'(group_sum_s12[group]);
      word_cursor = word_cursor + word_t'(group_cursor_s12[group]);
      word_tr  = word_tr + count_t'(group_tr_s12[group]);
      word_err = word_err + count_t'(group_err_s12[group]);
    end
  end

  word_t  word_sum_s13;
  word_t  word_cursor_s13;
  count_t word_tr_s13;
  count_t word_err_s13;
  logic   tracking_s13;
  logic   valid_s13;

  always_ff @(posedge clk) begin
    word_sum_s13    <= word_sum;
    word_cursor_s13 <= word_cursor;
    word_tr_s13  <= word_tr;
    word_err_s13 <= word_err;
    tracking_s13 <= tracking_s12;
  end

  // Normalize by the leading one of the count, S13
  // The top bits of the wide values only repeat their sign, because |P| and |Q| are bounded by
  // PD_W.
  shift_t count_msb;
  shift_t norm_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  norm_t norm_wide;
  norm_t cursor_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [PD_W-1:0] pd;
  logic signed [PD_W-1:0] cursor;

  assign count_msb = leading_one(word_tr_s13);
  assign norm_shift = (count_msb < shift_t'(CDR_NORM_MSB_MIN)) ? shift_t'(CDR_NORM_MSB_MIN) : count_msb;
  assign norm_wide = (norm_t'(word_sum_s13) <<< CDR_NORM_SHIFT) >>> norm_shift;
  assign pd = (word_tr_s13 == '0) ? '0 : norm_wide[PD_W-1:0];
  assign cursor_wide = (norm_t'(word_cursor_s13) <<< CDR_NORM_SHIFT) >>> norm_shift;
  assign cursor = (word_tr_s13 == '0) ? '0 : cursor_wide[PD_W-1:0];

  always_ff @(posedge clk) begin
    pd_o        <= pd;
    q_o         <= cursor;
    tr_count_o  <= word_tr_s13;
    err_count_o <= word_err_s13;
    tracking_o  <= tracking_s13;
  end

  // Delay the valid flag and the swap marks
  // The marks of a tap or threshold swap or restore travel with the word, valid or not, so that
  // the frequency detector can restart on the word where the banks change.
  logic mark_s11;
  logic mark_s12;
  logic mark_s13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s11 <= 1'b0;
      valid_s12 <= 1'b0;
      valid_s13 <= 1'b0;
      valid_o   <= 1'b0;
      mark_s11  <= 1'b0;
      mark_s12  <= 1'b0;
      mark_s13  <= 1'b0;
      mark_o    <= 1'b0;
    end else begin
      valid_s11 <= flags_i.valid;
      valid_s12 <= valid_s11;
      valid_s13 <= valid_s12;
      valid_o   <= valid_s13;
      mark_s11  <= flags_i.tap_mark || flags_i.thr_mark;
      mark_s12  <= mark_s11;
      mark_s13  <= mark_s12;
      mark_o    <= mark_s13;
    end
  end

endmodule
