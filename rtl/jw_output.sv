// Output unit

module jw_output
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // The output unit reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_cfg_t                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  jw_d_t     [  N_LANES-1:0] d_i,
    input  jw_flags_t                 flags_i,
    output logic                      out_valid_o,
    output logic      [2*N_LANES-1:0] out_data_o,
    output jw_flags_t                 out_flags_o,
    output logic                      prbs_sync_o,
    output logic                      prbs_sync_lost_o,
    input  logic                      clear_err_i,
    input  logic                      clear_los_i,
    output logic      [    CNT_W-1:0] prbs_err_count_o,
    output logic      [    CNT_W-1:0] prbs_los_count_o
);

  localparam int WIDTH = 2 * N_LANES;
  localparam int PRBS_ORDER = 31;
  localparam int PRBS_TAP = 28;
  localparam int LOS_THR_W = $bits(cfg_i.prbs_los_thr);

  // Remove the precoding and map to Gray
  jw_d_t             carry_q;
  logic  [WIDTH-1:0] gray_bits;

  always_comb begin
    jw_d_t [N_LANES-1:0] previous;
    jw_d_t symbol;
    previous[0] = carry_q;
    for (int lane = 1; lane < N_LANES; lane++) begin
      previous[lane] = d_i[lane-1];
    end
    for (int lane = 0; lane < N_LANES; lane++) begin
      symbol = cfg_i.precode_enable ? d_i[lane] + previous[lane] : d_i[lane];
      gray_bits[2*lane] = symbol[1];
      gray_bits[2*lane+1] = symbol[1] ^ symbol[0];
    end
  end

  // Register the first stage
  logic      [WIDTH-1:0] gray_det1;
  jw_flags_t             flags_det1;

  always_ff @(posedge clk) begin
    gray_det1 <= gray_bits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q    <= '0;
      flags_det1 <= '0;
    end else begin
      carry_q    <= d_i[N_LANES-1];
      flags_det1 <= flags_i;
    end
  end

  // Step the generator on valid words
  logic [PRBS_ORDER-1:0] gen_state;
  logic [PRBS_ORDER-1:0] gen_state_next;
  logic [     WIDTH-1:0] gen_bits;

  jw_prbs_gen #(
      .WIDTH(WIDTH),
      .ORDER(PRBS_ORDER),
      .TAP  (PRBS_TAP)
  ) u_prbs_gen (
      .state_i(gen_state),
      .bits_o (gen_bits),
      .state_o(gen_state_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state <= '1;
    end else if (flags_det1.valid) begin
      gen_state <= gen_state_next;
    end
  end

  // Drive the output word
  always_ff @(posedge clk) begin
    out_data_o <= cfg_i.prbs_gen_enable ? gen_bits : gray_det1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_flags_o <= '0;
    end else begin
      out_flags_o <= flags_det1;
    end
  end

  assign out_valid_o = out_flags_o.valid;

  // Check the received sequence
  jw_prbs_check #(
      .N_LANES  (N_LANES),
      .ORDER    (PRBS_ORDER),
      .TAP      (PRBS_TAP),
      .LOS_THR_W(LOS_THR_W)
  ) u_prbs_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .bits_i     (gray_det1),
      .valid_i    (flags_det1.valid),
      .enable_i   (cfg_i.prbs_chk_enable),
      .los_thr_i  (cfg_i.prbs_los_thr),
      .clear_err_i(clear_err_i),
      .clear_los_i(clear_los_i),
      .sync_o     (prbs_sync_o),
      .sync_lost_o(prbs_sync_lost_o),
      .err_count_o(prbs_err_count_o),
      .los_count_o(prbs_los_count_o)
  );

endmodule
