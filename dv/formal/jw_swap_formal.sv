// Bank swaps and their marks

module jw_swap_formal
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
  import jw_apb_map_pkg::*;
#(
    parameter int N_LANES = 16,
    parameter bit MON_EN  = 1'b0
) (
    input logic                            clk,
    input logic                            rst_apb_n,
    input logic                            rst_dp_n,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic         [  APB_ADDR_W-1:0] paddr,
    input logic         [  APB_DATA_W-1:0] pwdata,
    input logic         [APB_DATA_W/8-1:0] pstrb,
    input logic         [             2:0] pprot,
    input jw_status_t                      status_i,
    input logic                            thr_update_i,
    input logic                            tap_swap_done_i,
    input logic                            thr_swap_done_i,
    input jw_taps_t                        tap_active_i,
    input jw_thr_bank_t                    thr_active_i,
    input logic         [             8:0] lane_rdata_i,
    input logic         [  APB_DATA_W-1:0] mon_rdata_i
);

  logic                           swap_formal_pready;
  logic          [APB_DATA_W-1:0] swap_formal_prdata;
  logic                           swap_formal_pslverr;
  jw_cfg_t                        swap_formal_cfg;
  jw_adapt_t                      swap_formal_adapt_cfg;
  jw_est_cfg_t                    swap_formal_est_cfg;
  jw_level_cfg_t                  swap_formal_level_cfg;
  jw_cmd_t                        swap_formal_cmd;
  logic                           swap_formal_tap_swap;
  logic                           swap_formal_thr_swap;
  logic                           swap_formal_thr_busy;
  logic                           swap_formal_thr_pending;
  logic                           swap_formal_lane_wr;
  logic                           swap_formal_lane_rd;
  jw_mon_req_t                    swap_formal_mon_req;
  jw_taps_t                       swap_formal_tap_stage;
  jw_thr_bank_t                   swap_formal_thr_stage;

  jw_apb_regs #(
      .N_LANES(N_LANES),
      .MLSE_EN(1'b1),
      .MON_EN (MON_EN)
  ) u_regs (
      .clk            (clk),
      .rst_apb_n      (rst_apb_n),
      .rst_dp_n       (rst_dp_n),
      .apb_released_i (rst_apb_n),
      .dp_released_i  (rst_dp_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (swap_formal_pready),
      .prdata         (swap_formal_prdata),
      .pslverr        (swap_formal_pslverr),
      .cfg_o          (swap_formal_cfg),
      .adapt_cfg_o    (swap_formal_adapt_cfg),
      .est_cfg_o      (swap_formal_est_cfg),
      .cmd_o          (swap_formal_cmd),
      .status_i       (status_i),
      .tap_stage_o    (swap_formal_tap_stage),
      .thr_stage_o    (swap_formal_thr_stage),
      .tap_swap_o     (swap_formal_tap_swap),
      .thr_swap_o     (swap_formal_thr_swap),
      .thr_update_i   (thr_update_i),
      .thr_busy_o     (swap_formal_thr_busy),
      .thr_pending_o  (swap_formal_thr_pending),
      .level_cfg_o    (swap_formal_level_cfg),
      .tap_swap_done_i(tap_swap_done_i),
      .restore_i      (1'b0),
      .thr_swap_done_i(thr_swap_done_i),
      .tap_active_i   (tap_active_i),
      .thr_active_i   (thr_active_i),
      .lane_wr_o      (swap_formal_lane_wr),
      .lane_sel_o     (),
      .lane_index_o   (),
      .lane_wdata_o   (),
      .lane_rd_o      (swap_formal_lane_rd),
      .lane_rdata_i   (lane_rdata_i),
      .mon_req_o      (swap_formal_mon_req),
      .mon_rdata_i    (mon_rdata_i),
      .irq_o          ()
  );

  jw_apb_master_formal u_master (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pready (swap_formal_pready)
  );

  // Start from both resets
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_apb_n && !rst_dp_n);
    end
  end

  // Flag a transfer that met presetn in its setup phase or any access cycle
  logic met_q;

  always_ff @(posedge clk) begin
    met_q <= psel && !(psel && penable && swap_formal_pready) && (met_q || !rst_apb_n);
  end

  // Find the completed swap requests
  logic       swap_address;
  logic [1:0] swap_done;

  assign swap_address = jw_apb_is_swap(paddr);
  assign swap_done = (swap_formal_pready && pwrite && !swap_formal_pslverr && swap_address) ?
      pwdata[1:0] & {2{pstrb[0]}} : 2'b00;

  // Find the release load of the staging copies
  logic dp_running_q;
  logic release_load;

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      dp_running_q <= 1'b0;
    end else begin
      dp_running_q <= 1'b1;
    end
  end

  assign release_load = rst_dp_n && !dp_running_q;

  // Issue level updates as the level estimator does
  // It waits for an idle bank and no pending request, and needs an enable, which presetn clears.
  // Its candidate equals the staged table in reset and in the first cycle after it.
  always_comb begin
    if (thr_update_i) begin
      assume (dp_running_q && !swap_formal_thr_busy && !swap_formal_thr_pending);
      assume (swap_formal_level_cfg.level_enable || swap_formal_level_cfg.alpha_enable);
    end
  end

  // Track the banks in flight from their marks to their done pulses
  logic tap_inflight_q;
  logic thr_inflight_q;

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      tap_inflight_q <= 1'b0;
      thr_inflight_q <= 1'b0;
    end else begin
      tap_inflight_q <= swap_formal_tap_swap || (tap_inflight_q && !tap_swap_done_i);
      thr_inflight_q <= swap_formal_thr_swap || thr_update_i || (thr_inflight_q && !thr_swap_done_i);
    end
  end

  // Model the committed and staging copies
  // A request copies the shadow into both, and the release load copies the committed bank.
  jw_taps_t     tap_commit_q;
  jw_thr_bank_t thr_commit_q;
  jw_taps_t     tap_stage_q;
  jw_thr_bank_t thr_stage_q;

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      tap_commit_q <= jw_taps_default();
      thr_commit_q <= THR_BANK_DEFAULT;
    end else begin
      if (swap_done[0]) tap_commit_q <= u_regs.u_shadow.tap_shadow_q;
      if (swap_done[1]) thr_commit_q <= u_regs.u_shadow.thr_shadow_q;
    end
  end

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      tap_stage_q <= jw_taps_default();
      thr_stage_q <= THR_BANK_DEFAULT;
    end else begin
      if (swap_done[0]) begin
        tap_stage_q <= u_regs.u_shadow.tap_shadow_q;
      end else if (release_load) begin
        tap_stage_q <= tap_commit_q;
      end
      if (swap_done[1]) begin
        thr_stage_q <= u_regs.u_shadow.thr_shadow_q;
      end else if (release_load) begin
        thr_stage_q <= thr_commit_q;
      end
    end
  end

  // Mark exactly the cycles of a completed request or the release load
  logic thr_request_waits;

  assign thr_request_waits = psel && penable && rst_apb_n && !swap_formal_pready && pwrite
      && swap_address && pwdata[1] && pstrb[0];

  // Restores are left out of this proof, so no restore is ever pending
  always_comb begin
    if (started_q) begin
      assert (!u_regs.u_shadow.u_banks.tap_pending_q && !u_regs.u_shadow.u_banks.thr_pending_q);
    end
  end

  always_comb begin
    if (started_q) begin
      assert (swap_formal_tap_swap == (rst_dp_n && (swap_done[0] || release_load)));
      assert (swap_formal_thr_swap == (rst_dp_n && (swap_done[1] || release_load)));
      assert (!(swap_formal_tap_swap && tap_inflight_q));
      assert (!(swap_formal_thr_swap && thr_inflight_q));
      assert (!(swap_formal_thr_swap && thr_update_i));
      assert (!(thr_request_waits && thr_update_i));
      if (psel && penable && met_q) begin
        assert (!swap_formal_thr_pending);
      end
      assert (swap_formal_tap_stage == tap_stage_q);
      assert (swap_formal_thr_stage == thr_stage_q);
    end
  end

  // Reach a request carried by the release load, one in the release cycle and a wait on an update
  always_comb begin
    if (started_q) begin
      cover (release_load && tap_commit_q != jw_taps_default());
      cover (release_load && swap_done[0]);
      cover (thr_request_waits && thr_inflight_q && !swap_formal_thr_swap);
      cover (thr_update_i);
      cover (swap_formal_pslverr && met_q && pwdata[1:0] == 2'b11);
    end
  end

  // Tie the registered decode and the bank state to the model, so that induction closes
  always_comb begin
    if (started_q && psel && penable) begin
      assert (u_regs.u_access.error_q == u_regs.u_access.addr_error);
      assert (u_regs.u_access.sel_q == u_regs.u_access.addr_sel);
      assert (u_regs.u_access.bank_index_q == u_regs.u_access.addr_bank_index);
    end
    if (started_q && psel && penable && u_regs.u_access.thr_pending_o) begin
      assert (u_regs.u_access.addr_sel == SEL_SWAP && pwrite && pwdata[1] && pstrb[0]);
    end
    if (started_q && psel && penable && rst_apb_n && pwrite && pwdata[1] && pstrb[0]
        && u_regs.u_access.addr_sel == SEL_SWAP && !u_regs.u_access.thr_pending_o) begin
      assert (!swap_formal_level_cfg.level_enable && !swap_formal_level_cfg.alpha_enable);
    end
    if (started_q) begin
      assert (u_regs.u_shadow.u_banks.tap_inflight_q == tap_inflight_q);
      assert (u_regs.u_shadow.u_banks.thr_inflight_q == thr_inflight_q);
      assert (u_regs.u_shadow.u_banks.dp_running_q == dp_running_q);
      assert (u_regs.u_shadow.u_banks.tap_commit_q == tap_commit_q);
      assert (u_regs.u_shadow.u_banks.thr_commit_q == thr_commit_q);
    end
  end

endmodule
