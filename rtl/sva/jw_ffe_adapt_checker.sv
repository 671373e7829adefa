// FFE adaptation checker

module jw_ffe_adapt_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter int SUM_W   = 2 + $clog2(N_LANES)
) (
    input logic                          clk,
    input logic                          rst_n,
    input jw_adapt_t                     cfg_i,
    input logic                          cdr_enable_i,
    input logic                          cdr_captured_i,
    input logic                          alpha_on_i,
    input jw_search_step_t               c5_step_i,
    input jw_flags_t                     flags_i,
    input jw_taps_t                      tap_stage_i,
    input logic                          upd_valid_o,
    input jw_taps_t                      upd_taps_o,
    input logic                          upd_epoch_o,
    input logic            [N_LANES-1:0] lane_mask,
    input logic            [N_LANES-1:0] lane_on,
    input logic            [N_LANES-1:0] sat_lane_i,
    input logic            [N_LANES-1:0] sat_before,
    input logic                          counted_s12,
    input logic                          period_end,
    input logic                          mark_s14,
    input logic                          done_s14,
    input logic signed     [  SUM_W-1:0] nsat_s12,
    input logic            [  SUM_W-1:0] limit_wide_s12
);

  // Cycles from the S10 word to the registers it changes
  localparam int COUNT_DELAY = 2;
  localparam int UPDATE_DELAY = STAGE_ADAPT - STAGE_DFE;
  localparam int PERIOD_DELAY = UPDATE_DELAY - COUNT_DELAY;
  localparam int SETTLE_W = $clog2(PERIOD_DELAY + 1);

  logic [UPDATE_DELAY:1] mark_past;
  logic mark_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_past <= '0;
    else mark_past <= {mark_past[UPDATE_DELAY-1:1], flags_i.tap_mark};
  end

  assign mark_reached = mark_past[UPDATE_DELAY];

  // Count the cycles since reset, so that no $past reaches a word from before it
  logic [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != SETTLE_W'(PERIOD_DELAY)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Epoch toggles exactly when a tap mark reaches the accumulators
  a_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) (upd_epoch_o != $past(
      upd_epoch_o
  )) == mark_reached);

  // Held words are never counted
  a_hold_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) settle_q >= SETTLE_W'(COUNT_DELAY) && !$past(
      flags_i.valid, COUNT_DELAY
  ) |-> !counted_s12);

  a_hold_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) settle_q >= SETTLE_W'(COUNT_DELAY) && !$past(
      cfg_i.ffe_adapt, COUNT_DELAY
  ) |-> !counted_s12);

  a_hold_capture :
  assert property (@(posedge clk) disable iff (!rst_n) settle_q >= SETTLE_W'(COUNT_DELAY) && $past(
      cdr_enable_i && !cdr_captured_i, COUNT_DELAY
  ) |-> !counted_s12);

  a_hold_saturated :
  assert property (@(posedge clk) disable iff (!rst_n) ($unsigned(
      nsat_s12
  ) > limit_wide_s12) |-> !counted_s12);

  // An update follows a counted word that ended a period after the reset
  a_update_source :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_o == (settle_q == SETTLE_W'(
      PERIOD_DELAY
  ) && $past(
      period_end, PERIOD_DELAY
  )));

  a_update_counted :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_o |-> settle_q == SETTLE_W'(
      PERIOD_DELAY
  ) && $past(
      counted_s12, PERIOD_DELAY
  ));

  // Pinned main cursor
  a_anchor :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid_o |-> upd_taps_o[MAIN_TAP] == $past(
      cfg_i.anchor
  ));

  // Reload takes the staging bank whole
  a_reload :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_reached && !upd_valid_o |-> upd_taps_o == $past(
      tap_stage_i
  ));

  // Taps change only on an update or a reload, and c[5] also when it follows an alpha step
  a_taps_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !mark_reached && !upd_valid_o && !$past(
      c5_step_i.valid
  ) |-> $stable(
      upd_taps_o
  ));

  a_taps_follow :
  assert property (@(posedge clk) disable iff (!rst_n) !mark_reached && !upd_valid_o |-> $stable(
      upd_taps_o[MAIN_TAP:0]
  ) && $stable(
      upd_taps_o[N_TAPS-1:MAIN_TAP+2]
  ));

  // A frozen c[5] ignores the alpha step
  a_follow_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !mark_reached && !upd_valid_o && $past(
      cfg_i.freeze[MAIN_TAP+1]
  ) |-> $stable(
      upd_taps_o[MAIN_TAP+1]
  ));

  c_follow :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      c5_step_i.valid
  ) && !$stable(
      upd_taps_o[MAIN_TAP+1]
  ));

  // Frozen taps keep their value through an update
  for (genvar k = 0; k < N_TAPS; k++) begin : g_freeze
    if (k != MAIN_TAP) begin : g_free_tap
      a_frozen :
      assert property (@(posedge clk) disable iff (!rst_n) upd_valid_o && !mark_reached && $past(
          cfg_i.freeze[k]
      ) |-> upd_taps_o[k] == $past(
          upd_taps_o[k]
      ));
    end
  end

  // The first postcursor holds while alpha adapts
  a_post_hold :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid_o && !mark_reached && $past(
      alpha_on_i
  ) |-> upd_taps_o[MAIN_TAP+1] == $past(
      upd_taps_o[MAIN_TAP+1]
  ));

  // A marked lane and the lane after it add no product
  a_neighbour :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_on & (sat_lane_i | sat_before)) == '0);

  // Lane set starts at the first lane, once the mask has been loaded after reset
  a_lane_first :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      cfg_i.lanes.first
  ) < LANE_FIELD_W'(N_LANES) |-> ((lane_mask >> $past(
      cfg_i.lanes.first
  )) & N_LANES'(1)) != '0);

  a_lane_below_first :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_mask & ((N_LANES'(1) << $past(
      cfg_i.lanes.first
  )) - 1'b1)) == '0);

  // Cover updates, reloads and an update on the marked word
  c_update :
  cover property (@(posedge clk) disable iff (!rst_n) upd_valid_o);

  c_reload :
  cover property (@(posedge clk) disable iff (!rst_n) mark_s14);

  c_update_on_mark :
  cover property (@(posedge clk) disable iff (!rst_n) mark_s14 && done_s14);

  c_update_leak :
  cover property (@(posedge clk) disable iff (!rst_n) done_s14 && cfg_i.leak_shift != '0);

endmodule

bind jw_ffe_adapt jw_ffe_adapt_checker #(
    .N_LANES(N_LANES)
) u_ffe_adapt_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_i         (cfg_i),
    .cdr_enable_i  (cdr_enable_i),
    .cdr_captured_i(cdr_captured_i),
    .alpha_on_i    (alpha_on_i),
    .c5_step_i     (c5_step_i),
    .flags_i       (flags_i),
    .tap_stage_i   (tap_stage_i),
    .upd_valid_o   (upd_valid_o),
    .upd_taps_o    (upd_taps_o),
    .upd_epoch_o   (upd_epoch_o),
    .lane_mask     (lane_mask),
    .lane_on       (lane_on),
    .sat_lane_i    (sat_lane_i),
    .sat_before    (sat_before),
    .counted_s12   (counted_s12),
    .period_end    (period_end),
    .mark_s14      (mark_s14),
    .done_s14      (done_s14),
    .nsat_s12      (nsat_s12),
    .limit_wide_s12(SUM_W'(limit_s12))
);
