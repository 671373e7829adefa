// Shadow banks and swaps

module jw_reg_shadow
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_apb_n,
    input  logic                      rst_dp_n,
    input  logic                      dp_released_i,
    input  logic                      write_done,
    input  logic                      pwrite,
    input  word_t                     pwdata,
    input  strobe_t                   pstrb,
    input  reg_sel_e                  sel_q,
    input  bank_index_t               bank_index_q,
    input  logic         [SWAP_W-1:0] swap_request,
    output logic                      swap_wait,
    output word_t                     rdata_o,
    output jw_taps_t                  tap_stage_o,
    output jw_thr_bank_t              thr_stage_o,
    output logic                      tap_swap_o,
    output logic                      thr_swap_o,
    input  logic                      thr_update_i,
    input  logic                      restore_i,
    input  logic         [SWAP_W-1:0] swap_waiting_i,
    output logic                      thr_restore_pending_o,
    output logic                      thr_busy_o,
    input  logic                      tap_swap_done_i,
    input  logic                      thr_swap_done_i,
    input  jw_taps_t                  tap_active_i,
    input  jw_thr_bank_t              thr_active_i
);

  jw_taps_t     tap_shadow_q;
  jw_thr_bank_t thr_shadow_q;
  logic         tap_shadow_write;
  logic         thr_shadow_write;
  logic         tap_request;
  logic         thr_request;
  logic         tap_inflight;
  logic         thr_inflight;
  word_t        read_value;

  // Merged words carry bits above their fields, which are never used
  /* verilator lint_off UNUSEDSIGNAL */
  word_t        tap_shadow_merged;
  word_t        thr_shadow_merged;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .clk                  (clk),
      .rst_apb_n            (rst_apb_n),
      .rst_dp_n             (rst_dp_n),
      .dp_released_i        (dp_released_i),
      .tap_shadow_i         (tap_shadow_q),
      .thr_shadow_i         (thr_shadow_q),
      .tap_request_i        (tap_request),
      .thr_request_i        (thr_request),
      .thr_update_i         (thr_update_i),
      .restore_i            (restore_i),
      .swap_waiting_i       (swap_waiting_i),
      .tap_swap_done_i      (tap_swap_done_i),
      .thr_swap_done_i      (thr_swap_done_i),
      .tap_stage_o          (tap_stage_o),
      .thr_stage_o          (thr_stage_o),
      .tap_swap_o           (tap_swap_o),
      .thr_swap_o           (thr_swap_o),
      .tap_inflight_o       (tap_inflight),
      .thr_inflight_o       (thr_inflight),
      .thr_restore_pending_o(thr_restore_pending_o)
  );

  // Hold PREADY while a requested bank is in flight
  assign swap_wait = sel_q == SEL_SWAP && pwrite && |(swap_request &{thr_inflight, tap_inflight});

  // Select the bank read data
  always_comb begin
    read_value = '0;
    unique case (sel_q)
      SEL_SWAP:       read_value[SWAP_W-1:0] = {thr_inflight, tap_inflight};
      SEL_TAP_SHADOW: read_value[TAP_W-1:0] = tap_shadow_q[bank_index_q];
      SEL_TAP_ACTIVE: read_value = word_t'(tap_active_i[bank_index_q]);
      SEL_THR_SHADOW: read_value = thr_word(thr_shadow_q, bank_index_q, 1'b0);
      SEL_THR_ACTIVE: read_value = thr_word(thr_active_i, bank_index_q, 1'b1);
      default:        ;
    endcase
  end

  assign rdata_o = read_value;

  // Threshold bank state for the level update logic
  assign thr_busy_o = thr_inflight;

endmodule
