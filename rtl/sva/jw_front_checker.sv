// ADC front checker

module jw_front_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  lane_wr_i,
    input logic         [        1:0]            lane_sel_i,
    input logic         [        8:0]            lane_index_i,
    input logic         [        8:0]            lane_wdata_i,
    input logic                                  lane_rd_i,
    input logic         [        8:0]            lane_rdata_o,
    input jw_offset_t   [N_LANES-1:0]            lane_offset,
    input jw_gain_t     [N_LANES-1:0]            lane_gain,
    input jw_skew_t     [N_LANES-1:0]            lane_skew,
    input jw_skew_t     [N_LANES-1:0]            lane_skew_port,
    input jw_est_step_t [  N_EST-1:0]            est_step_i,
    input jw_est_term_e [N_LANES-1:0][N_EST-1:0] est_term_i,
    input logic                                  adc_valid_s1,
    input logic                                  xc_valid_s2,
    input logic                                  clear_sat_i,
    input logic         [  CNT_W-1:0]            sat_count_o
);

  localparam int LANE_DATA_W = 9;

  // Raw field bits of one lane
  function automatic logic [LANE_DATA_W-1:0] lane_field(input logic [1:0] sel,
                                                        input logic [8:0] index);
    if (index >= 9'(N_LANES)) begin
      return '0;
    end
    case (sel)
      2'd0: return LANE_DATA_W'(unsigned'(lane_offset[index]));
      2'd1: return LANE_DATA_W'(lane_gain[index]);
      2'd2: return LANE_DATA_W'(unsigned'(lane_skew[index]));
      default: return '0;
    endcase
  endfunction

  function automatic logic [LANE_DATA_W-1:0] field_mask(input logic [1:0] sel);
    case (sel)
      2'd0: return LANE_DATA_W'(2 ** OFFSET_W - 1);
      2'd1: return LANE_DATA_W'(2 ** GAIN_W - 1);
      2'd2: return LANE_DATA_W'(2 ** SKEW_W - 1);
      default: return '0;
    endcase
  endfunction

  // Keep the last write request
  logic [1:0] write_sel_q;
  logic [8:0] write_index_q;
  logic [8:0] write_data_q;

  always_ff @(posedge clk) begin
    if (lane_wr_i) begin
      write_sel_q   <= lane_sel_i;
      write_index_q <= lane_index_i;
      write_data_q  <= lane_wdata_i;
    end
  end

  logic [LANE_DATA_W-1:0] read_expect;
  logic [LANE_DATA_W-1:0] written_field;
  logic [LANE_DATA_W-1:0] written_value;

  assign read_expect   = lane_field(lane_sel_i, lane_index_i);
  assign written_field = lane_field(write_sel_q, write_index_q);
  assign written_value = write_data_q & field_mask(write_sel_q);

  // Delay the expected read data to the response cycle
  logic [LANE_DATA_W-1:0] read_expect_d1;
  logic [LANE_DATA_W-1:0] read_expect_d2;

  always_ff @(posedge clk) begin
    read_expect_d1 <= read_expect;
    read_expect_d2 <= read_expect_d1;
  end

  // Mark the lane values that may change at the end of this cycle
  logic [N_LANES-1:0][N_EST-1:0] may_change_q;
  jw_offset_t [N_LANES-1:0] offset_prev;
  jw_gain_t [N_LANES-1:0] gain_prev;
  jw_skew_t [N_LANES-1:0] skew_prev;
  logic [N_LANES-1:0] unexpected_change;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      for (int est = 0; est < N_EST; est++) begin
        may_change_q[lane][est] <= (lane_wr_i && lane_index_i == 9'(lane) && lane_sel_i == 2'(est))
            || (est_step_i[est].apply && est_term_i[lane][est] != EST_TERM_NONE);
      end
      may_change_q[lane][EST_SKEW] <= (lane_wr_i && lane_index_i == 9'(lane)
          && lane_sel_i == 2'(EST_SKEW)) || (est_step_i[EST_SKEW].enable
          && est_step_i[EST_SKEW].apply && est_step_i[EST_SKEW].close);
    end
    offset_prev <= lane_offset;
    gain_prev   <= lane_gain;
    skew_prev   <= lane_skew;
  end

  always_comb begin
    for (int lane = 0; lane < N_LANES; lane++) begin
      unexpected_change[lane] =
          (lane_offset[lane] != offset_prev[lane] && !may_change_q[lane][EST_OFFSET])
          || (lane_gain[lane] != gain_prev[lane] && !may_change_q[lane][EST_GAIN])
          || (lane_skew[lane] != skew_prev[lane] && !may_change_q[lane][EST_SKEW]);
    end
  end

  // Keep the skew step of the last cycle
  jw_est_step_t skew_step_prev;
  logic         age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= 1'b0;
    end else begin
      age_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    skew_step_prev <= est_step_i[EST_SKEW];
  end

  // Keep the previous counter value
  logic [CNT_W-1:0] sat_count_prev;

  always_ff @(posedge clk) begin
    sat_count_prev <= sat_count_o;
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // Words in reset are invalid
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !adc_valid_s1 && !xc_valid_s2)
  else $error("valid flag set in reset");

  // Lane reads return the value of the request cycle two cycles later
  a_lane_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_rd_i |-> ##2 (lane_rdata_o == read_expect_d2))
  else $error("lane read data wrong or late");

  // Lane writes land at the end of their cycle
  a_lane_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_wr_i && (lane_index_i < 9'(N_LANES)) && (lane_sel_i != 2'd3) |=>
      (written_field == written_value))
  else $error("lane write did not land");

  // Lane values change only by a write or an estimator update
  a_lane_change :
  assert property (@(posedge clk) disable iff (!rst_n) unexpected_change == '0)
  else $error("lane value changed without a write or an update");

  // The skew port is zero after a word that the estimator did not take, and the estimate otherwise
  a_skew_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q && (!skew_step_prev.enable || !skew_step_prev.apply) |-> lane_skew_port == '0)
  else $error("skew port not zero while the estimator holds");

  a_skew_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q && skew_step_prev.enable && skew_step_prev.apply |-> lane_skew_port == lane_skew)
  else $error("skew port differs from the estimate");

  a_skew_close :
  assert property (@(posedge clk) disable iff (!rst_n) est_step_i[EST_SKEW].close
      |-> est_step_i[EST_SKEW].apply && est_step_i[EST_SKEW].enable)
  else $error("skew window closed on a word that was not added");

  // Saturation counter clears, never falls and never wraps
  a_sat_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_sat_i |=> (sat_count_o == '0))
  else $error("saturation counter not cleared");

  a_sat_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_sat_i |=> (sat_count_o >= sat_count_prev)
      && ((sat_count_o - sat_count_prev) <= CNT_W'(N_LANES)))
  else $error("saturation counter stepped back or too far");

  a_sat_rail :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_sat_i && (sat_count_o == '1) |=> (sat_count_o == '1))
  else $error("saturation counter left its rail");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_adc_front jw_front_checker #(
    .N_LANES(N_LANES)
) u_front_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_wr_i     (lane_wr_i),
    .lane_sel_i    (lane_sel_i),
    .lane_index_i  (lane_index_i),
    .lane_wdata_i  (lane_wdata_i),
    .lane_rd_i     (lane_rd_i),
    .lane_rdata_o  (lane_rdata_o),
    .lane_offset   (lane_offset),
    .lane_gain     (lane_gain),
    .lane_skew     (lane_skew),
    .lane_skew_port(lane_skew_port),
    .est_step_i    (est_step_i),
    .est_term_i    (est_term_i),
    .adc_valid_s1  (adc_flags_s1.valid),
    .xc_valid_s2   (xc_flags_o.valid),
    .clear_sat_i   (clear_sat_i),
    .sat_count_o   (sat_count_o)
);
