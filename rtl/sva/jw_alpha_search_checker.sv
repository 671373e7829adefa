// Alpha search checker

module jw_alpha_search_checker
  import jw_rxdsp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input jw_level_cfg_t                  cfg_i,
    input logic                           cdr_lock_i,
    input logic             [ALPHA_W-1:0] value_o,
    input jw_search_state_e               state_q,
    input logic             [ALPHA_W-1:0] centre_q,
    input logic             [        3:0] compare_valid_q,
    input logic                           restart,
    input logic                           counts,
    input logic                           in_flight,
    input logic                           step,
    input logic                           step_down,
    input logic                           step_up,
    input logic                           blocked
);

  logic entering;
  logic stepping;

  assign entering = state_q == SEARCH_PRE && !restart && cdr_lock_i && !cfg_i.alpha_freeze;
  assign stepping = step && !restart;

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
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SEARCH_PRE |=> state_q != SEARCH_HELD)
  else $error("alpha search held without running");

  a_held_to_run :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SEARCH_HELD |=> state_q != SEARCH_RUN)
  else $error("alpha search ran again without a restart");

  // Change the centre only at the start and at a step, within alpha_max of that cycle
  a_centre_change :
  assert property (@(posedge clk) disable iff (!rst_n) !entering && !stepping |=> $stable(centre_q))
  else $error("alpha search centre moved outside a step");

  a_centre_bound :
  assert property (@(posedge clk) disable iff (!rst_n) entering || stepping |=> centre_q <= $past(
      cfg_i.alpha_max
  ))
  else $error("alpha search centre above alpha_max");

  // Step by one grid step at most
  a_step_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      stepping && centre_q <= cfg_i.alpha_max
      |=> (ALPHA_W + 1)'(centre_q) <= (ALPHA_W + 1)'($past(
      centre_q
  )) + 1'b1 && (ALPHA_W + 1)'(centre_q) + 1'b1 >= (ALPHA_W + 1)'($past(
      centre_q
  )))
  else $error("alpha search stepped by more than one grid step");

  // Compare one group at a time and count no word meanwhile
  a_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      compare_valid_q
  ) && (in_flight -> !counts))
  else $error("alpha search counted a word or a second group during a compare");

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
  cover property (@(posedge clk) disable iff (!rst_n) stepping && step_down && !blocked);

  c_step_up :
  cover property (@(posedge clk) disable iff (!rst_n) stepping && step_up && !blocked);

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
    .cdr_lock_i     (cdr_lock_i),
    .value_o        (value_o),
    .state_q        (state_q),
    .centre_q       (centre_q),
    .compare_valid_q(compare_valid_q),
    .restart        (restart),
    .counts         (counts),
    .in_flight      (in_flight),
    .step           (step),
    .step_down      (step_down),
    .step_up        (step_up),
    .blocked        (blocked)
);
