// Reset synchronizer wrapper

module jw_reset_sync (
    input  logic clk,
    input  logic rst_pin_n,
    input  logic por_n,
    output logic rst_sync_n,
    output logic rst_released
);

  // A library synchronizer cell replaces these flops at tape-out, so keep
  // nothing else in this module.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */
  logic       released_q;

  // Logic that reads the reset as data takes the copy of the last stage, so the
  // reset net drives only reset pins. The keep on the flops stops Yosys from
  // merging the copy back into the equal reset flop.
  (* keep *)
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      sync_q     <= '0;
      released_q <= 1'b0;
    end else begin
      sync_q     <= {sync_q[0], rst_pin_n};
      released_q <= sync_q[0];
    end
  end

  assign rst_sync_n   = sync_q[1];
  assign rst_released = released_q;

endmodule
