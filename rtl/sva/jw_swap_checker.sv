// Bank swap checker

module jw_swap_checker
  import jw_rxdsp_pkg::*;
(
    input logic         clk,
    input logic         rst_dp_n,
    input logic         dp_running,
    input jw_taps_t     tap_stage,
    input jw_thr_bank_t thr_stage,
    input logic         tap_swap,
    input logic         thr_swap,
    input logic         thr_update,
    input logic         tap_done,
    input logic         thr_done,
    input logic         tap_inflight,
    input logic         thr_inflight,
    input logic         restore,
    input logic         tap_pending,
    input logic         thr_pending,
    input logic   [1:0] swap_waiting
);

  default clocking @(posedge clk);
  endclocking

  // Staging copies change only with a mark
  ast_tap_stage_held :
  assert property (disable iff (!rst_dp_n) !tap_swap |=> $stable(tap_stage));

  ast_thr_stage_held :
  assert property (disable iff (!rst_dp_n) !thr_swap |=> $stable(thr_stage));

  ast_tap_stage_held_in_flight :
  assert property (disable iff (!rst_dp_n) tap_inflight |=> $stable(tap_stage));

  ast_thr_stage_held_in_flight :
  assert property (disable iff (!rst_dp_n) thr_inflight |=> $stable(thr_stage));

  // No mark for a bank in flight
  ast_tap_swap_idle :
  assert property (tap_swap |-> !tap_inflight);

  ast_thr_swap_idle :
  assert property (thr_swap |-> !thr_inflight);

  // In-flight state follows marks and done
  ast_tap_swap_sets :
  assert property (disable iff (!rst_dp_n) tap_swap |=> tap_inflight);

  ast_thr_swap_sets :
  assert property (disable iff (!rst_dp_n) thr_swap |=> thr_inflight);

  ast_tap_clears_on_done :
  assert property (disable iff (!rst_dp_n) tap_inflight && !tap_done |=> tap_inflight);

  ast_thr_clears_on_done :
  assert property (disable iff (!rst_dp_n) thr_inflight && !thr_done |=> thr_inflight);

  ast_tap_rises_on_swap :
  assert property (disable iff (!rst_dp_n) !tap_inflight && !tap_swap |=> !tap_inflight);

  ast_thr_rises_on_swap :
  assert property (disable iff (!rst_dp_n)
      !thr_inflight && !thr_swap && !thr_update |=> !thr_inflight);

  // A level update takes an idle threshold bank and never meets a swap
  ast_thr_update_idle :
  assert property (disable iff (!rst_dp_n) thr_update |-> !thr_inflight && !thr_swap);

  ast_thr_update_sets :
  assert property (disable iff (!rst_dp_n) thr_update |=> thr_inflight);

  // A restore request leaves both banks pending
  ast_restore_sets_pending :
  assert property (disable iff (!rst_dp_n) restore |=> tap_pending && thr_pending);

  // A pending restore is taken exactly once, in the first cycle its bank is idle with no swap
  // request of it waiting
  ast_tap_restore_taken :
  assert property (disable iff (!rst_dp_n)
      tap_pending && !tap_inflight && !swap_waiting[0] |-> tap_swap);

  ast_thr_restore_taken :
  assert property (disable iff (!rst_dp_n)
      thr_pending && !thr_inflight && !swap_waiting[1] |-> thr_swap);

  ast_tap_pending_held :
  assert property (disable iff (!rst_dp_n) tap_pending && !tap_swap |=> tap_pending);

  ast_thr_pending_held :
  assert property (disable iff (!rst_dp_n) thr_pending && !thr_swap |=> thr_pending);

  ast_tap_pending_cleared :
  assert property (disable iff (!rst_dp_n) tap_swap && !restore |=> !tap_pending);

  ast_thr_pending_cleared :
  assert property (disable iff (!rst_dp_n) thr_swap && !restore |=> !thr_pending);

  ast_pending_needs_request :
  assert property (disable iff (!rst_dp_n)
      !tap_pending && !thr_pending && !restore |=> !tap_pending && !thr_pending);

  // No level update meets a pending threshold restore
  ast_thr_update_not_pending :
  assert property (disable iff (!rst_dp_n) thr_update |-> !thr_pending);

  // Release load marks both banks
  ast_release_marks_both :
  assert property (rst_dp_n && !dp_running |-> tap_swap && thr_swap);

  ast_quiet_in_reset :
  assert property (!rst_dp_n |-> !tap_swap && !thr_swap);

endmodule

bind jw_reg_banks jw_swap_checker u_swap_checker (
    .clk         (clk),
    .rst_dp_n    (rst_dp_n),
    .dp_running  (dp_running_q),
    .tap_stage   (tap_stage_o),
    .thr_stage   (thr_stage_o),
    .tap_swap    (tap_swap_o),
    .thr_swap    (thr_swap_o),
    .thr_update  (thr_update_i),
    .tap_done    (tap_swap_done_i),
    .thr_done    (thr_swap_done_i),
    .tap_inflight(tap_inflight_o),
    .thr_inflight(thr_inflight_o),
    .restore     (restore_i),
    .tap_pending (tap_pending_q),
    .thr_pending (thr_pending_q),
    .swap_waiting(swap_waiting_i)
);
