// Tap and threshold bank copies

module jw_reg_banks
  import jw_rxdsp_pkg::*;
(
    input  logic               clk,
    input  logic               rst_apb_n,
    input  logic               rst_dp_n,
    input  logic               dp_released_i,
    input  jw_taps_t           tap_shadow_i,
    input  jw_thr_bank_t       thr_shadow_i,
    input  logic               tap_request_i,
    input  logic               thr_request_i,
    input  logic               thr_update_i,
    input  logic               restore_i,
    input  logic         [1:0] swap_waiting_i,
    input  logic               tap_swap_done_i,
    input  logic               thr_swap_done_i,
    output jw_taps_t           tap_stage_o,
    output jw_thr_bank_t       thr_stage_o,
    output logic               tap_swap_o,
    output logic               thr_swap_o,
    output logic               tap_inflight_o,
    output logic               thr_inflight_o,
    output logic               thr_restore_pending_o
);

  jw_taps_t     tap_commit_q;
  jw_thr_bank_t thr_commit_q;
  jw_taps_t     tap_stage_q;
  jw_thr_bank_t thr_stage_q;
  logic         tap_inflight_q;
  logic         thr_inflight_q;
  logic         tap_pending_q;
  logic         thr_pending_q;
  logic         dp_running_q;
  logic         release_load;
  logic         tap_restore;
  logic         thr_restore;
  logic         tap_load;
  logic         thr_load;

  // Detect the first cycle after the data-path reset
  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      dp_running_q <= 1'b0;
    end else if (!dp_running_q) begin
      dp_running_q <= 1'b1;
    end
  end

  // Keep the release load and the swap pulses quiet while the staging copies are held in reset
  assign release_load = dp_released_i && !dp_running_q;
  assign tap_restore = tap_pending_q && !tap_inflight_q && !swap_waiting_i[0];
  assign thr_restore = thr_pending_q && !thr_inflight_q && !swap_waiting_i[1];
  assign tap_load = dp_released_i && (tap_request_i || release_load || tap_restore);
  assign thr_load = dp_released_i && (thr_request_i || release_load || thr_restore);

  // Hold a bank restore until the bank is idle
  // A swap request of the bank in its access phase also holds it, because a restore taken
  // ahead of a two-bank request could keep that request waiting past the marks in flight. The
  // request clears the bit when it completes. A restore request in the cycle of a restore or a
  // swap leaves the bit set, so the bank is restored once more after that mark.
  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      tap_pending_q <= 1'b0;
    end else if (restore_i || tap_load) begin
      tap_pending_q <= restore_i;
    end
  end

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      thr_pending_q <= 1'b0;
    end else if (restore_i || thr_load) begin
      thr_pending_q <= restore_i;
    end
  end

  // Mark the word on adc_data
  assign tap_swap_o = tap_load;
  assign thr_swap_o = thr_load;

  // Commit the shadow on a swap request
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      tap_commit_q <= jw_taps_default();
    end else if (tap_request_i) begin
      tap_commit_q <= tap_shadow_i;
    end
  end

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      thr_commit_q <= THR_BANK_DEFAULT;
    end else if (thr_request_i) begin
      thr_commit_q <= thr_shadow_i;
    end
  end

  // Load the staging copies, the request winning over the release load and a restore
  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      tap_stage_q <= jw_taps_default();
    end else if (tap_load) begin
      tap_stage_q <= tap_request_i ? tap_shadow_i : tap_commit_q;
    end
  end

  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      thr_stage_q <= THR_BANK_DEFAULT;
    end else if (thr_load) begin
      thr_stage_q <= thr_request_i ? thr_shadow_i : thr_commit_q;
    end
  end

  // Track the marks in flight
  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      tap_inflight_q <= 1'b0;
    end else if (tap_load || tap_swap_done_i) begin
      tap_inflight_q <= tap_load;
    end
  end

  // A level table update occupies the threshold bank like a swap
  always_ff @(posedge clk or negedge rst_dp_n) begin
    if (!rst_dp_n) begin
      thr_inflight_q <= 1'b0;
    end else if (thr_load || thr_update_i || thr_swap_done_i) begin
      thr_inflight_q <= thr_load || thr_update_i;
    end
  end

  assign tap_stage_o = tap_stage_q;
  assign thr_stage_o = thr_stage_q;
  assign tap_inflight_o = tap_inflight_q;
  assign thr_inflight_o = thr_inflight_q;
  assign thr_restore_pending_o = thr_pending_q;

endmodule
