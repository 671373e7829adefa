// ADC front

module jw_adc_front
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  adc_valid_i,
    input  jw_adc_t      [N_LANES-1:0]            adc_data_i,
    input  logic                                  tap_swap_i,
    input  logic                                  thr_swap_i,
    input  logic                                  lane_wr_i,
    input  logic         [        1:0]            lane_sel_i,
    input  logic         [        8:0]            lane_index_i,
    input  logic         [        8:0]            lane_wdata_i,
    input  logic                                  lane_rd_i,
    output logic         [        8:0]            lane_rdata_o,
    input  jw_est_step_t [  N_EST-1:0]            est_step_i,
    input  jw_est_term_e [N_LANES-1:0][N_EST-1:0] est_term_i,
    output jw_xc_t       [N_LANES-1:0]            xc_o,
    output jw_flags_t                             xc_flags_o,
    output logic         [N_LANES-1:0]            xc_fs_o,
    output jw_skew_t     [N_LANES-1:0]            skew_o,
    input  logic                                  clear_sat_i,
    output logic         [  CNT_W-1:0]            sat_count_o
);

  localparam int LANE_DATA_W = 9;
  localparam int LANE_INDEX_W = 9;
  localparam int GROUP_INDEX_W = $clog2(LANE_GROUP);
  localparam int GROUP_SELECT_W = LANE_INDEX_W - GROUP_INDEX_W;
  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int OFFSET_SUM_W = ADC_W + OFFSET_FRAC + 1;
  localparam int PRODUCT_W = OFFSET_SUM_W + GAIN_W + 1;
  localparam int ROUND_SHIFT = $clog2(GAIN_ONE) + OFFSET_FRAC - 1;
  localparam int COUNT_VALUE_W = 2;
  localparam int WORD_COUNT_W = COUNT_VALUE_W + $clog2(N_LANES);
  localparam jw_adc_t ADC_MIN = jw_adc_t'(-(2 ** (ADC_W - 1)));
  localparam jw_adc_t ADC_MAX = jw_adc_t'(2 ** (ADC_W - 1) - 1);

  typedef enum logic [1:0] {
    LANE_SEL_OFFSET = 2'd0,
    LANE_SEL_GAIN   = 2'd1,
    LANE_SEL_SKEW   = 2'd2
  } lane_sel_e;

  // Per-lane corrections and skew estimates
  jw_offset_t [N_LANES-1:0] lane_offset;
  jw_gain_t   [N_LANES-1:0] lane_gain;
  jw_skew_t   [N_LANES-1:0] lane_skew;
  jw_skew_t   [N_LANES-1:0] lane_skew_port;

  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane_regs
    logic lane_hit;

    assign lane_hit = lane_wr_i && (lane_index_i == LANE_INDEX_W'(lane));

    jw_front_acc #(
        .VALUE_W     (OFFSET_W),
        .SIGNED_VALUE(1'b1),
        .RESET_VALUE (0)
    ) u_offset (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_i      (lane_hit && (lane_sel_i == LANE_SEL_OFFSET)),
        .write_value_i(lane_wdata_i[OFFSET_W-1:0]),
        .step_i       (est_step_i[EST_OFFSET]),
        .term_i       (est_term_i[lane][EST_OFFSET]),
        .value_o      (lane_offset[lane])
    );

    jw_front_acc #(
        .VALUE_W     (GAIN_W),
        .SIGNED_VALUE(1'b0),
        .RESET_VALUE (GAIN_ONE)
    ) u_gain (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_i      (lane_hit && (lane_sel_i == LANE_SEL_GAIN)),
        .write_value_i(lane_wdata_i[GAIN_W-1:0]),
        .step_i       (est_step_i[EST_GAIN]),
        .term_i       (est_term_i[lane][EST_GAIN]),
        .value_o      (lane_gain[lane])
    );

    jw_front_skew u_skew (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_i      (lane_hit && (lane_sel_i == LANE_SEL_SKEW)),
        .write_value_i(lane_wdata_i[SKEW_W-1:0]),
        .step_i       (est_step_i[EST_SKEW]),
        .term_i       (est_term_i[lane][EST_SKEW]),
        .estimate_o   (lane_skew[lane]),
        .port_o       (lane_skew_port[lane])
    );
  end

  assign skew_o = lane_skew_port;

  // Select the read lane within every group
  logic [N_LANES-1:0][LANE_DATA_W-1:0] lane_field;
  logic [N_GROUPS-1:0][LANE_DATA_W-1:0] group_field;
  logic [N_GROUPS-1:0][LANE_DATA_W-1:0] read_group_q;
  logic [GROUP_SELECT_W-1:0] read_group_select_q;
  logic read_pending_q;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      case (lane_sel_i)
        LANE_SEL_OFFSET: lane_field[lane] = LANE_DATA_W'(unsigned'(lane_offset[lane]));
        LANE_SEL_GAIN: lane_field[lane] = LANE_DATA_W'(lane_gain[lane]);
        LANE_SEL_SKEW: lane_field[lane] = LANE_DATA_W'(unsigned'(lane_skew[lane]));
        default: lane_field[lane] = '0;
      endcase
    end
    for (int group = 0; group < N_GROUPS; group++) begin
      group_field[group] = lane_field[group*LANE_GROUP+int'(lane_index_i[GROUP_INDEX_W-1:0])];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_group_q        <= '0;
      read_group_select_q <= '0;
    end else if (lane_rd_i) begin
      read_group_q        <= group_field;
      read_group_select_q <= lane_index_i[LANE_INDEX_W-1:GROUP_INDEX_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= lane_rd_i;
    end
  end

  // Select the read group
  logic [LANE_DATA_W-1:0] read_data;

  always_comb begin
    read_data = '0;
    for (int group = 0; group < N_GROUPS; group++) begin
      if (read_group_select_q == GROUP_SELECT_W'(group)) begin
        read_data = read_group_q[group];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_rdata_o <= '0;
    end else if (read_pending_q) begin
      lane_rdata_o <= read_data;
    end
  end

  // S1 input register
  // Samples are cleared in reset too, so the invalid words that follow a reset are known.
  jw_adc_t   [N_LANES-1:0] adc_data_s1;
  jw_flags_t               adc_flags_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_data_s1 <= '0;
    end else if (adc_valid_i) begin
      adc_data_s1 <= adc_data_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_flags_s1 <= '0;
    end else begin
      adc_flags_s1.valid    <= adc_valid_i;
      adc_flags_s1.sat      <= 1'b0;
      adc_flags_s1.tap_mark <= tap_swap_i;
      adc_flags_s1.thr_mark <= thr_swap_i;
    end
  end

  // Find full-scale samples
  logic [N_LANES-1:0] adc_full_scale;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      adc_full_scale[lane] = (adc_data_s1[lane] == ADC_MIN) || (adc_data_s1[lane] == ADC_MAX);
    end
  end

  // Apply offset and gain
  // The offset is in eighths of an LSB and xc in halves, so the product drops two more bits.
  jw_xc_t [N_LANES-1:0] xc_corrected;

  always_comb begin
    logic signed [OFFSET_SUM_W-1:0] offset_sum;
    logic signed [PRODUCT_W-1:0] product;
    for (int lane = 0; lane < N_LANES; lane++) begin
      offset_sum = OFFSET_SUM_W'($signed({adc_data_s1[lane], OFFSET_FRAC'(0)})) +
          OFFSET_SUM_W'(lane_offset[lane]);
      product = offset_sum * $signed({1'b0, lane_gain[lane]}) + PRODUCT_W'(2 ** (ROUND_SHIFT - 1));
      xc_corrected[lane] = XC_W'(product >>> ROUND_SHIFT);
    end
  end

  // S2 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xc_o <= '0;
    end else begin
      xc_o <= xc_corrected;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xc_flags_o <= '0;
    end else begin
      xc_flags_o     <= adc_flags_s1;
      xc_flags_o.sat <= |adc_full_scale;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xc_fs_o <= '0;
    end else begin
      xc_fs_o <= adc_full_scale;
    end
  end

  // Count full-scale samples of valid words
  logic        [     N_LANES-1:0][COUNT_VALUE_W-1:0] count_value;
  logic                                              word_count_valid;
  logic signed [WORD_COUNT_W-1:0]                    word_count;

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      count_value[lane] = COUNT_VALUE_W'(adc_full_scale[lane]);
    end
  end

  jw_lane_sum #(
      .N_LANES(N_LANES),
      .VALUE_W(COUNT_VALUE_W),
      .SUM_W  (WORD_COUNT_W)
  ) u_sat_sum (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (adc_flags_s1.valid),
      .values_i(count_value),
      .valid_o (word_count_valid),
      .sum_o   (word_count)
  );

  // Accumulate with saturation, a clear wins
  logic [CNT_W-1:0] sat_count_q;
  logic [  CNT_W:0] count_sum;

  assign count_sum = {1'b0, sat_count_q} + (CNT_W + 1)'(unsigned'(word_count));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count_q <= '0;
    end else if (clear_sat_i) begin
      sat_count_q <= '0;
    end else if (word_count_valid) begin
      sat_count_q <= count_sum[CNT_W] ? '1 : count_sum[CNT_W-1:0];
    end
  end

  assign sat_count_o = sat_count_q;

endmodule
