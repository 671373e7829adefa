// Monitor layout wrapper without the histogram

module jw_mon_core_wrap
  import jw_rxdsp_pkg::*;
#(
    parameter  int N_LANES  = N_LANES_DEFAULT,
    parameter  bit MLSE_EN  = 1'b1,
    localparam int N_GROUPS = N_LANES / LANE_GROUP
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    rst_apb_n,
    input  jw_mon_req_t                                             reg_req_i,
    output jw_apb_word_t                                            reg_rdata_o,
    input  jw_y_t          [       N_LANES-1:0]                     y_i,
    input  jw_d_t          [       N_LANES-1:0]                     d_i,
    input  jw_e_t          [       N_LANES-1:0]                     e_i,
    input  jw_d_t                                                   d_prev_i,
    input  jw_flags_t                                               flags_i,
    input  jw_thr_tables_t                                          tables_i,
    input  jw_d_t          [       N_LANES-1:0]                     det_d_i,
    input  jw_flags_t                                               det_flags_i,
    input  logic                                                    at_limit_i,
    output logic           [      N_GROUPS-1:0][MON_HIST_SEL_W-1:0] hist_bin_o,
    output logic                                                    hist_clear_o,
    output logic                                                    hist_accumulate_o,
    output logic           [MON_HIST_SEL_W-1:0]                     hist_sel_o,
    input  logic           [     MON_BIN_W-1:0]                     hist_data_i
);

  localparam int SQ_W = 2 * E_W - 1;
  localparam int SUM_W = SQ_W + $clog2(N_LANES);
  localparam int LANE_CNT_W = $clog2(N_LANES + 1);
  localparam int HI_W = MON_ACC_W - APB_DATA_W;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [MON_ACC_W-1:0] acc_t;
  typedef logic [CNT_W-1:0] count_t;

  // Input flops
  // They stand for the flops of the neighbouring units. The control inputs are reset, the data
  // inputs are not, as in the units that drive them.
  jw_mon_req_t reg_req_q;
  jw_flags_t flags_q;
  jw_flags_t det_flags_q;
  logic at_limit_in_q;
  jw_y_t [N_LANES-1:0] y_q;
  jw_d_t [N_LANES-1:0] d_q;
  jw_e_t [N_LANES-1:0] e_q;
  jw_d_t d_prev_q;
  jw_thr_tables_t tables_q;
  jw_d_t [N_LANES-1:0] det_d_q;
  logic [MON_BIN_W-1:0] hist_data_q;

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      reg_req_q <= '0;
    end else begin
      reg_req_q <= reg_req_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q       <= '0;
      det_flags_q   <= '0;
      at_limit_in_q <= 1'b0;
    end else begin
      flags_q       <= flags_i;
      det_flags_q   <= det_flags_i;
      at_limit_in_q <= at_limit_i;
    end
  end

  always_ff @(posedge clk) begin
    y_q         <= y_i;
    d_q         <= d_i;
    e_q         <= e_i;
    d_prev_q    <= d_prev_i;
    tables_q    <= tables_i;
    det_d_q     <= det_d_i;
    hist_data_q <= hist_data_i;
  end

  // Take PWDATA in strobed bytes and OLD elsewhere
  function automatic word_t strobe_merge(input word_t old, input word_t data,
                                         input logic [APB_DATA_W/8-1:0] strobe);
    word_t merged;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // Add, stopping at the top
  function automatic acc_t add_acc(input acc_t value, input acc_t increment);
    logic [MON_ACC_W:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[MON_ACC_W] ? '1 : sum[MON_ACC_W-1:0];
  endfunction

  function automatic count_t add_count(input count_t value, input count_t increment);
    logic [CNT_W:0] sum;
    sum = {1'b0, value} + {1'b0, increment};
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // Decode the register port
  logic cmd_write;
  logic [1:0] cmd_bits;
  logic start;
  logic stop;
  logic clear;
  logic hist_advance;

  assign cmd_write = reg_req_q.write && reg_req_q.index == MON_IDX_CMD;
  assign cmd_bits = reg_req_q.wdata[1:0] & {2{reg_req_q.strb[0]}};
  assign start = cmd_write && cmd_bits == 2'b01;
  assign stop = cmd_write && cmd_bits == 2'b10;
  assign clear = cmd_write && cmd_bits == 2'b11;
  assign hist_advance = reg_req_q.read && reg_req_q.index == MON_IDX_HIST_DATA;

  // Configuration registers
  jw_mon_cfg_t cfg_q;
  word_t lanes_word;
  word_t hist_word;
  word_t slicer_word;

  assign lanes_word  = word_t'(cfg_q.lane_mask);
  assign hist_word   = {22'd0, cfg_q.hist_shift, 4'd0, cfg_q.hist_lane};
  assign slicer_word = word_t'(cfg_q.slicer_off);

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      cfg_q <= MON_CFG_DEFAULT;
    end else if (reg_req_q.write) begin
      word_t merged;
      unique case (reg_req_q.index)
        MON_IDX_WORDS: begin
          cfg_q.words <= strobe_merge(cfg_q.words, reg_req_q.wdata, reg_req_q.strb);
        end
        MON_IDX_LANES: begin
          merged = strobe_merge(lanes_word, reg_req_q.wdata, reg_req_q.strb);
          cfg_q.lane_mask <= merged[LANE_GROUP-1:0];
        end
        MON_IDX_HIST: begin
          merged = strobe_merge(hist_word, reg_req_q.wdata, reg_req_q.strb);
          cfg_q.hist_lane  <= merged[3:0];
          cfg_q.hist_shift <= merged[9:8];
        end
        MON_IDX_SLICER_OFF: begin
          merged = strobe_merge(slicer_word, reg_req_q.wdata, reg_req_q.strb);
          cfg_q.slicer_off <= merged[N_THR*LEVEL_W-1:0];
        end
        MON_IDX_HIST_SEL: begin
          if (reg_req_q.strb[0]) cfg_q.hist_sel <= reg_req_q.wdata[MON_HIST_SEL_W-1:0];
        end
        default: ;
      endcase
    end else if (hist_advance) begin
      cfg_q.hist_sel <= cfg_q.hist_sel + 1'b1;
    end
  end

  // Per-word terms, S11 and S12
  logic [N_GROUPS-1:0][MON_HIST_SEL_W-1:0] terms_hist_bin_s11;
  logic valid_s12;
  logic [SUM_W-1:0] noise_s12;
  logic [SUM_W-1:0] signal_s12;
  logic [LANE_CNT_W-1:0] symbols_s12;
  logic [N_THR-1:0][LANE_CNT_W-1:0] miss_s12;

  jw_mon_terms #(
      .N_LANES(N_LANES)
  ) u_terms (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_i        (cfg_q),
      .y_i          (y_q),
      .d_i          (d_q),
      .e_i          (e_q),
      .d_prev_i     (d_prev_q),
      .flags_i      (flags_q),
      .tables_i     (tables_q),
      .bin_s11_o    (terms_hist_bin_s11),
      .valid_s12_o  (valid_s12),
      .noise_s12_o  (noise_s12),
      .signal_s12_o (signal_s12),
      .symbols_s12_o(symbols_s12),
      .miss_s12_o   (miss_s12)
  );

  // Open and close the window
  logic   running_q;
  logic   running_next;
  logic   accumulate;
  logic   reached;
  logic   window_end;
  count_t words_q;
  count_t words_next;

  assign accumulate = running_q && valid_s12 && !start && !clear;
  assign words_next = add_count(words_q, count_t'(1));
  assign reached = cfg_q.words != '0 && words_next >= cfg_q.words;

  always_comb begin
    running_next = running_q;
    if (start) begin
      running_next = 1'b1;
    end else if (clear || stop || (accumulate && reached)) begin
      running_next = 1'b0;
    end
  end

  assign window_end = running_q && !running_next && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= running_next;
    end
  end

  // Set done once the SNR has settled
  localparam int DONE_DELAY = 4;
  logic [DONE_DELAY-1:0] end_delay_q;
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_delay_q <= '0;
      done_q <= 1'b0;
    end else if (start || clear) begin
      end_delay_q <= '0;
      done_q <= 1'b0;
    end else begin
      end_delay_q <= {end_delay_q[DONE_DELAY-2:0], window_end};
      if (end_delay_q[DONE_DELAY-1]) done_q <= 1'b1;
    end
  end

  // Accumulate the window
  acc_t symbols_q;
  acc_t noise_q;
  acc_t signal_q;
  count_t [N_THR-1:0] slicer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_q   <= '0;
      symbols_q <= '0;
      noise_q   <= '0;
      signal_q  <= '0;
      slicer_q  <= '0;
    end else if (start || clear) begin
      words_q   <= '0;
      symbols_q <= '0;
      noise_q   <= '0;
      signal_q  <= '0;
      slicer_q  <= '0;
    end else if (accumulate) begin
      words_q   <= words_next;
      symbols_q <= add_acc(symbols_q, acc_t'(symbols_s12));
      noise_q   <= add_acc(noise_q, acc_t'(noise_s12));
      signal_q  <= add_acc(signal_q, acc_t'(signal_s12));
      for (int j = 0; j < N_THR; j++) begin
        slicer_q[j] <= add_count(slicer_q[j], count_t'(miss_s12[j]));
      end
    end
  end

  // Register the histogram inputs where the histogram has its count and bin flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_clear_o      <= 1'b0;
      hist_accumulate_o <= 1'b0;
    end else begin
      hist_clear_o      <= start || clear;
      hist_accumulate_o <= accumulate;
    end
  end

  always_ff @(posedge clk) begin
    hist_bin_o <= terms_hist_bin_s11;
    hist_sel_o <= cfg_q.hist_sel;
  end

  // SNR estimate
  logic signed [MON_SNR_W-1:0] snr;

  jw_mon_snr u_snr (
      .clk     (clk),
      .rst_n   (rst_n),
      .signal_i(signal_q),
      .noise_i (noise_q),
      .snr_o   (snr)
  );

  // Count entries into the integrator limit
  logic   limit_q;
  logic   limit_prev_q;
  count_t limit_count_q;
  logic   limit_clear;

  assign limit_clear = reg_req_q.write && reg_req_q.index == MON_IDX_LIMIT_CNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q      <= 1'b0;
      limit_prev_q <= 1'b0;
    end else begin
      limit_q      <= at_limit_in_q;
      limit_prev_q <= limit_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_count_q <= '0;
    end else if (limit_clear) begin
      limit_count_q <= '0;
    end else if (limit_q && !limit_prev_q) begin
      limit_count_q <= add_count(limit_count_q, count_t'(1));
    end
  end

  // Compare the tentative and final decisions
  count_t det_count;

  if (MLSE_EN) begin : g_det
    logic det_clear;

    assign det_clear = reg_req_q.write && reg_req_q.index == MON_IDX_DET_CNT;

    jw_mon_det #(
        .N_LANES(N_LANES)
    ) u_det (
        .clk        (clk),
        .rst_n      (rst_n),
        .dfe_d_s10_i(d_q),
        .det_d_i    (det_d_q),
        .det_valid_i(det_flags_q.valid),
        .clear_i    (det_clear),
        .count_o    (det_count)
    );
  end else begin : g_no_det
    assign det_count = '0;
  end

  // Select the read data
  jw_apb_word_t reg_rdata;

  always_comb begin
    reg_rdata = '0;
    unique case (reg_req_q.index)
      MON_IDX_CMD:        reg_rdata[1:0] = {done_q, running_q};
      MON_IDX_WORDS:      reg_rdata = cfg_q.words;
      MON_IDX_LANES:      reg_rdata = lanes_word;
      MON_IDX_HIST:       reg_rdata = hist_word;
      MON_IDX_SLICER_OFF: reg_rdata = slicer_word;
      MON_IDX_HIST_SEL:   reg_rdata[MON_HIST_SEL_W-1:0] = cfg_q.hist_sel;
      MON_IDX_HIST_DATA:  reg_rdata[MON_BIN_W-1:0] = hist_data_q;
      MON_IDX_WORD_CNT:   reg_rdata = words_q;
      MON_IDX_SYMBOLS_LO: reg_rdata = symbols_q[APB_DATA_W-1:0];
      MON_IDX_SYMBOLS_HI: reg_rdata[HI_W-1:0] = symbols_q[MON_ACC_W-1:APB_DATA_W];
      MON_IDX_NOISE_LO:   reg_rdata = noise_q[APB_DATA_W-1:0];
      MON_IDX_NOISE_HI:   reg_rdata[HI_W-1:0] = noise_q[MON_ACC_W-1:APB_DATA_W];
      MON_IDX_SIGNAL_LO:  reg_rdata = signal_q[APB_DATA_W-1:0];
      MON_IDX_SIGNAL_HI:  reg_rdata[HI_W-1:0] = signal_q[MON_ACC_W-1:APB_DATA_W];
      MON_IDX_SNR:        reg_rdata = word_t'(snr);
      MON_IDX_LIMIT_CNT:  reg_rdata = limit_count_q;
      MON_IDX_DET_CNT:    reg_rdata = det_count;
      default: begin
        for (int j = 0; j < N_THR; j++) begin
          if (reg_req_q.index == MON_IDX_SLICER_CNT + MON_INDEX_W'(j)) reg_rdata = slicer_q[j];
        end
      end
    endcase
  end

  // Register the read data
  always_ff @(posedge clk) begin
    reg_rdata_o <= reg_rdata;
  end

endmodule
