// Reset synchronizer wrapper

module jw_reset_sync (
    input  logic clk,
    input  logic rst_pin_n,
    input  logic por_n,
    output logic rst_sync_n
);

  // A library synchronizer cell replaces these two flops at tape-out, so keep
  // nothing else in this module. The output also gates logic as data (PREADY,
  // the release load), which is safe because it comes straight from a flop.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], rst_pin_n};
    end
  end

  assign rst_sync_n = sync_q[1];

endmodule
