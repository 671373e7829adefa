// Speculative DFE

module jw_dfe
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  jw_y_t          [N_LANES-1:0] y_i,
    input  jw_flags_t                    y_flags_i,
    input  logic           [N_LANES-1:0] y_sat_lane_i,
    input  jw_sat_limit_t                sat_limit_i,
    // The DFE reads only the threshold and reference parts of the tables
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_thr_tables_t               tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output jw_d_t          [N_LANES-1:0] d_o,
    output jw_e_t          [N_LANES-1:0] e_o,
    output jw_y_t          [N_LANES-1:0] y_o,
    output logic           [    D_W-1:0] d_prev_o,
    output jw_flags_t                    flags_o,
    output logic           [N_LANES-1:0] sat_lane_o,
    output logic                         sat_over_o,
    input  logic                         clear_sat_i,
    output logic           [  CNT_W-1:0] err_sat_count_o
);

  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int GROUP_COUNT_W = $clog2(LANE_GROUP + 1);
  localparam int WORD_COUNT_W = $clog2(N_LANES + 1);
  localparam int DIFF_W = REF_W + 1;
  localparam int E_MAX = 2 ** (E_W - 1) - 1;
  localparam int E_MIN = -(2 ** (E_W - 1));
  localparam jw_thr_tables_t TABLES_DEFAULT = jw_thr_tables(THR_BANK_DEFAULT);

  typedef jw_d_t [N_LEVELS-1:0] lane_map_t;
  typedef jw_ref_t [N_THR-1:0][N_LEVELS-1:0] spec_thr_t;
  typedef jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_table_t;

  // Active threshold tables, loaded by a swap or a table update
  logic      table_mark;
  spec_thr_t spec_thr_active;
  spec_thr_t compare_spec_thr;

  assign table_mark = y_flags_i.thr_mark || y_flags_i.upd_mark;
  assign compare_spec_thr = table_mark ? tables_i.spec_thr : spec_thr_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_thr_active <= TABLES_DEFAULT.spec_thr;
    end else if (table_mark) begin
      spec_thr_active <= tables_i.spec_thr;
    end
  end

  // Compare against the speculative thresholds
  lane_map_t [N_LANES-1:0] compare_map;

  always_comb begin
    jw_ref_t y_wide;
    for (int lane = 0; lane < N_LANES; lane++) begin
      y_wide = jw_ref_t'(y_i[lane]);
      for (int b = 0; b < N_LEVELS; b++) begin
        compare_map[lane][b] = D_W'(y_wide > compare_spec_thr[0][b])
            + D_W'(y_wide > compare_spec_thr[1][b]) + D_W'(y_wide > compare_spec_thr[2][b]);
      end
    end
  end

  // Register the lane maps
  lane_map_t [N_LANES-1:0] map_s8;
  jw_y_t     [N_LANES-1:0] y_s8;
  jw_flags_t               flags_s8;

  always_ff @(posedge clk) begin
    map_s8 <= compare_map;
    y_s8   <= y_i;
  end

  // Compose the maps across the word
  lane_map_t [N_LANES-1:0] prefix_map;

  jw_dfe_prefix #(
      .N_LANES(N_LANES)
  ) u_prefix (
      .map_i   (map_s8),
      .prefix_o(prefix_map)
  );

  lane_map_t [N_LANES-1:0] prefix_s9;
  jw_y_t     [N_LANES-1:0] y_s9;
  jw_flags_t               flags_s9;

  always_ff @(posedge clk) begin
    prefix_s9 <= prefix_map;
    y_s9      <= y_s8;
  end

  // Follow the word flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s8 <= '0;
      flags_s9 <= '0;
      flags_o  <= '0;
    end else begin
      flags_s8 <= y_flags_i;
      flags_s9 <= flags_s8;
      flags_o  <= flags_s9;
    end
  end

  // Carry the saturation marks and count them
  logic [N_LANES-1:0] sat_lane_s8;
  logic [N_LANES-1:0] sat_lane_s9;
  logic [N_GROUPS-1:0][GROUP_COUNT_W-1:0] sat_group_count;
  logic [N_GROUPS-1:0][GROUP_COUNT_W-1:0] sat_group_count_s8;
  logic [WORD_COUNT_W-1:0] sat_word_count;
  logic [WORD_COUNT_W-1:0] sat_word_count_s9;
  logic sat_over;

  always_comb begin
    for (int group = 0; group < N_GROUPS; group++) begin
      sat_group_count[group] = '0;
      for (int lane = 0; lane < LANE_GROUP; lane++) begin
        sat_group_count[group] += GROUP_COUNT_W'(y_sat_lane_i[group*LANE_GROUP+lane]);
      end
    end
  end

  always_comb begin
    sat_word_count = '0;
    for (int group = 0; group < N_GROUPS; group++) begin
      sat_word_count += WORD_COUNT_W'(sat_group_count_s8[group]);
    end
  end

  assign sat_over = (SAT_LIMIT_W + 1)'(sat_word_count_s9) > (SAT_LIMIT_W + 1)'(sat_limit_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_lane_s8        <= '0;
      sat_lane_s9        <= '0;
      sat_lane_o         <= '0;
      sat_group_count_s8 <= '0;
      sat_word_count_s9  <= '0;
      sat_over_o         <= 1'b0;
    end else begin
      sat_lane_s8        <= y_sat_lane_i;
      sat_lane_s9        <= sat_lane_s8;
      sat_lane_o         <= sat_lane_s9;
      sat_group_count_s8 <= sat_group_count;
      sat_word_count_s9  <= sat_word_count;
      sat_over_o         <= sat_over;
    end
  end

  // Track the references of the error stage
  // The marked word reaches this stage two cycles after it used the staged thresholds. The
  // staged tables hold still while a swap or update mark is in flight, so they are loaded again.
  ref_table_t ref_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_s9 <= TABLES_DEFAULT.ref_val;
    end else if (flags_s8.thr_mark || flags_s8.upd_mark) begin
      ref_s9 <= tables_i.ref_val;
    end
  end

  // Hold the carry at 0 until the first word after reset
  // The map registers are not reset, so their contents are ignored until real words fill them.
  logic fill_s8;
  logic fill_s9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_s8 <= 1'b0;
      fill_s9 <= 1'b0;
    end else begin
      fill_s8 <= 1'b1;
      fill_s9 <= fill_s8;
    end
  end

  // Select every decision from the carry
  jw_d_t carry_q;
  jw_d_t [N_LANES-1:0] select_d;
  jw_d_t [N_LANES-1:0] select_d_prev;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      select_d[lane] = prefix_s9[lane][carry_q];
    end
    select_d_prev[0] = carry_q;
    for (int lane = 1; lane < N_LANES; lane++) begin
      select_d_prev[lane] = select_d[lane-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else begin
      carry_q <= fill_s9 ? select_d[N_LANES-1] : '0;
    end
  end

  // Subtract the reference and saturate
  jw_e_t [N_LANES-1:0] select_e;
  logic  [N_LANES-1:0] select_clip;

  always_comb begin
    logic signed [DIFF_W-1:0] diff;
    for (int lane = 0; lane < N_LANES; lane++) begin
      diff = DIFF_W'(y_s9[lane]) - DIFF_W'(ref_s9[select_d[lane]][select_d_prev[lane]]);
      select_clip[lane] = 1'b1;
      if (diff > DIFF_W'(E_MAX)) begin
        select_e[lane] = E_W'(E_MAX);
      end else if (diff < DIFF_W'(E_MIN)) begin
        select_e[lane] = E_W'(E_MIN);
      end else begin
        select_e[lane] = E_W'(diff);
        select_clip[lane] = 1'b0;
      end
    end
  end

  // Register the S10 word
  logic [N_LANES-1:0] clip_s10;

  always_ff @(posedge clk) begin
    d_o      <= select_d;
    e_o      <= select_e;
    y_o      <= y_s9;
    d_prev_o <= carry_q;
    clip_s10 <= select_clip;
  end

  // Count clipped lanes per group
  logic [N_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [N_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_s11;
  logic                                   count_s11;

  always_comb begin
    for (int group = 0; group < N_GROUPS; group++) begin
      group_count[group] = '0;
      for (int lane = 0; lane < LANE_GROUP; lane++) begin
        group_count[group] += GROUP_COUNT_W'(clip_s10[group*LANE_GROUP+lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    group_count_s11 <= group_count;
  end

  // Add the groups
  logic [WORD_COUNT_W-1:0] word_count;
  logic [WORD_COUNT_W-1:0] word_count_s12;
  logic                    count_s12;

  always_comb begin
    word_count = '0;
    for (int group = 0; group < N_GROUPS; group++) begin
      word_count += WORD_COUNT_W'(group_count_s11[group]);
    end
  end

  always_ff @(posedge clk) begin
    word_count_s12 <= word_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_s11 <= 1'b0;
      count_s12 <= 1'b0;
    end else begin
      count_s11 <= flags_o.valid;
      count_s12 <= count_s11;
    end
  end

  // Accumulate with saturation, a clear wins
  logic [CNT_W:0] count_sum;

  assign count_sum = {1'b0, err_sat_count_o} + (CNT_W + 1)'(word_count_s12);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_sat_count_o <= '0;
    end else if (clear_sat_i) begin
      err_sat_count_o <= '0;
    end else if (count_s12) begin
      err_sat_count_o <= count_sum[CNT_W] ? '1 : count_sum[CNT_W-1:0];
    end
  end

endmodule
