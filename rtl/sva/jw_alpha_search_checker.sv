// Alpha search checker

module jw_alpha_search_checker
  import jw_rxdsp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input jw_level_cfg_t                  cfg_i,
    input logic             [ALPHA_W-1:0] value_o,
    input jw_search_step_t                step_o,
    input jw_search_state_e               state_q,
    input logic             [ALPHA_W-1:0] centre_q,
    input logic             [        2:0] compare_valid_q,
    input logic                           restart,
    input logic                           entering,
    input logic                           counts,
    input logic                           in_flight,
    input logic                           step,
    input logic                           step_down,
    input logic                           step_up,
    input logic                           blocked
);

  logic stepping;
  logic moving;

  assign stepping = step && !restart;
  assign moving   = stepping && (step_down || step_up) && !blocked;

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // Keep the search value within 0 to alpha_max
  a_value_bound :
  assert property (@(posedge clk) disable iff (!rst_n) value_o <= cfg_i.alpha_max)
  else $error("alpha search value above alpha_max");

  // Move only from PRE to RUN to HELD, or back to PRE
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != jw_search_state_e'(2'd3));

  a_pre_to_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == SEARCH_PRE |=> state_q != SEARCH_HELD)
  else $error("alpha search held without running");

  a_held_to_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == SEARCH_HELD |=> state_q != SEARCH_RUN)
  else $error("alpha search ran again without a restart");

  // Change the centre only at the start, within alpha_max, and at a step
  a_centre_change :
  assert property (@(posedge clk) disable iff (!rst_n) !entering && !moving |=> $stable(centre_q))
  else $error("alpha search centre moved outside a step");

  a_centre_bound :
  assert property (@(posedge clk) disable iff (!rst_n) entering |=> centre_q <= $past(
      cfg_i.alpha_max
  ))
  else $error("alpha search started above alpha_max");

  // Step by one grid step, and pulse c[5] with it
  a_step_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      moving |=> step_o.valid && (step_o.up ? centre_q == $past(
      centre_q
  ) + 1'b1 : centre_q + 1'b1 == $past(
      centre_q
  )))
  else $error("alpha search stepped by other than one grid step");

  a_pulse_step :
  assert property (@(posedge clk) disable iff (!rst_n) step_o.valid |-> $past(moving))
  else $error("c[5] pulse without an alpha search step");

  // Compare one block at a time and count no word meanwhile
  a_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      compare_valid_q
  ) && (in_flight -> !counts))
  else $error("alpha search counted a word or a second block during a compare");

  // Hold the value steady in HELD
  a_held_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == SEARCH_HELD ##1 state_q == SEARCH_HELD && $stable(
      cfg_i.alpha_max
  ) |-> $stable(
      value_o
  ))
  else $error("alpha search value moved while held");

  // Step down, step up, meet a bound and hold
  c_step_down :
  cover property (@(posedge clk) disable iff (!rst_n) moving && step_down);

  c_step_up :
  cover property (@(posedge clk) disable iff (!rst_n) moving && step_up);

  c_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) stepping && blocked);

  c_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == SEARCH_RUN ##1 state_q == SEARCH_HELD);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_alpha_search jw_alpha_search_checker u_alpha_search_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_i          (cfg_i),
    .value_o        (value_o),
    .step_o         (step_o),
    .state_q        (state_q),
    .centre_q       (centre_q),
    .compare_valid_q(compare_valid_q),
    .restart        (restart),
    .entering       (entering),
    .counts         (counts),
    .in_flight      (in_flight),
    .step           (step),
    .step_down      (step_down),
    .step_up        (step_up),
    .blocked        (blocked)
);
