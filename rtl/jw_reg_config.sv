// Configuration registers

module jw_reg_config
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
#(
    parameter bit MLSE_EN = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_apb_n,
    input  logic                      write_done,
    input  logic          [ N_RW-1:0] rw_hit_q,
    input  word_t                     pwdata,
    input  strobe_t                   pstrb,
    output word_t                     rdata_o,
    output logic          [IRQ_W-1:0] irq_enable_d,
    output jw_cfg_t                   cfg_o,
    output jw_adapt_t                 adapt_cfg_o,
    output jw_est_cfg_t               est_cfg_o,
    output jw_level_cfg_t             level_cfg_o
);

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
    logic        unused_31;
    logic [2:0]  kp_gain;
    logic        unused_27;
    logic [2:0]  acq_kp_gain;
    logic [2:0]  acq_kp_shift;
    logic [4:0]  acq_ki_shift;
    logic [2:0]  unused_15_13;
    logic [4:0]  ki_shift;
    logic [2:0]  unused_7_5;
    logic [4:0]  kp_shift;
  } cdr_gain_t;

  typedef struct packed {
    logic [2:0] unused_31_29;
    logic [4:0] clip_shift;
    logic [7:0] loss_count;
    logic [7:0] lock_count;
    logic [2:0] unused_7_5;
    logic [4:0] window;
  } lock_ctrl_t;

  typedef struct packed {
    logic [3:0]            unused_31_28;
    logic [3:0]            shift;
    logic [2:0]            unused_23_21;
    logic [4:0]            gain;
    logic                  unused_15;
    logic [2:0]            mean_shift;
    logic [3:0]            window;
    logic                  unused_7;
    logic [FD_GEAR_W-1:0]  last_gear;
    logic                  unused_3;
    logic [FD_SHIFT_W-1:0] m_shift;
  } fd_ctrl_t;

  typedef struct packed {
    logic [3:0]  unused_31_28;
    logic [3:0]  capture_count;
    logic [3:0]  unused_23_20;
    logic [3:0]  gear_turns;
    logic [15:0] hyst;
  } fd_turn_t;

  typedef struct packed {
    logic [7:0]            unused_31_24;
    logic [FD_FLOOR_W-1:0] q_floor;
    logic [3:0]            unused_15_12;
    logic [FD_SLEW_W-1:0]  slew_cycles;
    logic [3:0]            unused_7_4;
    logic [3:0]            q_frac;
  } fd_capture_t;

  typedef struct packed {
    logic [7:0] unused_31_24;
    logic [7:0] relock_timeout;
    logic [7:0] capture_timeout;
    logic [7:0] form_count;
  } cdr_acq_t;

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
    logic [SEARCH_WORDS_W-1:0] start_words;
    logic [3:0]                unused_15_12;
    logic [SEARCH_REV_W-1:0]   reversals;
    logic [SEARCH_BIAS_W-1:0]  lag_bias;
    logic [2:0]                unused_3_1;
    logic                      enable;
  } search_ctrl_t;

  typedef struct packed {
    logic [SEARCH_WORDS_W-1:0] settle_words;
    logic [SEARCH_WORDS_W-1:0] block_words;
  } search_time_t;

  typedef struct packed {
    logic [28:0] unused_31_3;
    logic        prbs_chk_enable;
    logic        prbs_gen_enable;
    logic        precode_enable;
  } out_ctrl_t;

  word_t                    rw_q        [N_RW];
  word_t                    rw_d        [N_RW];
  word_t                    rw_read;
  jw_cfg_t                  cfg;

  // Register layouts carry bits above their fields, which are never used
  /* verilator lint_off UNUSEDSIGNAL */
  agc_ctrl_t                agc_ctrl;
  agc_target_t              agc_target;
  bl_ctrl_t                 bl_ctrl;
  cdr_ctrl_t                cdr_ctrl;
  est_ctrl_t                est_ctrl;
  est_knob_t    [N_EST-1:0] est_knob;
  cdr_gain_t                cdr_gain;
  lock_ctrl_t               lock_ctrl;
  cdr_acq_t                 cdr_acq;
  fd_ctrl_t                 fd_ctrl;
  fd_turn_t                 fd_turn;
  fd_capture_t              fd_capture;
  out_ctrl_t                out_ctrl;
  adapt_ctrl_t              adapt_ctrl;
  level_ctrl_t              level_ctrl;
  search_ctrl_t             search_ctrl;
  search_time_t             search_time;
  /* verilator lint_on UNUSEDSIGNAL */

  // Plain read-write registers
  for (genvar r = 0; r < N_RW; r++) begin : g_rw
    localparam rw_reg_t Reg = rw_reg(r);
    localparam word_t ResetValue = (r == RW_ALPHA_SEARCH && !MLSE_EN) ?
        Reg.reset | ALPHA_SEARCH_DFE_RESET : Reg.reset;

    assign rw_d[r] = (write_done && rw_hit_q[r]) ? strobe_merge(
        rw_q[r], pwdata, pstrb
    ) & Reg.mask : rw_q[r];

    always_ff @(posedge clk or negedge rst_apb_n) begin
      if (!rst_apb_n) begin
        rw_q[r] <= ResetValue;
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

  // Configuration fields
  assign agc_ctrl = agc_ctrl_t'(rw_q[RW_AGC_CTRL]);
  assign agc_target = agc_target_t'(rw_q[RW_AGC_TARGET]);
  assign bl_ctrl = bl_ctrl_t'(rw_q[RW_BL_CTRL]);
  assign cdr_ctrl = cdr_ctrl_t'(rw_q[RW_CDR_CTRL]);
  assign cdr_gain = cdr_gain_t'(rw_q[RW_CDR_GAIN]);
  assign lock_ctrl = lock_ctrl_t'(rw_q[RW_LOCK_CTRL]);
  assign cdr_acq = cdr_acq_t'(rw_q[RW_CDR_ACQ]);
  assign fd_ctrl = fd_ctrl_t'(rw_q[RW_CDR_FD_CTRL]);
  assign fd_turn = fd_turn_t'(rw_q[RW_CDR_FD_TURN]);
  assign fd_capture = fd_capture_t'(rw_q[RW_CDR_FD_CAPTURE]);
  assign out_ctrl = out_ctrl_t'(rw_q[RW_OUT_CTRL]);
  assign adapt_ctrl = adapt_ctrl_t'(rw_q[RW_ADAPT_CTRL]);
  assign level_ctrl = level_ctrl_t'(rw_q[RW_LEVEL_CTRL]);
  assign search_ctrl = search_ctrl_t'(rw_q[RW_ALPHA_SEARCH]);
  assign search_time = search_time_t'(rw_q[RW_SEARCH_TIME]);

  always_comb begin
    cfg = '0;
    cfg.agc_enable = agc_ctrl.enable;
    cfg.agc_freeze = agc_ctrl.freeze;
    cfg.agc_hold_sat = agc_ctrl.hold_sat;
    cfg.agc_window = agc_ctrl.window;
    cfg.agc_step = agc_ctrl.step;
    cfg.agc_target = agc_target.target;
    cfg.agc_tolerance = agc_target.tolerance;
    cfg.agc_overload_run = rw_q[RW_AGC_OVERLOAD][AGC_RUN_W-1:0];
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
    cfg.cdr_acq_ki_shift = cdr_gain.acq_ki_shift;
    cfg.cdr_acq_kp_gain = cdr_gain.acq_kp_gain;
    cfg.cdr_acq_kp_shift = cdr_gain.acq_kp_shift;
    cfg.cdr_kp_gain = cdr_gain.kp_gain;
    cfg.cdr_tr_min = rw_q[RW_CDR_TR_MIN][$bits(cfg.cdr_tr_min)-1:0];
    cfg.cdr_freq_limit = rw_q[RW_CDR_FREQ_LIMIT][$bits(cfg.cdr_freq_limit)-1:0];
    cfg.fd_m_shift = fd_ctrl.m_shift;
    cfg.fd_last_gear = fd_ctrl.last_gear;
    cfg.fd_window = fd_ctrl.window;
    cfg.fd_mean_shift = fd_ctrl.mean_shift;
    cfg.fd_gain = fd_ctrl.gain;
    cfg.fd_shift = fd_ctrl.shift;
    cfg.fd_hyst = fd_turn.hyst;
    cfg.fd_gear_turns = fd_turn.gear_turns;
    cfg.fd_capture_count = fd_turn.capture_count;
    cfg.fd_q_frac = fd_capture.q_frac;
    cfg.fd_slew_cycles = fd_capture.slew_cycles;
    cfg.fd_q_floor = fd_capture.q_floor;
    cfg.form_count = cdr_acq.form_count;
    cfg.capture_timeout = cdr_acq.capture_timeout;
    cfg.relock_timeout = cdr_acq.relock_timeout;
    cfg.lock_window = lock_ctrl.window;
    cfg.lock_count = lock_ctrl.lock_count;
    cfg.loss_count = lock_ctrl.loss_count;
    cfg.lock_clip_shift = lock_ctrl.clip_shift;
    cfg.lock_min_words = rw_q[RW_LOCK_MIN_WORDS][$bits(cfg.lock_min_words)-1:0];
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
    adapt_cfg_o.lanes       = jw_lane_set_t'(rw_q[RW_ADAPT_LANES][0+:$bits(jw_lane_set_t)]);
    adapt_cfg_o.anchor      = rw_q[RW_ADAPT_ANCHOR][0+:TAP_W];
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
    level_cfg_o.lanes = jw_lane_set_t'(rw_q[RW_LEVEL_LANES][0+:$bits(jw_lane_set_t)]);
    level_cfg_o.search_enable = search_ctrl.enable;
    level_cfg_o.lag_bias = search_ctrl.lag_bias;
    level_cfg_o.reversals = search_ctrl.reversals;
    level_cfg_o.start_words = search_ctrl.start_words;
    level_cfg_o.block_words = search_time.block_words;
    level_cfg_o.settle_words = search_time.settle_words;
  end

  assign rdata_o = rw_read;
  assign irq_enable_d = rw_d[RW_IRQ_ENABLE][IRQ_W-1:0];

endmodule
