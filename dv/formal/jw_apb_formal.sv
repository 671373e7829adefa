// APB access timing, errors and resets

module jw_apb_formal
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

  logic                           apb_formal_pready;
  logic          [APB_DATA_W-1:0] apb_formal_prdata;
  logic                           apb_formal_pslverr;
  jw_cfg_t                        apb_formal_cfg;
  jw_adapt_t                      apb_formal_adapt_cfg;
  jw_est_cfg_t                    apb_formal_est_cfg;
  jw_level_cfg_t                  apb_formal_level_cfg;
  jw_cmd_t                        apb_formal_cmd;
  logic                           apb_formal_tap_swap;
  logic                           apb_formal_thr_swap;
  logic                           apb_formal_thr_busy;
  logic                           apb_formal_thr_pending;
  logic                           apb_formal_lane_wr;
  logic                           apb_formal_lane_rd;
  jw_mon_req_t                    apb_formal_mon_req;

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
      .pready         (apb_formal_pready),
      .prdata         (apb_formal_prdata),
      .pslverr        (apb_formal_pslverr),
      .cfg_o          (apb_formal_cfg),
      .adapt_cfg_o    (apb_formal_adapt_cfg),
      .est_cfg_o      (apb_formal_est_cfg),
      .cmd_o          (apb_formal_cmd),
      .status_i       (status_i),
      .tap_stage_o    (),
      .thr_stage_o    (),
      .tap_swap_o     (apb_formal_tap_swap),
      .thr_swap_o     (apb_formal_thr_swap),
      .thr_update_i   (thr_update_i),
      .thr_busy_o     (apb_formal_thr_busy),
      .thr_pending_o  (apb_formal_thr_pending),
      .level_cfg_o    (apb_formal_level_cfg),
      .tap_swap_done_i(tap_swap_done_i),
      .restore_i      (1'b0),
      .thr_swap_done_i(thr_swap_done_i),
      .tap_active_i   (tap_active_i),
      .thr_active_i   (thr_active_i),
      .lane_wr_o      (apb_formal_lane_wr),
      .lane_sel_o     (),
      .lane_index_o   (),
      .lane_wdata_o   (),
      .lane_rd_o      (apb_formal_lane_rd),
      .lane_rdata_i   (lane_rdata_i),
      .mon_req_o      (apb_formal_mon_req),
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
      .pready (apb_formal_pready)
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
    met_q <= psel && !(psel && penable && apb_formal_pready) && (met_q || !rst_apb_n);
  end

  // Classify the transfer
  // A SWAP write that met presetn ends with PSLVERR, whatever its bits.
  logic       access;
  logic [1:0] kind;
  logic       swap_write;
  logic       error;
  logic       lane_wait;
  logic       datapath;
  logic       dp_wait;
  logic [1:0] swap_request;

  assign access = psel && penable;
  assign kind = jw_apb_map_kind(paddr, N_LANES, MON_EN);
  assign swap_write = pwrite && jw_apb_is_swap(paddr);
  assign error = !kind[1] || (pwrite && kind[0]) || (swap_write && met_q);
  assign lane_wait = !error && paddr[13] && (!pwrite || (paddr[12:11] == 2'd1 && (pstrb[1] != pstrb[0])));
  assign datapath = !error && jw_apb_is_datapath(paddr);
  assign dp_wait = datapath && !rst_dp_n;
  assign swap_request = (!error && swap_write) ? pwdata[1:0] & {2{pstrb[0]}} : 2'b00;

  // Track the banks in flight from their marks to their done pulses
  logic tap_inflight_q;
  logic thr_inflight_q;

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      tap_inflight_q <= 1'b0;
      thr_inflight_q <= 1'b0;
    end else begin
      tap_inflight_q <= apb_formal_tap_swap || (tap_inflight_q && !tap_swap_done_i);
      thr_inflight_q <= apb_formal_thr_swap || thr_update_i || (thr_inflight_q && !thr_swap_done_i);
    end
  end

  // Count the cycles of the access phase since it began or since the reset that held it ended
  logic [6:0] wait_q;

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      wait_q <= '0;
    end else if (access && !apb_formal_pready && !dp_wait) begin
      wait_q <= wait_q + 7'd1;
    end else begin
      wait_q <= '0;
    end
  end

  // Expect every completion in its stated cycle
  logic ready_expected;

  always_comb begin
    ready_expected = 1'b1;
    if (dp_wait) begin
      ready_expected = 1'b0;
    end else if (lane_wait) begin
      ready_expected = wait_q == 7'd2;
    end else if (|(swap_request &{thr_inflight_q, tap_inflight_q})) begin
      ready_expected = 1'b0;
    end
  end

  // Restores are left out of this proof, so no restore is ever pending
  always_comb begin
    if (started_q) begin
      assert (!u_regs.u_shadow.u_banks.tap_pending_q && !u_regs.u_shadow.u_banks.thr_pending_q);
    end
  end

  always_comb begin
    if (started_q) begin
      assert (apb_formal_pready == (rst_apb_n && access && ready_expected));
      assert (apb_formal_pslverr == (apb_formal_pready && error));
      if (!(apb_formal_pready && !pwrite && !error)) begin
        assert (apb_formal_prdata == '0);
      end
    end
  end

  // Find the release load of the staging copies
  logic release_load;
  logic dp_running_q;

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      dp_running_q <= 1'b0;
    end else begin
      dp_running_q <= 1'b1;
    end
  end

  assign release_load = rst_dp_n && !dp_running_q;

  // Keep errored transfers and presetn free of effects
  logic quiet;

  assign quiet = !rst_apb_n || (access && error);

  always_comb begin
    if (started_q && quiet) begin
      assert (!apb_formal_lane_wr && !apb_formal_lane_rd);
      assert (!apb_formal_mon_req.write && !apb_formal_mon_req.read);
      assert (apb_formal_cmd[$bits(jw_cmd_t)-1:AGC_CODE_W] == '0);
      assert (!(apb_formal_tap_swap && !release_load) && !(apb_formal_thr_swap && !release_load));
    end
  end

  // Hold the configuration through an errored transfer or presetn
  logic          quiet_q;
  jw_cfg_t       cfg_q;
  jw_adapt_t     adapt_cfg_q;
  jw_est_cfg_t   est_cfg_q;
  jw_level_cfg_t level_cfg_q;

  always_ff @(posedge clk) begin
    quiet_q     <= quiet;
    cfg_q       <= apb_formal_cfg;
    adapt_cfg_q <= apb_formal_adapt_cfg;
    est_cfg_q   <= apb_formal_est_cfg;
    level_cfg_q <= apb_formal_level_cfg;
  end

  always_comb begin
    if (started_q && quiet_q && rst_apb_n) begin
      assert (apb_formal_cfg == cfg_q);
      assert (apb_formal_adapt_cfg == adapt_cfg_q);
      assert (apb_formal_est_cfg == est_cfg_q);
      assert (apb_formal_level_cfg == level_cfg_q);
    end
  end

  // Tie the registered decode and the bank state to the model, so that induction closes
  // The access phase holds the address of its setup phase, and the in-flight flags and the lane
  // step counter follow from the marks and the cycle count.
  always_comb begin
    if (started_q && access) begin
      assert (u_regs.u_access.error_q == u_regs.u_access.addr_error);
      assert (u_regs.u_access.datapath_q == u_regs.u_access.addr_datapath);
      assert (u_regs.u_access.sel_q == u_regs.u_access.addr_sel);
      assert (u_regs.u_access.rw_hit_q == u_regs.u_access.addr_rw_hit);
      assert (u_regs.u_access.bank_index_q == u_regs.u_access.addr_bank_index);
      assert (u_regs.u_access.lane_array_q == u_regs.u_access.addr_lane_array);
      assert (u_regs.u_access.lane_index_q == u_regs.u_access.addr_lane_index);
      assert (u_regs.u_access.mon_index_q == u_regs.u_access.addr_mon_index);
    end
    if (started_q && access && rst_apb_n) begin
      assert (u_regs.u_access.reset_met_q == met_q);
    end
    if (started_q) begin
      assert (u_regs.u_lane.lane_step_q == ((access && lane_wait) ? wait_q[1:0] : 2'd0));
      assert (u_regs.u_shadow.u_banks.tap_inflight_q == tap_inflight_q);
      assert (u_regs.u_shadow.u_banks.thr_inflight_q == thr_inflight_q);
      assert (u_regs.u_shadow.u_banks.dp_running_q == dp_running_q);
    end
  end

  // Reach every kind of completion
  always_comb begin
    if (started_q) begin
      cover (apb_formal_pready && lane_wait && !pwrite);
      cover (apb_formal_pready && lane_wait && pwrite);
      cover (apb_formal_pready && (|swap_request) && wait_q != '0);
      cover (apb_formal_pslverr && pwrite);
      cover (apb_formal_pready && met_q && !swap_write && lane_wait);
      cover (apb_formal_pslverr && met_q && swap_write);
    end
  end

  // Send no mark, command or lane access into the data path while it is in reset
  always_comb begin
    if (started_q && !rst_dp_n) begin
      assert (!apb_formal_tap_swap && !apb_formal_thr_swap);
      assert (!apb_formal_lane_wr && !apb_formal_lane_rd);
      assert (apb_formal_cmd == '0);
      assert (!((apb_formal_mon_req.write || apb_formal_mon_req.read)
          && (apb_formal_mon_req.index == MON_IDX_CMD
          || apb_formal_mon_req.index > MON_IDX_HIST_SEL)));
      assert (!(apb_formal_pready && datapath));
    end
  end

  // Reach a data-path access that waited through the data-path reset
  logic dp_held_q;

  always_ff @(posedge clk) begin
    dp_held_q <= access && !apb_formal_pready && (dp_held_q || dp_wait);
  end

  always_comb begin
    if (started_q) begin
      cover (apb_formal_pready && dp_held_q && lane_wait && pwrite);
      cover (apb_formal_pready && dp_held_q && !lane_wait && pwrite);
      cover (apb_formal_pready && dp_held_q && lane_wait && !pwrite);
    end
  end

endmodule
