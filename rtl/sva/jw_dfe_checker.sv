// DFE assertions

module jw_dfe_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input jw_y_t          [ N_LANES-1:0]               y_i,
    input jw_flags_t                                   y_flags_i,
    input jw_thr_tables_t                              tables_i,
    input jw_d_t          [ N_LANES-1:0]               d_o,
    input jw_e_t          [ N_LANES-1:0]               e_o,
    input jw_y_t          [ N_LANES-1:0]               y_o,
    input logic           [     D_W-1:0]               d_prev_o,
    input jw_flags_t                                   flags_o,
    input logic                                        clear_sat_i,
    input logic           [   CNT_W-1:0]               err_sat_count_o,
    input jw_d_t                                       carry_q,
    input jw_ref_t        [   N_THR-1:0][N_LEVELS-1:0] compare_spec_thr,
    input jw_ref_t        [N_LEVELS-1:0][N_LEVELS-1:0] ref_s9
);

  localparam int DFE_LAT = STAGE_DFE - STAGE_Y;
  localparam int E_MAX = 2 ** (E_W - 1) - 1;
  localparam int E_MIN = -(2 ** (E_W - 1));

  typedef jw_ref_t [N_THR-1:0][N_LEVELS-1:0] spec_thr_t;
  typedef jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_table_t;

  // Count cycles since reset
  logic [2:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != '1) begin
      settle_q <= settle_q + 3'd1;
    end
  end

  // Track the tables in effect at S7
  localparam jw_thr_tables_t TABLES_DEFAULT = jw_thr_tables(THR_BANK_DEFAULT);

  jw_thr_tables_t model_active;
  jw_thr_tables_t model_in_effect;
  logic           table_mark;

  assign table_mark = y_flags_i.thr_mark || y_flags_i.upd_mark;
  assign model_in_effect = table_mark ? tables_i : model_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_active <= TABLES_DEFAULT;
    end else if (table_mark) begin
      model_active <= tables_i;
    end
  end

  // Serial slicer and error
  function automatic jw_d_t slice(input jw_y_t y, input spec_thr_t thr, input jw_d_t previous);
    jw_ref_t y_wide;
    y_wide = jw_ref_t'(y);
    return D_W'(y_wide > thr[0][previous]) + D_W'(y_wide > thr[1][previous])
        + D_W'(y_wide > thr[2][previous]);
  endfunction

  function automatic jw_e_t error(input jw_y_t y, input ref_table_t ref_val, input jw_d_t d,
                                  input jw_d_t previous);
    logic signed [REF_W:0] diff;
    diff = (REF_W + 1)'(y) - (REF_W + 1)'(ref_val[d][previous]);
    if (diff > (REF_W + 1)'(E_MAX)) return E_W'(E_MAX);
    if (diff < (REF_W + 1)'(E_MIN)) return E_W'(E_MIN);
    return E_W'(diff);
  endfunction

  // Carry and flags
  // The assertions sample the asynchronous reset in disable iff, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_carry_last_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_q >= 3'd3) |-> (carry_q == d_o[N_LANES-1]))
  else $error("DFE carry differs from the last decision of the S10 word");

  a_d_prev_previous_word :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 3'd4) |-> (d_prev_o == $past(
      d_o[N_LANES-1]
  )))
  else $error("d_prev is not the last decision of the previous word");

  a_flags_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_q >= 3'(DFE_LAT)) |-> (flags_o == $past(
      y_flags_i, DFE_LAT
  )))
  else $error("DFE flags do not follow the y word");

  a_y_delay :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 3'(DFE_LAT)) |-> (y_o == $past(
      y_i, DFE_LAT
  )))
  else $error("DFE y output does not follow the y word");

  // Decisions and errors of every lane
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    jw_d_t lane_previous;

    if (lane == 0) begin : g_first
      assign lane_previous = d_prev_o;
    end else begin : g_other
      assign lane_previous = d_o[lane-1];
    end

    a_serial_decision :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settle_q >= 3'(DFE_LAT)) |->
        (d_o[lane] == slice(
        y_o[lane], $past(model_in_effect.spec_thr, DFE_LAT), lane_previous
    )))
    else $error("DFE decision of lane %0d differs from a serial DFE", lane);

    a_serial_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        (settle_q >= 3'(DFE_LAT)) |->
        (e_o[lane] == error(
        y_o[lane], $past(model_in_effect.ref_val, DFE_LAT), d_o[lane], lane_previous
    )))
    else $error("DFE error of lane %0d differs from its reference", lane);
  end

  // Serial DFE over the whole word
  // The model runs its own carry from reset, so the word is compared with a serial DFE that
  // never reads the design's decisions.
  jw_d_t               model_carry;
  jw_d_t [N_LANES-1:0] model_d;

  always_comb begin
    jw_d_t previous;
    previous = model_carry;
    for (int lane = 0; lane < N_LANES; lane++) begin
      model_d[lane] = slice(y_i[lane], model_in_effect.spec_thr, previous);
      previous = model_d[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_carry <= '0;
    end else begin
      model_carry <= model_d[N_LANES-1];
    end
  end

  a_serial_word :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 3'(DFE_LAT)) |-> (d_o == $past(
      model_d, DFE_LAT
  )) && (d_prev_o == $past(
      model_carry, DFE_LAT
  )))
  else $error("DFE word differs from a serial DFE run from reset");

  // Tables of the comparators and of the error stage
  a_compare_tables :
  assert property (@(posedge clk) disable iff (!rst_n) compare_spec_thr == model_in_effect.spec_thr)
  else $error("DFE comparators use other thresholds than the word's");

  a_error_tables :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 3'd2) |-> (ref_s9 == $past(
      model_in_effect.ref_val, 2
  )))
  else $error("DFE error stage holds other references than the S9 word's");

  // Tables hold from a mark at S7 until the error stage reloads them and the word reaches S10
  a_tables_still_s8 :
  assert property (@(posedge clk) disable iff (!rst_n) table_mark |=> $stable(tables_i))
  else $error("staged tables changed before the error stage reloaded them");

  a_tables_still_s10 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (settle_q >= 3'(DFE_LAT)) && (flags_o.thr_mark || flags_o.upd_mark)
      |-> (tables_i == $past(
      tables_i, DFE_LAT
  )))
  else $error("staged tables changed before the marked word reached S10");

  // Error saturation counter
  a_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 3'd1) && $past(
      clear_sat_i
  ) |-> (err_sat_count_o == '0))
  else $error("ERR_SAT_CNT clear did not win");

  a_count_grows :
  assert property (@(posedge clk) disable iff (!rst_n) (settle_q >= 3'd1) && !$past(
      clear_sat_i
  ) |-> (err_sat_count_o >= $past(
      err_sat_count_o
  )) && (33'(err_sat_count_o) <= 33'($past(
      err_sat_count_o
  )) + 33'(N_LANES)))
  else $error("ERR_SAT_CNT stepped by more than a word");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_dfe jw_dfe_checker #(
    .N_LANES(N_LANES)
) u_dfe_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .y_i             (y_i),
    .y_flags_i       (y_flags_i),
    .tables_i        (tables_i),
    .d_o             (d_o),
    .e_o             (e_o),
    .y_o             (y_o),
    .d_prev_o        (d_prev_o),
    .flags_o         (flags_o),
    .clear_sat_i     (clear_sat_i),
    .err_sat_count_o (err_sat_count_o),
    .carry_q         (carry_q),
    .compare_spec_thr(compare_spec_thr),
    .ref_s9          (ref_s9)
);
