// APB register block

module jw_apb_regs
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter bit MLSE_EN = 1'b1,
    parameter bit MON_EN  = 1'b0
) (
    input  logic                             clk,
    /* verilator lint_off SYNCASYNCNET */
    // Both synchronized resets also gate PREADY and the swap marks as data, because the first
    // cycle after a release must already respond. Each comes straight from a synchronizer flop.
    input  logic                             rst_apb_n,
    input  logic                             rst_dp_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte lanes within a word are selected by PSTRB, so paddr bits 1:0 are ignored
    input  logic          [  APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  APB_DATA_W-1:0] pwdata,
    input  logic          [APB_DATA_W/8-1:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted and ignored
    input  logic          [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             pready,
    output logic          [  APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    output jw_cfg_t                          cfg_o,
    output jw_adapt_t                        adapt_cfg_o,
    output jw_est_cfg_t                      est_cfg_o,
    output jw_cmd_t                          cmd_o,
    input  jw_status_t                       status_i,
    output jw_taps_t                         tap_stage_o,
    output jw_thr_bank_t                     thr_stage_o,
    output logic                             tap_swap_o,
    output logic                             thr_swap_o,
    input  logic                             thr_update_i,
    output logic                             thr_busy_o,
    output logic                             thr_pending_o,
    output jw_level_cfg_t                    level_cfg_o,
    input  logic                             tap_swap_done_i,
    input  logic                             thr_swap_done_i,
    input  jw_taps_t                         tap_active_i,
    input  jw_thr_bank_t                     thr_active_i,
    output logic                             lane_wr_o,
    output logic          [             1:0] lane_sel_o,
    output logic          [             8:0] lane_index_o,
    output logic          [             8:0] lane_wdata_o,
    output logic                             lane_rd_o,
    input  logic          [             8:0] lane_rdata_i,
    output jw_mon_req_t                      mon_req_o,
    input  logic          [  APB_DATA_W-1:0] mon_rdata_i,
    output logic                             irq_o
);

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  // Fixed register offsets
  localparam addr_t ADDR_ID = 'h000;
  localparam addr_t ADDR_BUILD = 'h004;
  localparam addr_t ADDR_LANES = 'h008;
  localparam addr_t ADDR_IRQ_STATUS = 'h010;
  localparam addr_t ADDR_STATUS = 'h018;
  localparam addr_t ADDR_SWAP = 'h020;
  localparam addr_t ADDR_AGC_CODE = 'h04C;
  localparam addr_t ADDR_BL_VALUE = 'h054;
  localparam addr_t ADDR_ADC_SAT_CNT = 'h058;
  localparam addr_t ADDR_FFE_SAT_CNT = 'h05C;
  localparam addr_t ADDR_ERR_SAT_CNT = 'h060;
  localparam addr_t ADDR_CDR_FREQ = 'h430;
  localparam addr_t ADDR_CDR_PHASE = 'h434;
  localparam addr_t ADDR_PRBS_ERR_CNT = 'h504;
  localparam addr_t ADDR_PRBS_LOS_CNT = 'h508;
  localparam addr_t ADDR_LEVEL_UPD_CNT = 'h31C;

  localparam word_t ID_VALUE = 32'h4A57_0001;

  // Bank windows of 32 words
  localparam int BANK_WINDOW_LSB = 7;
  localparam int BANK_INDEX_W = BANK_WINDOW_LSB - 2;
  typedef logic [APB_ADDR_W-BANK_WINDOW_LSB-1:0] window_t;
  localparam window_t TAP_SHADOW_WINDOW = window_t'('h100 >> BANK_WINDOW_LSB);
  localparam window_t TAP_ACTIVE_WINDOW = window_t'('h180 >> BANK_WINDOW_LSB);
  localparam window_t THR_SHADOW_WINDOW = window_t'('h200 >> BANK_WINDOW_LSB);
  localparam window_t THR_ACTIVE_WINDOW = window_t'('h280 >> BANK_WINDOW_LSB);

  typedef logic [BANK_INDEX_W-1:0] bank_index_t;
  localparam bank_index_t TAP_WORDS = bank_index_t'(N_TAPS);

  // Threshold bank word order
  localparam bank_index_t THR_WORD_TOFF = bank_index_t'(N_LEVELS);
  localparam bank_index_t THR_WORD_ALPHA = THR_WORD_TOFF + bank_index_t'(N_THR);
  localparam bank_index_t THR_WORD_TAU = THR_WORD_ALPHA + 1'b1;
  localparam bank_index_t THR_WORD_MODE = THR_WORD_TAU + 1'b1;
  localparam bank_index_t THR_WORDS = THR_WORD_MODE + 1'b1;

  // Per-lane arrays at 0x2000, 0x2800 and 0x3000
  localparam int LANE_REGION_BIT = 13;
  localparam int LANE_ARRAY_LSB = 11;
  localparam int LANE_SEL_W = 2;
  localparam int LANE_INDEX_W = 9;
  localparam logic [LANE_SEL_W-1:0] LANE_OFFSET = 2'd0;
  localparam logic [LANE_SEL_W-1:0] LANE_GAIN = 2'd1;
  localparam logic [LANE_SEL_W-1:0] LANE_SKEW = 2'd2;
  localparam logic [LANE_SEL_W-1:0] LANE_UNUSED = 2'd3;
  localparam logic [LANE_INDEX_W:0] LANE_COUNT = (LANE_INDEX_W + 1)'(N_LANES);

  // A per-lane read returns in the third cycle of the access phase
  localparam int LANE_STEP_W = 2;
  localparam logic [LANE_STEP_W-1:0] LANE_STEP_LAST = 2'd2;

  localparam int IRQ_W = 3;

  // Monitor window at 0x700
  localparam int MON_WINDOW_LSB = MON_INDEX_W + 2;
  localparam logic [APB_ADDR_W-MON_WINDOW_LSB-1:0] MON_WINDOW = (APB_ADDR_W - MON_WINDOW_LSB)'('h700 >> MON_WINDOW_LSB);
  localparam int SWAP_W = 2;

  // Plain read-write registers
  typedef enum int {
    RW_SCRATCH,
    RW_IRQ_ENABLE,
    RW_EST_CTRL,
    RW_EST_OFFSET_CFG,
    RW_EST_GAIN_CFG,
    RW_EST_SKEW_CFG,
    RW_AGC_CTRL,
    RW_AGC_TARGET,
    RW_BL_CTRL,
    RW_SAT_LANE_LIMIT,
    RW_ADAPT_CTRL,
    RW_ADAPT_FREEZE,
    RW_ADAPT_LANES,
    RW_ADAPT_ANCHOR,
    RW_LEVEL_MEAN,
    RW_LEVEL_CTRL,
    RW_LEVEL_LANES,
    RW_CDR_CTRL,
    RW_CDR_GAIN,
    RW_CDR_TR_MIN,
    RW_CDR_FREQ_LIMIT,
    RW_CDR_SWEEP_STEP,
    RW_CDR_SWEEP_LIMIT,
    RW_LOCK_CTRL,
    RW_LOCK_MIN_WORDS,
    RW_LOCK_PD_THR,
    RW_LOCK_FREQ_THR,
    RW_LOCK_E_THR,
    RW_LOCK_E_MAX,
    RW_CDR_CAPTURE_THR,
    RW_OUT_CTRL,
    RW_PRBS_LOS_THR,
    RW_COUNT
  } rw_index_e;

  localparam int N_RW = RW_COUNT;

  typedef struct packed {
    addr_t offset;
    word_t mask;
    word_t reset;
  } rw_reg_t;

  function automatic rw_reg_t rw_reg(input int index);
    case (index)
      RW_SCRATCH:         return '{offset: 'h00C, mask: 'hFFFF_FFFF, reset: 'h0000_0000};
      RW_IRQ_ENABLE:      return '{offset: 'h014, mask: 'h0000_0007, reset: 'h0000_0000};
      RW_EST_CTRL:        return '{offset: 'h040, mask: 'h0000_0077, reset: 'h0000_0000};
      RW_EST_OFFSET_CFG:  return '{offset: 'h068, mask: 'h0000_0F07, reset: 'h0000_0000};
      RW_EST_GAIN_CFG:    return '{offset: 'h06C, mask: 'h0000_0F07, reset: 'h0000_0000};
      RW_EST_SKEW_CFG:    return '{offset: 'h070, mask: 'h0000_0F07, reset: 'h0000_0600};
      RW_AGC_CTRL:        return '{offset: 'h044, mask: 'h0000_07F7, reset: 'h0000_0144};
      RW_AGC_TARGET:      return '{offset: 'h048, mask: 'h0000_3F3F, reset: 'h0000_0220};
      RW_BL_CTRL:         return '{offset: 'h050, mask: 'h0000_00F7, reset: 'h0000_0044};
      RW_SAT_LANE_LIMIT:  return '{offset: 'h064, mask: 'h0000_01FF, reset: 'h0000_0024};
      RW_ADAPT_CTRL:      return '{offset: 'h300, mask: 'h00FF_FF07, reset: 'h0000_2A00};
      RW_ADAPT_FREEZE:    return '{offset: 'h304, mask: 'h00FF_FFFF, reset: 'h0000_0020};
      RW_ADAPT_LANES:     return '{offset: 'h308, mask: 'h0000_FFFF, reset: 'h0000_0000};
      RW_ADAPT_ANCHOR:    return '{offset: 'h30C, mask: 'h01FF_01FF, reset: 'h0000_0080};
      RW_LEVEL_MEAN:      return '{offset: 'h310, mask: 'h0000_00FF, reset: 'h0000_0000};
      RW_LEVEL_CTRL:      return '{offset: 'h314, mask: 'h3F03_07FF, reset: 'h3000_00A8};
      RW_LEVEL_LANES:     return '{offset: 'h318, mask: 'h0000_07FF, reset: 'h0000_0000};
      RW_CDR_CTRL:        return '{offset: 'h400, mask: 'h0000_0007, reset: 'h0000_0000};
      RW_CDR_GAIN:        return '{offset: 'h404, mask: 'h0000_1F1F, reset: 'h0000_0600};
      RW_CDR_TR_MIN:      return '{offset: 'h408, mask: 'h0000_00FF, reset: 'h0000_0010};
      RW_CDR_FREQ_LIMIT:  return '{offset: 'h40C, mask: 'h007F_FFFF, reset: 'h0004_0000};
      RW_CDR_SWEEP_STEP:  return '{offset: 'h410, mask: 'h0000_FFFF, reset: 'h0000_0048};
      RW_CDR_SWEEP_LIMIT: return '{offset: 'h414, mask: 'h007F_FFFF, reset: 'h0003_D000};
      RW_LOCK_CTRL:       return '{offset: 'h418, mask: 'h00FF_FF1F, reset: 'h0004_0307};
      RW_LOCK_MIN_WORDS:  return '{offset: 'h41C, mask: 'h0000_FFFF, reset: 'h0000_0040};
      RW_LOCK_PD_THR:     return '{offset: 'h420, mask: 'h00FF_FFFF, reset: 'h0000_16A8};
      RW_LOCK_FREQ_THR:   return '{offset: 'h424, mask: 'h00FF_FFFF, reset: 'h0000_2000};
      RW_LOCK_E_THR:      return '{offset: 'h428, mask: 'h0000_007F, reset: 'h0000_000C};
      RW_LOCK_E_MAX:      return '{offset: 'h42C, mask: 'h00FF_FFFF, reset: 'h0000_0800};
      RW_CDR_CAPTURE_THR: return '{offset: 'h438, mask: 'h00FF_FFFF, reset: 'h0000_0C00};
      RW_OUT_CTRL:        return '{offset: 'h500, mask: 'h0000_0007, reset: 'h0000_0000};
      RW_PRBS_LOS_THR:    return '{offset: 'h50C, mask: 'h0000_01FF, reset: 'h0000_0020};
      default:            return '0;
    endcase
  endfunction

  // Field layouts of the configuration registers
  typedef struct packed {
    logic [20:0] unused_31_11;
    logic [2:0]  step;
    logic [3:0]  window;
    logic        unused_3;
    logic        hold_sat;
    logic        freeze;
    logic        enable;
  } agc_ctrl_t;

  typedef struct packed {
    logic [17:0] unused_31_14;
    logic [5:0]  tolerance;
    logic [1:0]  unused_7_6;
    logic [5:0]  target;
  } agc_target_t;

  typedef struct packed {
    logic [23:0] unused_31_8;
    logic [3:0]  shift;
    logic        unused_3;
    logic        hold_sat;
    logic        freeze;
    logic        enable;
  } bl_ctrl_t;

  typedef struct packed {
    logic [28:0] unused_31_3;
    logic        hold_sat;
    logic        acq_enable;
    logic        enable;
  } cdr_ctrl_t;

  typedef struct packed {
    logic [24:0]      unused_31_7;
    logic [N_EST-1:0] freeze;
    logic             unused_3;
    logic [N_EST-1:0] enable;
  } est_ctrl_t;

  typedef struct packed {
    logic [19:0]           unused_31_12;
    logic [EST_DEC_W-1:0]  dec;
    logic [4:0]            unused_7_3;
    logic [EST_STEP_W-1:0] step;
  } est_knob_t;

  typedef struct packed {
    logic [18:0] unused_31_13;
    logic [4:0]  ki_shift;
    logic [2:0]  unused_7_5;
    logic [4:0]  kp_shift;
  } cdr_gain_t;

  typedef struct packed {
    logic [7:0] unused_31_24;
    logic [7:0] loss_count;
    logic [7:0] lock_count;
    logic [2:0] unused_7_5;
    logic [4:0] window;
  } lock_ctrl_t;

  typedef struct packed {
    logic [28:0] unused_31_3;
    logic        alpha_enable;
    logic        level_enable;
    logic        ffe_enable;
  } adapt_ctrl_t;

  typedef struct packed {
    logic [1:0]             unused_31_30;
    logic [ALPHA_W-1:0]     alpha_max;
    logic [5:0]             unused_23_18;
    logic                   alpha_freeze;
    logic                   level_freeze;
    logic [4:0]             unused_15_11;
    logic [LVL_DEC_W-1:0]   dec_shift;
    logic [LVL_SHIFT_W-1:0] alpha_shift;
    logic [LVL_SHIFT_W-1:0] level_shift;
  } level_ctrl_t;

  typedef struct packed {
    logic [20:0]              unused_31_11;
    logic [LANE_STRIDE_W-1:0] stride_shift;
    logic [LANE_FIRST_W-1:0]  first_lane;
  } level_lanes_t;

  typedef struct packed {
    logic [28:0] unused_31_3;
    logic        prbs_chk_enable;
    logic        prbs_gen_enable;
    logic        precode_enable;
  } out_ctrl_t;

  // Decoded register
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_RW,
    SEL_ID,
    SEL_BUILD,
    SEL_LANES,
    SEL_IRQ_STATUS,
    SEL_STATUS,
    SEL_SWAP,
    SEL_AGC_CODE,
    SEL_BL_VALUE,
    SEL_ADC_SAT_CNT,
    SEL_FFE_SAT_CNT,
    SEL_ERR_SAT_CNT,
    SEL_CDR_FREQ,
    SEL_CDR_PHASE,
    SEL_PRBS_ERR_CNT,
    SEL_PRBS_LOS_CNT,
    SEL_LEVEL_UPD_CNT,
    SEL_TAP_SHADOW,
    SEL_TAP_ACTIVE,
    SEL_THR_SHADOW,
    SEL_THR_ACTIVE,
    SEL_LANE,
    SEL_MON
  } reg_sel_e;

  // Take PWDATA in strobed bytes and OLD elsewhere
  function automatic word_t strobe_merge(input word_t old, input word_t data,
                                         input logic [APB_DATA_W/8-1:0] strobe);
    word_t merged;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return merged;
  endfunction

  // Read one word of a threshold bank
  function automatic word_t thr_word(input jw_thr_bank_t bank, input bank_index_t index,
                                     input logic sign_extend);
    word_t value;
    value = '0;
    if (index < THR_WORD_TOFF) begin
      value[LEVEL_W-1:0] = bank.level[index[1:0]];
      if (sign_extend) value[APB_DATA_W-1:LEVEL_W] = {(APB_DATA_W - LEVEL_W) {value[LEVEL_W-1]}};
    end else if (index < THR_WORD_ALPHA) begin
      value[LEVEL_W-1:0] = bank.thr_offset[2'(index-THR_WORD_TOFF)];
      if (sign_extend) value[APB_DATA_W-1:LEVEL_W] = {(APB_DATA_W - LEVEL_W) {value[LEVEL_W-1]}};
    end else if (index == THR_WORD_ALPHA) begin
      value[ALPHA_W-1:0] = bank.alpha;
    end else if (index == THR_WORD_TAU) begin
      value[TAU_W-1:0] = bank.tau;
      if (sign_extend) value[APB_DATA_W-1:TAU_W] = {(APB_DATA_W - TAU_W) {value[TAU_W-1]}};
    end else begin
      value[0] = bank.thr_manual;
    end
    return value;
  endfunction

  logic                            access;
  logic                            write_done;
  logic                            read_done;
  logic                            setup;
  logic                            lane_wait;
  logic                            swap_wait;
  word_t                           read_value;
  logic         [       IRQ_W-1:0] command_bits;

  addr_t                           addr_aligned;
  window_t                         addr_window;
  reg_sel_e                        addr_sel;
  logic         [        N_RW-1:0] addr_rw_hit;
  bank_index_t                     addr_bank_index;
  logic         [  LANE_SEL_W-1:0] addr_lane_array;
  logic         [LANE_INDEX_W-1:0] addr_lane_index;
  logic                            addr_read_only;
  logic                            addr_error;
  reg_sel_e                        sel_q;
  logic         [        N_RW-1:0] rw_hit_q;
  bank_index_t                     bank_index_q;
  logic         [  LANE_SEL_W-1:0] lane_array_q;
  logic         [LANE_INDEX_W-1:0] lane_index_q;
  logic                            error_q;
  logic         [ MON_INDEX_W-1:0] addr_mon_index;
  logic         [             1:0] addr_mon_kind;
  logic         [ MON_INDEX_W-1:0] mon_index_q;
  word_t                           rw_q               [N_RW];
  word_t                           rw_d               [N_RW];
  word_t                           rw_read;

  jw_taps_t                        tap_shadow_q;
  jw_thr_bank_t                    thr_shadow_q;
  logic                            tap_shadow_write;
  logic                            thr_shadow_write;

  logic         [      SWAP_W-1:0] swap_request;
  logic                            tap_request;
  logic                            thr_request;
  logic                            tap_inflight;
  logic                            thr_inflight;

  logic         [ LANE_STEP_W-1:0] lane_step_q;
  logic                            lane_read_needed;
  logic                            lane_gain_partial;
  logic                            lane_write_strobed;
  word_t                           lane_read_value;

  logic         [       IRQ_W-1:0] irq_status_q;
  logic         [       IRQ_W-1:0] irq_status_d;
  logic         [       IRQ_W-1:0] irq_event;
  logic         [       IRQ_W-1:0] irq_clear;
  logic         [       IRQ_W-1:0] irq_enable_d;
  logic                            irq_q;

  jw_cfg_t                         cfg;
  jw_cmd_t                         cmd;

  // Merged words and register layouts carry bits above their fields, which are never used
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                           tap_shadow_merged;
  word_t                           thr_shadow_merged;
  word_t                           lane_merged;
  agc_ctrl_t                       agc_ctrl;
  agc_target_t                     agc_target;
  bl_ctrl_t                        bl_ctrl;
  cdr_ctrl_t                       cdr_ctrl;
  est_ctrl_t                       est_ctrl;
  est_knob_t    [       N_EST-1:0] est_knob;
  cdr_gain_t                       cdr_gain;
  lock_ctrl_t                      lock_ctrl;
  out_ctrl_t                       out_ctrl;
  adapt_ctrl_t                     adapt_ctrl;
  level_ctrl_t                     level_ctrl;
  level_lanes_t                    level_lanes;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the address
  assign addr_aligned = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign addr_window = addr_aligned[APB_ADDR_W-1:BANK_WINDOW_LSB];
  assign addr_bank_index = addr_aligned[BANK_WINDOW_LSB-1:2];
  assign addr_lane_array = addr_aligned[LANE_ARRAY_LSB+:LANE_SEL_W];
  assign addr_lane_index = addr_aligned[2+:LANE_INDEX_W];
  assign addr_mon_index = addr_aligned[2+:MON_INDEX_W];
  assign addr_mon_kind = jw_mon_reg_kind(addr_mon_index);

  for (genvar r = 0; r < N_RW; r++) begin : g_rw_hit
    localparam rw_reg_t Reg = rw_reg(r);
    assign addr_rw_hit[r] = addr_aligned == Reg.offset;
  end

  always_comb begin
    addr_sel = SEL_NONE;
    unique case (addr_aligned)
      ADDR_ID:            addr_sel = SEL_ID;
      ADDR_BUILD:         addr_sel = SEL_BUILD;
      ADDR_LANES:         addr_sel = SEL_LANES;
      ADDR_IRQ_STATUS:    addr_sel = SEL_IRQ_STATUS;
      ADDR_STATUS:        addr_sel = SEL_STATUS;
      ADDR_SWAP:          addr_sel = SEL_SWAP;
      ADDR_AGC_CODE:      addr_sel = SEL_AGC_CODE;
      ADDR_BL_VALUE:      addr_sel = SEL_BL_VALUE;
      ADDR_ADC_SAT_CNT:   addr_sel = SEL_ADC_SAT_CNT;
      ADDR_FFE_SAT_CNT:   addr_sel = SEL_FFE_SAT_CNT;
      ADDR_ERR_SAT_CNT:   addr_sel = SEL_ERR_SAT_CNT;
      ADDR_CDR_FREQ:      addr_sel = SEL_CDR_FREQ;
      ADDR_CDR_PHASE:     addr_sel = SEL_CDR_PHASE;
      ADDR_PRBS_ERR_CNT:  addr_sel = SEL_PRBS_ERR_CNT;
      ADDR_PRBS_LOS_CNT:  addr_sel = SEL_PRBS_LOS_CNT;
      ADDR_LEVEL_UPD_CNT: addr_sel = SEL_LEVEL_UPD_CNT;
      default:            ;
    endcase

    if (|addr_rw_hit) addr_sel = SEL_RW;
    if (addr_window == TAP_SHADOW_WINDOW && addr_bank_index < TAP_WORDS) addr_sel = SEL_TAP_SHADOW;
    if (addr_window == TAP_ACTIVE_WINDOW && addr_bank_index < TAP_WORDS) addr_sel = SEL_TAP_ACTIVE;
    if (addr_window == THR_SHADOW_WINDOW && addr_bank_index < THR_WORDS) addr_sel = SEL_THR_SHADOW;
    if (addr_window == THR_ACTIVE_WINDOW && addr_bank_index < THR_WORDS) addr_sel = SEL_THR_ACTIVE;

    if (addr_aligned[LANE_REGION_BIT] && addr_lane_array != LANE_UNUSED
        && {1'b0, addr_lane_index} < LANE_COUNT) begin
      addr_sel = SEL_LANE;
    end

    if (MON_EN && addr_aligned[APB_ADDR_W-1:MON_WINDOW_LSB] == MON_WINDOW && addr_mon_kind[1]) begin
      addr_sel = SEL_MON;
    end
  end

  always_comb begin
    unique case (addr_sel)
      SEL_ID, SEL_BUILD, SEL_LANES, SEL_STATUS, SEL_BL_VALUE, SEL_CDR_FREQ, SEL_CDR_PHASE,
          SEL_TAP_ACTIVE, SEL_THR_ACTIVE:
      addr_read_only = 1'b1;
      SEL_MON: addr_read_only = addr_mon_kind[0];
      default: addr_read_only = 1'b0;
    endcase
  end

  assign addr_error = (addr_sel == SEL_NONE) || (pwrite && addr_read_only);

  // APB holds the address and direction from the setup phase on, so the decode is registered
  // there to keep paddr out of the access-phase paths. These flops have no reset because every
  // access phase follows the setup phase that loaded them, also when presetn falls in between.
  assign setup = psel && !penable;

  always_ff @(posedge clk) begin
    if (setup) begin
      sel_q <= addr_sel;
      rw_hit_q <= addr_rw_hit;
      bank_index_q <= addr_bank_index;
      lane_array_q <= addr_lane_array;
      lane_index_q <= addr_lane_index;
      error_q <= addr_error;
      mon_index_q <= addr_mon_index;
    end
  end

  // Hold PREADY for per-lane reads and for swaps of a bank in flight
  assign lane_gain_partial = lane_array_q == LANE_GAIN && ^pstrb[1:0];
  assign lane_read_needed = sel_q == SEL_LANE && (!pwrite || lane_gain_partial);
  assign lane_wait = lane_read_needed && lane_step_q != LANE_STEP_LAST;

  assign command_bits = pwdata[IRQ_W-1:0] & {IRQ_W{pstrb[0]}};
  assign swap_request = command_bits[SWAP_W-1:0];
  assign swap_wait = sel_q == SEL_SWAP && pwrite && |(swap_request &{thr_inflight, tap_inflight});

  assign access = psel && penable;
  assign pready = rst_apb_n && access && (error_q || !(lane_wait || swap_wait));
  assign pslverr = pready && error_q;
  assign write_done = pready && pwrite && !error_q;
  assign read_done = pready && !pwrite && !error_q;

  // Count the cycles of a per-lane read
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      lane_step_q <= '0;
    end else if (lane_read_needed || lane_step_q != '0) begin
      lane_step_q <= (access && lane_wait) ? lane_step_q + 1'b1 : '0;
    end
  end

  // Per-lane port
  assign lane_sel_o = lane_array_q;
  assign lane_index_o = lane_index_q;
  assign lane_rd_o = rst_apb_n && access && lane_read_needed && lane_step_q == '0;

  always_comb begin
    lane_read_value = '0;
    lane_read_value[GAIN_W-1:0] = lane_rdata_i;
    if (lane_array_q == LANE_OFFSET) begin
      lane_read_value = word_t'($signed(lane_rdata_i[OFFSET_W-1:0]));
    end else if (lane_array_q == LANE_SKEW) begin
      lane_read_value = word_t'($signed(lane_rdata_i[SKEW_W-1:0]));
    end
  end

  // A partial GAIN write reads the lane first, so the unstrobed byte keeps its value
  always_comb begin
    lane_merged = strobe_merge({{(APB_DATA_W - GAIN_W) {1'b0}}, lane_rdata_i}, pwdata, pstrb);
    lane_wdata_o = lane_merged[GAIN_W-1:0];
    lane_write_strobed = pstrb[0] || pstrb[1];
    if (lane_array_q == LANE_OFFSET) begin
      lane_wdata_o = {{(GAIN_W - OFFSET_W) {1'b0}}, lane_merged[OFFSET_W-1:0]};
      lane_write_strobed = pstrb[0];
    end else if (lane_array_q == LANE_SKEW) begin
      lane_wdata_o = {{(GAIN_W - SKEW_W) {1'b0}}, lane_merged[SKEW_W-1:0]};
      lane_write_strobed = pstrb[0];
    end
  end

  assign lane_wr_o = write_done && sel_q == SEL_LANE && lane_write_strobed;

  // Plain read-write registers
  for (genvar r = 0; r < N_RW; r++) begin : g_rw
    localparam rw_reg_t Reg = rw_reg(r);

    assign rw_d[r] = (write_done && rw_hit_q[r]) ? strobe_merge(
        rw_q[r], pwdata, pstrb
    ) & Reg.mask : rw_q[r];

    always_ff @(posedge clk or negedge rst_apb_n) begin
      if (!rst_apb_n) begin
        rw_q[r] <= Reg.reset;
      end else if (write_done && rw_hit_q[r]) begin
        rw_q[r] <= rw_d[r];
      end
    end
  end

  always_comb begin
    rw_read = '0;
    for (int r = 0; r < N_RW; r++) begin
      rw_read = rw_read | (rw_hit_q[r] ? rw_q[r] : '0);
    end
  end

  // Shadow banks
  assign tap_shadow_merged = strobe_merge(word_t'(tap_shadow_q[bank_index_q]), pwdata, pstrb);
  assign thr_shadow_merged = strobe_merge(
      thr_word(thr_shadow_q, bank_index_q, 1'b0), pwdata, pstrb
  );
  assign tap_shadow_write = write_done && sel_q == SEL_TAP_SHADOW;
  assign thr_shadow_write = write_done && sel_q == SEL_THR_SHADOW;

  for (genvar k = 0; k < N_TAPS; k++) begin : g_tap_shadow
    always_ff @(posedge clk or negedge rst_apb_n) begin
      if (!rst_apb_n) begin
        tap_shadow_q[k] <= jw_tap_t'(k == MAIN_TAP ? TAP_ONE : 0);
      end else if (tap_shadow_write && bank_index_q == bank_index_t'(k)) begin
        tap_shadow_q[k] <= tap_shadow_merged[TAP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      thr_shadow_q <= THR_BANK_DEFAULT;
    end else if (thr_shadow_write) begin
      if (bank_index_q < THR_WORD_TOFF) begin
        thr_shadow_q.level[bank_index_q[1:0]] <= thr_shadow_merged[LEVEL_W-1:0];
      end else if (bank_index_q < THR_WORD_ALPHA) begin
        thr_shadow_q.thr_offset[2'(bank_index_q-THR_WORD_TOFF)] <= thr_shadow_merged[LEVEL_W-1:0];
      end else if (bank_index_q == THR_WORD_ALPHA) begin
        thr_shadow_q.alpha <= thr_shadow_merged[ALPHA_W-1:0];
      end else if (bank_index_q == THR_WORD_TAU) begin
        thr_shadow_q.tau <= thr_shadow_merged[TAU_W-1:0];
      end else begin
        thr_shadow_q.thr_manual <= thr_shadow_merged[0];
      end
    end
  end

  // Committed and staging copies
  assign tap_request = write_done && sel_q == SEL_SWAP && swap_request[0];
  assign thr_request = write_done && sel_q == SEL_SWAP && swap_request[1];

  jw_reg_banks u_banks (
      .clk            (clk),
      .rst_apb_n      (rst_apb_n),
      .rst_dp_n       (rst_dp_n),
      .tap_shadow_i   (tap_shadow_q),
      .thr_shadow_i   (thr_shadow_q),
      .tap_request_i  (tap_request),
      .thr_request_i  (thr_request),
      .thr_update_i   (thr_update_i),
      .tap_swap_done_i(tap_swap_done_i),
      .thr_swap_done_i(thr_swap_done_i),
      .tap_stage_o    (tap_stage_o),
      .thr_stage_o    (thr_stage_o),
      .tap_swap_o     (tap_swap_o),
      .thr_swap_o     (thr_swap_o),
      .tap_inflight_o (tap_inflight),
      .thr_inflight_o (thr_inflight)
  );

  assign thr_busy_o = thr_inflight;

  // Hold off level updates while a threshold swap request is in its access phase, so a
  // waiting request waits for at most the one mark already in flight.
  assign thr_pending_o = rst_apb_n && access && sel_q == SEL_SWAP && pwrite && swap_request[1];

  // Sticky interrupt status, the event winning over a clear
  assign irq_event = {status_i.prbs_sync_lost, status_i.cdr_freq_at_limit, status_i.cdr_lock_lost};
  assign irq_clear = (write_done && sel_q == SEL_IRQ_STATUS) ? command_bits : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_enable_d = rw_d[RW_IRQ_ENABLE][IRQ_W-1:0];

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      irq_status_q <= '0;
    end else if (|irq_event || |irq_clear) begin
      irq_status_q <= irq_status_d;
    end
  end

  // Register the interrupt from next-state values, so it matches the status bits every cycle
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Select the read data
  always_comb begin
    read_value = '0;
    unique case (sel_q)
      SEL_RW:            read_value = rw_read;
      SEL_ID:            read_value = ID_VALUE;
      SEL_BUILD: begin
        read_value[0] = MLSE_EN;
        read_value[1] = MON_EN;
        read_value[15:8] = 8'(MLSE_WARM);
        read_value[23:16] = 8'(MLSE_LOOK);
      end
      SEL_LANES:         read_value = word_t'(N_LANES);
      SEL_IRQ_STATUS:    read_value[IRQ_W-1:0] = irq_status_q;
      SEL_STATUS: begin
        read_value[0] = status_i.cdr_lock;
        read_value[1] = status_i.cdr_captured;
        read_value[2] = status_i.cdr_freq_at_limit;
        read_value[3] = status_i.prbs_sync;
      end
      SEL_SWAP:          read_value[SWAP_W-1:0] = {thr_inflight, tap_inflight};
      SEL_AGC_CODE:      read_value[AGC_CODE_W-1:0] = status_i.agc_code;
      SEL_BL_VALUE:      read_value = word_t'(status_i.bl_value);
      SEL_ADC_SAT_CNT:   read_value = status_i.adc_sat_count;
      SEL_FFE_SAT_CNT:   read_value = status_i.ffe_sat_count;
      SEL_ERR_SAT_CNT:   read_value = status_i.err_sat_count;
      SEL_CDR_FREQ:      read_value = word_t'(status_i.cdr_freq);
      SEL_CDR_PHASE:     read_value[PH_W-1:0] = status_i.cdr_phase;
      SEL_PRBS_ERR_CNT:  read_value = status_i.prbs_err_count;
      SEL_PRBS_LOS_CNT:  read_value = status_i.prbs_los_count;
      SEL_LEVEL_UPD_CNT: read_value = status_i.level_upd_count;
      SEL_TAP_SHADOW:    read_value[TAP_W-1:0] = tap_shadow_q[bank_index_q];
      SEL_TAP_ACTIVE:    read_value = word_t'(tap_active_i[bank_index_q]);
      SEL_THR_SHADOW:    read_value = thr_word(thr_shadow_q, bank_index_q, 1'b0);
      SEL_THR_ACTIVE:    read_value = thr_word(thr_active_i, bank_index_q, 1'b1);
      SEL_LANE:          read_value = lane_read_value;
      SEL_MON:           read_value = mon_rdata_i;
      default:           ;
    endcase
  end

  assign prdata = read_done ? read_value : '0;

  // Configuration fields
  assign agc_ctrl = agc_ctrl_t'(rw_q[RW_AGC_CTRL]);
  assign agc_target = agc_target_t'(rw_q[RW_AGC_TARGET]);
  assign bl_ctrl = bl_ctrl_t'(rw_q[RW_BL_CTRL]);
  assign cdr_ctrl = cdr_ctrl_t'(rw_q[RW_CDR_CTRL]);
  assign cdr_gain = cdr_gain_t'(rw_q[RW_CDR_GAIN]);
  assign lock_ctrl = lock_ctrl_t'(rw_q[RW_LOCK_CTRL]);
  assign out_ctrl = out_ctrl_t'(rw_q[RW_OUT_CTRL]);
  assign adapt_ctrl = adapt_ctrl_t'(rw_q[RW_ADAPT_CTRL]);
  assign level_ctrl = level_ctrl_t'(rw_q[RW_LEVEL_CTRL]);
  assign level_lanes = level_lanes_t'(rw_q[RW_LEVEL_LANES]);

  always_comb begin
    cfg = '0;
    cfg.agc_enable = agc_ctrl.enable;
    cfg.agc_freeze = agc_ctrl.freeze;
    cfg.agc_hold_sat = agc_ctrl.hold_sat;
    cfg.agc_window = agc_ctrl.window;
    cfg.agc_step = agc_ctrl.step;
    cfg.agc_target = agc_target.target;
    cfg.agc_tolerance = agc_target.tolerance;
    cfg.bl_enable = bl_ctrl.enable;
    cfg.bl_freeze = bl_ctrl.freeze;
    cfg.bl_hold_sat = bl_ctrl.hold_sat;
    cfg.bl_shift = bl_ctrl.shift;
    cfg.sat_lane_limit = rw_q[RW_SAT_LANE_LIMIT][SAT_LIMIT_W-1:0];
    cfg.cdr_enable = cdr_ctrl.enable;
    cfg.cdr_acq_enable = cdr_ctrl.acq_enable;
    cfg.cdr_hold_sat = cdr_ctrl.hold_sat;
    cfg.cdr_kp_shift = cdr_gain.kp_shift;
    cfg.cdr_ki_shift = cdr_gain.ki_shift;
    cfg.cdr_tr_min = rw_q[RW_CDR_TR_MIN][$bits(cfg.cdr_tr_min)-1:0];
    cfg.cdr_freq_limit = rw_q[RW_CDR_FREQ_LIMIT][$bits(cfg.cdr_freq_limit)-1:0];
    cfg.cdr_sweep_step = rw_q[RW_CDR_SWEEP_STEP][$bits(cfg.cdr_sweep_step)-1:0];
    cfg.cdr_sweep_limit = rw_q[RW_CDR_SWEEP_LIMIT][$bits(cfg.cdr_sweep_limit)-1:0];
    cfg.cdr_capture_thr = rw_q[RW_CDR_CAPTURE_THR][$bits(cfg.cdr_capture_thr)-1:0];
    cfg.lock_window = lock_ctrl.window;
    cfg.lock_count = lock_ctrl.lock_count;
    cfg.loss_count = lock_ctrl.loss_count;
    cfg.lock_min_words = rw_q[RW_LOCK_MIN_WORDS][$bits(cfg.lock_min_words)-1:0];
    cfg.lock_pd_thr = rw_q[RW_LOCK_PD_THR][$bits(cfg.lock_pd_thr)-1:0];
    cfg.lock_freq_thr = rw_q[RW_LOCK_FREQ_THR][$bits(cfg.lock_freq_thr)-1:0];
    cfg.lock_e_thr = rw_q[RW_LOCK_E_THR][$bits(cfg.lock_e_thr)-1:0];
    cfg.lock_e_max = rw_q[RW_LOCK_E_MAX][$bits(cfg.lock_e_max)-1:0];
    cfg.precode_enable = out_ctrl.precode_enable;
    cfg.prbs_gen_enable = out_ctrl.prbs_gen_enable;
    cfg.prbs_chk_enable = out_ctrl.prbs_chk_enable;
    cfg.prbs_los_thr = rw_q[RW_PRBS_LOS_THR][$bits(cfg.prbs_los_thr)-1:0];
  end

  assign cfg_o = cfg;

  // Adaptation fields
  always_comb begin
    adapt_cfg_o             = '0;
    adapt_cfg_o.ffe_adapt   = rw_q[RW_ADAPT_CTRL][0];
    adapt_cfg_o.step_shift  = rw_q[RW_ADAPT_CTRL][8+:ADAPT_SHIFT_W];
    adapt_cfg_o.decim_shift = rw_q[RW_ADAPT_CTRL][12+:ADAPT_SHIFT_W];
    adapt_cfg_o.leak_shift  = rw_q[RW_ADAPT_CTRL][16+:ADAPT_LEAK_W];
    adapt_cfg_o.freeze      = rw_q[RW_ADAPT_FREEZE][N_TAPS-1:0];
    adapt_cfg_o.lane_first  = rw_q[RW_ADAPT_LANES][0+:LANE_FIELD_W];
    adapt_cfg_o.lane_stride = rw_q[RW_ADAPT_LANES][8+:LANE_FIELD_W];
    adapt_cfg_o.anchor      = rw_q[RW_ADAPT_ANCHOR][0+:TAP_W];
    adapt_cfg_o.pre_hold    = rw_q[RW_ADAPT_ANCHOR][16+:TAP_W];
  end

  // Estimator fields
  assign est_ctrl = est_ctrl_t'(rw_q[RW_EST_CTRL]);
  assign est_knob[EST_OFFSET] = est_knob_t'(rw_q[RW_EST_OFFSET_CFG]);
  assign est_knob[EST_GAIN] = est_knob_t'(rw_q[RW_EST_GAIN_CFG]);
  assign est_knob[EST_SKEW] = est_knob_t'(rw_q[RW_EST_SKEW_CFG]);

  always_comb begin
    jw_est_ctrl_t [N_EST-1:0] fields;
    for (int est = 0; est < N_EST; est++) begin
      fields[est].enable = est_ctrl.enable[est];
      fields[est].freeze = est_ctrl.freeze[est];
      fields[est].step   = est_knob[est].step;
      fields[est].dec    = est_knob[est].dec;
    end
    est_cfg_o = fields;
  end

  // Level adaptation fields
  always_comb begin
    level_cfg_o = '0;
    level_cfg_o.level_enable = adapt_ctrl.level_enable;
    level_cfg_o.alpha_enable = adapt_ctrl.alpha_enable;
    level_cfg_o.level_freeze = level_ctrl.level_freeze;
    level_cfg_o.alpha_freeze = level_ctrl.alpha_freeze;
    level_cfg_o.level_shift = level_ctrl.level_shift;
    level_cfg_o.alpha_shift = level_ctrl.alpha_shift;
    level_cfg_o.dec_shift = level_ctrl.dec_shift;
    level_cfg_o.alpha_max = level_ctrl.alpha_max;
    level_cfg_o.level_mean = rw_q[RW_LEVEL_MEAN][LEVEL_W-1:0];
    level_cfg_o.first_lane = level_lanes.first_lane;
    level_cfg_o.stride_shift = level_lanes.stride_shift;
  end

  // Command pulses in the completing cycle
  always_comb begin
    cmd = '0;
    cmd.clear_adc_sat = write_done && sel_q == SEL_ADC_SAT_CNT;
    cmd.clear_ffe_sat = write_done && sel_q == SEL_FFE_SAT_CNT;
    cmd.clear_err_sat = write_done && sel_q == SEL_ERR_SAT_CNT;
    cmd.clear_prbs_err = write_done && sel_q == SEL_PRBS_ERR_CNT;
    cmd.clear_prbs_los = write_done && sel_q == SEL_PRBS_LOS_CNT;
    cmd.clear_level_upd = write_done && sel_q == SEL_LEVEL_UPD_CNT;
    cmd.agc_code_write = write_done && sel_q == SEL_AGC_CODE && pstrb[0];
    cmd.agc_code_value = cmd.agc_code_write ? pwdata[AGC_CODE_W-1:0] : '0;
  end

  assign cmd_o = cmd;

  // Monitor register port
  assign mon_req_o.write = write_done && sel_q == SEL_MON;
  assign mon_req_o.read = read_done && sel_q == SEL_MON;
  assign mon_req_o.index = mon_index_q;
  assign mon_req_o.wdata = pwdata;
  assign mon_req_o.strb = pstrb;

endmodule
