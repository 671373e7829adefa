// MLSE trellis window

module jw_mlse_window
  import jw_rxdsp_pkg::*;
(
    input  logic                                                 clk,
    input  jw_y_t   [MLSE_STEPS-1:0]                             y_i,
    input  jw_d_t                                                start_i,
    input  jw_ref_t [MLSE_STEPS-1:0][N_LEVELS-1:0][N_LEVELS-1:0] ref_i,
    output jw_d_t   [  MLSE_WIN-1:0]                             d_o
);

  localparam int LAST = MLSE_STEPS - 1;
  localparam int DECIDE_END = MLSE_WARM + MLSE_WIN;
  localparam int START_PENALTY = (2 ** (BM_DIFF_W - 1) - 1) ** 2;

  // Start the warm-up from the tentative decision.
  // The other states start one largest branch metric behind, which keeps the spread of the modulo
  // metrics within the bound that the path-metric width is chosen for.
  logic [N_LEVELS-1:0][PM_W-1:0] start_pm;

  always_comb begin
    for (int state = 0; state < N_LEVELS; state++) begin
      start_pm[state] = (D_W'(state) == start_i) ? '0 : PM_W'(START_PENALTY);
    end
  end

  // Gather the path metrics of every stage for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MLSE_STEPS-1:0][N_LEVELS-1:0][PM_W-1:0] stage_pm;
  /* verilator lint_on UNUSEDSIGNAL */

  // Trellis steps, one per pipeline stage
  for (genvar step = 0; step < MLSE_STEPS; step++) begin : g_step
    jw_y_t step_y;
    logic [N_LEVELS-1:0][PM_W-1:0] step_pm;
    logic [N_LEVELS-1:0][PM_W-1:0] acs_pm;
    // Warm-up steps keep no survivors, so their selects go unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [N_LEVELS-1:0][N_LEVELS-1:0] acs_select;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [N_LEVELS-1:0][PM_W-1:0] pm_q;

    // Take the symbol and path metrics of this step
    if (step == 0) begin : g_first
      assign step_y  = y_i[0];
      assign step_pm = start_pm;
    end else begin : g_later
      assign step_y  = g_step[step-1].g_carry.y_q[step];
      assign step_pm = g_step[step-1].pm_q;
    end

    jw_mlse_acs u_acs (
        .pm_i    (step_pm),
        .y_i     (step_y),
        .ref_i   (ref_i[step]),
        .pm_o    (acs_pm),
        .select_o(acs_select)
    );

    always_ff @(posedge clk) begin
      pm_q <= acs_pm;
    end

    assign stage_pm[step] = pm_q;

    // Carry the symbols of the later steps
    if (step < LAST) begin : g_carry
      jw_y_t [LAST:step+1] y_next;
      jw_y_t [LAST:step+1] y_q;

      if (step == 0) begin : g_load
        assign y_next = y_i[LAST:1];
      end else begin : g_shift
        assign y_next = g_step[step-1].g_carry.y_q[LAST:step+1];
      end

      always_ff @(posedge clk) begin
        y_q <= y_next;
      end
    end

    // Exchange survivors over the decided symbols
    if (step >= MLSE_WARM) begin : g_survivor
      localparam int LENGTH = (step < DECIDE_END) ? step - MLSE_WARM + 1 : MLSE_WIN;
      jw_d_t [N_LEVELS-1:0][LENGTH-1:0] surv_next;
      jw_d_t [N_LEVELS-1:0][LENGTH-1:0] surv_q;

      if (step == MLSE_WARM) begin : g_open
        always_comb begin
          for (int state = 0; state < N_LEVELS; state++) begin
            surv_next[state] = D_W'(state);
          end
        end
      end else if (step < DECIDE_END) begin : g_decide
        always_comb begin
          jw_d_t [LENGTH-2:0] path;
          for (int state = 0; state < N_LEVELS; state++) begin
            path = '0;
            for (int prev = 0; prev < N_LEVELS; prev++) begin
              path |= acs_select[state][prev] ? g_step[step-1].g_survivor.surv_q[prev] : '0;
            end
            surv_next[state] = {D_W'(state), path};
          end
        end
      end else begin : g_hold
        assign surv_next = g_step[step-1].g_survivor.surv_q;
      end

      always_ff @(posedge clk) begin
        surv_q <= surv_next;
      end
    end

    // Follow each state back to its state at the last decided symbol.
    // Look-ahead steps move these 2-bit ancestors instead of whole survivors to cut the select fanout.
    if (step >= DECIDE_END) begin : g_ancestor
      jw_d_t [N_LEVELS-1:0] ancestor_next;
      jw_d_t [N_LEVELS-1:0] ancestor_q;

      if (step == DECIDE_END) begin : g_start
        always_comb begin
          for (int state = 0; state < N_LEVELS; state++) begin
            ancestor_next[state] = '0;
            for (int prev = 0; prev < N_LEVELS; prev++) begin
              ancestor_next[state] |= acs_select[state][prev] ? D_W'(prev) : '0;
            end
          end
        end
      end else begin : g_follow
        always_comb begin
          for (int state = 0; state < N_LEVELS; state++) begin
            ancestor_next[state] = '0;
            for (int prev = 0; prev < N_LEVELS; prev++) begin
              ancestor_next[state] |=
                  acs_select[state][prev] ? g_step[step-1].g_ancestor.ancestor_q[prev] : '0;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        ancestor_q <= ancestor_next;
      end
    end
  end

  // Choose the final state, ties to the lowest
  logic  [N_LEVELS-1:0] final_select;
  jw_d_t [MLSE_WIN-1:0] final_path;
  jw_d_t [MLSE_WIN-1:0] d_q;

  jw_mlse_min4 u_final (
      .metric_i(g_step[LAST].pm_q),
      .select_o(final_select)
  );

  if (MLSE_LOOK > 0) begin : g_final_look
    jw_d_t final_ancestor;

    always_comb begin
      final_ancestor = '0;
      for (int state = 0; state < N_LEVELS; state++) begin
        final_ancestor |= final_select[state] ? g_step[LAST].g_ancestor.ancestor_q[state] : '0;
      end
    end

    assign final_path = g_step[LAST].g_survivor.surv_q[final_ancestor];
  end else begin : g_final_direct
    always_comb begin
      final_path = '0;
      for (int state = 0; state < N_LEVELS; state++) begin
        final_path |= final_select[state] ? g_step[LAST].g_survivor.surv_q[state] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    d_q <= final_path;
  end

  assign d_o = d_q;

endmodule
