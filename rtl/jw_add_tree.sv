// Balanced adder tree

module jw_add_tree #(
    parameter int N_INPUTS = 16,
    parameter int VALUE_W  = 2,
    parameter int SUM_W    = VALUE_W + $clog2(N_INPUTS),
    parameter bit SIGNED   = 1'b1
) (
    input  logic [N_INPUTS-1:0][VALUE_W-1:0] values_i,
    output logic [   SUM_W-1:0]              sum_o
);

  localparam int N_LEAVES = 2 ** $clog2(N_INPUTS);

  always_comb begin
    logic [SUM_W-1:0] node[2*N_LEAVES];

    // Extend the inputs to the sum width and pad the leaves with zeros
    for (int k = 0; k < N_LEAVES; k++) begin
      node[N_LEAVES+k] = '0;
    end
    for (int k = 0; k < N_INPUTS; k++) begin
      if (SIGNED) node[N_LEAVES+k] = SUM_W'($signed(values_i[k]));
      else node[N_LEAVES+k] = SUM_W'(values_i[k]);
    end

    // Add pairs from the leaves up
    for (int k = N_LEAVES - 1; k >= 1; k--) begin
      node[k] = node[2*k] + node[2*k+1];
    end
    sum_o = node[1];
  end

endmodule
