// ADC-front estimator bench top

module jw_front_est_tb
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  jw_est_cfg_t                            cfg_i,
    input  logic                                   captured_i,
    input  logic        [$clog2(N_LANES+1)-1:0]    sat_limit_i,
    input  jw_d_t       [          N_LANES-1:0]    d_i,
    input  jw_e_t       [          N_LANES-1:0]    e_i,
    input  logic                                   valid_i,
    input  logic        [          N_LANES-1:0]    sat_lane_i,
    input  logic                                   lane_wr_i,
    input  logic        [                  1:0]    lane_sel_i,
    input  logic        [                  8:0]    lane_index_i,
    input  logic        [                  8:0]    lane_wdata_i,
    output jw_offset_t  [          N_LANES-1:0]    offset_o,
    output jw_gain_t    [          N_LANES-1:0]    gain_o,
    output jw_skew_t    [          N_LANES-1:0]    skew_o,
    output jw_skew_t    [          N_LANES-1:0]    skew_est_o
);

  jw_est_step_t [  N_EST-1:0]            step;
  jw_est_term_e [N_LANES-1:0][N_EST-1:0] term;

  jw_front_est #(
      .N_LANES(N_LANES)
  ) u_front_est (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_i      (cfg_i),
      .captured_i (captured_i),
      .sat_limit_i(sat_limit_i),
      .d_i        (d_i),
      .e_i        (e_i),
      .valid_i    (valid_i),
      .sat_lane_i (sat_lane_i),
      .step_o     (step),
      .term_o     (term)
  );

  // The data path of the front stays idle; only the lane values are watched
  /* verilator lint_off PINCONNECTEMPTY */
  jw_adc_front #(
      .N_LANES(N_LANES)
  ) u_front (
      .clk         (clk),
      .rst_n       (rst_n),
      .adc_valid_i (1'b0),
      .adc_data_i  ('0),
      .tap_swap_i  (1'b0),
      .thr_swap_i  (1'b0),
      .lane_wr_i   (lane_wr_i),
      .lane_sel_i  (lane_sel_i),
      .lane_index_i(lane_index_i),
      .lane_wdata_i(lane_wdata_i),
      .lane_rd_i   (1'b0),
      .lane_rdata_o(),
      .est_step_i  (step),
      .est_term_i  (term),
      .xc_o        (),
      .xc_flags_o  (),
      .xc_fs_o     (),
      .skew_o      (skew_est_o),
      .clear_sat_i (1'b0),
      .sat_count_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Read the lane values that software sees
  assign offset_o = u_front.lane_offset;
  assign gain_o   = u_front.lane_gain;
  assign skew_o   = u_front.lane_skew;

endmodule
