// CDR loop filter

module jw_cdr_loop
  import jw_rxdsp_pkg::*;
#(
    parameter int LANE_COUNT_W = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           released_i,
    input  logic                           enable_i,
    input  logic                           acq_enable_i,
    input  logic        [             4:0] kp_shift_i,
    input  logic        [             4:0] ki_shift_i,
    input  logic        [             4:0] acq_ki_shift_i,
    input  logic        [             2:0] acq_kp_gain_i,
    input  logic        [             7:0] tr_min_i,
    input  logic        [      FREQ_W-2:0] freq_limit_i,
    input  logic        [            15:0] sweep_step_i,
    input  logic        [      FREQ_W-2:0] sweep_limit_i,
    input  logic        [             3:0] capture_frac_i,
    input  logic                           valid_i,
    input  logic signed [        PD_W-1:0] pd_sum_i,
    input  logic        [LANE_COUNT_W-1:0] tr_count_i,
    input  logic        [LANE_COUNT_W-1:0] err_count_i,
    input  logic                           tracking_i,
    input  logic                           captured_i,
    output logic                           ok_o,
    output logic signed [        PH_W-1:0] inc_o,
    output logic signed [      FREQ_W-1:0] freq_o,
    output logic                           at_limit_o,
    output logic                           lock_ok_o,
    output logic        [LANE_COUNT_W-1:0] lock_err_count_o,
    output logic signed [      FREQ_W-1:0] lock_freq_o,
    output logic                           lock_turn_o,
    output logic signed [      PULL_W-1:0] lock_pull_o
);

  localparam int FILTER_W = PD_W + 1;
  localparam int INC_W = PH_FRAC + $clog2(PI_STEP_MAX + 1) + 1;
  localparam int NEED_W = 16;
  localparam int PROP_W = PD_W + 8;

  typedef logic signed [FILTER_W-1:0] filter_t;
  typedef logic signed [INC_W-1:0] inc_t;
  typedef logic signed [PULL_W-1:0] pull_t;
  typedef logic signed [PROP_W-1:0] prop_t;

  localparam prop_t INC_MAX = prop_t'(PI_STEP_MAX * (2 ** PH_FRAC));

  logic signed [FREQ_W-1:0] freq_q;
  logic dir_q;
  logic enable_q;
  inc_t inc_q;

  // Qualify the word
  // The acquisition form counts only outer transitions, and a closed eye gives few of them.
  logic [7:0] tr_floor;
  logic [3:0] acq_floor;

  assign acq_floor = (tr_min_i[7:4] == '0) ? 4'd1 : tr_min_i[7:4];
  assign tr_floor = tracking_i ? tr_min_i : 8'(acq_floor);
  assign ok_o = valid_i && enable_i && (int'(tr_count_i) >= int'(tr_floor));

  // Preset the integrator in the first enabled cycle
  logic first;
  logic sweep_below;
  filter_t freq_limit;
  filter_t sweep_limit;
  filter_t sweep_top;
  filter_t freq_base;
  logic dir_base;

  assign freq_limit = filter_t'(freq_limit_i);
  assign sweep_limit = filter_t'(sweep_limit_i);
  assign first = enable_i && !enable_q;
  assign sweep_below = sweep_limit_i < freq_limit_i;
  assign sweep_top = sweep_below ? sweep_limit : freq_limit;
  assign freq_base = (first && acq_enable_i) ? sweep_top : filter_t'(freq_q);
  assign dir_base = first ? acq_enable_i : dir_q;

  // Form the loop terms
  // Shift before gating with ok, so that the shifters run in parallel with the ok compare.
  logic signed [PD_W-1:0] pd_prop;
  prop_t pd_acq_prop;
  logic signed [PD_W-1:0] pd_int;
  logic sweep_on;
  logic sweep_down;
  filter_t sweep_bits;
  filter_t sweep_carry;
  prop_t prop_term;
  filter_t int_term;
  filter_t sweep_term;

  assign pd_prop = pd_sum_i >>> kp_shift_i;
  assign pd_acq_prop = prop_t'(pd_sum_i) <<< acq_kp_gain_i;
  assign pd_int = pd_sum_i >>> (tracking_i ? ki_shift_i : acq_ki_shift_i);
  assign sweep_on = acq_enable_i && !captured_i && (sweep_step_i != '0);
  assign sweep_down = ok_o && sweep_on && dir_base;
  assign sweep_bits = filter_t'(sweep_step_i) ^ {FILTER_W{sweep_down}};
  assign sweep_carry = filter_t'(sweep_down);
  assign prop_term = !ok_o ? '0 : tracking_i ? prop_t'(pd_prop) : pd_acq_prop;
  assign int_term = ok_o ? filter_t'(pd_int) : '0;
  assign sweep_term = (ok_o && sweep_on) ? sweep_bits : '0;

  // Clamp the phase increment
  // The sum is wide enough for pd << 7, so it never wraps ahead of the clamp.
  prop_t inc_sum;
  inc_t inc_next;

  assign inc_sum = prop_t'(freq_base) + prop_term;

  always_comb begin
    if (!enable_i) begin
      inc_next = '0;
    end else if (inc_sum > INC_MAX) begin
      inc_next = inc_t'(INC_MAX);
    end else if (inc_sum < -INC_MAX) begin
      inc_next = inc_t'(-INC_MAX);
    end else begin
      inc_next = inc_t'(inc_sum);
    end
  end

  // Update the frequency integrator
  // Each bound is tested on its own sum of the integrator terms, so that every compare is a
  // sign bit in parallel with the new value and the recursion holds one carry chain. A downward
  // sweep enters as the inverted step and a carry, so no negation precedes the sums. The turn
  // at top = min(sweep_limit, freq_limit) is the OR of the tests against both limits.
  // The limit tests cover the top bits of the free sum.
  /* verilator lint_off UNUSEDSIGNAL */
  filter_t freq_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  filter_t limit_high_sum;
  filter_t limit_low_sum;
  filter_t sweep_high_sum;
  filter_t sweep_low_sum;
  logic limit_high;
  logic limit_low;
  logic signed [FREQ_W-1:0] freq_next;

  assign freq_sum = freq_base + int_term + sweep_term + sweep_carry;
  assign limit_high_sum = freq_base + int_term + sweep_term + sweep_carry - freq_limit;
  assign limit_low_sum = freq_base + int_term + sweep_term + sweep_carry + freq_limit
      - filter_t'(1);
  assign sweep_high_sum = freq_base + int_term + sweep_term + sweep_carry - sweep_limit;
  assign sweep_low_sum = freq_base + int_term + sweep_term + sweep_carry + sweep_limit
      - filter_t'(1);
  assign limit_high = !limit_high_sum[FILTER_W-1];
  assign limit_low = limit_low_sum[FILTER_W-1];

  always_comb begin
    if (!enable_i) begin
      freq_next = '0;
    end else if (limit_high) begin
      freq_next = FREQ_W'(freq_limit);
    end else if (limit_low) begin
      freq_next = FREQ_W'(-freq_limit);
    end else begin
      freq_next = FREQ_W'(freq_sum);
    end
  end

  // Keep the sticky limit status quiet during the data-path reset
  assign at_limit_o = released_i && enable_i && (limit_high || limit_low);

  // Turn the sweep
  logic turn_high;
  logic turn_low;
  logic dir_next;

  assign turn_high = sweep_on && (limit_high || !sweep_high_sum[FILTER_W-1]);
  assign turn_low = sweep_on && (limit_low || sweep_low_sum[FILTER_W-1]);

  always_comb begin
    dir_next = dir_base;
    if (turn_high) begin
      dir_next = 1'b1;
    end
    if (turn_low) begin
      dir_next = 1'b0;
    end
    if (!enable_i) begin
      dir_next = 1'b0;
    end
  end

  // Measure the pull of the integral term against the sweep
  // need = (sweep_step * capture_frac) >> 4 depends on the configuration alone.
  logic [NEED_W-1:0] need_whole;
  // The four fraction bits of the product are dropped by the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] need_fraction;
  /* verilator lint_on UNUSEDSIGNAL */
  pull_t need;
  pull_t pull_bits;
  pull_t pull_carry;
  pull_t pull;

  assign {need_whole, need_fraction} = (NEED_W + 4)'(sweep_step_i) * (NEED_W + 4)'(capture_frac_i);
  assign need = pull_t'(need_whole);
  // Form (dir ? iterm : -iterm) - need as one sum of inverted terms and a carry of 1 or 2.
  assign pull_bits = pull_t'(int_term) ^ {PULL_W{!dir_base}};
  assign pull_carry = dir_base ? pull_t'(1) : pull_t'(2);
  assign pull = (ok_o && sweep_on) ? pull_bits + ~need + pull_carry : '0;

  // Register the loop state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q   <= '0;
      dir_q    <= 1'b0;
      enable_q <= 1'b0;
      inc_q    <= '0;
    end else begin
      freq_q   <= freq_next;
      dir_q    <= dir_next;
      enable_q <= enable_i;
      inc_q    <= inc_next;
    end
  end

  // Register the terms of the lock detector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_ok_o        <= 1'b0;
      lock_err_count_o <= '0;
      lock_freq_o      <= '0;
      lock_turn_o      <= 1'b0;
      lock_pull_o      <= '0;
    end else begin
      lock_ok_o        <= ok_o;
      lock_err_count_o <= err_count_i;
      lock_freq_o      <= freq_next;
      lock_turn_o      <= enable_i && (dir_next != dir_base);
      lock_pull_o      <= pull;
    end
  end

  assign freq_o = freq_q;
  assign inc_o = PH_W'(inc_q);

endmodule
