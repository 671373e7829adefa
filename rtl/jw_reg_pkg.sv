// APB register map

package jw_reg_pkg;

  import jw_rxdsp_pkg::*;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W/8-1:0] strobe_t;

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
  localparam addr_t ADDR_CDR_FD_STATUS = 'h440;
  localparam addr_t ADDR_PRBS_ERR_CNT = 'h504;
  localparam addr_t ADDR_PRBS_LOS_CNT = 'h508;
  localparam addr_t ADDR_LEVEL_UPD_CNT = 'h31C;
  localparam addr_t ADDR_SEARCH_STATUS = 'h328;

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

  // A per-lane read returns in the third cycle of the access phase
  localparam int LANE_STEP_W = 2;
  localparam logic [LANE_STEP_W-1:0] LANE_STEP_LAST = 2'd2;

  localparam int IRQ_W = 4;

  // Monitor window at 0x700
  localparam int MON_WINDOW_LSB = MON_INDEX_W + 2;
  localparam logic [APB_ADDR_W-MON_WINDOW_LSB-1:0] MON_WINDOW = (APB_ADDR_W - MON_WINDOW_LSB)'('h700 >> MON_WINDOW_LSB);
  localparam int SWAP_W = 2;
  localparam int THR_SWAP_BIT = 1;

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
    RW_AGC_OVERLOAD,
    RW_BL_CTRL,
    RW_SAT_LANE_LIMIT,
    RW_ADAPT_CTRL,
    RW_ADAPT_FREEZE,
    RW_ADAPT_LANES,
    RW_ADAPT_ANCHOR,
    RW_LEVEL_MEAN,
    RW_LEVEL_CTRL,
    RW_LEVEL_LANES,
    RW_ALPHA_SEARCH,
    RW_SEARCH_TIME,
    RW_CDR_CTRL,
    RW_CDR_GAIN,
    RW_CDR_TR_MIN,
    RW_CDR_FREQ_LIMIT,
    RW_CDR_FD_CTRL,
    RW_CDR_FD_TURN,
    RW_LOCK_CTRL,
    RW_LOCK_MIN_WORDS,
    RW_LOCK_FREQ_THR,
    RW_LOCK_E_THR,
    RW_LOCK_E_MAX,
    RW_CDR_FD_CAPTURE,
    RW_CDR_ACQ,
    RW_OUT_CTRL,
    RW_PRBS_LOS_THR,
    RW_COUNT
  } rw_index_e;

  localparam int N_RW = RW_COUNT;

  // The lag bias of ALPHA_SEARCH resets to 6 on the DFE build and to 0 with the MLSE
  localparam word_t ALPHA_SEARCH_DFE_RESET = 'h0000_0060;

  typedef struct packed {
    addr_t offset;
    word_t mask;
    word_t reset;
  } rw_reg_t;

  function automatic rw_reg_t rw_reg(input int index);
    case (index)
      RW_SCRATCH:         return '{offset: 'h00C, mask: 'hFFFF_FFFF, reset: 'h0000_0000};
      RW_IRQ_ENABLE:      return '{offset: 'h014, mask: 'h0000_000F, reset: 'h0000_0000};
      RW_EST_CTRL:        return '{offset: 'h040, mask: 'h0000_0077, reset: 'h0000_0000};
      RW_EST_OFFSET_CFG:  return '{offset: 'h068, mask: 'h0000_0F07, reset: 'h0000_0000};
      RW_EST_GAIN_CFG:    return '{offset: 'h06C, mask: 'h0000_0F07, reset: 'h0000_0000};
      RW_EST_SKEW_CFG:    return '{offset: 'h070, mask: 'h0000_0F07, reset: 'h0000_0600};
      RW_AGC_CTRL:        return '{offset: 'h044, mask: 'h0000_07F7, reset: 'h0000_0144};
      RW_AGC_TARGET:      return '{offset: 'h048, mask: 'h0000_3F3F, reset: 'h0000_0220};
      RW_AGC_OVERLOAD:    return '{offset: 'h074, mask: 'h0000_FFFF, reset: 'h0000_0800};
      RW_BL_CTRL:         return '{offset: 'h050, mask: 'h0000_00F7, reset: 'h0000_0044};
      RW_SAT_LANE_LIMIT:  return '{offset: 'h064, mask: 'h0000_01FF, reset: 'h0000_0024};
      RW_ADAPT_CTRL:      return '{offset: 'h300, mask: 'h00FF_FF07, reset: 'h0000_2A00};
      RW_ADAPT_FREEZE:    return '{offset: 'h304, mask: 'h00FF_FFFF, reset: 'h0000_0000};
      RW_ADAPT_LANES:     return '{offset: 'h308, mask: 'h0000_FFFF, reset: 'h0000_0000};
      RW_ADAPT_ANCHOR:    return '{offset: 'h30C, mask: 'h0000_01FF, reset: 'h0000_0080};
      RW_LEVEL_MEAN:      return '{offset: 'h310, mask: 'h0000_00FF, reset: 'h0000_0000};
      RW_LEVEL_CTRL:      return '{offset: 'h314, mask: 'h3F03_07FF, reset: 'h3000_00A8};
      RW_LEVEL_LANES:     return '{offset: 'h318, mask: 'h0000_FFFF, reset: 'h0000_0000};
      RW_ALPHA_SEARCH:    return '{offset: 'h320, mask: 'hFFFF_0FF1, reset: 'h0400_0401};
      RW_SEARCH_TIME:     return '{offset: 'h324, mask: 'hFFFF_FFFF, reset: 'h0020_008B};
      RW_CDR_CTRL:        return '{offset: 'h400, mask: 'h0000_0007, reset: 'h0000_0000};
      RW_CDR_GAIN:        return '{offset: 'h404, mask: 'h77FF_1F1F, reset: 'h0007_0800};
      RW_CDR_TR_MIN:      return '{offset: 'h408, mask: 'h0000_00FF, reset: 'h0000_0010};
      RW_CDR_FREQ_LIMIT:  return '{offset: 'h40C, mask: 'h007F_FFFF, reset: 'h0004_2000};
      RW_CDR_FD_CTRL:     return '{offset: 'h410, mask: 'h0F1F_7F77, reset: 'h0409_3441};
      RW_CDR_FD_TURN:     return '{offset: 'h414, mask: 'h0F0F_FFFF, reset: 'h0304_0180};
      RW_LOCK_CTRL:       return '{offset: 'h418, mask: 'h1FFF_FF1F, reset: 'h0C04_0307};
      RW_LOCK_MIN_WORDS:  return '{offset: 'h41C, mask: 'h0000_FFFF, reset: 'h0000_0040};
      RW_LOCK_FREQ_THR:   return '{offset: 'h424, mask: 'h00FF_FFFF, reset: 'h0000_2000};
      RW_LOCK_E_THR:      return '{offset: 'h428, mask: 'h0000_007F, reset: 'h0000_000C};
      RW_LOCK_E_MAX:      return '{offset: 'h42C, mask: 'h00FF_FFFF, reset: 'h0000_0200};
      RW_CDR_FD_CAPTURE:  return '{offset: 'h438, mask: 'h00FF_0F0F, reset: 'h007D_0B07};
      RW_CDR_ACQ:         return '{offset: 'h43C, mask: 'h00FF_FFFF, reset: 'h0060_2002};
      RW_OUT_CTRL:        return '{offset: 'h500, mask: 'h0000_0007, reset: 'h0000_0000};
      RW_PRBS_LOS_THR:    return '{offset: 'h50C, mask: 'h0000_01FF, reset: 'h0000_0020};
      default:            return '0;
    endcase
  endfunction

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
    SEL_CDR_FD_STATUS,
    SEL_PRBS_ERR_CNT,
    SEL_PRBS_LOS_CNT,
    SEL_LEVEL_UPD_CNT,
    SEL_SEARCH_STATUS,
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

endpackage
