// MLSE add-compare-select layout wrapper

module jw_mlse_acs_wrap
  import jw_rxdsp_pkg::*;
(
    input  logic                                 clk,
    input  logic    [N_LEVELS-1:0][    PM_W-1:0] pm_i,
    input  jw_y_t                                y_i,
    input  jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_i,
    output logic    [N_LEVELS-1:0][    PM_W-1:0] pm_o,
    output logic    [N_LEVELS-1:0][N_LEVELS-1:0] select_o
);

  logic [N_LEVELS-1:0][PM_W-1:0] pm_q;
  jw_y_t y_q;
  jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_q;
  logic [N_LEVELS-1:0][PM_W-1:0] acs_pm;
  logic [N_LEVELS-1:0][N_LEVELS-1:0] acs_select;

  // Register the metrics, the symbol and the references of one trellis step
  always_ff @(posedge clk) begin
    pm_q  <= pm_i;
    y_q   <= y_i;
    ref_q <= ref_i;
  end

  jw_mlse_acs u_acs (
      .pm_i    (pm_q),
      .y_i     (y_q),
      .ref_i   (ref_q),
      .pm_o    (acs_pm),
      .select_o(acs_select)
  );

  // Register the new metrics and the survivor selects of the next step
  always_ff @(posedge clk) begin
    pm_o     <= acs_pm;
    select_o <= acs_select;
  end

endmodule
