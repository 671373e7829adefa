// MLSE four-way minimum

module jw_mlse_min4
  import jw_rxdsp_pkg::*;
(
    input  logic [N_LEVELS-1:0][PM_W-1:0] metric_i,
    output logic [N_LEVELS-1:0]           select_o
);

  // Compare every pair by the sign of the modulo difference
  logic [N_LEVELS-1:0][N_LEVELS-1:0] below;

  always_comb begin
    logic [PM_W-1:0] difference;
    below = '0;
    for (int upper = 1; upper < N_LEVELS; upper++) begin
      for (int lower = 0; lower < upper; lower++) begin
        difference = metric_i[upper] - metric_i[lower];
        below[upper][lower] = difference[PM_W-1];
      end
    end
  end

  // Pick the smallest, ties to the lowest index
  always_comb begin
    for (int index = 0; index < N_LEVELS; index++) begin
      select_o[index] = 1'b1;
      for (int other = 0; other < N_LEVELS; other++) begin
        if (other < index) begin
          select_o[index] &= below[index][other];
        end else if (other > index) begin
          select_o[index] &= !below[other][index];
        end
      end
    end
  end

endmodule
