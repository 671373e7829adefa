// Jaworzno-RXDSP shared definitions

package jw_rxdsp_pkg;

  // Lane count and build options
  localparam int N_LANES_DEFAULT = 144;
  localparam int LANE_GROUP = 16;

  // Sample and equalizer widths
  localparam int ADC_W = 6;
  localparam int X_W = 7;
  localparam int XC_W = 9;
  localparam int OFFSET_W = 7;
  localparam int OFFSET_FRAC = 3;
  localparam int GAIN_W = 9;
  localparam int GAIN_ONE = 256;
  localparam int SKEW_W = 8;

  localparam int N_TAPS = 24;
  localparam int MAIN_TAP = 4;
  localparam int N_PRE = 4;
  localparam int TAP_W = 9;
  localparam int TAP_ONE = 128;
  localparam int FFE_SUM_W = 21;
  localparam int FFE_SHIFT = 7;
  localparam int Y_W = 8;

  // Detector widths
  localparam int D_W = 2;
  localparam int N_LEVELS = 4;
  localparam int N_THR = 3;
  localparam int LEVEL_W = 8;
  localparam int ALPHA_W = 6;
  localparam int TAU_W = 8;
  localparam int REF_W = 9;
  localparam int E_W = 8;

  // MLSE window geometry and metric widths
  localparam int MLSE_WIN = 16;
  localparam int MLSE_WARM = 10;
  localparam int MLSE_LOOK = 16;
  localparam int MLSE_STEPS = MLSE_WARM + MLSE_WIN + MLSE_LOOK;
  localparam int BM_DIFF_W = 6;
  localparam int BM_W = 10;
  localparam int PM_W = 12;
  localparam int MLSE_LAT = MLSE_STEPS + 3;

  // Loop widths
  localparam int AGC_CODE_W = 6;
  localparam int AGC_CODE_RESET = 32;
  localparam int AGC_RUN_W = 16;
  localparam int BL_ACC_W = 20;
  localparam int BL_FRAC = 12;
  localparam int PI_W = 7;
  localparam int PH_FRAC = 16;
  localparam int PH_W = PI_W + PH_FRAC;
  localparam int FREQ_W = 24;
  localparam int PI_STEP_MAX = 6;
  localparam int CNT_W = 32;
  localparam int SAT_LIMIT_W = 9;

  // Phase detector widths
  // A lane term x[i]*F - x[i-1]*A with a 9-bit factor F stays below 2**14 + 2**13 in size, so it
  // fits CDR_TERM_W bits. The word sum holds at most NTR such terms, and the normalization scales
  // it by 64 / 2**max(msb(NTR), CDR_NORM_MSB_MIN) < 128 / NTR, so |P| < 2**(CDR_TERM_W +
  // CDR_NORM_SHIFT) and PD_W bits hold every P. The floor keeps a word with a few transitions
  // from outweighing the main lobe of the detector.
  localparam int CDR_FACTOR_W = LEVEL_W + 1;
  localparam int CDR_TERM_W = X_W + CDR_FACTOR_W;
  localparam int CDR_NORM_SHIFT = 6;
  localparam int CDR_NORM_MSB_MIN = 3;
  localparam int PD_W = CDR_TERM_W + CDR_NORM_SHIFT + 1;

  // Frequency detector widths
  // A sub-window holds 2**FD_SHIFT_MAX cycles at most, whatever fd_m_shift and the gear add up to.
  localparam int FD_SHIFT_W = 3;
  localparam int FD_GEAR_W = 3;
  localparam int FD_SHIFT_MAX = 7;
  localparam int FD_SCALED_W = 16;
  localparam int FD_PRODUCT_W = 2 * FD_SCALED_W;
  localparam int FD_SLEW_W = 4;
  localparam int FD_FLOOR_W = 8;
  localparam int FD_FLOOR_SHIFT = 10;

  // Double quadrant steps tolerated in a window at the last gear, in sixteenths of its vectors
  // Sinusoidal jitter swings the pair on a figure of eight, whose diagonal jumps give a few double
  // steps in a window without a beat.
  localparam int FD_DOUBLE_FRAC = 5;

  // Phase slew, steps of 4 and a wait
  // The wait lets the words sampled during the slew leave the detector before the frequency
  // detector restarts.
  localparam int CDR_SLEW_STEP = 4;
  localparam int CDR_SLEW_WAIT = 20;

  // Integrator sum width
  // The sum f1 of the frequency integrator and its movement past the clamp share this width,
  // which must exceed the wider of FREQ_W and PD_W by 2 (checked in jw_cdr_loop).
  localparam int CLIP_W = FREQ_W + 2;

  // FFE adaptation widths
  localparam int ADAPT_FRAC = 16;
  localparam int ADAPT_ACC_W = TAP_W + ADAPT_FRAC;
  localparam int ADAPT_SHIFT_W = 4;
  localparam int ADAPT_LEAK_W = 8;
  localparam int LANE_FIELD_W = 8;
  // ADC-front estimators, indexed offset, gain, skew
  localparam int N_EST = 3;
  localparam int EST_OFFSET = 0;
  localparam int EST_GAIN = 1;
  localparam int EST_SKEW = 2;
  localparam int EST_FRAC_W = 12;
  localparam int EST_STEP_W = 3;
  localparam int EST_STEP_MAX = 2 ** EST_STEP_W - 1;
  localparam int EST_DEC_W = 4;
  localparam int EST_DEC_COUNT_W = 15;
  localparam int EST_DELTA_W = 10;
  localparam int EST_CAND_W = EST_DELTA_W + EST_STEP_MAX;
  localparam int EST_SKEW_SUM_W = 20;
  localparam int EST_MIN_LANES = 2;

  // Level adaptation widths
  localparam int LVL_FRAC = 18;
  localparam int LVL_ACC_W = LEVEL_W + LVL_FRAC;
  localparam int LVL_SUM_W = 16;
  localparam int LVL_STEP_W = LVL_SUM_W + 2;
  localparam int LVL_SHIFT_W = 4;
  localparam int LVL_DEC_W = 3;

  // Alpha search widths
  localparam int SEARCH_BIAS_W = 4;
  localparam int SEARCH_REV_W = 4;
  localparam int SEARCH_WORDS_W = 16;
  localparam int SEARCH_BLOCKS_W = 16;

  // Register interface
  localparam int APB_ADDR_W = 14;
  localparam int APB_DATA_W = 32;

  // Pipeline stage numbers, counted in cycles from the cycle in which a word is on adc_data.
  // The checkers and the testbench model read them, so some are unused in the design itself.
  /* verilator lint_off UNUSEDPARAM */
  localparam int STAGE_IN = 1;
  localparam int STAGE_XC = 2;
  localparam int STAGE_X = 3;
  localparam int STAGE_Y = 7;
  localparam int STAGE_DFE = 10;
  localparam int STAGE_PI = 16;
  localparam int STAGE_ADAPT = 15;
  localparam int OUT_LAT_DFE = STAGE_DFE + 2;
  localparam int OUT_LAT_MLSE = STAGE_DFE + MLSE_LAT + 2;
  /* verilator lint_on UNUSEDPARAM */

  // The CDR delays x from the baseline subtract to meet the decisions of the same word
  localparam int CDR_X_DELAY = STAGE_DFE - STAGE_X;

  // Per-word flags carried beside every data word
  typedef struct packed {
    logic upd_mark;
    logic valid;
    logic sat;
    logic tap_mark;
    logic thr_mark;
  } jw_flags_t;

  // Signed element types, so that selecting a lane or a table entry stays signed
  typedef logic signed [ADC_W-1:0] jw_adc_t;
  typedef logic signed [XC_W-1:0] jw_xc_t;
  typedef logic signed [X_W-1:0] jw_x_t;
  typedef logic signed [Y_W-1:0] jw_y_t;
  typedef logic signed [E_W-1:0] jw_e_t;
  typedef logic [D_W-1:0] jw_d_t;
  typedef logic signed [LEVEL_W-1:0] jw_level_t;
  typedef logic signed [REF_W-1:0] jw_ref_t;
  typedef logic signed [OFFSET_W-1:0] jw_offset_t;
  typedef logic [GAIN_W-1:0] jw_gain_t;
  typedef logic signed [SKEW_W-1:0] jw_skew_t;
  typedef logic signed [TAP_W-1:0] jw_tap_t;
  typedef jw_tap_t [N_TAPS-1:0] jw_taps_t;
  typedef logic [SAT_LIMIT_W-1:0] jw_sat_limit_t;

  // Threshold bank as software programs it
  typedef struct packed {
    jw_level_t [N_LEVELS-1:0] level;
    jw_level_t [N_THR-1:0] thr_offset;
    logic [ALPHA_W-1:0] alpha;
    logic signed [TAU_W-1:0] tau;
    logic thr_manual;
  } jw_thr_bank_t;

  // Tables derived from the threshold bank
  typedef struct packed {
    jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_val;
    jw_ref_t [N_THR-1:0][N_LEVELS-1:0] spec_thr;
    jw_level_t [N_LEVELS-1:0] level;
    jw_level_t [N_LEVELS-1:0] tau_level;
  } jw_thr_tables_t;

  // Configuration from the register block to the data path
  typedef struct packed {
    logic agc_enable;
    logic agc_freeze;
    logic agc_hold_sat;
    logic [3:0] agc_window;
    logic [2:0] agc_step;
    logic [X_W-2:0] agc_target;
    logic [X_W-2:0] agc_tolerance;
    logic [AGC_RUN_W-1:0] agc_overload_run;
    logic bl_enable;
    logic bl_freeze;
    logic bl_hold_sat;
    logic [3:0] bl_shift;
    jw_sat_limit_t sat_lane_limit;
    logic cdr_enable;
    logic cdr_acq_enable;
    logic cdr_hold_sat;
    logic [4:0] cdr_kp_shift;
    logic [4:0] cdr_ki_shift;
    logic [4:0] cdr_acq_ki_shift;
    logic [2:0] cdr_acq_kp_gain;
    logic [2:0] cdr_acq_kp_shift;
    logic [2:0] cdr_kp_gain;
    logic [7:0] cdr_tr_min;
    logic [FREQ_W-2:0] cdr_freq_limit;
    logic [FD_SHIFT_W-1:0] fd_m_shift;
    logic [FD_GEAR_W-1:0] fd_last_gear;
    logic [3:0] fd_window;
    logic [2:0] fd_mean_shift;
    logic [4:0] fd_gain;
    logic [3:0] fd_shift;
    logic [15:0] fd_hyst;
    logic [3:0] fd_gear_turns;
    logic [3:0] fd_capture_count;
    logic [3:0] fd_q_frac;
    logic [FD_SLEW_W-1:0] fd_slew_cycles;
    logic [FD_FLOOR_W-1:0] fd_q_floor;
    logic [7:0] form_count;
    logic [7:0] capture_timeout;
    logic [7:0] relock_timeout;
    logic [4:0] lock_window;
    logic [7:0] lock_count;
    logic [7:0] loss_count;
    logic [4:0] lock_clip_shift;
    logic [15:0] lock_min_words;
    logic [23:0] lock_freq_thr;
    logic [E_W-2:0] lock_e_thr;
    logic [23:0] lock_e_max;
    logic precode_enable;
    logic prbs_gen_enable;
    logic prbs_chk_enable;
    logic [8:0] prbs_los_thr;
  } jw_cfg_t;

  // Lane set of an adaptation, laid out as its LANES register (stride 0 acts as 1)
  typedef struct packed {
    logic [LANE_FIELD_W-1:0] stride;
    logic [LANE_FIELD_W-1:0] first;
  } jw_lane_set_t;

  // FFE adaptation configuration
  typedef struct packed {
    logic ffe_adapt;
    logic [ADAPT_SHIFT_W-1:0] step_shift;
    logic [ADAPT_SHIFT_W-1:0] decim_shift;
    logic [ADAPT_LEAK_W-1:0] leak_shift;
    logic [N_TAPS-1:0] freeze;
    jw_lane_set_t lanes;
    jw_tap_t anchor;
  } jw_adapt_t;

  // Level adaptation configuration
  typedef struct packed {
    logic level_enable;
    logic alpha_enable;
    logic level_freeze;
    logic alpha_freeze;
    logic [LVL_SHIFT_W-1:0] level_shift;
    logic [LVL_SHIFT_W-1:0] alpha_shift;
    logic [LVL_DEC_W-1:0] dec_shift;
    logic [ALPHA_W-1:0] alpha_max;
    logic signed [LEVEL_W-1:0] level_mean;
    jw_lane_set_t lanes;
    logic search_enable;
    logic [SEARCH_BIAS_W-1:0] lag_bias;
    logic [SEARCH_REV_W-1:0] reversals;
    logic [SEARCH_WORDS_W-1:0] start_words;
    logic [SEARCH_WORDS_W-1:0] block_words;
    logic [SEARCH_WORDS_W-1:0] settle_words;
  } jw_level_cfg_t;

  // Alpha search states, numbered as ALPHA_SEARCH_STATUS reads them
  typedef enum logic [1:0] {
    SEARCH_PRE  = 2'd0,
    SEARCH_RUN  = 2'd1,
    SEARCH_HELD = 2'd2
  } jw_search_state_e;

  // Step of the alpha search, which c[5] follows
  typedef struct packed {
    logic valid;
    logic up;
  } jw_search_step_t;

  // Alpha search status
  typedef struct packed {
    logic [SEARCH_BLOCKS_W-1:0] blocks;
    logic [SEARCH_REV_W-1:0] reversals;
    jw_search_state_e state;
    logic [ALPHA_W-1:0] centre;
  } jw_search_status_t;

  // Live status from the data path to the register block
  typedef struct packed {
    logic [CNT_W-1:0] level_upd_count;
    jw_search_status_t alpha_search;
    logic cdr_lock;
    logic cdr_captured;
    logic cdr_tracking;
    logic cdr_freq_at_limit;
    logic cdr_lock_lost;
    logic [FD_GEAR_W-1:0] cdr_fd_gear;
    logic cdr_fd_running;
    logic cdr_slewing;
    logic signed [FREQ_W-1:0] cdr_freq;
    logic [PH_W-1:0] cdr_phase;
    logic signed [BL_ACC_W-1:0] bl_value;
    logic [AGC_CODE_W-1:0] agc_code;
    logic agc_overload;
    logic prbs_sync;
    logic prbs_sync_lost;
    logic [CNT_W-1:0] adc_sat_count;
    logic [CNT_W-1:0] ffe_sat_count;
    logic [CNT_W-1:0] err_sat_count;
    logic [CNT_W-1:0] prbs_err_count;
    logic [CNT_W-1:0] prbs_los_count;
  } jw_status_t;

  // Single-cycle commands from the register block
  typedef struct packed {
    logic clear_level_upd;
    logic clear_adc_sat;
    logic clear_ffe_sat;
    logic clear_err_sat;
    logic clear_prbs_err;
    logic clear_prbs_los;
    logic agc_code_write;
    logic [AGC_CODE_W-1:0] agc_code_value;
  } jw_cmd_t;

  // Monitor widths
  localparam int MON_WORD_W = 32;
  localparam int MON_ACC_W = 48;
  localparam int MON_BIN_W = 24;
  localparam int MON_BINS = 32;
  localparam int MON_BIN_CENTRE = 16;
  localparam int MON_HIST_SEL_W = 7;
  localparam int MON_SNR_W = 16;
  localparam int MON_INDEX_W = 6;

  // Monitor register words, counted in 32-bit words from 0x700
  localparam logic [MON_INDEX_W-1:0] MON_IDX_CMD = 6'h00;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_WORDS = 6'h01;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_LANES = 6'h02;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_HIST = 6'h03;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_SLICER_OFF = 6'h04;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_HIST_SEL = 6'h05;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_HIST_DATA = 6'h06;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_WORD_CNT = 6'h08;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_SYMBOLS_LO = 6'h09;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_SYMBOLS_HI = 6'h0A;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_NOISE_LO = 6'h0B;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_NOISE_HI = 6'h0C;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_SIGNAL_LO = 6'h0D;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_SIGNAL_HI = 6'h0E;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_SNR = 6'h0F;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_SLICER_CNT = 6'h10;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_LIMIT_CNT = 6'h18;
  localparam logic [MON_INDEX_W-1:0] MON_IDX_DET_CNT = 6'h19;

  // Monitor configuration, written over APB and reset by presetn
  typedef struct packed {
    logic [MON_WORD_W-1:0] words;
    logic [LANE_GROUP-1:0] lane_mask;
    logic [3:0] hist_lane;
    logic [1:0] hist_shift;
    jw_level_t [N_THR-1:0] slicer_off;
    logic [MON_HIST_SEL_W-1:0] hist_sel;
  } jw_mon_cfg_t;

  localparam jw_mon_cfg_t MON_CFG_DEFAULT = '{
      words: MON_WORD_W'(65536),
      lane_mask: '1,
      hist_lane: '0,
      hist_shift: '0,
      slicer_off: '0,
      hist_sel: '0
  };

  // Monitor register access, one completing APB transfer
  typedef struct packed {
    logic write;
    logic read;
    logic [MON_INDEX_W-1:0] index;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_DATA_W/8-1:0] strb;
  } jw_mon_req_t;

  typedef logic [APB_DATA_W-1:0] jw_apb_word_t;

  // Decode a monitor register word: {mapped, read_only}
  // The tests run from the lowest priority up, so the last match wins.
  function automatic logic [1:0] jw_mon_reg_kind(input logic [MON_INDEX_W-1:0] index);
    logic [1:0] kind;
    kind = 2'b00;
    if (index == MON_IDX_LIMIT_CNT || index == MON_IDX_DET_CNT) kind = 2'b10;
    if (index >= MON_IDX_WORD_CNT && index < MON_IDX_SLICER_CNT + MON_INDEX_W'(N_THR)) kind = 2'b11;
    if (index == MON_IDX_HIST_DATA) kind = 2'b11;
    if (index <= MON_IDX_HIST_SEL) kind = 2'b10;
    return kind;
  endfunction
  // Fields of one ADC-front estimator
  typedef struct packed {
    logic enable;
    logic freeze;
    logic [EST_STEP_W-1:0] step;
    logic [EST_DEC_W-1:0] dec;
  } jw_est_ctrl_t;

  // ADC-front estimator configuration from the register block
  typedef struct packed {
    jw_est_ctrl_t skew;
    jw_est_ctrl_t gain;
    jw_est_ctrl_t offset;
  } jw_est_cfg_t;

  // Update of one estimator, shared by its lanes. A lane adds the candidate that its term selects,
  // and close ends a skew window of 2**dec words.
  typedef struct packed {
    logic enable;
    logic apply;
    logic close;
    logic [EST_DEC_W-1:0] dec;
    logic signed [EST_CAND_W-1:0] plus;
    logic signed [EST_CAND_W-1:0] zero;
    logic signed [EST_CAND_W-1:0] minus;
  } jw_est_step_t;

  // Term of one lane for one estimator
  typedef enum logic [1:0] {
    EST_TERM_NONE  = 2'd0,
    EST_TERM_ZERO  = 2'd1,
    EST_TERM_PLUS  = 2'd2,
    EST_TERM_MINUS = 2'd3
  } jw_est_term_e;

  // Select the candidate that a lane's term picks from an estimator update
  // The control bits of the update are not read here, so their lint warning is waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [EST_CAND_W-1:0] jw_est_candidate(input jw_est_step_t step,
                                                                    input jw_est_term_e term);
    unique case (term)
      EST_TERM_PLUS:  return step.plus;
      EST_TERM_ZERO:  return step.zero;
      EST_TERM_MINUS: return step.minus;
      default:        return '0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Default threshold bank and default tap set
  localparam jw_thr_bank_t THR_BANK_DEFAULT = '{
      level: {8'sd48, 8'sd16, -8'sd16, -8'sd48},
      thr_offset: '0,
      alpha: '0,
      tau: '0,
      thr_manual: 1'b0
  };

  function automatic jw_taps_t jw_taps_default();
    jw_taps_t taps;
    taps = '0;
    taps[MAIN_TAP] = jw_tap_t'(TAP_ONE);
    return taps;
  endfunction

  // Clamp a signed value to a range
  // Callers extend their operands to CLAMP_W and narrow the result, because a class with the widths
  // as parameters stops the Yosys reader when one module uses it at two widths.
  localparam int CLAMP_W = 64;
  typedef logic signed [CLAMP_W-1:0] jw_clamp_t;

  function automatic jw_clamp_t jw_clamp(input jw_clamp_t value, input jw_clamp_t low,
                                         input jw_clamp_t high);
    jw_clamp_t clamped;
    clamped = value;
    if (value < low) clamped = low;
    if (value > high) clamped = high;
    return clamped;
  endfunction

  // Clip to a signed width
  function automatic jw_level_t jw_sat_level(input logic signed [REF_W:0] value);
    jw_level_t level;
    level = value[LEVEL_W-1:0];
    if (value > $signed((REF_W + 1)'(2 ** (LEVEL_W - 1) - 1)))
      level = LEVEL_W'(2 ** (LEVEL_W - 1) - 1);
    if (value < -$signed((REF_W + 1)'(2 ** (LEVEL_W - 1)))) level = LEVEL_W'(-(2 ** (LEVEL_W - 1)));
    return level;
  endfunction

  // Derive the detector tables from a threshold bank
  function automatic jw_thr_tables_t jw_thr_tables(input jw_thr_bank_t bank);
    jw_thr_tables_t tables;
    logic signed [LEVEL_W+ALPHA_W+1:0] alpha_product;
    logic signed [LEVEL_W+TAU_W:0] tau_product;
    jw_ref_t alpha_level[N_LEVELS];
    jw_level_t threshold[N_THR];
    logic signed [REF_W:0] level_sum;
    for (int b = 0; b < N_LEVELS; b++) begin
      alpha_product  = $signed({1'b0, bank.alpha}) * bank.level[b] + 32;
      alpha_level[b] = REF_W'(alpha_product >>> ALPHA_W);
    end
    for (int j = 0; j < N_THR; j++) begin
      if (bank.thr_manual) begin
        threshold[j] = bank.thr_offset[j];
      end else begin
        level_sum = (REF_W + 1)'(bank.level[j]) + (REF_W + 1)'(bank.level[j+1]);
        threshold[j] = jw_sat_level((level_sum >>> 1) + (REF_W + 1)'(bank.thr_offset[j]));
      end
    end
    for (int a = 0; a < N_LEVELS; a++) begin
      for (int b = 0; b < N_LEVELS; b++) begin
        tables.ref_val[a][b] = REF_W'(bank.level[a]) + alpha_level[b];
      end
      tau_product = bank.tau * bank.level[a] + 32;
      tables.tau_level[a] = jw_sat_level((REF_W + 1)'(tau_product >>> 6));
      tables.level[a] = bank.level[a];
    end
    for (int j = 0; j < N_THR; j++) begin
      for (int b = 0; b < N_LEVELS; b++) begin
        tables.spec_thr[j][b] = REF_W'(threshold[j]) + alpha_level[b];
      end
    end
    return tables;
  endfunction

endpackage
