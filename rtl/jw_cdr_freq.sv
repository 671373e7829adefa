// CDR rotational frequency detector

module jw_cdr_freq
  import jw_rxdsp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         enable_i,
    input  logic                         acq_enable_i,
    input  logic                         captured_i,
    input  logic                         slewing_i,
    input  logic        [FD_SHIFT_W-1:0] m_shift_i,
    input  logic        [ FD_GEAR_W-1:0] last_gear_i,
    input  logic        [           3:0] window_i,
    input  logic        [           2:0] mean_shift_i,
    input  logic        [           4:0] gain_i,
    input  logic        [           3:0] shift_i,
    input  logic        [          15:0] hyst_i,
    input  logic        [           3:0] gear_turns_i,
    input  logic        [           3:0] capture_count_i,
    input  logic        [           3:0] q_frac_i,
    input  logic        [ FD_SLEW_W-1:0] slew_cycles_i,
    input  logic        [FD_FLOOR_W-1:0] q_floor_i,
    input  logic                         ok_i,
    input  logic                         mark_i,
    input  logic signed [      PD_W-1:0] pd_i,
    input  logic signed [      PD_W-1:0] q_i,
    output logic                         drive_valid_o,
    output logic signed [    FREQ_W-1:0] drive_o,
    output logic                         capture_o,
    output logic                         side_o,
    output logic        [ FD_GEAR_W-1:0] gear_o,
    output logic                         running_o
);

  localparam int SUM_W = PD_W + FD_SHIFT_MAX;
  localparam int ACC_W = PD_W + FD_SHIFT_MAX;
  localparam int CYCLE_W = FD_SHIFT_MAX;
  localparam int COUNT_W = FD_SHIFT_MAX + 1;
  localparam int GS_W = $clog2(FD_SHIFT_MAX + 1);
  localparam int CENTRED_W = PD_W + 1;
  localparam int WINDOW_W = 16;
  localparam int NET_W = WINDOW_W + 1;
  localparam int RUN_W = 4;
  localparam int PEAK_TEST_W = PD_W + 6;
  localparam int DRIVE_SUM_W = FD_PRODUCT_W + 2;
  localparam int BOUND_W = $clog2(FD_DOUBLE_FRAC + 1) + WINDOW_W - 1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [GS_W-1:0] gs_t;
  typedef logic signed [PD_W-1:0] mean_t;
  typedef logic signed [CENTRED_W-1:0] centred_t;
  typedef logic signed [FD_SCALED_W-1:0] scaled_t;
  typedef logic signed [FD_PRODUCT_W-1:0] product_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic signed [NET_W-1:0] net_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic [WINDOW_W-1:0] double_count_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic [FD_GEAR_W-1:0] gear_t;
  typedef logic signed [PEAK_TEST_W-1:0] peak_test_t;
  typedef logic signed [DRIVE_SUM_W-1:0] drive_sum_t;

  localparam centred_t SCALED_MAX = centred_t'(2 ** (FD_SCALED_W - 1) - 1);
  localparam drive_sum_t DRIVE_MAX = drive_sum_t'(2 ** (FREQ_W - 1) - 1);

  // Finished sub-window
  typedef struct packed {
    logic valid;
    sum_t p;
    sum_t q;
    count_t n;
    gs_t gs;
  } sub_window_t;

  // Mean-removed sub-window average
  typedef struct packed {
    logic valid;
    centred_t pc;
    centred_t qc;
    mean_t qa;
    mean_t mq;
  } vector_t;

  // Scaled vector
  typedef struct packed {
    logic valid;
    scaled_t ps;
    scaled_t qs;
    mean_t qa;
    mean_t mq;
  } scaled_vector_t;

  // Cross products of consecutive vectors
  typedef struct packed {
    logic valid;
    product_t a;
    product_t b;
  } products_t;

  // Shift by explicit stages
  // Every variable shift of the detector is built from fixed stages, so that synthesis cannot
  // share its shifter with a loop filter shift that is never active in the same cycle. Such a
  // shared shifter would join the drive path to the integrator path in one cycle.
  function automatic acc_t shift_acc_right(input acc_t value, input logic [2:0] amount);
    acc_t result;
    result = value;
    for (int stage = 0; stage < 3; stage++) begin
      if (amount[stage]) begin
        result = result >>> (2 ** stage);
      end
    end
    return result;
  endfunction

  function automatic acc_t shift_acc_left(input acc_t value, input logic [2:0] amount);
    acc_t result;
    result = value;
    for (int stage = 0; stage < 3; stage++) begin
      if (amount[stage]) begin
        result = result <<< (2 ** stage);
      end
    end
    return result;
  endfunction

  function automatic centred_t shift_centred_right(input centred_t value, input logic [3:0] amount);
    centred_t result;
    result = value;
    for (int stage = 0; stage < 4; stage++) begin
      if (amount[stage]) begin
        result = result >>> (2 ** stage);
      end
    end
    return result;
  endfunction

  function automatic drive_sum_t shift_drive_right(input drive_sum_t value,
                                                   input logic [4:0] amount);
    drive_sum_t result;
    result = value;
    for (int stage = 0; stage < 5; stage++) begin
      if (amount[stage]) begin
        result = result >>> (2 ** stage);
      end
    end
    return result;
  endfunction

  function automatic bound_t shift_bound_left(input bound_t value, input logic [3:0] amount);
    bound_t result;
    result = value;
    for (int stage = 0; stage < 4; stage++) begin
      if (amount[stage]) begin
        result = result << (2 ** stage);
      end
    end
    return result;
  endfunction

  // Run only while acquiring and not slewing
  logic run;

  assign run = enable_i && acq_enable_i && !captured_i && !slewing_i;

  // Keep a copy of the fields
  // The copy is written in every cycle and compared with the fields, so that a write of any
  // field restarts the detector. The copy is 0 after the reset, so the first cycle after it
  // restarts the detector as well. The slew length belongs to the lock detector, and it is
  // compared here only because it shares a register with the other fields.
  typedef struct packed {
    logic [FD_SHIFT_W-1:0] m_shift;
    logic [FD_GEAR_W-1:0]  last_gear;
    logic [3:0]            window;
    logic [2:0]            mean_shift;
    logic [4:0]            gain;
    logic [3:0]            shift;
    logic [15:0]           hyst;
    logic [3:0]            gear_turns;
    logic [3:0]            capture_count;
    logic [3:0]            q_frac;
    logic [FD_SLEW_W-1:0]  slew_cycles;
    logic [FD_FLOOR_W-1:0] q_floor;
  } fields_t;

  fields_t fields;
  fields_t fields_q;

  assign fields = '{
          m_shift: m_shift_i,
          last_gear: last_gear_i,
          window: window_i,
          mean_shift: mean_shift_i,
          gain: gain_i,
          shift: shift_i,
          hyst: hyst_i,
          gear_turns: gear_turns_i,
          capture_count: capture_count_i,
          q_frac: q_frac_i,
          slew_cycles: slew_cycles_i,
          q_floor: q_floor_i
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_q <= '0;
    end else begin
      fields_q <= fields;
    end
  end

  // Restart on a stop, a swap mark or a field change
  // A word that carries a tap or threshold mark restarts the detector and is not taken, so that
  // the means and Qpeak never mix the scales of two banks.
  logic restart;

  assign restart = !run || mark_i || (fields != fields_q);

  // Register the input, F0
  logic  in_run_f0;
  logic  in_ok_f0;
  mean_t in_p_f0;
  mean_t in_q_f0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run_f0 <= 1'b0;
      in_ok_f0  <= 1'b0;
      in_p_f0   <= '0;
      in_q_f0   <= '0;
    end else if (restart) begin
      in_run_f0 <= 1'b0;
      in_ok_f0  <= 1'b0;
      in_p_f0   <= '0;
      in_q_f0   <= '0;
    end else begin
      in_run_f0 <= 1'b1;
      in_ok_f0  <= ok_i;
      in_p_f0   <= pd_i;
      in_q_f0   <= q_i;
    end
  end

  // Accumulate the sub-window, F1
  // The length is latched when a sub-window starts, so a gear step or a field write changes only
  // the sub-windows that follow.
  gear_t gear_q;
  cycle_t cycle_q;
  gs_t sub_gs_q;
  sum_t sum_p_q;
  sum_t sum_q_q;
  count_t n_ok_q;
  sub_window_t end_f1;

  logic [GS_W:0] gs_sum;
  gs_t gs_start;
  gs_t gs;
  cycle_t cycle_last;
  sum_t sum_p_next;
  sum_t sum_q_next;
  count_t n_ok_next;
  logic sub_end;

  assign gs_sum = (GS_W + 1)'(m_shift_i) + (GS_W + 1)'(gear_q);
  assign gs_start = (gs_sum > (GS_W + 1)'(FD_SHIFT_MAX)) ? gs_t'(FD_SHIFT_MAX) : gs_t'(gs_sum);
  assign gs = (cycle_q == '0) ? gs_start : sub_gs_q;
  always_comb begin
    for (int bit_index = 0; bit_index < CYCLE_W; bit_index++) begin
      cycle_last[bit_index] = bit_index < int'(gs);
    end
  end

  assign sum_p_next = sum_p_q + (in_ok_f0 ? sum_t'(in_p_f0) : '0);
  assign sum_q_next = sum_q_q + (in_ok_f0 ? sum_t'(in_q_f0) : '0);
  assign n_ok_next = n_ok_q + count_t'(in_ok_f0);
  assign sub_end = in_run_f0 && (cycle_q >= cycle_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q  <= '0;
      sub_gs_q <= '0;
      sum_p_q  <= '0;
      sum_q_q  <= '0;
      n_ok_q   <= '0;
      end_f1   <= '0;
    end else if (restart) begin
      cycle_q  <= '0;
      sub_gs_q <= '0;
      sum_p_q  <= '0;
      sum_q_q  <= '0;
      n_ok_q   <= '0;
      end_f1   <= '0;
    end else if (sub_end) begin
      cycle_q  <= '0;
      sub_gs_q <= gs;
      sum_p_q  <= '0;
      sum_q_q  <= '0;
      n_ok_q   <= '0;
      end_f1   <= '{valid: 1'b1, p: sum_p_next, q: sum_q_next, n: n_ok_next, gs: gs};
    end else begin
      if (in_run_f0) begin
        cycle_q  <= cycle_q + 1'b1;
        sub_gs_q <= gs;
        sum_p_q  <= sum_p_next;
        sum_q_q  <= sum_q_next;
        n_ok_q   <= n_ok_next;
      end
      end_f1.valid <= 1'b0;
    end
  end

  // Average and remove the running means, F2
  // The mean registers hold 2**fd_mean_shift times the mean, and a sub-window with fewer than
  // half of its cycles informative is dropped here and breaks the chain of vectors. The average
  // of a sub-window of its latched length and the running mean stay within the range of P, so
  // both are taken at PD_W bits.
  acc_t acc_p_q;
  acc_t acc_q_q;
  logic init_q;
  vector_t vector_f2;

  logic [COUNT_W:0] half_count;
  logic [COUNT_W:0] sub_length;
  logic usable;
  logic chain_break;
  mean_t average_p;
  mean_t average_q;
  mean_t mean_p;
  mean_t mean_q;
  centred_t centred_p;
  centred_t centred_q;

  // The top bits of the wide values only repeat their sign.
  /* verilator lint_off UNUSEDSIGNAL */
  sum_t average_p_wide;
  sum_t average_q_wide;
  acc_t mean_p_wide;
  acc_t mean_q_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign half_count = {end_f1.n, 1'b0};
  always_comb begin
    for (int bit_index = 0; bit_index <= COUNT_W; bit_index++) begin
      sub_length[bit_index] = bit_index == int'(end_f1.gs);
    end
  end

  assign usable = end_f1.valid && (half_count >= sub_length);
  assign chain_break = end_f1.valid && !usable;
  assign average_p_wide = shift_acc_right(end_f1.p, end_f1.gs);
  assign average_q_wide = shift_acc_right(end_f1.q, end_f1.gs);
  assign average_p = average_p_wide[PD_W-1:0];
  assign average_q = average_q_wide[PD_W-1:0];
  assign mean_p_wide = shift_acc_right(acc_p_q, mean_shift_i);
  assign mean_q_wide = shift_acc_right(acc_q_q, mean_shift_i);
  assign mean_p = mean_p_wide[PD_W-1:0];
  assign mean_q = mean_q_wide[PD_W-1:0];
  assign centred_p = centred_t'(average_p) - centred_t'(mean_p);
  assign centred_q = centred_t'(average_q) - centred_t'(mean_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_p_q   <= '0;
      acc_q_q   <= '0;
      init_q    <= 1'b0;
      vector_f2 <= '0;
    end else if (restart) begin
      acc_p_q   <= '0;
      acc_q_q   <= '0;
      init_q    <= 1'b0;
      vector_f2 <= '0;
    end else if (usable && !init_q) begin
      acc_p_q         <= shift_acc_left(acc_t'(average_p), mean_shift_i);
      acc_q_q         <= shift_acc_left(acc_t'(average_q), mean_shift_i);
      init_q          <= 1'b1;
      vector_f2.valid <= 1'b0;
    end else if (usable) begin
      acc_p_q   <= acc_p_q + acc_t'(centred_p);
      acc_q_q   <= acc_q_q + acc_t'(centred_q);
      vector_f2 <= '{valid: 1'b1, pc: centred_p, qc: centred_q, qa: average_q, mq: mean_q};
    end else begin
      vector_f2.valid <= 1'b0;
    end
  end

  // Scale to the multiplier width, F3
  function automatic scaled_t saturate_scaled(input centred_t value);
    scaled_t result;
    result = scaled_t'(value);
    if (value > SCALED_MAX) begin
      result = scaled_t'(SCALED_MAX);
    end
    if (value < -SCALED_MAX) begin
      result = scaled_t'(-SCALED_MAX);
    end
    return result;
  endfunction

  scaled_vector_t scaled_f3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_f3 <= '0;
    end else if (restart) begin
      scaled_f3 <= '0;
    end else begin
      scaled_f3.valid <= vector_f2.valid;
      scaled_f3.ps    <= saturate_scaled(shift_centred_right(vector_f2.pc, shift_i));
      scaled_f3.qs    <= saturate_scaled(shift_centred_right(vector_f2.qc, shift_i));
      scaled_f3.qa    <= vector_f2.qa;
      scaled_f3.mq    <= vector_f2.mq;
    end
  end

  // Multiply, count turns and judge the window, F4
  scaled_t prev_p_q;
  scaled_t prev_q_q;
  logic have_prev_q;
  logic sign_p_q;
  logic sign_q_q;
  net_t net_q;
  double_count_t double_count_q;
  window_t window_count_q;
  mean_t peak_q;
  run_t capture_run_q;
  run_t side_run_q;
  products_t products_f4;
  logic capture_q;
  logic side_q;

  // Take a vector with a previous one
  logic step;
  product_t product_a;
  product_t product_b;

  assign step = scaled_f3.valid && have_prev_q;
  assign product_a = prev_p_q * scaled_f3.qs;
  assign product_b = prev_q_q * scaled_f3.ps;

  // Find the quadrant change with hysteresis
  // The quadrant index {sq, sp ^ sq} runs 0, 1, 2, 3 counter-clockwise from the first quadrant.
  logic signed [FD_SCALED_W:0] hyst;
  logic signed [FD_SCALED_W:0] scaled_p;
  logic signed [FD_SCALED_W:0] scaled_q;
  logic sign_p_next;
  logic sign_q_next;
  logic [1:0] quadrant;
  logic [1:0] quadrant_next;
  logic [1:0] delta;
  net_t net_next;
  double_count_t double_count_next;

  assign hyst = $signed({1'b0, hyst_i});
  assign scaled_p = (FD_SCALED_W + 1)'(scaled_f3.ps);
  assign scaled_q = (FD_SCALED_W + 1)'(scaled_f3.qs);
  assign sign_p_next = (scaled_p > hyst) ? 1'b0 : (scaled_p < -hyst) ? 1'b1 : sign_p_q;
  assign sign_q_next = (scaled_q > hyst) ? 1'b0 : (scaled_q < -hyst) ? 1'b1 : sign_q_q;
  assign quadrant = {sign_q_q, sign_p_q ^ sign_q_q};
  assign quadrant_next = {sign_q_next, sign_p_next ^ sign_q_next};
  assign delta = quadrant_next - quadrant;
  assign net_next = (delta == 2'd1) ? net_q + 1'b1 : (delta == 2'd3) ? net_q - 1'b1 : net_q;
  assign double_count_next = double_count_q + double_count_t'(delta == 2'd2);

  // Decide at the window end
  window_t window_next;
  window_t window_length;
  logic window_end;
  net_t net_size;
  logic gear_top;
  logic double_seen;
  bound_t double_bound;
  logic double_tolerated;
  logic fast;
  logic slow;
  peak_test_t cursor_test;
  peak_test_t peak_test;
  logic cursor_ok;
  logic still;
  logic pass;
  logic low;
  logic gear_down;
  logic gear_up;
  logic [RUN_W:0] capture_run_next;
  logic [RUN_W:0] side_run_next;
  logic [RUN_W:0] capture_need;
  mean_t peak_floor;

  assign window_next = window_count_q + 1'b1;
  always_comb begin
    for (int bit_index = 0; bit_index < WINDOW_W; bit_index++) begin
      window_length[bit_index] = bit_index == int'(window_i);
    end
  end

  assign window_end = step && (window_next >= window_length);
  assign net_size = net_next[NET_W-1] ? -net_next : net_next;
  assign gear_top = gear_q == last_gear_i;
  assign double_seen = double_count_next != '0;

  // Scale the double bound with the window
  assign double_bound = shift_bound_left(bound_t'(FD_DOUBLE_FRAC), window_i) >> 4;
  assign double_tolerated = bound_t'(double_count_next) <= double_bound;

  assign fast = gear_top ? !double_tolerated : double_seen;
  assign slow = (net_size <= net_t'(gear_turns_i)) && !double_seen;
  assign cursor_test = peak_test_t'(scaled_f3.mq) <<< 4;
  always_comb begin
    peak_test = '0;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      if (q_frac_i[bit_index]) begin
        peak_test = peak_test + (peak_test_t'(peak_q) <<< bit_index);
      end
    end
  end

  // A still window whose cursor sum is low sits at a side zero and counts toward a slew.
  assign cursor_ok = cursor_test >= peak_test;
  assign still = gear_top && (net_size < net_t'(4)) && double_tolerated;
  assign pass = still && cursor_ok;
  assign low = still && !cursor_ok;
  assign gear_down = fast && (gear_q != '0);
  assign gear_up = !gear_down && slow && (gear_q < last_gear_i);
  assign capture_run_next = (RUN_W + 1)'(capture_run_q) + 1'b1;
  assign side_run_next = (RUN_W + 1)'(side_run_q) + 1'b1;
  assign peak_floor = mean_t'(q_floor_i) <<< FD_FLOOR_SHIFT;
  assign capture_need = (capture_count_i == '0) ? (RUN_W + 1)'(1) : (RUN_W + 1)'(capture_count_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_p_q       <= '0;
      prev_q_q       <= '0;
      have_prev_q    <= 1'b0;
      sign_p_q       <= 1'b0;
      sign_q_q       <= 1'b0;
      peak_q         <= '0;
      products_f4    <= '0;
      net_q          <= '0;
      double_count_q <= '0;
      window_count_q <= '0;
      gear_q         <= '0;
      capture_run_q  <= '0;
      side_run_q     <= '0;
      capture_q      <= 1'b0;
      side_q         <= 1'b0;
    end else if (restart) begin
      prev_p_q       <= '0;
      prev_q_q       <= '0;
      have_prev_q    <= 1'b0;
      sign_p_q       <= 1'b0;
      sign_q_q       <= 1'b0;
      peak_q         <= peak_floor;
      products_f4    <= '0;
      net_q          <= '0;
      double_count_q <= '0;
      window_count_q <= '0;
      gear_q         <= '0;
      capture_run_q  <= '0;
      side_run_q     <= '0;
      capture_q      <= 1'b0;
      side_q         <= 1'b0;
    end else begin
      products_f4.valid <= 1'b0;
      capture_q <= 1'b0;
      side_q <= 1'b0;
      if (scaled_f3.valid) begin
        prev_p_q    <= scaled_f3.ps;
        prev_q_q    <= scaled_f3.qs;
        have_prev_q <= 1'b1;
        if (gear_q != '0 && scaled_f3.qa > peak_q) begin
          peak_q <= scaled_f3.qa;
        end
      end
      if (scaled_f3.valid && !have_prev_q) begin
        sign_p_q <= scaled_f3.ps < 0;
        sign_q_q <= scaled_f3.qs < 0;
      end
      if (step) begin
        products_f4 <= '{valid: 1'b1, a: product_a, b: product_b};
        sign_p_q <= sign_p_next;
        sign_q_q <= sign_q_next;
      end
      if (chain_break) begin
        have_prev_q <= 1'b0;
      end
      if (window_end) begin
        net_q <= '0;
        double_count_q <= '0;
        window_count_q <= '0;
        if (gear_down) begin
          gear_q <= gear_q - 1'b1;
        end else if (gear_up) begin
          gear_q <= gear_q + 1'b1;
        end
        // Count the capture run down on a window at the last gear that is not still, so that one
        // jittered window only delays the capture. A low window restarts it.
        if (pass) begin
          capture_run_q <= (capture_run_q == '1) ? capture_run_q : capture_run_q + 1'b1;
        end else if (gear_top && !low) begin
          capture_run_q <= (capture_run_q == '0) ? capture_run_q : capture_run_q - 1'b1;
        end else begin
          capture_run_q <= '0;
        end
        if (low) begin
          side_run_q <= (side_run_q == '1) ? side_run_q : side_run_q + 1'b1;
        end else begin
          side_run_q <= '0;
        end
        capture_q <= pass && (capture_run_next >= capture_need);
        side_q <= low && (side_run_next >= capture_need);
      end else if (step) begin
        net_q <= net_next;
        double_count_q <= double_count_next;
        window_count_q <= window_next;
      end
    end
  end

  // Form the drive, F5
  // -rsh(F, s) equals (b - a + 2**(s-1) - 1) >>> s for s > 0 and b - a for s = 0, so the
  // negation and the rounding share the one carry chain of the difference.
  drive_sum_t round_term;
  drive_sum_t negated;
  drive_sum_t shifted;
  logic signed [FREQ_W-1:0] drive;

  always_comb begin
    for (int bit_index = 0; bit_index < DRIVE_SUM_W; bit_index++) begin
      round_term[bit_index] = bit_index + 1 < int'(gain_i);
    end
  end

  assign negated = drive_sum_t'(products_f4.b) - drive_sum_t'(products_f4.a) + round_term;
  assign shifted = shift_drive_right(negated, gain_i);
  assign drive = (shifted > DRIVE_MAX) ? FREQ_W'(DRIVE_MAX) :
      (shifted < -DRIVE_MAX) ? FREQ_W'(-DRIVE_MAX) : FREQ_W'(shifted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drive_valid_o <= 1'b0;
      drive_o       <= '0;
    end else if (restart) begin
      drive_valid_o <= 1'b0;
      drive_o       <= '0;
    end else begin
      drive_valid_o <= products_f4.valid;
      drive_o       <= products_f4.valid ? drive : '0;
    end
  end

  assign capture_o = capture_q;
  assign side_o    = side_q;
  assign gear_o    = gear_q;
  assign running_o = in_run_f0;

endmodule
