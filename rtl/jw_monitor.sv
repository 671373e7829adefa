// Link monitors

module jw_monitor
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter bit MLSE_EN = 1'b1,
    // A layout of the monitor apart from its histogram builds it with HIST_EN = 0.
    parameter bit HIST_EN = 1'b1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    /* verilator lint_off SYNCASYNCNET */
    // The configuration is register-block state, so it resets with presetn.
    input  logic                         rst_apb_n,
    /* verilator lint_on SYNCASYNCNET */
    input  jw_mon_req_t                  reg_req_i,
    output jw_apb_word_t                 reg_rdata_o,
    input  jw_y_t          [N_LANES-1:0] y_i,
    input  jw_d_t          [N_LANES-1:0] d_i,
    input  jw_e_t          [N_LANES-1:0] e_i,
    input  jw_d_t                        d_prev_i,
    input  jw_flags_t                    flags_i,
    input  jw_thr_tables_t               tables_i,
    // The final decisions are compared only when the MLSE is built.
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_d_t          [N_LANES-1:0] det_d_i,
    input  jw_flags_t                    det_flags_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         at_limit_i
);

  localparam int N_GROUPS = N_LANES / LANE_GROUP;
  localparam int SQ_W = 2 * E_W - 1;
  localparam int SUM_W = SQ_W + $clog2(N_LANES);
  localparam int LANE_CNT_W = $clog2(N_LANES + 1);
  localparam int HI_W = MON_ACC_W - APB_DATA_W;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [MON_ACC_W-1:0] acc_t;
  typedef logic [CNT_W-1:0] count_t;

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

  assign cmd_write = reg_req_i.write && reg_req_i.index == MON_IDX_CMD;
  assign cmd_bits = reg_req_i.wdata[1:0] & {2{reg_req_i.strb[0]}};
  assign start = cmd_write && cmd_bits == 2'b01;
  assign stop = cmd_write && cmd_bits == 2'b10;
  assign clear = cmd_write && cmd_bits == 2'b11;
  assign hist_advance = reg_req_i.read && reg_req_i.index == MON_IDX_HIST_DATA;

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
    end else if (reg_req_i.write) begin
      // Merged words carry bits above their fields, which are never used
      /* verilator lint_off UNUSEDSIGNAL */
      word_t merged;
      /* verilator lint_on UNUSEDSIGNAL */
      unique case (reg_req_i.index)
        MON_IDX_WORDS: begin
          cfg_q.words <= strobe_merge(cfg_q.words, reg_req_i.wdata, reg_req_i.strb);
        end
        MON_IDX_LANES: begin
          merged = strobe_merge(lanes_word, reg_req_i.wdata, reg_req_i.strb);
          cfg_q.lane_mask <= merged[LANE_GROUP-1:0];
        end
        MON_IDX_HIST: begin
          merged = strobe_merge(hist_word, reg_req_i.wdata, reg_req_i.strb);
          cfg_q.hist_lane  <= merged[3:0];
          cfg_q.hist_shift <= merged[9:8];
        end
        MON_IDX_SLICER_OFF: begin
          merged = strobe_merge(slicer_word, reg_req_i.wdata, reg_req_i.strb);
          cfg_q.slicer_off <= merged[N_THR*LEVEL_W-1:0];
        end
        MON_IDX_HIST_SEL: begin
          if (reg_req_i.strb[0]) cfg_q.hist_sel <= reg_req_i.wdata[MON_HIST_SEL_W-1:0];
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
      .y_i          (y_i),
      .d_i          (d_i),
      .e_i          (e_i),
      .d_prev_i     (d_prev_i),
      .flags_i      (flags_i),
      .tables_i     (tables_i),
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

  // Histograms
  logic [MON_BIN_W-1:0] hist_data;

  if (HIST_EN) begin : g_hist
    jw_mon_hist #(
        .N_LANES(N_LANES)
    ) u_hist (
        .clk         (clk),
        .rst_n       (rst_n),
        .bin_s11_i   (terms_hist_bin_s11),
        .clear_i     (start || clear),
        .accumulate_i(accumulate),
        .sel_i       (cfg_q.hist_sel),
        .data_o      (hist_data)
    );
  end else begin : g_no_hist
    assign hist_data = '0;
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

  assign limit_clear = reg_req_i.write && reg_req_i.index == MON_IDX_LIMIT_CNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q      <= 1'b0;
      limit_prev_q <= 1'b0;
    end else begin
      limit_q      <= at_limit_i;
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

    assign det_clear = reg_req_i.write && reg_req_i.index == MON_IDX_DET_CNT;

    jw_mon_det #(
        .N_LANES(N_LANES)
    ) u_det (
        .clk        (clk),
        .rst_n      (rst_n),
        .dfe_d_s10_i(d_i),
        .det_d_i    (det_d_i),
        .det_valid_i(det_flags_i.valid),
        .clear_i    (det_clear),
        .count_o    (det_count)
    );
  end else begin : g_no_det
    // The DFE is the final detector here, so the two decisions never differ.
    assign det_count = '0;
  end

  // Select the read data
  always_comb begin
    reg_rdata_o = '0;
    unique case (reg_req_i.index)
      MON_IDX_CMD:        reg_rdata_o[1:0] = {done_q, running_q};
      MON_IDX_WORDS:      reg_rdata_o = cfg_q.words;
      MON_IDX_LANES:      reg_rdata_o = lanes_word;
      MON_IDX_HIST:       reg_rdata_o = hist_word;
      MON_IDX_SLICER_OFF: reg_rdata_o = slicer_word;
      MON_IDX_HIST_SEL:   reg_rdata_o[MON_HIST_SEL_W-1:0] = cfg_q.hist_sel;
      MON_IDX_HIST_DATA:  reg_rdata_o[MON_BIN_W-1:0] = hist_data;
      MON_IDX_WORD_CNT:   reg_rdata_o = words_q;
      MON_IDX_SYMBOLS_LO: reg_rdata_o = symbols_q[APB_DATA_W-1:0];
      MON_IDX_SYMBOLS_HI: reg_rdata_o[HI_W-1:0] = symbols_q[MON_ACC_W-1:APB_DATA_W];
      MON_IDX_NOISE_LO:   reg_rdata_o = noise_q[APB_DATA_W-1:0];
      MON_IDX_NOISE_HI:   reg_rdata_o[HI_W-1:0] = noise_q[MON_ACC_W-1:APB_DATA_W];
      MON_IDX_SIGNAL_LO:  reg_rdata_o = signal_q[APB_DATA_W-1:0];
      MON_IDX_SIGNAL_HI:  reg_rdata_o[HI_W-1:0] = signal_q[MON_ACC_W-1:APB_DATA_W];
      MON_IDX_SNR:        reg_rdata_o = word_t'(snr);
      MON_IDX_LIMIT_CNT:  reg_rdata_o = limit_count_q;
      MON_IDX_DET_CNT:    reg_rdata_o = det_count;
      default: begin
        for (int j = 0; j < N_THR; j++) begin
          if (reg_req_i.index == MON_IDX_SLICER_CNT + MON_INDEX_W'(j)) reg_rdata_o = slicer_q[j];
        end
      end
    endcase
  end

endmodule
