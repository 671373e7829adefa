// Output unit assertions

module jw_output_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES    = N_LANES_DEFAULT,
    parameter int PRBS_ORDER = 31
) (
    input logic                       clk,
    input logic                       rst_n,
    input jw_cfg_t                    cfg_i,
    input jw_d_t     [   N_LANES-1:0] d_i,
    input jw_flags_t                  flags_i,
    input logic                       out_valid_o,
    input logic      [ 2*N_LANES-1:0] out_data_o,
    input jw_flags_t                  out_flags_o,
    input logic                       prbs_sync_o,
    input logic                       prbs_sync_lost_o,
    input logic                       clear_err_i,
    input logic                       clear_los_i,
    input logic      [     CNT_W-1:0] prbs_err_count_o,
    input logic      [     CNT_W-1:0] prbs_los_count_o,
    input jw_d_t                      carry_q,
    input logic      [PRBS_ORDER-1:0] gen_state,
    input jw_flags_t                  flags_det1
);

  localparam int OUT_LAT = 2;

  // Count cycles since reset
  logic [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  // Build the expected Gray word
  logic [2*N_LANES-1:0] model_gray;

  always_comb begin
    jw_d_t previous;
    jw_d_t symbol;
    previous = carry_q;
    for (int lane = 0; lane < N_LANES; lane++) begin
      symbol = cfg_i.precode_enable ? d_i[lane] + previous : d_i[lane];
      model_gray[2*lane+:2] = {symbol[1] ^ symbol[0], symbol[1]};
      previous = d_i[lane];
    end
  end

  // The assertions sample the asynchronous reset in disable iff, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // Valid, flags and carry
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_q >= 2'(OUT_LAT)) |->
      (out_valid_o == $past(
      flags_i.valid, OUT_LAT
  )) && (out_flags_o == $past(
      flags_i, OUT_LAT
  )))
  else $error("out_valid does not follow the detected word");

  a_carry_last_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 2'd1) |-> (carry_q == $past(
      d_i[N_LANES-1]
  )))
  else $error("precoding carry is not the last symbol of the previous word");

  // Gray data when the generator is off
  a_gray_data :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 2'(OUT_LAT)) && !$past(
      cfg_i.prbs_gen_enable
  ) |-> (out_data_o == $past(
      model_gray, OUT_LAT
  )))
  else $error("out_data differs from the Gray-mapped decisions");

  // Generator
  a_gen_not_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (gen_state != '0))
  else $error("PRBS generator state is all zero");

  a_gen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 2'd1) && !$past(
      flags_det1.valid
  ) |-> $stable(
      gen_state
  ))
  else $error("PRBS generator advanced on an invalid word");

  // Checker status
  a_sync_lost_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_q >= 2'd1) && prbs_sync_lost_o |-> prbs_sync_o ##1 !prbs_sync_o)
  else $error("prbs_sync_lost without a drop of prbs_sync");

  a_los_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 2'd1) && !$past(
      clear_los_i
  ) && (prbs_los_count_o != $past(
      prbs_los_count_o
  )) |-> $past(prbs_sync_lost_o) && (prbs_los_count_o == $past(
      prbs_los_count_o
  ) + 1'b1))
  else $error("PRBS_LOS_CNT changed without a loss of sync");

  a_err_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 2'd1) && $past(
      clear_err_i
  ) |-> (prbs_err_count_o == '0))
  else $error("PRBS_ERR_CNT clear did not win");

  a_err_count_grows :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 2'd1) && !$past(
      clear_err_i
  ) |-> (prbs_err_count_o >= $past(
      prbs_err_count_o
  )) && (33'(prbs_err_count_o) <= 33'($past(
      prbs_err_count_o
  )) + 33'(2 * N_LANES)))
  else $error("PRBS_ERR_CNT stepped by more than a word");

  // Precoding switched between two valid words, with no reset
  c_precode_on_in_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      flags_i.valid && !cfg_i.precode_enable ##1 flags_i.valid && cfg_i.precode_enable);

  c_precode_off_in_traffic :
  cover property (@(posedge clk) disable iff (!rst_n)
      flags_i.valid && cfg_i.precode_enable ##1 flags_i.valid && !cfg_i.precode_enable);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_output jw_output_checker #(
    .N_LANES   (N_LANES),
    .PRBS_ORDER(PRBS_ORDER)
) u_output_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_i           (cfg_i),
    .d_i             (d_i),
    .flags_i         (flags_i),
    .out_valid_o     (out_valid_o),
    .out_data_o      (out_data_o),
    .out_flags_o     (out_flags_o),
    .prbs_sync_o     (prbs_sync_o),
    .prbs_sync_lost_o(prbs_sync_lost_o),
    .clear_err_i     (clear_err_i),
    .clear_los_i     (clear_los_i),
    .prbs_err_count_o(prbs_err_count_o),
    .prbs_los_count_o(prbs_los_count_o),
    .carry_q         (carry_q),
    .gen_state       (gen_state),
    .flags_det1      (flags_det1)
);
