// Level adaptation checker

module jw_level_adapt_checker
  import jw_rxdsp_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    cdr_enable_i,
    input logic                                    captured_i,
    input logic                                    thr_busy_i,
    input logic                                    word_ok_s11,
    input logic                                    unit_on,
    input logic                                    mark_s13,
    input logic signed [N_LEVELS:0][LVL_ACC_W-1:0] acc_q
);

  // Cycles from the CDR state to the accumulator step that it gates
  localparam int GATE_CYCLES = 5;
  localparam int RUN_W = $clog2(GATE_CYCLES + 1);

  // Count the cycles in which the CDR has been closed without capture
  logic [RUN_W-1:0] sweep_run;
  logic             reload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_run <= '0;
      reload    <= 1'b0;
    end else begin
      reload <= mark_s13;
      if (!(cdr_enable_i && !captured_i)) begin
        sweep_run <= '0;
      end else if (sweep_run != RUN_W'(GATE_CYCLES)) begin
        sweep_run <= sweep_run + 1'b1;
      end
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // The levels and alpha hold while the CDR is closed without capture, except for a reload
  a_alpha_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sweep_run == RUN_W'(GATE_CYCLES)) && (cdr_enable_i && !captured_i) && unit_on && !reload
      |=> acc_q == $past(
      acc_q
  ))
  else $error("a level or alpha stepped while the CDR was not captured");

  // Words at S10 while the threshold bank is in flight are left out
  a_hold_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $past(thr_busy_i) |-> !word_ok_s11);

  // The levels adapt once the CDR has captured
  c_level_captured :
  cover property (@(posedge clk) disable iff (!rst_n)
      cdr_enable_i && captured_i && !reload ##1 acc_q[0] != $past(
      acc_q[0]
  ));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_level_adapt jw_level_adapt_checker u_level_adapt_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .cdr_enable_i(cdr_enable_i),
    .captured_i  (captured_i),
    .thr_busy_i  (thr_busy_i),
    .word_ok_s11 (word_ok_s11),
    .unit_on     (unit_on),
    .mark_s13    (mark_s13),
    .acc_q       (acc_q)
);
