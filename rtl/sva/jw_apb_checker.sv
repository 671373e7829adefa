// APB slave checker

module jw_apb_checker
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
  import jw_apb_map_pkg::*;
#(
    parameter int WAIT_MAX = OUT_LAT_MLSE + 8,
    parameter int N_LANES  = N_LANES_DEFAULT,
    parameter bit MON_EN   = 1'b0
) (
    input logic                             clk,
    input logic                             rst_apb_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic          [  APB_ADDR_W-1:0] paddr,
    input logic          [  APB_DATA_W-1:0] pwdata,
    input logic          [APB_DATA_W/8-1:0] pstrb,
    input logic                             pready,
    input logic          [  APB_DATA_W-1:0] prdata,
    input logic                             pslverr,
    input logic          [       IRQ_W-1:0] irq_status,
    input logic          [       IRQ_W-1:0] irq_enable,
    input logic                             irq_o,
    input logic                             reset_met,
    input logic                             swap_write,
    input logic                             write_done,
    input logic                             rst_dp_n,
    input jw_cfg_t                          cfg,
    input jw_adapt_t                        adapt_cfg,
    input jw_est_cfg_t                      est_cfg,
    input jw_level_cfg_t                    level_cfg,
    input jw_cmd_t                          cmd,
    input logic                             lane_wr,
    input logic                             lane_rd,
    input jw_mon_req_t                      mon_req,
    input logic                             tap_swap,
    input logic                             thr_swap,
    input logic                             thr_update,
    input logic                             thr_pending,
    input logic                             tap_restore,
    input logic                             thr_restore,
    input logic                             tap_done,
    input logic                             thr_done,
    input jw_taps_t                         tap_stage,
    input jw_thr_bank_t                     thr_stage,
    input jw_taps_t                         tap_shadow,
    input jw_thr_bank_t                     thr_shadow,
    input jw_taps_t                         tap_commit,
    input jw_thr_bank_t                     thr_commit,
    input logic                             tap_inflight,
    input logic                             thr_inflight,
    input logic                             dp_running,
    input logic          [ LANE_STEP_W-1:0] lane_step,
    input logic                             error_q,
    input logic                             addr_error,
    input reg_sel_e                         sel_q,
    input reg_sel_e                         addr_sel,
    input logic          [        N_RW-1:0] rw_hit_q,
    input logic          [        N_RW-1:0] addr_rw_hit,
    input bank_index_t                      bank_index_q,
    input bank_index_t                      addr_bank_index,
    input logic          [  LANE_SEL_W-1:0] lane_array_q,
    input logic          [  LANE_SEL_W-1:0] addr_lane_array,
    input logic          [LANE_INDEX_W-1:0] lane_index_q,
    input logic          [LANE_INDEX_W-1:0] addr_lane_index,
    input logic          [ MON_INDEX_W-1:0] mon_index_q,
    input logic          [ MON_INDEX_W-1:0] addr_mon_index
);

  logic [7:0] wait_count_q;

  // Count wait states of the current access outside the data-path reset
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      wait_count_q <= '0;
    end else if (psel && penable && !pready && rst_dp_n) begin
      wait_count_q <= wait_count_q + 1'b1;
    end else if (wait_count_q != '0) begin
      wait_count_q <= '0;
    end
  end

  // Master protocol
  property p_setup_to_access;
    @(posedge clk) disable iff (!rst_apb_n) psel && !penable |=> psel && penable;
  endproperty

  property p_penable_needs_psel;
    @(posedge clk) disable iff (!rst_apb_n) penable |-> psel;
  endproperty

  property p_request_stable;
    @(posedge clk) disable iff (!rst_apb_n) psel && !(penable && pready) |=> $stable(
        {paddr, pwrite, pwdata, pstrb}
    );
  endproperty

  property p_wait_holds_access;
    @(posedge clk) disable iff (!rst_apb_n) psel && penable && !pready |=> psel && penable;
  endproperty

  // A formal run turns the master rules into constraints
`ifdef JW_APB_ASSUME
  asm_setup_to_access :
  assume property (p_setup_to_access);
  asm_penable_needs_psel :
  assume property (p_penable_needs_psel);
  asm_request_stable :
  assume property (p_request_stable);
  asm_wait_holds_access :
  assume property (p_wait_holds_access);
`else
  ast_setup_to_access :
  assert property (p_setup_to_access);
  ast_penable_needs_psel :
  assert property (p_penable_needs_psel);
  ast_request_stable :
  assert property (p_request_stable);
  ast_wait_holds_access :
  assert property (p_wait_holds_access);
`endif

  // Slave response
  ast_pready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable);

  ast_pslverr_with_pready :
  assert property (@(posedge clk) pslverr |-> pready);

  ast_prdata_zero :
  assert property (@(posedge clk) prdata != '0 |-> psel && penable && pready && !pwrite);

  ast_no_pready_in_reset :
  assert property (@(posedge clk) !rst_apb_n |-> !pready);

  // A swap write that met presetn ends with PSLVERR and never holds off an update
  ast_swap_dropped_after_reset :
  assert property (@(posedge clk) disable iff (!rst_apb_n)
      psel && penable && reset_met && swap_write |-> pready && pslverr);

  ast_no_pending_after_reset :
  assert property (@(posedge clk) disable iff (!rst_apb_n) reset_met |-> !thr_pending);

  ast_error_writes_nothing :
  assert property (@(posedge clk) pslverr |-> !write_done);

  ast_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_apb_n) wait_count_q < 8'(WAIT_MAX));

  // A formal run also requires an access phase to follow a setup phase or a wait state
  property p_access_after_setup;
    @(posedge clk) disable iff (!rst_apb_n) penable |-> $past(
        psel && !(penable && pready)
    );
  endproperty

`ifdef JW_APB_ASSUME
  asm_access_after_setup :
  assume property (p_access_after_setup);
`else
  ast_access_after_setup :
  assert property (p_access_after_setup);
`endif


  // Flag a transfer that met presetn in its setup phase or any access cycle
  logic model_met;

  always_ff @(posedge clk) begin
    model_met <= psel && !(psel && penable && pready) && (model_met || !rst_apb_n);
  end

  // Classify the transfer
  // A SWAP write that met presetn ends with PSLVERR, whatever its bits.
  logic       access;
  logic [1:0] model_kind;
  logic       model_swap_write;
  logic       model_error;
  logic       model_lane_wait;
  logic       model_dp_wait;
  logic [1:0] model_swap;
  logic [1:0] swap_done;

  assign access = psel && penable;
  assign model_kind = jw_apb_map_kind(paddr, N_LANES, MON_EN);
  assign model_swap_write = pwrite && jw_apb_is_swap(paddr);
  assign model_error = !model_kind[1] || (pwrite && model_kind[0])
      || (model_swap_write && model_met);
  assign model_lane_wait = !model_error && paddr[13]
      && (!pwrite || (paddr[12:11] == 2'd1 && (pstrb[1] != pstrb[0])));
  assign model_dp_wait = !model_error && jw_apb_is_datapath(paddr) && !rst_dp_n;
  assign model_swap = (!model_error && model_swap_write) ? pwdata[1:0] & {2{pstrb[0]}} : 2'b00;
  assign swap_done = pready ? model_swap : 2'b00;

  // Track the banks in flight and the release load
  logic model_tap_inflight;
  logic model_thr_inflight;
  logic model_dp_running;
  logic release_load;

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      model_tap_inflight <= 1'b0;
      model_thr_inflight <= 1'b0;
      model_dp_running   <= 1'b0;
    end else begin
      model_tap_inflight <= tap_swap || (model_tap_inflight && !tap_done);
      model_thr_inflight <= thr_swap || thr_update || (model_thr_inflight && !thr_done);
      model_dp_running   <= 1'b1;
    end
  end

  assign release_load = rst_dp_n && !model_dp_running;

  // Count the cycles of the access phase since it began or since the reset that held it ended
  logic [6:0] model_wait;

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      model_wait <= '0;
    end else if (access && !pready && !model_dp_wait) begin
      model_wait <= model_wait + 7'd1;
    end else begin
      model_wait <= '0;
    end
  end

  // Completion cycles and PSLVERR as the access rules state them
  logic ready_expected;

  always_comb begin
    ready_expected = 1'b1;
    if (model_dp_wait) begin
      ready_expected = 1'b0;
    end else if (model_lane_wait) begin
      ready_expected = model_wait == 7'd2;
    end else if (|(model_swap &{model_thr_inflight, model_tap_inflight})) begin
      ready_expected = 1'b0;
    end
  end

  ast_ready_as_stated :
  assert property (@(posedge clk) disable iff (!rst_apb_n) pready == (access && ready_expected));

  ast_pslverr_exact :
  assert property (@(posedge clk) pslverr == (pready && model_error));

  ast_prdata_zero_on_error :
  assert property (@(posedge clk) !(pready && !pwrite && !model_error) |-> prdata == '0);

  // Errored transfers and presetn have no effect
  logic quiet;

  assign quiet = !rst_apb_n || (access && model_error);

  ast_quiet_no_effect :
  assert property (@(posedge clk) quiet |-> !lane_wr && !lane_rd && !mon_req.write
      && !mon_req.read && (cmd[$bits(
      jw_cmd_t
  )-1:AGC_CODE_W] == '0));

  // No data-path command, lane access or monitor state access in the data-path reset
  ast_datapath_quiet_in_reset :
  assert property (@(posedge clk) !rst_dp_n |-> !lane_wr && !lane_rd && (cmd == '0)
      && !((mon_req.write || mon_req.read)
      && (mon_req.index == MON_IDX_CMD || mon_req.index > MON_IDX_HIST_SEL)));

  ast_quiet_config_held :
  assert property (@(posedge clk) quiet |=> !rst_apb_n || ($stable(
      cfg
  ) && $stable(
      adapt_cfg
  ) && $stable(
      est_cfg
  ) && $stable(
      level_cfg
  )));

  // Swap marks, staging copies and level updates
  // Sampling the resets in disable iff is intended, because they are flop outputs here.
  logic thr_request_waits;

  assign thr_request_waits = access && rst_apb_n && !pready && pwrite
      && jw_apb_is_swap(paddr) && pwdata[1] && pstrb[0];

  ast_mark_on_request :
  assert property (@(posedge clk) disable iff (!rst_dp_n)
      (tap_swap == (rst_dp_n && (swap_done[0] || release_load || tap_restore)))
      && (thr_swap == (rst_dp_n && (swap_done[1] || release_load || thr_restore))));

  ast_no_update_while_request_waits :
  assert property (@(posedge clk) !(thr_request_waits && thr_update));

  jw_taps_t     model_tap_commit;
  jw_thr_bank_t model_thr_commit;
  jw_taps_t     model_tap_stage;
  jw_thr_bank_t model_thr_stage;

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      model_tap_commit <= jw_taps_default();
      model_thr_commit <= THR_BANK_DEFAULT;
    end else begin
      if (swap_done[0]) model_tap_commit <= tap_shadow;
      if (swap_done[1]) model_thr_commit <= thr_shadow;
    end
  end

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      model_tap_stage <= jw_taps_default();
      model_thr_stage <= THR_BANK_DEFAULT;
    end else begin
      if (swap_done[0]) begin
        model_tap_stage <= tap_shadow;
      end else if (release_load || tap_restore) begin
        model_tap_stage <= model_tap_commit;
      end
      if (swap_done[1]) begin
        model_thr_stage <= thr_shadow;
      end else if (release_load || thr_restore) begin
        model_thr_stage <= model_thr_commit;
      end
    end
  end

  ast_stage_as_stated :
  assert property (@(posedge clk) disable iff (!rst_dp_n) (tap_stage == model_tap_stage) && (thr_stage == model_thr_stage));

  // Lemmas of the formal proofs: registered decode, step counter and bank state
  ast_decode_held :
  assert property (@(posedge clk) access |-> (error_q == addr_error) && (sel_q == addr_sel)
      && (rw_hit_q == addr_rw_hit) && (bank_index_q == addr_bank_index)
      && (lane_array_q == addr_lane_array) && (lane_index_q == addr_lane_index)
      && (mon_index_q == addr_mon_index));

  ast_reset_met_as_stated :
  assert property (@(posedge clk) disable iff (!rst_apb_n) access |-> reset_met == model_met);

  ast_lane_step_counts :
  assert property (@(posedge clk) disable iff (!rst_apb_n)
      lane_step == ((access && model_lane_wait) ? model_wait[LANE_STEP_W-1:0] : '0));

  ast_bank_state_as_stated :
  assert property (@(posedge clk) disable iff (!rst_dp_n) (tap_inflight == model_tap_inflight)
      && (thr_inflight == model_thr_inflight) && (dp_running == model_dp_running));

  ast_commit_as_stated :
  assert property (@(posedge clk) disable iff (!rst_apb_n)
      (tap_commit == model_tap_commit) && (thr_commit == model_thr_commit));

  ast_pending_is_request :
  assert property (@(posedge clk) disable iff (!rst_apb_n) access && thr_pending |-> addr_sel == SEL_SWAP && pwrite
      && pwdata[1] && pstrb[0]);

  ast_unpending_request_after_presetn :
  assert property (@(posedge clk) disable iff (!rst_apb_n) access && pwrite && pwdata[1] && pstrb[0]
      && addr_sel == SEL_SWAP && !thr_pending |-> !level_cfg.level_enable
      && !level_cfg.alpha_enable);

  // Interrupt output
  ast_irq_matches_status :
  assert property (@(posedge clk) irq_o == |(irq_status & irq_enable));

  // Each PSLVERR case of the access rules
  logic error_done;
  logic lane_beyond;
  logic monitor_absent;
  logic unmapped;

  assign error_done = rst_apb_n && pready && pslverr;
  assign lane_beyond = paddr[13] && (paddr[12:11] != 2'd3);
  assign monitor_absent = !MON_EN && (paddr[13:8] == 6'h07);
  assign unmapped = !model_kind[1] && !lane_beyond && !monitor_absent;

  c_pslverr_unmapped_read :
  cover property (@(posedge clk) error_done && !pwrite && unmapped);

  c_pslverr_unmapped_write :
  cover property (@(posedge clk) error_done && pwrite && unmapped);

  c_pslverr_lane_index :
  cover property (@(posedge clk) error_done && lane_beyond);

  c_pslverr_monitor_absent :
  cover property (@(posedge clk) error_done && monitor_absent);

  c_pslverr_read_only :
  cover property (@(posedge clk) error_done && pwrite && model_kind == 2'b11);

  c_pslverr_swap_after_reset :
  cover property (@(posedge clk) error_done && model_swap_write && model_met && model_kind[1]);

  // Each interrupt source sets its status bit and raises irq
  c_irq_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_apb_n)
      !irq_status[0] ##1 irq_status[0] && irq_enable[0] && irq_o);

  c_irq_freq_limit :
  cover property (@(posedge clk) disable iff (!rst_apb_n)
      !irq_status[1] ##1 irq_status[1] && irq_enable[1] && irq_o);

  c_irq_prbs_los :
  cover property (@(posedge clk) disable iff (!rst_apb_n)
      !irq_status[2] ##1 irq_status[2] && irq_enable[2] && irq_o);

  c_irq_agc_overload :
  cover property (@(posedge clk) disable iff (!rst_apb_n)
      !irq_status[3] ##1 irq_status[3] && irq_enable[3] && irq_o);

endmodule

bind jw_apb_regs jw_apb_checker #(
    .N_LANES(N_LANES),
    .MON_EN (MON_EN)
) u_apb_checker (
    .clk            (clk),
    .rst_apb_n      (rst_apb_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .prdata         (prdata),
    .pslverr        (pslverr),
    .irq_status     (u_status.irq_status_q),
    .irq_enable     (u_config.rw_q[jw_reg_pkg::RW_IRQ_ENABLE][IRQ_W-1:0]),
    .irq_o          (irq_o),
    .reset_met      (u_access.reset_met_q),
    .swap_write     (u_access.sel_q == jw_reg_pkg::SEL_SWAP && pwrite),
    .write_done     (u_access.write_done),
    .rst_dp_n       (rst_dp_n),
    .cfg            (cfg_o),
    .adapt_cfg      (adapt_cfg_o),
    .est_cfg        (est_cfg_o),
    .level_cfg      (level_cfg_o),
    .cmd            (cmd_o),
    .lane_wr        (lane_wr_o),
    .lane_rd        (lane_rd_o),
    .mon_req        (mon_req_o),
    .tap_swap       (tap_swap_o),
    .thr_swap       (thr_swap_o),
    .thr_update     (thr_update_i),
    .thr_pending    (thr_swap_pending),
    .tap_restore    (u_shadow.u_banks.tap_restore),
    .thr_restore    (u_shadow.u_banks.thr_restore),
    .tap_done       (tap_swap_done_i),
    .thr_done       (thr_swap_done_i),
    .tap_stage      (tap_stage_o),
    .thr_stage      (thr_stage_o),
    .tap_shadow     (u_shadow.tap_shadow_q),
    .thr_shadow     (u_shadow.thr_shadow_q),
    .tap_commit     (u_shadow.u_banks.tap_commit_q),
    .thr_commit     (u_shadow.u_banks.thr_commit_q),
    .tap_inflight   (u_shadow.u_banks.tap_inflight_q),
    .thr_inflight   (u_shadow.u_banks.thr_inflight_q),
    .dp_running     (u_shadow.u_banks.dp_running_q),
    .lane_step      (u_lane.lane_step_q),
    .error_q        (u_access.error_q),
    .addr_error     (u_access.addr_error),
    .sel_q          (u_access.sel_q),
    .addr_sel       (u_access.addr_sel),
    .rw_hit_q       (u_access.rw_hit_q),
    .addr_rw_hit    (u_access.addr_rw_hit),
    .bank_index_q   (u_access.bank_index_q),
    .addr_bank_index(u_access.addr_bank_index),
    .lane_array_q   (u_access.lane_array_q),
    .addr_lane_array(u_access.addr_lane_array),
    .lane_index_q   (u_access.lane_index_q),
    .addr_lane_index(u_access.addr_lane_index),
    .mon_index_q    (u_access.mon_index_q),
    .addr_mon_index (u_access.addr_mon_index)
);
