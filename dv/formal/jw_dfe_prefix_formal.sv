// DFE prefix against a serial composition

module jw_dfe_prefix_formal
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = 16
) (
    input jw_d_t [N_LANES-1:0][N_LEVELS-1:0] map_i
);

  typedef jw_d_t [N_LEVELS-1:0] lane_map_t;

  lane_map_t [N_LANES-1:0] prefix_formal_prefix;

  jw_dfe_prefix #(
      .N_LANES(N_LANES)
  ) u_prefix (
      .map_i   (map_i),
      .prefix_o(prefix_formal_prefix)
  );

  // Compose the lane maps one lane at a time
  lane_map_t [N_LANES-1:0] serial;

  always_comb begin
    serial[0] = map_i[0];
    for (int lane = 1; lane < N_LANES; lane++) begin
      for (int b = 0; b < N_LEVELS; b++) begin
        serial[lane][b] = map_i[lane][serial[lane-1][b]];
      end
    end
  end

  always_comb begin
    assert (prefix_formal_prefix == serial);
  end

endmodule
