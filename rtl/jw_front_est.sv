// ADC-front background estimators

module jw_front_est
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  jw_est_cfg_t                                     cfg_i,
    input  logic                                            captured_i,
    input  logic         [$clog2(N_LANES+1)-1:0]            sat_limit_i,
    input  jw_d_t        [          N_LANES-1:0]            d_i,
    input  jw_e_t        [          N_LANES-1:0]            e_i,
    input  logic                                            valid_i,
    input  logic         [          N_LANES-1:0]            sat_lane_i,
    output jw_est_step_t [            N_EST-1:0]            step_o,
    output jw_est_term_e [          N_LANES-1:0][N_EST-1:0] term_o
);

  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int GROUP_COUNT_W = $clog2(LANE_GROUP + 1);
  localparam int GROUP_SUM_W = GROUP_COUNT_W + 1;
  localparam int LANE_COUNT_W = $clog2(N_LANES + 1);
  localparam int LANE_SUM_W = LANE_COUNT_W + 1;
  localparam int WORD_LEVELS = (N_GROUPS > 1) ? $clog2(N_GROUPS) : 1;
  localparam int WORD_LEAVES = 2 ** WORD_LEVELS;

  typedef logic signed [1:0] sign_t;

  typedef struct packed {
    logic  e_nonzero;
    logic  e_negative;
    jw_d_t d;
    logic  sat;
  } lane_sample_t;

  // Build checks
  if (2 * N_LANES >= 2 ** (EST_DELTA_W - 1)) begin : g_lanes_check
    $error("N_LANES of %0d does not fit EST_DELTA_W", N_LANES);
  end

  // Take the S10 word and keep the last lane of the word before it
  lane_sample_t [N_LANES-1:0] sample_s11;
  logic                       valid_s11;
  jw_d_t                      before_d_s11;
  logic                       before_sat_s11;
  logic                       before_valid_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s11       <= '0;
      valid_s11        <= 1'b0;
      before_d_s11     <= '0;
      before_sat_s11   <= 1'b0;
      before_valid_s11 <= 1'b0;
    end else begin
      for (int lane = 0; lane < N_LANES; lane++) begin
        sample_s11[lane].e_nonzero  <= e_i[lane] != '0;
        sample_s11[lane].e_negative <= e_i[lane][E_W-1];
        sample_s11[lane].d          <= d_i[lane];
        sample_s11[lane].sat        <= sat_lane_i[lane];
      end
      valid_s11        <= valid_i;
      before_d_s11     <= sample_s11[N_LANES-1].d;
      before_sat_s11   <= sample_s11[N_LANES-1].sat;
      before_valid_s11 <= valid_s11;
    end
  end

  // Form the terms, with lane 0 of the next word still at S10
  // An unused lane overrides the sign, so its test comes last.
  function automatic jw_est_term_e term_code(input logic used, input sign_t value);
    jw_est_term_e code;
    code = EST_TERM_ZERO;
    if (value > 0) code = EST_TERM_PLUS;
    if (value < 0) code = EST_TERM_MINUS;
    if (!used) code = EST_TERM_NONE;
    return code;
  endfunction

  jw_d_t [N_LANES+1:0] d_around;
  logic [N_LANES+1:0] sat_around;
  jw_est_term_e [N_LANES-1:0][N_EST-1:0] term;

  always_comb begin
    d_around[0]   = before_d_s11;
    sat_around[0] = before_sat_s11;
    for (int lane = 0; lane < N_LANES; lane++) begin
      d_around[lane+1]   = sample_s11[lane].d;
      sat_around[lane+1] = sample_s11[lane].sat;
    end
    d_around[N_LANES+1]   = d_i[0];
    sat_around[N_LANES+1] = sat_lane_i[0];
  end

  always_comb begin
    sign_t error_sign;
    sign_t level_sign;
    sign_t slope_sign;
    logic  lane_used;
    logic  skew_used;
    for (int lane = 0; lane < N_LANES; lane++) begin
      error_sign = sample_s11[lane].e_nonzero ? (sample_s11[lane].e_negative ? -2'sd1 : 2'sd1) : 2'sd0;
      level_sign = sample_s11[lane].d[D_W-1] ? 2'sd1 : -2'sd1;
      if (d_around[lane+2] > d_around[lane]) begin
        slope_sign = 2'sd1;
      end else if (d_around[lane+2] < d_around[lane]) begin
        slope_sign = -2'sd1;
      end else begin
        slope_sign = 2'sd0;
      end

      // The error of a lane is formed with the decision of the lane before
      lane_used = !sat_around[lane] && !sat_around[lane+1];
      skew_used = lane_used && !sat_around[lane+2];
      term[lane][EST_OFFSET] = term_code(lane_used, -error_sign);
      term[lane][EST_GAIN] = term_code(lane_used, -(error_sign * level_sign));
      term[lane][EST_SKEW] = term_code(skew_used, error_sign * slope_sign);
    end
  end

  // Count the used lanes, add the terms and count the marks of every group
  logic [   N_EST-1:0][     N_GROUPS-1:0][GROUP_COUNT_W-1:0] used_group;
  logic [   N_EST-1:0][     N_GROUPS-1:0][  GROUP_SUM_W-1:0] term_group;
  logic [N_GROUPS-1:0][GROUP_COUNT_W-1:0]                    sat_group;

  always_comb begin
    logic         [GROUP_COUNT_W-1:0] used_node[2*LANE_GROUP];
    logic signed  [  GROUP_SUM_W-1:0] term_node[2*LANE_GROUP];
    logic         [GROUP_COUNT_W-1:0] sat_node [2*LANE_GROUP];
    jw_est_term_e                     code;
    for (int group = 0; group < N_GROUPS; group++) begin
      used_node[0] = '0;
      term_node[0] = '0;
      sat_node[0]  = '0;
      for (int lane = 0; lane < LANE_GROUP; lane++) begin
        sat_node[LANE_GROUP+lane] = GROUP_COUNT_W'(sample_s11[group*LANE_GROUP+lane].sat);
      end
      for (int k = LANE_GROUP - 1; k >= 1; k--) begin
        sat_node[k] = sat_node[2*k] + sat_node[2*k+1];
      end
      sat_group[group] = sat_node[1];

      for (int est = 0; est < N_EST; est++) begin
        for (int lane = 0; lane < LANE_GROUP; lane++) begin
          code = term[group*LANE_GROUP+lane][est];
          used_node[LANE_GROUP+lane] = GROUP_COUNT_W'(code != EST_TERM_NONE);
          term_node[LANE_GROUP+lane] = (code == EST_TERM_PLUS) ? GROUP_SUM_W'(1) :
              (code == EST_TERM_MINUS) ? -GROUP_SUM_W'(1) : '0;
        end
        for (int k = LANE_GROUP - 1; k >= 1; k--) begin
          used_node[k] = used_node[2*k] + used_node[2*k+1];
          term_node[k] = term_node[2*k] + term_node[2*k+1];
        end
        used_group[est][group] = used_node[1];
        term_group[est][group] = term_node[1];
      end
    end
  end

  // Decide which words may update, with every field as it is now
  jw_est_ctrl_t [N_EST-1:0] ctrl;
  logic         [N_EST-1:0] word_ok;

  assign ctrl = cfg_i;
  assign word_ok[EST_OFFSET] = valid_s11 && captured_i;
  assign word_ok[EST_GAIN] = valid_s11 && captured_i;
  assign word_ok[EST_SKEW] = before_valid_s11 && valid_s11 && valid_i && captured_i;

  // Register the terms and group sums
  jw_est_term_e [     N_LANES-1:0][        N_EST-1:0]                    term_s12;
  logic         [       N_EST-1:0][     N_GROUPS-1:0][GROUP_COUNT_W-1:0] used_group_s12;
  logic         [       N_EST-1:0][     N_GROUPS-1:0][  GROUP_SUM_W-1:0] term_group_s12;
  logic         [    N_GROUPS-1:0][GROUP_COUNT_W-1:0]                    sat_group_s12;
  jw_est_ctrl_t [       N_EST-1:0]                                       ctrl_s12;
  logic         [       N_EST-1:0]                                       word_ok_s12;
  logic         [LANE_COUNT_W-1:0]                                       sat_limit_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_s12       <= '0;
      used_group_s12 <= '0;
      term_group_s12 <= '0;
      sat_group_s12  <= '0;
      ctrl_s12       <= '0;
      word_ok_s12    <= '0;
      sat_limit_s12  <= '0;
    end else begin
      term_s12       <= term;
      used_group_s12 <= used_group;
      term_group_s12 <= term_group;
      sat_group_s12  <= sat_group;
      ctrl_s12       <= ctrl;
      word_ok_s12    <= word_ok;
      sat_limit_s12  <= sat_limit_i;
    end
  end

  // Add the groups, padding the tree with zeros
  logic [       N_EST-1:0][LANE_COUNT_W-1:0] used_count;
  logic [       N_EST-1:0][  LANE_SUM_W-1:0] term_sum;
  logic [LANE_COUNT_W-1:0]                   sat_count;

  always_comb begin
    logic        [LANE_COUNT_W-1:0] used_node[2*WORD_LEAVES];
    logic signed [  LANE_SUM_W-1:0] term_node[2*WORD_LEAVES];
    logic        [LANE_COUNT_W-1:0] sat_node [2*WORD_LEAVES];
    for (int k = 0; k < 2 * WORD_LEAVES; k++) begin
      sat_node[k] = '0;
    end
    for (int group = 0; group < N_GROUPS; group++) begin
      sat_node[WORD_LEAVES+group] = LANE_COUNT_W'(sat_group_s12[group]);
    end
    for (int k = WORD_LEAVES - 1; k >= 1; k--) begin
      sat_node[k] = sat_node[2*k] + sat_node[2*k+1];
    end
    sat_count = sat_node[1];

    for (int est = 0; est < N_EST; est++) begin
      for (int k = 0; k < 2 * WORD_LEAVES; k++) begin
        used_node[k] = '0;
        term_node[k] = '0;
      end
      for (int group = 0; group < N_GROUPS; group++) begin
        used_node[WORD_LEAVES+group] = LANE_COUNT_W'(used_group_s12[est][group]);
        term_node[WORD_LEAVES+group] = LANE_SUM_W'($signed(term_group_s12[est][group]));
      end
      for (int k = WORD_LEAVES - 1; k >= 1; k--) begin
        used_node[k] = used_node[2*k] + used_node[2*k+1];
        term_node[k] = term_node[2*k] + term_node[2*k+1];
      end
      used_count[est] = used_node[1];
      term_sum[est]   = term_node[1];
    end
  end

  // Form the candidates used_count * t - term_sum, shifted by the step
  // Offset and gain take the first word of every 2**dec, and skew adds them all and closes on the last.
  // A word with fewer than two used lanes has zero updates and is not counted.
  jw_est_step_t [N_EST-1:0]                      step;
  logic         [N_EST-1:0]                      eligible;
  logic         [N_EST-1:0][EST_DEC_COUNT_W-1:0] dec_count_q;

  always_comb begin
    logic signed [    EST_DELTA_W-1:0] used_wide;
    logic signed [    EST_DELTA_W-1:0] sum_wide;
    logic signed [    EST_DELTA_W-1:0] plus_delta;
    logic signed [    EST_DELTA_W-1:0] zero_delta;
    logic signed [    EST_DELTA_W-1:0] minus_delta;
    logic        [EST_DEC_COUNT_W-1:0] dec_mask;
    for (int est = 0; est < N_EST; est++) begin
      used_wide = EST_DELTA_W'(used_count[est]);
      sum_wide = EST_DELTA_W'($signed(term_sum[est]));
      dec_mask = EST_DEC_COUNT_W'((1 << ctrl_s12[est].dec) - 1);
      eligible[est] = ctrl_s12[est].enable && !ctrl_s12[est].freeze && word_ok_s12[est]
          && (sat_count <= sat_limit_s12) && (used_count[est] >= LANE_COUNT_W'(EST_MIN_LANES));
      step[est].enable = ctrl_s12[est].enable;
      step[est].dec = ctrl_s12[est].dec;
      if (est == EST_SKEW) begin
        step[est].apply = eligible[est];
        step[est].close = eligible[est] && ((dec_count_q[est] & dec_mask) == dec_mask);
      end else begin
        step[est].apply = eligible[est] && ((dec_count_q[est] & dec_mask) == '0);
        step[est].close = 1'b0;
      end
      plus_delta = used_wide - sum_wide;
      zero_delta = -sum_wide;
      minus_delta = -used_wide - sum_wide;
      step[est].plus = EST_CAND_W'(plus_delta) <<< ctrl_s12[est].step;
      step[est].zero = EST_CAND_W'(zero_delta) <<< ctrl_s12[est].step;
      step[est].minus = EST_CAND_W'(minus_delta) <<< ctrl_s12[est].step;
    end
  end

  // Count eligible words for the decimation
  for (genvar est = 0; est < N_EST; est++) begin : g_dec_count
    logic dec_count_load;

    assign dec_count_load = !ctrl_s12[est].enable || eligible[est];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dec_count_q[est] <= '0;
      end else if (dec_count_load) begin
        dec_count_q[est] <= ctrl_s12[est].enable ? dec_count_q[est] + 1'b1 : '0;
      end
    end
  end

  // Register the update for the front
  jw_est_step_t [  N_EST-1:0]            step_s13;
  jw_est_term_e [N_LANES-1:0][N_EST-1:0] term_s13;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s13 <= '0;
      term_s13 <= '0;
    end else begin
      step_s13 <= step;
      term_s13 <= term_s12;
    end
  end

  assign step_o = step_s13;
  assign term_o = term_s13;

endmodule
