// CDR sample delay line

module jw_cdr_delay #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  logic [DEPTH-1:0][WIDTH-1:0] line_q;

  // Shift every cycle, valid or not
  always_ff @(posedge clk) begin
    line_q[0] <= data_i;
    for (int stage = 1; stage < DEPTH; stage++) begin
      line_q[stage] <= line_q[stage-1];
    end
  end

  assign data_o = line_q[DEPTH-1];

endmodule
