// APB4 master rules as assumptions

module jw_apb_master_formal
  import jw_rxdsp_pkg::*;
(
    input logic                    clk,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic                    pready
);

  // Keep the previous cycle
  // The master has no reset of its own, so the rules hold across both reset pins.
  logic                    started_q = 1'b0;
  logic                    setup_q;
  logic                    waiting_q;
  logic                    open_q;
  logic [  APB_ADDR_W-1:0] paddr_q;
  logic                    pwrite_q;
  logic [  APB_DATA_W-1:0] pwdata_q;
  logic [APB_DATA_W/8-1:0] pstrb_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    setup_q   <= psel && !penable;
    waiting_q <= psel && penable && !pready;
    open_q    <= psel && !(penable && pready);
    paddr_q   <= paddr;
    pwrite_q  <= pwrite;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
  end

  // Constrain the master
  always_comb begin
    if (!started_q) begin
      assume (!penable);
    end
    assume (!penable || psel);
    if (started_q && penable) begin
      assume (setup_q || waiting_q);
    end
    if (started_q && (setup_q || waiting_q)) begin
      assume (psel && penable);
    end
    if (started_q && open_q) begin
      assume (paddr == paddr_q);
      assume (pwrite == pwrite_q);
      assume (pwdata == pwdata_q);
      assume (pstrb == pstrb_q);
    end
  end

endmodule
