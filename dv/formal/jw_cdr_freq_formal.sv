// CDR frequency detector properties

module jw_cdr_freq_formal
  import jw_rxdsp_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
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
    input logic        [                 15:0] double_count_q,
    input logic                                side_q,
    input logic        [                  3:0] side_run_q,
    input logic                                low,
    input logic signed [             PD_W-1:0] peak_q,
    input logic signed [             PD_W-1:0] peak_floor,
    input logic                                in_run_f0,
    input logic                                init_q,
    input logic                                have_prev_q,
    input logic                                end_valid,
    input logic                                chain_break,
    input logic        [     FD_SHIFT_MAX-1:0] cycle_q,
    input logic        [                  2:0] gs,
    input logic        [                  2:0] sub_gs_q,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] average_p_wide,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] average_q_wide,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] mean_p_wide,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] mean_q_wide,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] sum_p_q,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] sum_q_q,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] end_p,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] end_q,
    input logic        [                  2:0] end_gs,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] acc_p_q,
    input logic signed [PD_W+FD_SHIFT_MAX-1:0] acc_q_q,
    input logic        [                  2:0] mean_shift_q,
    input logic                                vector_valid,
    input logic                                scaled_valid,
    input logic                                products_valid,
    input logic signed [     FD_PRODUCT_W-1:0] product_a,
    input logic signed [     FD_PRODUCT_W-1:0] product_b,
    input logic                                drive_valid_o,
    input logic signed [           FREQ_W-1:0] drive_o
);

  localparam int WIDE_W = 40;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t DRIVE_MAX = wide_t'(2 ** (FREQ_W - 1) - 1);
  localparam int SUM_W = PD_W + FD_SHIFT_MAX;

  typedef logic signed [SUM_W:0] bound_t;

  localparam logic signed [SUM_W-1:0] P_MAX = SUM_W'(2 ** (PD_W - 1) - 1);

  // Bound a sum of count values of P, -2**22 * count to (2**22 - 1) * count
  function automatic logic sum_in_range(input logic signed [SUM_W-1:0] value, input bound_t count);
    bound_t low;
    bound_t high;
    low  = -(count <<< (PD_W - 1));
    high = (count <<< (PD_W - 1)) - count;
    return (bound_t'(value) >= low) && (bound_t'(value) <= high);
  endfunction

  // Bound a running mean register, -2**22 * 2**ms to (2**22 - 1) * 2**ms + 2**ms - 1
  function automatic logic mean_in_range(input logic signed [SUM_W-1:0] value,
                                         input logic [2:0] shift);
    bound_t scale;
    scale = bound_t'(1) <<< shift;
    return (bound_t'(value) >= -(scale <<< (PD_W - 1)))
        && (bound_t'(value) <= (scale <<< (PD_W - 1)) - 1);
  endfunction

  // Form -rsh(a - b, fd_gain) in wide arithmetic
  wide_t difference;
  wide_t half;
  wide_t rounded;
  wide_t expect_drive;

  assign difference = wide_t'(product_a) - wide_t'(product_b);
  assign half = (gain_i == '0) ? '0 : (wide_t'(1) <<< (gain_i - 5'd1));
  assign rounded = -((difference + half) >>> gain_i);
  assign expect_drive = (rounded > DRIVE_MAX) ? DRIVE_MAX :
      (rounded < -DRIVE_MAX) ? -DRIVE_MAX : rounded;

  // Count the double steps of the window apart from the detector
  localparam int DOUBLES_W = 16;

  typedef logic [DOUBLES_W-1:0] doubles_t;

  doubles_t doubles_q;
  doubles_t doubles;
  logic gear_top;
  logic doubles_within;
  logic too_many;
  logic [3:0] run_expect;
  logic [3:0] side_expect;
  logic [4:0] run_need;

  assign doubles = doubles_q + doubles_t'(step && delta == 2'd2);
  assign gear_top = gear_q == last_gear_i;

  // Allow double steps on FD_DOUBLE_FRAC sixteenths of the products of the window
  assign doubles_within = 16 * int'(doubles) <= FD_DOUBLE_FRAC * (1 << window_i);
  assign too_many = gear_top ? !doubles_within : doubles != '0;
  assign run_need = (capture_count_i == '0) ? 5'd1 : {1'b0, capture_count_i};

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

  // Keep the state of the cycle before
  logic started_q = 1'b0;
  logic stopped_q;
  logic drive_known_q;
  wide_t drive_expect_q;
  logic [FD_GEAR_W-1:0] gear_before_q;
  logic [FD_GEAR_W-1:0] last_before_q;
  logic window_end_q;
  logic capture_allowed_q;
  logic side_allowed_q;
  logic signed [PD_W-1:0] floor_q;
  logic chain_break_q;
  logic run_known_q;
  logic [3:0] run_expect_q;
  logic run_met_q;
  logic [3:0] side_expect_q;
  logic side_met_q;
  logic still_end_q;
  logic step_down_q;

  always_ff @(posedge clk) begin
    started_q         <= 1'b1;
    stopped_q         <= rst_n && restart;
    drive_known_q     <= rst_n && !restart;
    drive_expect_q    <= products_valid ? expect_drive : '0;
    gear_before_q     <= gear_q;
    last_before_q     <= last_gear_i;
    window_end_q      <= rst_n && !restart && window_end;
    capture_allowed_q <= rst_n && !restart && window_end && pass && (gear_q == last_gear_i);
    chain_break_q     <= rst_n && chain_break;
    side_allowed_q    <= rst_n && !restart && window_end && low && (gear_q == last_gear_i);
    floor_q           <= peak_floor;
    doubles_q         <= (!rst_n || restart || window_end) ? '0 : doubles;
    run_known_q       <= rst_n && !restart;
    run_expect_q      <= run_expect;
    run_met_q         <= {1'b0, capture_run_q} + 5'd1 >= run_need;
    side_expect_q     <= side_expect;
    side_met_q        <= {1'b0, side_run_q} + 5'd1 >= run_need;
    still_end_q       <= rst_n && !restart && window_end && (pass || low);
    step_down_q       <= rst_n && !restart && window_end && (gear_q != '0) && too_many;
  end

  // Clear on a restart, step the gear by one at a window end and never above the last gear,
  // capture or slew only at the last gear after the run, count the capture run down and restart
  // the side run at the last gear, tolerate double steps on FD_DOUBLE_FRAC/16 of the products at
  // the last gear only, break the chain on an unusable sub-window, keep the sub-window length,
  // keep the averages and means in the range of P, and form the drive from the products
  always_comb begin
    if (started_q && rst_n && stopped_q) begin
      assert (!in_run_f0 && !init_q && !have_prev_q && gear_q == '0 && !end_valid
              && !vector_valid && !scaled_valid && !products_valid && !capture_q && !side_q
              && !drive_valid_o && drive_o == '0 && peak_q == floor_q);
    end
    if (started_q && rst_n && gear_q > gear_before_q) begin
      assert (gear_before_q < last_before_q);
    end
    if (started_q && rst_n && !stopped_q && gear_q != gear_before_q) begin
      assert (window_end_q);
      assert ((gear_q == gear_before_q + 1'b1) || (gear_q == gear_before_q - 1'b1));
    end
    if (started_q && rst_n && capture_q) begin
      assert (capture_allowed_q);
    end
    if (started_q && rst_n && side_q) begin
      assert (side_allowed_q);
    end
    if (rst_n) begin
      assert (!(capture_q && side_q));
    end
    if (started_q && rst_n) begin
      assert (double_count_q == doubles_q);
    end
    if (rst_n && window_end && (pass || low)) begin
      assert (doubles_within);
    end
    if (started_q && rst_n && still_end_q) begin
      assert (gear_q == gear_before_q);
    end
    if (started_q && rst_n && step_down_q) begin
      assert (gear_q == gear_before_q - 1'b1);
    end
    if (started_q && rst_n && run_known_q) begin
      assert (capture_run_q == run_expect_q);
    end
    if (started_q && rst_n && capture_q) begin
      assert (run_met_q);
    end
    if (started_q && rst_n && run_known_q) begin
      assert (side_run_q == side_expect_q);
    end
    if (started_q && rst_n && side_q) begin
      assert (side_met_q);
    end
    if (started_q && rst_n) begin
      cover (window_end && pass && doubles != '0);
      cover (window_end && !pass && gear_top && capture_run_q != '0);
      cover (window_end && low && side_run_q != '0);
      cover (window_end && low && capture_run_q != '0);
    end
    if (started_q && rst_n && drive_known_q) begin
      assert (wide_t'(drive_o) == drive_expect_q);
    end
    if (rst_n) begin
      assert ((wide_t'(drive_o) <= DRIVE_MAX) && (wide_t'(drive_o) >= -DRIVE_MAX));
    end
    if (started_q && rst_n && chain_break_q) begin
      assert (!have_prev_q);
    end
    if (rst_n && in_run_f0 && !restart && cycle_q != '0) begin
      assert (gs == sub_gs_q);
    end
    if (rst_n && cycle_q != '0) begin
      assert (bound_t'(cycle_q) < (bound_t'(1) <<< sub_gs_q));
    end
    if (rst_n) begin
      assert (sum_in_range(sum_p_q, bound_t'(cycle_q)) && sum_in_range(sum_q_q, bound_t'(cycle_q)));
    end
    if (rst_n && end_valid) begin
      assert (sum_in_range(
          end_p, bound_t'(1) <<< end_gs
      ) && sum_in_range(
          end_q, bound_t'(1) <<< end_gs
      ));
      assert ((average_p_wide <= P_MAX) && (average_p_wide >= -P_MAX - 1));
      assert ((average_q_wide <= P_MAX) && (average_q_wide >= -P_MAX - 1));
    end
    if (rst_n && init_q) begin
      assert (mean_in_range(acc_p_q, mean_shift_q) && mean_in_range(acc_q_q, mean_shift_q));
    end
    if (rst_n && init_q && !restart) begin
      assert ((mean_p_wide <= P_MAX) && (mean_p_wide >= -P_MAX - 1));
      assert ((mean_q_wide <= P_MAX) && (mean_q_wide >= -P_MAX - 1));
    end
  end

endmodule

bind jw_cdr_freq jw_cdr_freq_formal u_freq_formal (
    .clk            (clk),
    .rst_n          (rst_n),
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
    .double_count_q (double_count_q),
    .side_q         (side_q),
    .side_run_q     (side_run_q),
    .low            (low),
    .peak_q         (peak_q),
    .peak_floor     (peak_floor),
    .in_run_f0      (in_run_f0),
    .init_q         (init_q),
    .have_prev_q    (have_prev_q),
    .end_valid      (end_f1.valid),
    .chain_break    (chain_break),
    .cycle_q        (cycle_q),
    .gs             (gs),
    .sub_gs_q       (sub_gs_q),
    .average_p_wide (average_p_wide),
    .average_q_wide (average_q_wide),
    .mean_p_wide    (mean_p_wide),
    .mean_q_wide    (mean_q_wide),
    .sum_p_q        (sum_p_q),
    .sum_q_q        (sum_q_q),
    .end_p          (end_f1.p),
    .end_q          (end_f1.q),
    .end_gs         (end_f1.gs),
    .acc_p_q        (acc_p_q),
    .acc_q_q        (acc_q_q),
    .mean_shift_q   (fields_q.mean_shift),
    .vector_valid   (vector_f2.valid),
    .scaled_valid   (scaled_f3.valid),
    .products_valid (products_f4.valid),
    .product_a      (products_f4.a),
    .product_b      (products_f4.b),
    .drive_valid_o  (drive_valid_o),
    .drive_o        (drive_o)
);
