// APB slave checker

module jw_apb_checker
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
#(
    parameter int WAIT_MAX = OUT_LAT_MLSE + 8
) (
    input logic                    clk,
    input logic                    rst_apb_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic                    pready,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pslverr,
    input logic [       IRQ_W-1:0] irq_status,
    input logic [       IRQ_W-1:0] irq_enable,
    input logic                    irq_o,
    input logic                    reset_met,
    input logic                    swap_write,
    input logic                    write_done,
    input logic                    thr_pending
);

  logic [7:0] wait_count_q;

  // Count wait states of the current access
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      wait_count_q <= '0;
    end else if (psel && penable && !pready) begin
      wait_count_q <= wait_count_q + 1'b1;
    end else if (wait_count_q != '0) begin
      wait_count_q <= '0;
    end
  end

  // Master protocol
  property p_setup_to_access;
    @(posedge clk) disable iff (!rst_apb_n) psel && !penable |=> psel && penable;
  endproperty

  property p_penable_needs_psel;
    @(posedge clk) disable iff (!rst_apb_n) penable |-> psel;
  endproperty

  property p_request_stable;
    @(posedge clk) disable iff (!rst_apb_n) psel && !(penable && pready) |=> $stable(
        {paddr, pwrite, pwdata, pstrb}
    );
  endproperty

  property p_wait_holds_access;
    @(posedge clk) disable iff (!rst_apb_n) psel && penable && !pready |=> psel && penable;
  endproperty

  // A formal run turns the master rules into constraints
`ifdef JW_APB_ASSUME
  asm_setup_to_access :
  assume property (p_setup_to_access);
  asm_penable_needs_psel :
  assume property (p_penable_needs_psel);
  asm_request_stable :
  assume property (p_request_stable);
  asm_wait_holds_access :
  assume property (p_wait_holds_access);
`else
  ast_setup_to_access :
  assert property (p_setup_to_access);
  ast_penable_needs_psel :
  assert property (p_penable_needs_psel);
  ast_request_stable :
  assert property (p_request_stable);
  ast_wait_holds_access :
  assert property (p_wait_holds_access);
`endif

  // Slave response
  ast_pready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable);

  ast_pslverr_with_pready :
  assert property (@(posedge clk) pslverr |-> pready);

  ast_prdata_zero :
  assert property (@(posedge clk) prdata != '0 |-> psel && penable && pready && !pwrite);

  ast_no_pready_in_reset :
  assert property (@(posedge clk) !rst_apb_n |-> !pready);

  // A swap write that met presetn ends with PSLVERR and never holds off an update
  ast_swap_dropped_after_reset :
  assert property (@(posedge clk) disable iff (!rst_apb_n)
      psel && penable && reset_met && swap_write |-> pready && pslverr);

  ast_no_pending_after_reset :
  assert property (@(posedge clk) disable iff (!rst_apb_n) reset_met |-> !thr_pending);

  ast_error_writes_nothing :
  assert property (@(posedge clk) pslverr |-> !write_done);

  ast_bounded_wait :
  assert property (@(posedge clk) disable iff (!rst_apb_n) wait_count_q < 8'(WAIT_MAX));

  // Interrupt output
  ast_irq_matches_status :
  assert property (@(posedge clk) irq_o == |(irq_status & irq_enable));

endmodule

bind jw_apb_regs jw_apb_checker u_apb_checker (
    .clk        (clk),
    .rst_apb_n  (rst_apb_n),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .pready     (pready),
    .prdata     (prdata),
    .pslverr    (pslverr),
    .irq_status (u_status.irq_status_q),
    .irq_enable (u_config.rw_q[jw_reg_pkg::RW_IRQ_ENABLE][IRQ_W-1:0]),
    .irq_o      (irq_o),
    .reset_met  (u_access.reset_met_q),
    .swap_write (u_access.sel_q == jw_reg_pkg::SEL_SWAP && pwrite),
    .write_done (u_access.write_done),
    .thr_pending(thr_pending_o)
);
