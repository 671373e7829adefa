// Carry-save adder tree

module jw_csa_tree #(
    parameter int N_ROWS = 3,
    parameter int WIDTH  = 8
) (
    input  logic [N_ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [ WIDTH-1:0]            sum_o,
    output logic [ WIDTH-1:0]            carry_o
);

  localparam int GROUPS = N_ROWS / 3;
  localparam int LEFT_ROWS = N_ROWS - 3 * GROUPS;
  localparam int NEXT_ROWS = 2 * GROUPS + LEFT_ROWS;

  if (N_ROWS == 1) begin : g_one
    assign sum_o   = rows_i[0];
    assign carry_o = '0;
  end else if (N_ROWS == 2) begin : g_two
    assign sum_o   = rows_i[0];
    assign carry_o = rows_i[1];
  end else begin : g_level
    logic [NEXT_ROWS-1:0][WIDTH-1:0] next_rows;

    // Compress each group of three rows
    // Sums go first and carries after them, so rows of similar weight stay together.
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [WIDTH-1:0] row_a;
      logic [WIDTH-1:0] row_b;
      logic [WIDTH-1:0] row_c;
      logic [WIDTH-2:0] majority;

      assign row_a = rows_i[3*g];
      assign row_b = rows_i[3*g+1];
      assign row_c = rows_i[3*g+2];
      assign next_rows[g] = row_a ^ row_b ^ row_c;

      // Drop the carry out of the top bit, because the sum is taken modulo 2^WIDTH
      assign majority = (row_a[WIDTH-2:0] & row_b[WIDTH-2:0]) | (row_a[WIDTH-2:0] & row_c[WIDTH-2:0])
          | (row_b[WIDTH-2:0] & row_c[WIDTH-2:0]);
      assign next_rows[GROUPS+g] = {majority, 1'b0};
    end

    // Pass the remaining rows down
    for (genvar r = 0; r < LEFT_ROWS; r++) begin : g_left
      assign next_rows[2*GROUPS+r] = rows_i[3*GROUPS+r];
    end

    jw_csa_tree #(
        .N_ROWS(NEXT_ROWS),
        .WIDTH (WIDTH)
    ) u_next (
        .rows_i (next_rows),
        .sum_o  (sum_o),
        .carry_o(carry_o)
    );
  end

endmodule
