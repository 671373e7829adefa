// Top-level flag path checker

module jw_rxdsp_checker
  import jw_rxdsp_pkg::*;
  import jw_apb_map_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter bit MLSE_EN = 1'b1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             presetn,
    input logic                             rst_dp_n,
    input logic                             rst_apb_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic          [  APB_ADDR_W-1:0] paddr,
    input logic          [  APB_DATA_W-1:0] pwdata,
    input logic          [APB_DATA_W/8-1:0] pstrb,
    input logic                             pready,
    input logic                             pslverr,
    input logic                             adc_valid,
    input logic                             out_valid,
    input logic                             tap_swap,
    input logic                             thr_swap,
    input logic                             thr_update,
    input logic                             tap_done,
    input logic                             thr_done,
    input logic                             thr_busy,
    input logic                             thr_pending,
    input logic                             dp_running,
    input jw_level_cfg_t                    level_cfg,
    input jw_level_t     [    N_LEVELS-1:0] cand_level,
    input logic          [     ALPHA_W-1:0] cand_alpha,
    input logic                             cand_epoch,
    input logic                             table_epoch,
    input jw_thr_bank_t                     table_bank
);

  localparam int OUT_LAT = MLSE_EN ? OUT_LAT_MLSE : OUT_LAT_DFE;
  localparam int FFE_BEFORE = (N_TAPS - 1 - N_PRE + N_LANES - 1) / N_LANES;
  localparam int FFE_AFTER = (N_PRE + N_LANES - 1) / N_LANES;
  localparam int BEFORE = FFE_BEFORE + (MLSE_EN ? 1 : 0);
  localparam int AFTER = FFE_AFTER + (MLSE_EN ? 1 : 0);
  localparam int DEPTH = OUT_LAT + BEFORE;

  // Sampling the resets in disable iff is intended, because they are asynchronous in the design.
  /* verilator lint_off SYNCASYNCNET */

  // Synchronize the data-path reset as the reset rules state
  logic       both_low;
  logic [1:0] dp_pin_q;

  assign both_low = !rst_n && !presetn;

  always_ff @(posedge clk or posedge both_low) begin
    if (both_low) begin
      dp_pin_q <= '0;
    end else begin
      dp_pin_q <= {dp_pin_q[0], rst_n};
    end
  end

  ast_dp_reset_as_stated :
  assert property (@(posedge clk) disable iff (both_low) rst_dp_n == dp_pin_q[1]);

  // Carry each accepted word, swap mark and update past the output latency
  logic [  DEPTH-1:0] word_q;
  logic [OUT_LAT-1:0] tap_mark_q;
  logic [OUT_LAT-1:0] thr_mark_q;
  logic [OUT_LAT-1:0] update_q;

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      word_q     <= '0;
      tap_mark_q <= '0;
      thr_mark_q <= '0;
      update_q   <= '0;
    end else begin
      word_q     <= {word_q[DEPTH-2:0], adc_valid};
      tap_mark_q <= {tap_mark_q[OUT_LAT-2:0], tap_swap};
      thr_mark_q <= {thr_mark_q[OUT_LAT-2:0], thr_swap};
      update_q   <= {update_q[OUT_LAT-2:0], thr_update};
    end
  end

  // Output word of every word whose neighbours were accepted
  logic [BEFORE+AFTER:0] needed;

  assign needed = word_q[OUT_LAT-1+BEFORE:OUT_LAT-1-AFTER];

  ast_out_valid_as_stated :
  assert property (@(posedge clk) disable iff (!rst_dp_n) out_valid == (&needed))
  else $error("out_valid differs from the accepted words OUT_LAT cycles before");

  // Banks idle again when their marked word reaches the output register
  ast_tap_done_as_stated :
  assert property (@(posedge clk) disable iff (!rst_dp_n) tap_done == tap_mark_q[OUT_LAT-1])
  else $error("tap swap done is not OUT_LAT cycles after its mark");

  ast_thr_done_as_stated :
  assert property (@(posedge clk) disable iff (!rst_dp_n)
      thr_done == (thr_mark_q[OUT_LAT-1] || update_q[OUT_LAT-5]))
  else $error("threshold done is not OUT_LAT cycles after its mark or update");

  // Level updates wait for an idle bank, no pending request and an enable
  ast_update_handshake :
  assert property (@(posedge clk) disable iff (!rst_dp_n) thr_update |-> dp_running && !thr_busy
      && !thr_pending && (level_cfg.level_enable || level_cfg.alpha_enable))
  else $error("level update issued against the threshold bank handshake");

  // Count the invalid cycles since the last accepted word
  localparam int GAP_W = 8;

  logic             word_seen_q;
  logic [GAP_W-1:0] gap_q;

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      word_seen_q <= 1'b0;
      gap_q       <= '0;
    end else if (adc_valid) begin
      word_seen_q <= 1'b1;
      gap_q       <= '0;
    end else if (word_seen_q && gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  c_gap_1 :
  cover property (@(posedge clk) disable iff (!rst_dp_n) adc_valid && word_seen_q && gap_q == GAP_W'(1));

  c_gap_20 :
  cover property (@(posedge clk) disable iff (!rst_dp_n) adc_valid && word_seen_q && gap_q == GAP_W'(20));

  c_gap_200 :
  cover property (@(posedge clk) disable iff (!rst_dp_n) adc_valid && word_seen_q && gap_q == GAP_W'(200));

  // Each reset alone while words flow, and the first cycle after it
  c_dp_reset_in_traffic :
  cover property (@(posedge clk) rst_dp_n && rst_apb_n && adc_valid && out_valid ##1 !rst_dp_n && rst_apb_n);

  c_apb_reset_in_traffic :
  cover property (@(posedge clk) rst_apb_n && rst_dp_n && adc_valid && out_valid
      ##1 !rst_apb_n && rst_dp_n && out_valid);

  c_access_after_dp_reset :
  cover property (@(posedge clk) !rst_dp_n && rst_apb_n ##1 rst_dp_n && psel && penable && pready);

  c_word_after_dp_reset :
  cover property (@(posedge clk) !rst_dp_n && rst_apb_n ##1 rst_dp_n && adc_valid);

  c_access_after_apb_reset :
  cover property (@(posedge clk) !rst_apb_n && rst_dp_n ##1 rst_apb_n && psel && penable && pready);

  c_setup_after_apb_reset :
  cover property (@(posedge clk) !rst_apb_n && rst_dp_n ##1 rst_apb_n && psel && !penable);

  // Swap requests that complete while every word in the pipeline is valid
  logic       swap_address;
  logic       full_traffic;
  logic [1:0] swap_request;

  assign swap_address = jw_apb_is_swap(paddr);
  assign full_traffic = rst_dp_n && adc_valid && out_valid && (&word_q);
  assign swap_request = (psel && penable && pready && !pslverr && pwrite && swap_address && pstrb[0])
      ? pwdata[1:0] : 2'b00;

  c_tap_swap_full_traffic :
  cover property (@(posedge clk) full_traffic && swap_request == 2'b01);

  c_thr_swap_full_traffic :
  cover property (@(posedge clk) full_traffic && swap_request == 2'b10);

  c_both_swap_full_traffic :
  cover property (@(posedge clk) full_traffic && swap_request == 2'b11);

  // A threshold request in its access phase in the cycle a level update would issue
  logic thr_request_access;
  logic update_ready;

  assign thr_request_access = rst_apb_n && psel && penable && pwrite && swap_address && pwdata[1]
      && pstrb[0];
  assign update_ready = (level_cfg.level_enable || level_cfg.alpha_enable) && !thr_busy
      && (cand_epoch == table_epoch)
      && ((cand_level != table_bank.level) || (cand_alpha != table_bank.alpha));

  c_swap_meets_update :
  cover property (@(posedge clk) disable iff (!rst_dp_n)
      thr_request_access && thr_pending && update_ready && full_traffic);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_rxdsp jw_rxdsp_checker #(
    .N_LANES(N_LANES),
    .MLSE_EN(MLSE_EN)
) u_rxdsp_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .presetn    (presetn),
    .rst_dp_n   (rst_dp_n),
    .rst_apb_n  (u_apb_regs.rst_apb_n),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .pready     (pready),
    .pslverr    (pslverr),
    .adc_valid  (adc_valid),
    .out_valid  (out_valid),
    .tap_swap   (u_apb_regs.tap_swap_o),
    .thr_swap   (u_apb_regs.thr_swap_o),
    .thr_update (level_regs_update),
    .tap_done   (u_apb_regs.tap_swap_done_i),
    .thr_done   (u_apb_regs.thr_swap_done_i),
    .thr_busy   (regs_level_thr_busy),
    .thr_pending(regs_level_thr_pending),
    .dp_running (u_apb_regs.u_shadow.u_banks.dp_running_q),
    .level_cfg  (regs_level_cfg),
    .cand_level (u_level_est.u_adapt.cand_level_o),
    .cand_alpha (u_level_est.u_adapt.cand_alpha_o),
    .cand_epoch (u_level_est.cand_epoch),
    .table_epoch(u_level_est.table_epoch_q),
    .table_bank (u_level_est.table_bank)
);
