// MLSE window assertions

module jw_mlse_window_checker
  import jw_rxdsp_pkg::*;
(
    input logic                                          clk,
    input logic [MLSE_STEPS-1:0][N_LEVELS-1:0][PM_W-1:0] stage_pm,
    input logic [  N_LEVELS-1:0]                         final_select
);

  localparam int BM_MAX = (2 ** (BM_DIFF_W - 1) - 1) ** 2;

  // Measure the spread of the modulo path metrics of every stage
  function automatic logic spread_ok(input logic [N_LEVELS-1:0][PM_W-1:0] metric);
    logic signed [PM_W-1:0] difference;
    logic signed [PM_W-1:0] limit;
    limit = PM_W'(BM_MAX);
    spread_ok = 1'b1;
    for (int upper = 1; upper < N_LEVELS; upper++) begin
      for (int lower = 0; lower < upper; lower++) begin
        difference = metric[upper] - metric[lower];
        if (difference > limit || difference < -limit) begin
          spread_ok = 1'b0;
        end
      end
    end
  endfunction

  logic [MLSE_STEPS-1:0] stage_ok;

  always_comb begin
    for (int step = 0; step < MLSE_STEPS; step++) begin
      stage_ok[step] = spread_ok(stage_pm[step]);
    end
  end

  // The data flops have no reset, so each stage is checked by induction from the stage before.
  // Step 0 starts from equal metrics and must hold from the second clock on.
  a_first_spread :
  assert property (@(posedge clk) 1'b1 |=> stage_ok[0])
  else $error("path metric spread after the first step exceeds the largest branch metric");

  for (genvar step = 1; step < MLSE_STEPS; step++) begin : g_spread
    a_spread :
    assert property (@(posedge clk) stage_ok[step-1] |=> stage_ok[step])
    else $error("path metric spread grew beyond the largest branch metric at step %0d", step);
  end

  a_final_onehot :
  assert property (@(posedge clk) stage_ok[MLSE_STEPS-1] |-> $onehot(final_select))
  else $error("final state choice is not one-hot");

endmodule

bind jw_mlse_window jw_mlse_window_checker u_window_checker (
    .clk         (clk),
    .stage_pm    (stage_pm),
    .final_select(final_select)
);
