// ADC-front estimator checker

module jw_front_est_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input jw_est_cfg_t                                     cfg_i,
    input logic                                            captured_i,
    input logic         [$clog2(N_LANES+1)-1:0]            sat_limit_i,
    input logic                                            valid_i,
    input logic         [          N_LANES-1:0]            sat_lane_i,
    input jw_est_step_t [            N_EST-1:0]            step_o,
    input jw_est_term_e [          N_LANES-1:0][N_EST-1:0] term_o
);

  localparam int TOTAL_W = EST_CAND_W + $clog2(N_LANES) + 2;

  jw_est_ctrl_t [N_EST-1:0] ctrl;

  assign ctrl = cfg_i;

  // Add the candidates that the lanes select
  logic signed [N_EST-1:0][TOTAL_W-1:0] update_total;

  always_comb begin
    for (int est = 0; est < N_EST; est++) begin
      update_total[est] = '0;
      for (int lane = 0; lane < N_LANES; lane++) begin
        unique case (term_o[lane][est])
          EST_TERM_PLUS:  update_total[est] += TOTAL_W'(step_o[est].plus);
          EST_TERM_ZERO:  update_total[est] += TOTAL_W'(step_o[est].zero);
          EST_TERM_MINUS: update_total[est] += TOTAL_W'(step_o[est].minus);
          default:        ;
        endcase
      end
    end
  end

  // Count the lanes with a term
  logic [N_EST-1:0][$clog2(N_LANES+1)-1:0] used_count;

  always_comb begin
    for (int est = 0; est < N_EST; est++) begin
      used_count[est] = '0;
      for (int lane = 0; lane < N_LANES; lane++) begin
        used_count[est] += $clog2(N_LANES + 1)'(term_o[lane][est] != EST_TERM_NONE);
      end
    end
  end

  // Count cycles since reset, so that two-cycle histories are known
  logic [1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != 2'd3) begin
      age_q <= age_q + 1'b1;
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  for (genvar est = 0; est < N_EST; est++) begin : g_est

    // The updates of one word add up to zero
    a_zero_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_o[est].apply |-> (update_total[est] == '0))
    else $error("estimator %0d: lane updates do not add up to zero", est);

    // A word with fewer than two used lanes is not taken
    a_enough_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_o[est].apply |-> int'(used_count[est]) >= EST_MIN_LANES)
    else $error("estimator %0d: update from fewer than two lanes", est);

    a_candidates :
    assert property (@(posedge clk) disable iff (!rst_n)
        (TOTAL_W'(step_o[est].plus) + TOTAL_W'(step_o[est].minus))
        == (TOTAL_W'(step_o[est].zero) <<< 1))
    else $error("estimator %0d: candidates inconsistent", est);

    // Holds
    a_hold_capture :
    assert property (@(posedge clk) disable iff (!rst_n) !captured_i |-> ##2 !step_o[est].apply)
    else $error("estimator %0d: update before capture", est);

    a_hold_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ctrl[est].enable || ctrl[est].freeze |-> ##2 !step_o[est].apply)
    else $error("estimator %0d: update while disabled or frozen", est);

    a_hold_limit :
    assert property (@(posedge clk) disable iff (!rst_n) age_q != 2'd0 && ($countones(
        $past(sat_lane_i)
    ) > int'(sat_limit_i)) |-> ##2 !step_o[est].apply)
    else $error("estimator %0d: update on a word over the saturation limit", est);

    a_enable_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        age_q == 2'd3 |-> step_o[est].enable == $past(
        ctrl[est].enable, 2
    ))
    else $error("estimator %0d: enable not two cycles behind the register", est);
  end

  a_hold_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !valid_i |-> ##3 !step_o[EST_OFFSET].apply && !step_o[EST_GAIN].apply)
  else $error("offset or gain update on an invalid word");

  a_hold_invalid_skew_before :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_i |-> ##2 !step_o[EST_SKEW].apply)
  else $error("skew update next to an invalid word");

  a_hold_invalid_skew :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_i |-> ##3 !step_o[EST_SKEW].apply)
  else $error("skew update on an invalid word");

  a_hold_invalid_skew_after :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_i |-> ##4 !step_o[EST_SKEW].apply)
  else $error("skew update next to an invalid word");

  // Marked lanes and their skew neighbours add nothing
  for (genvar lane = 0; lane < N_LANES; lane++) begin : g_lane
    a_marked_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        sat_lane_i[lane] |-> ##3 term_o[lane] == {N_EST{EST_TERM_NONE}})
    else $error("marked lane %0d has a term", lane);

    if (lane > 0) begin : g_left
      a_marked_left :
      assert property (@(posedge clk) disable iff (!rst_n)
          sat_lane_i[lane-1] |-> ##3 term_o[lane] == {N_EST{EST_TERM_NONE}})
      else $error("lane %0d has a term after a marked lane", lane);
    end

    if (lane < N_LANES - 1) begin : g_right
      a_marked_right :
      assert property (@(posedge clk) disable iff (!rst_n)
          sat_lane_i[lane+1] |-> ##3 term_o[lane][EST_SKEW] == EST_TERM_NONE)
      else $error("lane %0d has a skew term beside a marked lane", lane);
    end
  end

  a_marked_next_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      sat_lane_i[0] |-> ##2 term_o[N_LANES-1][EST_SKEW] == EST_TERM_NONE)
  else $error("last lane has a skew term beside a marked lane of the next word");

  a_marked_previous_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      sat_lane_i[N_LANES-1] |-> ##4 term_o[0] == {N_EST{EST_TERM_NONE}})
  else $error("lane 0 has a term after a marked lane of the previous word");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_front_est jw_front_est_checker #(
    .N_LANES(N_LANES)
) u_front_est_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_i      (cfg_i),
    .captured_i (captured_i),
    .sat_limit_i(sat_limit_i),
    .valid_i    (valid_i),
    .sat_lane_i (sat_lane_i),
    .step_o     (step_o),
    .term_o     (term_o)
);
