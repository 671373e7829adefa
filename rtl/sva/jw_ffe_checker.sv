// FFE checker

module jw_ffe_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                  clk,
    input logic                  rst_n,
    input jw_flags_t             x_flags_i,
    input jw_taps_t              tap_stage_i,
    input logic                  upd_valid_i,
    input jw_taps_t              upd_taps_i,
    input logic                  upd_epoch_i,
    input jw_flags_t             y_flags_o,
    input jw_taps_t              taps_o,
    input logic                  tap_epoch_o,
    input logic                  clear_sat_i,
    input logic      [CNT_W-1:0] sat_count_o
);

  localparam int TAIL_WORDS = (N_TAPS - 1 - N_PRE + N_LANES - 1) / N_LANES;
  localparam int Y_DELAY = STAGE_Y - STAGE_X;
  localparam int DEPTH = Y_DELAY + TAIL_WORDS;

  logic tap_load;
  logic tap_update;
  logic update_stale;
  jw_flags_t [DEPTH:1] x_flags_past;
  logic y_valid_expected;

  assign tap_load = x_flags_i.tap_mark;
  assign tap_update = upd_valid_i && (upd_epoch_i == tap_epoch_o) && !tap_load;
  assign update_stale = upd_valid_i && ((upd_epoch_i != tap_epoch_o) || tap_load);

  // Keep the S3 flags of the words that the output word depends on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_flags_past <= '0;
    end else begin
      x_flags_past[1] <= x_flags_i;
      for (int d = 2; d <= DEPTH; d++) begin
        x_flags_past[d] <= x_flags_past[d-1];
      end
    end
  end

  always_comb begin
    y_valid_expected = 1'b1;
    for (int d = Y_DELAY - 1; d <= DEPTH; d++) begin
      y_valid_expected &= x_flags_past[d].valid;
    end
  end

  // Tap set changes only at a marked load or an accepted update
  a_taps_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !tap_load && !tap_update |=> $stable(
      taps_o
  ));

  a_taps_load :
  assert property (@(posedge clk) disable iff (!rst_n) tap_load |=> (taps_o == $past(
      tap_stage_i
  )) && (tap_epoch_o != $past(
      tap_epoch_o
  )));

  a_taps_update :
  assert property (@(posedge clk) disable iff (!rst_n) tap_update |=> (taps_o == $past(
      upd_taps_i
  )) && $stable(
      tap_epoch_o
  ));

  a_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !tap_load |=> $stable(tap_epoch_o));

  // Output valid needs every S3 word it reaches, so it stays low after reset until three have passed
  a_y_valid :
  assert property (@(posedge clk) disable iff (!rst_n) y_flags_o.valid == y_valid_expected);

  a_y_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      {y_flags_o.sat, y_flags_o.tap_mark, y_flags_o.thr_mark} ==
      {x_flags_past[Y_DELAY].sat, x_flags_past[Y_DELAY].tap_mark, x_flags_past[Y_DELAY].thr_mark});

  // Saturation counter clears on request and otherwise steps up by at most one word of lanes
  a_sat_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_sat_i |=> sat_count_o == '0);

  a_sat_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_sat_i |=> (sat_count_o >= $past(
      sat_count_o
  )) && ((sat_count_o - $past(
      sat_count_o
  )) <= CNT_W'(N_LANES)));

  a_sat_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_sat_i && !$past(
      y_flags_o.valid
  ) |=> $stable(
      sat_count_o
  ));

  // Cover loads, updates and dropped updates
  c_tap_load :
  cover property (@(posedge clk) disable iff (!rst_n) tap_load);

  c_tap_update :
  cover property (@(posedge clk) disable iff (!rst_n) tap_update);

  c_update_stale :
  cover property (@(posedge clk) disable iff (!rst_n) update_stale);

  c_sat_step :
  cover property (@(posedge clk) disable iff (!rst_n) !clear_sat_i ##1 $changed(sat_count_o));

endmodule

bind jw_ffe jw_ffe_checker #(
    .N_LANES(N_LANES)
) u_ffe_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .x_flags_i  (x_flags_i),
    .tap_stage_i(tap_stage_i),
    .upd_valid_i(upd_valid_i),
    .upd_taps_i (upd_taps_i),
    .upd_epoch_i(upd_epoch_i),
    .y_flags_o  (y_flags_o),
    .taps_o     (taps_o),
    .tap_epoch_o(tap_epoch_o),
    .clear_sat_i(clear_sat_i),
    .sat_count_o(sat_count_o)
);
