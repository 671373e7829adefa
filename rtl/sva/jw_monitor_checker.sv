// Monitor assertions

module jw_monitor_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    start,
    input logic                                    clear,
    input logic                                    running_q,
    input logic                                    done_q,
    input logic        [MON_WORD_W-1:0]            words_q,
    input logic        [ MON_ACC_W-1:0]            symbols_q,
    input logic        [ MON_ACC_W-1:0]            noise_q,
    input logic        [ MON_ACC_W-1:0]            signal_q,
    input logic        [     N_THR-1:0][CNT_W-1:0] slicer_q,
    input logic        [     CNT_W-1:0]            limit_count_q,
    input logic        [     CNT_W-1:0]            det_count,
    input logic signed [ MON_SNR_W-1:0]            snr
);

  localparam int SNR_BOUND = 2 ** 12;

  // Count cycles since reset
  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  // Sampling the reset in disable iff is intended, because it is asynchronous in the design.
  /* verilator lint_off SYNCASYNCNET */

  a_running_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> !done_q)
  else $error("MON_CMD reads running and done together");

  // Results change only inside a window or by a start or clear
  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q != '0) && !$past(
      running_q
  ) && !$past(
      start || clear
  ) |-> $stable(
      words_q
  ) && $stable(
      symbols_q
  ) && $stable(
      noise_q
  ) && $stable(
      signal_q
  ) && $stable(
      slicer_q
  ))
  else $error("a monitor result changed outside its window");

  a_results_grow :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q != '0) && !$past(
      start || clear
  ) |-> (words_q >= $past(
      words_q
  )) && (noise_q >= $past(
      noise_q
  )) && (signal_q >= $past(
      signal_q
  )) && (symbols_q >= $past(
      symbols_q
  )))
  else $error("a monitor sum decreased without a clear");

  a_symbols_step :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q != '0) && !$past(
      start || clear
  ) |-> (symbols_q - $past(
      symbols_q
  )) <= MON_ACC_W'(N_LANES))
  else $error("MON_SYMBOLS stepped by more than a word");

  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q != '0) && $past(
      start || clear
  ) |-> (words_q == '0) && (noise_q == '0) && (signal_q == '0) && (symbols_q == '0) && !done_q)
  else $error("a start or clear left a result");

  a_limit_step :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q != '0) && (limit_count_q != $past(
      limit_count_q
  )) |-> (limit_count_q == '0) || (limit_count_q == $past(
      limit_count_q
  ) + 1'b1))
  else $error("MON_LIMIT_CNT stepped by more than one");

  a_det_step :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q != '0) && (det_count > $past(
      det_count
  )) |-> (33'(det_count) <= 33'($past(
      det_count
  )) + 33'(N_LANES)))
  else $error("MON_DET_CNT stepped by more than a word");

  a_snr_range :
  assert property (@(posedge clk) disable iff (!rst_n) (snr < MON_SNR_W'(SNR_BOUND)) && (snr > -MON_SNR_W'(
      SNR_BOUND
  )))
  else $error("MON_SNR outside its range");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_monitor jw_monitor_checker #(
    .N_LANES(N_LANES)
) u_monitor_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .clear        (clear),
    .running_q    (running_q),
    .done_q       (done_q),
    .words_q      (words_q),
    .symbols_q    (symbols_q),
    .noise_q      (noise_q),
    .signal_q     (signal_q),
    .slicer_q     (slicer_q),
    .limit_count_q(limit_count_q),
    .det_count    (det_count),
    .snr          (snr)
);
