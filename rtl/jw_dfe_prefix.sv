// DFE map prefix network

module jw_dfe_prefix
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  jw_d_t [N_LANES-1:0][N_LEVELS-1:0] map_i,
    output jw_d_t [N_LANES-1:0][N_LEVELS-1:0] prefix_o
);

  typedef jw_d_t [N_LEVELS-1:0] lane_map_t;

  // Apply earlier first, then later
  function automatic lane_map_t compose(input lane_map_t later, input lane_map_t earlier);
    lane_map_t result;
    for (int b = 0; b < N_LEVELS; b++) begin
      result[b] = later[earlier[b]];
    end
    return result;
  endfunction

  // Compose in a Han-Carlson network
  // Every map drives at most two compositions per level, so no level needs a wide fanout tree.
  // Lanes are updated from the top down, so each one reads its partner before the partner changes.
  always_comb begin
    lane_map_t [N_LANES-1:0] prefix;
    prefix = map_i;

    // Join each odd lane to the even lane below it
    for (int lane = N_LANES - 1; lane > 0; lane--) begin
      if (lane % 2 == 1) begin
        prefix[lane] = compose(prefix[lane], prefix[lane-1]);
      end
    end

    // Run a Kogge-Stone prefix over the odd lanes
    for (int distance = 2; distance < N_LANES; distance *= 2) begin
      for (int lane = N_LANES - 1; lane > distance; lane--) begin
        if (lane % 2 == 1) begin
          prefix[lane] = compose(prefix[lane], prefix[lane-distance]);
        end
      end
    end

    // Finish each even lane from the odd lane below it
    for (int lane = N_LANES - 1; lane > 0; lane--) begin
      if (lane % 2 == 0) begin
        prefix[lane] = compose(prefix[lane], prefix[lane-1]);
      end
    end

    prefix_o = prefix;
  end

endmodule
