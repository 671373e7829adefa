// CDR frequency detector checker

module jw_cdr_freq_checker
  import jw_rxdsp_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                run,
    input logic                                restart,
    input logic        [        FD_GEAR_W-1:0] last_gear_i,
    input logic        [                  3:0] window_i,
    input logic        [                  4:0] gain_i,
    input logic        [                  3:0] capture_count_i,
    input logic        [        FD_GEAR_W-1:0] gear_q,
    input logic                                window_end,
    input logic                                pass,
    input logic                                capture_q,
    input logic        [                  3:0] capture_run_q,
    input logic                                step,
    input logic        [                  1:0] delta,
    input logic                                in_run_f0,
    input logic                                init_q,
    input logic                                have_prev_q,
    input logic signed [             PD_W-1:0] peak_q,
    input logic signed [             PD_W-1:0] peak_floor,
    input logic                                low,
    input logic                                side_q,
    input logic        [                  3:0] side_run_q,
    input logic                                end_valid,
    input logic        [       FD_SHIFT_MAX:0] end_n,
    input logic        [                  2:0] end_gs,
    input logic                                chain_break,
    input logic        [     FD_SHIFT_MAX-1:0] cycle_q,
    input logic        [                  2:0] gs,
    input logic        [                  2:0] sub_gs_q,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] average_p_wide,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] average_q_wide,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] mean_p_wide,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] mean_q_wide,
    input logic                                vector_valid,
    input logic                                scaled_valid,
    input logic signed [      FD_SCALED_W-1:0] scaled_p,
    input logic signed [      FD_SCALED_W-1:0] scaled_q,
    input logic                                products_valid,
    input logic signed [     FD_PRODUCT_W-1:0] product_a,
    input logic signed [     FD_PRODUCT_W-1:0] product_b,
    input logic                                drive_valid_o,
    input logic signed [           FREQ_W-1:0] drive_o
);

  localparam int WIDE_W = 40;
  localparam logic signed [FD_SCALED_W-1:0] SCALED_MAX = FD_SCALED_W'(2 ** (FD_SCALED_W - 1) - 1);

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t DRIVE_MAX = wide_t'(2 ** (FREQ_W - 1) - 1);

  // Form -rsh(a - b, fd_gain) in wide arithmetic, rounded as the loop filter rounds
  wide_t difference;
  wide_t half;
  wide_t rounded;
  wide_t expect_drive;

  assign difference = wide_t'(product_a) - wide_t'(product_b);
  assign half = (gain_i == '0) ? '0 : (wide_t'(1) <<< (gain_i - 5'd1));
  assign rounded = -((difference + half) >>> gain_i);
  assign expect_drive = (rounded > DRIVE_MAX) ? DRIVE_MAX :
      (rounded < -DRIVE_MAX) ? -DRIVE_MAX : rounded;

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */
  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart |=> !in_run_f0 && !init_q && !have_prev_q && gear_q == '0
      && peak_q == $past(
      peak_floor
  ) && !end_valid && !vector_valid && !scaled_valid && !products_valid && !capture_q && !side_q &&
      !drive_valid_o && drive_o == '0)
  else $error("frequency detector state left after a restart");

  a_restart_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> restart)
  else $error("frequency detector kept its state in a cycle with run clear");

  a_chain_break_clears_prev :
  assert property (@(posedge clk) disable iff (!rst_n) chain_break |=> !have_prev_q)
  else $error("an unusable sub-window left the previous vector in place");

  a_length_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_run_f0 && !restart && cycle_q != '0 |-> gs == sub_gs_q)
  else $error("sub-window length changed inside the sub-window");

  // The average and the mean fit the range of P, so their narrow forms are exact.
  localparam int SUM_W = PD_W + FD_SHIFT_MAX;
  localparam logic signed [SUM_W-1:0] P_MAX = SUM_W'(2 ** (PD_W - 1) - 1);

  a_average_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> average_p_wide <= P_MAX && average_p_wide >= -P_MAX - 1
      && average_q_wide <= P_MAX && average_q_wide >= -P_MAX - 1)
  else $error("sub-window average outside the range of P");

  a_mean_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_q && !restart |-> mean_p_wide <= P_MAX && mean_p_wide >= -P_MAX - 1
      && mean_q_wide <= P_MAX && mean_q_wide >= -P_MAX - 1)
  else $error("running mean outside the range of P");

  a_gear_never_rises_above_last :
  assert property (@(posedge clk) disable iff (!rst_n) gear_q > $past(
      gear_q
  ) |-> $past(
      gear_q
  ) < $past(
      last_gear_i
  ))
  else $error("gear stepped up at or above fd_last_gear");

  a_gear_steps_by_one_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) !restart ##1 gear_q != $past(
      gear_q
  ) |-> $past(
      window_end
  ) && (gear_q == $past(
      gear_q
  ) + 1'b1 || gear_q == $past(
      gear_q
  ) - 1'b1))
  else $error("gear changed outside a window end or by more than one");

  a_capture_at_last_gear :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q |-> $past(
      window_end && pass && gear_q == last_gear_i
  ))
  else $error("capture pulse outside a passing window at the last gear");

  a_side_at_last_gear :
  assert property (@(posedge clk) disable iff (!rst_n) side_q |-> $past(
      window_end && low && gear_q == last_gear_i
  ))
  else $error("side pulse outside a still window with a low cursor sum at the last gear");

  a_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_q && side_q))
  else $error("capture and side pulse in one cycle");

  a_sub_window_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> end_n <= ((FD_SHIFT_MAX + 1)'(1) << end_gs))
  else $error("sub-window holds more words than its length");

  a_scaled_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      scaled_valid |-> scaled_p <= SCALED_MAX && scaled_p >= -SCALED_MAX
      && scaled_q <= SCALED_MAX && scaled_q >= -SCALED_MAX)
  else $error("scaled vector outside -32767 to 32767");

  a_peak_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) peak_q >= 0)
  else $error("Qpeak below 0");

  a_drive_is_rounded_product :
  assert property (@(posedge clk) disable iff (!rst_n)
      !restart && products_valid |=> drive_valid_o && wide_t'(drive_o) == $past(
      expect_drive
  ))
  else $error("drive differs from -rsh(a - b, fd_gain) saturated");

  a_drive_needs_products :
  assert property (@(posedge clk) disable iff (!rst_n)
      !products_valid |=> !drive_valid_o && drive_o == '0)
  else $error("drive without cross products");

  // Count the double steps of the window apart from the detector
  localparam int DOUBLES_W = 16;

  typedef logic [DOUBLES_W-1:0] doubles_t;

  doubles_t doubles_q;
  doubles_t doubles;
  logic gear_top;
  logic doubles_within;
  logic [3:0] run_expect;
  logic [3:0] side_expect;
  logic [4:0] run_need;

  assign doubles = doubles_q + doubles_t'(step && delta == 2'd2);
  assign gear_top = gear_q == last_gear_i;
  assign run_need = (capture_count_i == '0) ? 5'd1 : {1'b0, capture_count_i};

  // Allow double steps on FD_DOUBLE_FRAC sixteenths of the products of the window
  assign doubles_within = 16 * int'(doubles) <= FD_DOUBLE_FRAC * (1 << window_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doubles_q <= '0;
    end else if (restart || window_end) begin
      doubles_q <= '0;
    end else begin
      doubles_q <= doubles;
    end
  end

  // Form the capture run of the window end, counting down at the last gear unless low
  always_comb begin
    run_expect = capture_run_q;
    if (window_end && pass) begin
      run_expect = (capture_run_q == '1) ? capture_run_q : capture_run_q + 1'b1;
    end else if (window_end && gear_top && !low) begin
      run_expect = (capture_run_q == '0) ? capture_run_q : capture_run_q - 1'b1;
    end else if (window_end) begin
      run_expect = '0;
    end
  end

  // Form the side run of the window end, restarting on any window that is not low
  always_comb begin
    side_expect = side_run_q;
    if (window_end && low) begin
      side_expect = (side_run_q == '1) ? side_run_q : side_run_q + 1'b1;
    end else if (window_end) begin
      side_expect = '0;
    end
  end

  a_still_within_doubles :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_end && (pass || low) |-> doubles_within)
  else $error("still window with double steps on more than FD_DOUBLE_FRAC/16 of its products");

  a_still_keeps_gear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !restart && window_end && (pass || low) |=> gear_q == $past(
      gear_q
  ))
  else $error("gear changed after a still window");

  a_doubles_step_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      !restart && window_end && gear_q != '0
      && (gear_top ? !doubles_within : doubles != '0) |=> gear_q == $past(
      gear_q
  ) - 1'b1)
  else $error("gear held after a window with too many double steps");

  a_capture_run_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !restart |=> capture_run_q == $past(
      run_expect
  ))
  else $error("capture run differs from the window rule");

  a_capture_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) capture_q |-> $past(
      {1'b0, capture_run_q} + 5'd1 >= run_need
  ))
  else $error("capture pulse before fd_capture_count windows of the run");

  a_side_run_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !restart |=> side_run_q == $past(
      side_expect
  ))
  else $error("side run differs from the window rule");

  a_side_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n) side_q |-> $past(
      {1'b0, side_run_q} + 5'd1 >= run_need
  ))
  else $error("side pulse before fd_capture_count windows of the side run");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_cdr_freq jw_cdr_freq_checker u_freq_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .restart        (restart),
    .last_gear_i    (last_gear_i),
    .window_i       (window_i),
    .gain_i         (gain_i),
    .capture_count_i(capture_count_i),
    .gear_q         (gear_q),
    .window_end     (window_end),
    .pass           (pass),
    .capture_q      (capture_q),
    .capture_run_q  (capture_run_q),
    .step           (step),
    .delta          (delta),
    .in_run_f0      (in_run_f0),
    .init_q         (init_q),
    .have_prev_q    (have_prev_q),
    .peak_q         (peak_q),
    .peak_floor     (peak_floor),
    .low            (low),
    .side_q         (side_q),
    .side_run_q     (side_run_q),
    .end_valid      (end_f1.valid),
    .end_n          (end_f1.n),
    .end_gs         (end_f1.gs),
    .chain_break    (chain_break),
    .cycle_q        (cycle_q),
    .gs             (gs),
    .sub_gs_q       (sub_gs_q),
    .average_p_wide (average_p_wide),
    .average_q_wide (average_q_wide),
    .mean_p_wide    (mean_p_wide),
    .mean_q_wide    (mean_q_wide),
    .vector_valid   (vector_f2.valid),
    .scaled_valid   (scaled_f3.valid),
    .scaled_p       (scaled_f3.ps),
    .scaled_q       (scaled_f3.qs),
    .products_valid (products_f4.valid),
    .product_a      (products_f4.a),
    .product_b      (products_f4.b),
    .drive_valid_o  (drive_valid_o),
    .drive_o        (drive_o)
);
