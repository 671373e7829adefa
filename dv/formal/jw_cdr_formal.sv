// CDR loop proof harness

module jw_cdr_formal
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rst_phase_n,
    input jw_cfg_t                      cfg_i,
    input jw_x_t          [N_LANES-1:0] x_i,
    input jw_d_t          [N_LANES-1:0] d_i,
    input jw_e_t          [N_LANES-1:0] e_i,
    input logic           [    D_W-1:0] d_prev_i,
    input jw_flags_t                    flags_i,
    input logic           [N_LANES-1:0] sat_lane_i,
    input logic                         sat_over_i,
    input jw_thr_tables_t               tables_i
);

  localparam int STEP_MAX = PI_STEP_MAX * (2 ** PH_FRAC);

  logic [PI_W-1:0] cdr_formal_pi_code;
  logic signed [FREQ_W-1:0] cdr_formal_freq;
  logic [PH_W-1:0] cdr_formal_phase;

  jw_cdr #(
      .N_LANES(N_LANES)
  ) u_cdr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_phase_n    (rst_phase_n),
      .dp_released_i  (rst_n),
      .cfg_i          (cfg_i),
      .x_i            (x_i),
      .d_i            (d_i),
      .e_i            (e_i),
      .d_prev_i       (d_prev_i),
      .flags_i        (flags_i),
      .sat_lane_i     (sat_lane_i),
      .sat_over_i     (sat_over_i),
      .tables_i       (tables_i),
      .pi_code_o      (cdr_formal_pi_code),
      .lock_o         (),
      .captured_o     (),
      .freq_at_limit_o(),
      .lock_lost_o    (),
      .freq_o         (cdr_formal_freq),
      .phase_o        (cdr_formal_phase)
  );

  // Start from both resets
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n && !rst_phase_n);
    end
  end

  // Keep the previous code, phase and limit
  logic [  PI_W-1:0] code_q;
  logic [  PH_W-1:0] phase_q;
  logic [FREQ_W-2:0] freq_limit_q;

  always_ff @(posedge clk) begin
    code_q       <= cdr_formal_pi_code;
    phase_q      <= cdr_formal_phase;
    freq_limit_q <= cfg_i.cdr_freq_limit;
  end

  // Measure the steps modulo the code and phase ranges
  logic signed [  PI_W-1:0] code_step;
  logic signed [  PH_W-1:0] phase_step;
  logic signed [FREQ_W-1:0] freq_bound;

  assign code_step  = cdr_formal_pi_code - code_q;
  assign phase_step = cdr_formal_phase - phase_q;
  assign freq_bound = $signed({1'b0, freq_limit_q});

  always_comb begin
    if (started_q && rst_phase_n) begin
      assert ((code_step <= PI_W'(PI_STEP_MAX)) && (code_step >= -PI_W'(PI_STEP_MAX)));
      assert ((phase_step <= PH_W'(STEP_MAX)) && (phase_step >= -PH_W'(STEP_MAX)));
    end
    if (started_q && rst_n) begin
      assert ((cdr_formal_freq <= freq_bound) && (cdr_formal_freq >= -freq_bound));
    end
  end

  // Reach both wraps and both limits
  always_comb begin
    if (started_q && rst_phase_n) begin
      cover (code_q == 7'd125 && cdr_formal_pi_code == 7'd3);
      cover (code_q == 7'd2 && cdr_formal_pi_code == 7'd124);
    end
    if (started_q && rst_n && freq_bound != '0) begin
      cover (cdr_formal_freq == freq_bound);
      cover (cdr_formal_freq == -freq_bound);
    end
  end

endmodule
