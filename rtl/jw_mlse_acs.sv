// MLSE add-compare-select step

module jw_mlse_acs
  import jw_rxdsp_pkg::*;
(
    input  logic    [N_LEVELS-1:0][    PM_W-1:0] pm_i,
    input  jw_y_t                                y_i,
    input  jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_i,
    output logic    [N_LEVELS-1:0][    PM_W-1:0] pm_o,
    output logic    [N_LEVELS-1:0][N_LEVELS-1:0] select_o
);

  localparam int DIFF_W = REF_W + 1;
  localparam int MAG_W = BM_DIFF_W - 1;
  localparam int MAG_MAX = 2 ** MAG_W - 1;

  // Square the clipped distance to every reference
  logic [N_LEVELS-1:0][N_LEVELS-1:0][PM_W-1:0] candidate;

  always_comb begin
    logic signed [DIFF_W-1:0] difference;
    logic [DIFF_W-1:0] magnitude;
    logic [MAG_W-1:0] clipped;
    logic [BM_W-1:0] branch;
    for (int state = 0; state < N_LEVELS; state++) begin
      for (int prev = 0; prev < N_LEVELS; prev++) begin
        difference = DIFF_W'(y_i) - DIFF_W'(ref_i[state][prev]);
        magnitude = difference[DIFF_W-1] ? DIFF_W'(-difference) : DIFF_W'(difference);
        clipped = (magnitude > DIFF_W'(MAG_MAX)) ? MAG_W'(MAG_MAX) : magnitude[MAG_W-1:0];
        branch = BM_W'(clipped) * BM_W'(clipped);
        candidate[state][prev] = pm_i[prev] + PM_W'(branch);
      end
    end
  end

  // Select the survivor of every state
  for (genvar state = 0; state < N_LEVELS; state++) begin : g_state
    jw_mlse_min4 u_min4 (
        .metric_i(candidate[state]),
        .select_o(select_o[state])
    );

    always_comb begin
      pm_o[state] = '0;
      for (int prev = 0; prev < N_LEVELS; prev++) begin
        pm_o[state] |= select_o[state][prev] ? candidate[state][prev] : '0;
      end
    end
  end

endmodule
