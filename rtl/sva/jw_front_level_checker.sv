// Level table checker

module jw_front_level_checker
  import jw_rxdsp_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input jw_thr_bank_t   thr_stage_i,
    input logic           thr_mark_s7,
    input jw_thr_tables_t tables_o,
    input jw_thr_bank_t   bank_active_o
);

  localparam int SETTLE_CYCLES = 3;
  localparam int HISTORY_W = $clog2(SETTLE_CYCLES + 1);

  // Track how long the staging bank has held still
  jw_thr_bank_t                   stage_prev;
  jw_thr_bank_t                   active_prev;
  jw_thr_tables_t                 tables_expected;
  logic           [HISTORY_W-1:0] stage_still;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_still <= '0;
    end else if (thr_stage_i != stage_prev) begin
      stage_still <= '0;
    end else if (stage_still != HISTORY_W'(SETTLE_CYCLES)) begin
      stage_still <= stage_still + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stage_prev  <= thr_stage_i;
    active_prev <= bank_active_o;
  end

  assign tables_expected = jw_thr_tables(thr_stage_i);

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // Staged tables follow the staging bank within three cycles
  // The antecedent holds when the bank has been the same for the last SETTLE_CYCLES + 1 samples.
  a_tables_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_still >= HISTORY_W'(SETTLE_CYCLES - 1)) && (thr_stage_i == stage_prev)
      |-> (tables_o == tables_expected))
  else $error("staged tables do not match the staging bank");

  // The active bank loads on the marked word only
  a_bank_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_mark_s7 |=> (bank_active_o == stage_prev))
  else $error("active bank not loaded on the mark");

  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !thr_mark_s7 |=> (bank_active_o == active_prev))
  else $error("active bank changed without a mark");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_level_est jw_front_level_checker u_level_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .thr_stage_i  (thr_stage_i),
    .thr_mark_s7  (y_flags_i.thr_mark),
    .tables_o     (tables_o),
    .bank_active_o(bank_active_o)
);
