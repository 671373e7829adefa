// APB register block

module jw_apb_regs
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter bit MLSE_EN = 1'b1,
    parameter bit MON_EN  = 1'b0
) (
    input  logic                             clk,
    input  logic                             rst_apb_n,
    input  logic                             rst_dp_n,
    // Copies of the two resets from their own synchronizer flops. They gate PREADY and the swap
    // marks as data, because the first cycle after a release must already respond.
    input  logic                             apb_released_i,
    input  logic                             dp_released_i,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic          [  APB_ADDR_W-1:0] paddr,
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
    input  logic                             restore_i,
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

  logic                           access;
  logic                           write_done;
  reg_sel_e                       sel_q;
  logic        [        N_RW-1:0] rw_hit_q;
  bank_index_t                    bank_index_q;
  logic        [  LANE_SEL_W-1:0] lane_array_q;
  logic        [LANE_INDEX_W-1:0] lane_index_q;
  logic        [       IRQ_W-1:0] command_bits;
  logic        [      SWAP_W-1:0] swap_request;
  logic                           lane_wait;
  logic                           swap_wait;
  logic        [       IRQ_W-1:0] irq_enable_d;
  word_t                          config_access_rdata;
  word_t                          status_access_rdata;
  word_t                          shadow_access_rdata;
  word_t                          lane_access_rdata;
  logic                           thr_swap_pending;
  logic                           tap_swap_pending;
  logic                           thr_restore_pending;

  // APB access and read mux
  jw_reg_access #(
      .N_LANES(N_LANES),
      .MLSE_EN(MLSE_EN),
      .MON_EN (MON_EN)
  ) u_access (
      .clk           (clk),
      .rst_apb_n     (rst_apb_n),
      .apb_released_i(apb_released_i),
      .dp_released_i (dp_released_i),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .lane_wait     (lane_wait),
      .swap_wait     (swap_wait),
      .config_rdata_i(config_access_rdata),
      .status_rdata_i(status_access_rdata),
      .shadow_rdata_i(shadow_access_rdata),
      .lane_rdata_i  (lane_access_rdata),
      .mon_rdata_i   (mon_rdata_i),
      .access        (access),
      .write_done    (write_done),
      .sel_q         (sel_q),
      .rw_hit_q      (rw_hit_q),
      .bank_index_q  (bank_index_q),
      .lane_array_q  (lane_array_q),
      .lane_index_q  (lane_index_q),
      .command_bits  (command_bits),
      .thr_pending_o (thr_swap_pending),
      .tap_pending_o (tap_swap_pending),
      .mon_req_o     (mon_req_o)
  );

  // Configuration registers
  jw_reg_config #(
      .MLSE_EN(MLSE_EN)
  ) u_config (
      .clk         (clk),
      .rst_apb_n   (rst_apb_n),
      .write_done  (write_done),
      .rw_hit_q    (rw_hit_q),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .rdata_o     (config_access_rdata),
      .irq_enable_d(irq_enable_d),
      .cfg_o       (cfg_o),
      .adapt_cfg_o (adapt_cfg_o),
      .est_cfg_o   (est_cfg_o),
      .level_cfg_o (level_cfg_o)
  );

  // Status, interrupts and counter commands
  jw_reg_status u_status (
      .clk            (clk),
      .rst_apb_n      (rst_apb_n),
      .write_done     (write_done),
      .agc_code_wdata (pwdata[AGC_CODE_W-1:0]),
      .agc_code_strobe(pstrb[0]),
      .sel_q          (sel_q),
      .command_bits   (command_bits),
      .irq_enable_d   (irq_enable_d),
      .status_i       (status_i),
      .rdata_o        (status_access_rdata),
      .cmd_o          (cmd_o),
      .irq_o          (irq_o)
  );

  // Shadow banks and swaps
  assign swap_request = command_bits[SWAP_W-1:0];

  jw_reg_shadow u_shadow (
      .clk                  (clk),
      .rst_apb_n            (rst_apb_n),
      .rst_dp_n             (rst_dp_n),
      .dp_released_i        (dp_released_i),
      .write_done           (write_done),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .sel_q                (sel_q),
      .bank_index_q         (bank_index_q),
      .swap_request         (swap_request),
      .swap_wait            (swap_wait),
      .rdata_o              (shadow_access_rdata),
      .tap_stage_o          (tap_stage_o),
      .thr_stage_o          (thr_stage_o),
      .tap_swap_o           (tap_swap_o),
      .thr_swap_o           (thr_swap_o),
      .thr_update_i         (thr_update_i),
      .restore_i            (restore_i),
      .swap_waiting_i       ({thr_swap_pending, tap_swap_pending}),
      .thr_restore_pending_o(thr_restore_pending),
      .thr_busy_o           (thr_busy_o),
      .tap_swap_done_i      (tap_swap_done_i),
      .thr_swap_done_i      (thr_swap_done_i),
      .tap_active_i         (tap_active_i),
      .thr_active_i         (thr_active_i)
  );

  // Hold the level updates for a threshold swap request or restore
  assign thr_pending_o = thr_swap_pending || thr_restore_pending;

  // Per-lane estimator access
  jw_reg_lane u_lane (
      .clk           (clk),
      .rst_apb_n     (rst_apb_n),
      .apb_released_i(apb_released_i),
      .dp_released_i (dp_released_i),
      .access        (access),
      .write_done    (write_done),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .sel_q         (sel_q),
      .lane_array_q  (lane_array_q),
      .lane_index_q  (lane_index_q),
      .lane_wait     (lane_wait),
      .rdata_o       (lane_access_rdata),
      .lane_wr_o     (lane_wr_o),
      .lane_sel_o    (lane_sel_o),
      .lane_index_o  (lane_index_o),
      .lane_wdata_o  (lane_wdata_o),
      .lane_rd_o     (lane_rd_o),
      .lane_rdata_i  (lane_rdata_i)
  );

endmodule
