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
    input  logic        [             2:0] acq_kp_shift_i,
    input  logic        [             2:0] kp_gain_i,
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
    input  logic                           sweep_up_i,
    output logic                           ok_o,
    output logic signed [        PH_W-1:0] inc_o,
    output logic signed [      FREQ_W-1:0] freq_o,
    output logic                           at_limit_o,
    output logic                           lock_ok_o,
    output logic        [LANE_COUNT_W-1:0] lock_err_count_o,
    output logic signed [      FREQ_W-1:0] lock_freq_o,
    output logic                           lock_turn_o,
    output logic                           lock_down_o,
    output logic signed [      PULL_W-1:0] lock_pull_o,
    output logic signed [      CLIP_W-1:0] lock_clip_o
);

  localparam int FILTER_W = CLIP_W;

  // Check that the integrator sum holds freq plus the largest terms
  if (CLIP_W < ((FREQ_W > PD_W) ? FREQ_W : PD_W) + 2) begin : g_width_check
    $error("CLIP_W must exceed the wider of FREQ_W and PD_W by 2");
  end
  localparam int INC_W = PH_FRAC + $clog2(PI_STEP_MAX + 1) + 1;
  localparam int NEED_W = 16;
  localparam int PROP_W = PD_W + 8;
  localparam int SHIFT_W = 5;
  localparam int ROUND_W = ((PROP_W > 2 ** SHIFT_W) ? PROP_W : 2 ** SHIFT_W) + 1;
  localparam int INDEX_W = $clog2(ROUND_W);

  typedef logic signed [FILTER_W-1:0] filter_t;
  typedef logic signed [INC_W-1:0] inc_t;
  typedef logic signed [PULL_W-1:0] pull_t;
  typedef logic signed [PROP_W-1:0] prop_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  localparam prop_t INC_MAX = prop_t'(PI_STEP_MAX * (2 ** PH_FRAC));

  // Shift right with rounding, rsh(v, s) = (v + 2**(s-1)) >>> s
  // The bit below the kept part is returned apart, so that a caller can add it as a carry.
  // The value is widened past the largest shift, so that every shift reads a defined bit.
  function automatic round_t floor_shift(input prop_t value, input shift_t shift);
    return round_t'(value) >>> shift;
  endfunction

  function automatic logic round_bit(input prop_t value, input shift_t shift);
    round_t wide;
    wide = round_t'(value);
    return (shift != '0) && wide[INDEX_W'(shift)-INDEX_W'(1)];
  endfunction

  logic signed [FREQ_W-1:0] freq_q;
  logic dir_q;
  logic enable_q;
  prop_t prop_q;
  logic signed [FREQ_W-1:0] freq_inc_q;

  // Qualify the word
  // The acquisition form counts only outer transitions, and a closed eye gives few of them.
  // Both minimum tests run in parallel, so that the form flag only selects.
  logic [3:0] acq_floor;
  logic count_ok;

  assign acq_floor = (tr_min_i[7:4] == '0) ? 4'd1 : tr_min_i[7:4];
  assign count_ok = tracking_i ? (int'(tr_count_i) >= int'(tr_min_i)) :
      (int'(tr_count_i) >= int'(acq_floor));
  assign ok_o = valid_i && enable_i && count_ok;

  // Preset the integrator in the first enabled cycle
  // The sweep starts at the bottom of its range and moves up. The negated limits are formed
  // beside the compare that picks the smaller one, so that the negation does not lengthen the
  // path into freq_base.
  logic first;
  logic sweep_below;
  filter_t freq_limit;
  filter_t sweep_limit;
  filter_t sweep_bottom;
  filter_t freq_base;
  logic dir_base;

  assign freq_limit = filter_t'(freq_limit_i);
  assign sweep_limit = filter_t'(sweep_limit_i);
  assign first = enable_i && !enable_q;
  assign sweep_below = sweep_limit_i < freq_limit_i;
  assign sweep_bottom = sweep_below ? -sweep_limit : -freq_limit;
  assign freq_base = (first && acq_enable_i) ? sweep_bottom : filter_t'(freq_q);
  assign dir_base = !first && dir_q;

  // Form the proportional term
  prop_t  pd_wide;
  prop_t  track_gained;
  prop_t  track_shifted;
  logic   track_round;
  prop_t  acq_gained;
  shift_t acq_shift;
  prop_t  acq_shifted;
  logic   acq_round;
  prop_t  prop_term;

  assign pd_wide = prop_t'(pd_sum_i);
  assign track_gained = pd_wide <<< kp_gain_i;
  assign track_shifted = prop_t'(floor_shift(track_gained, kp_shift_i));
  assign track_round = round_bit(track_gained, kp_shift_i);
  assign acq_gained = pd_wide <<< acq_kp_gain_i;
  assign acq_shift = shift_t'(acq_kp_shift_i);
  assign acq_shifted = prop_t'(floor_shift(acq_gained, acq_shift));
  assign acq_round = round_bit(acq_gained, acq_shift);
  assign prop_term = !ok_o ? '0 :
      tracking_i ? track_shifted + prop_t'(track_round) : acq_shifted + prop_t'(acq_round);

  // Form the integral and sweep terms
  // The integral term enters the sums below as its floor and a carry. The sums are formed both
  // for a word that the loop takes and for a held word, and ok selects late, because ok follows
  // the count compare.
  shift_t int_shift;
  filter_t int_floor;
  logic int_round;
  pull_t int_term;
  logic sweep_on;
  logic sweep_down;
  filter_t sweep_bits;
  filter_t sweep_carry;
  filter_t sweep_term;

  assign int_shift = tracking_i ? ki_shift_i : acq_ki_shift_i;
  assign int_floor = filter_t'(floor_shift(pd_wide, int_shift));
  assign int_round = round_bit(pd_wide, int_shift);
  assign int_term = ok_o ? pull_t'(int_floor) + pull_t'(int_round) : '0;
  assign sweep_on = acq_enable_i && !captured_i && (sweep_step_i != '0);
  assign sweep_down = sweep_on && dir_base;
  assign sweep_bits = filter_t'(sweep_step_i) ^ {FILTER_W{sweep_down}};
  assign sweep_carry = filter_t'(sweep_down);
  assign sweep_term = sweep_on ? sweep_bits : '0;

  // Update the frequency integrator
  // Each bound is tested on its own sum of the integrator terms, so that every compare is a
  // sign bit in parallel with the new value and the recursion holds one carry chain. A downward
  // sweep enters as the inverted step and a carry, so no negation precedes the sums. The turn
  // at top = min(sweep_limit, freq_limit) is the OR of the tests against both limits.
  // The limit tests cover the top bits of the free sums.
  filter_t taken_sum;
  filter_t taken_limit_high_sum;
  filter_t taken_limit_low_sum;
  filter_t taken_sweep_high_sum;
  filter_t taken_sweep_low_sum;
  filter_t held_limit_high_sum;
  filter_t held_limit_low_sum;
  filter_t held_sweep_high_sum;
  filter_t held_sweep_low_sum;
  filter_t taken_clip_low_sum;
  filter_t held_clip_low_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  filter_t freq_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic limit_high;
  logic limit_low;
  logic sweep_high;
  logic sweep_low;
  logic signed [FREQ_W-1:0] freq_next;

  assign taken_sum = freq_base + int_floor + filter_t'(int_round) + sweep_term + sweep_carry;
  assign taken_limit_high_sum = freq_base + int_floor + filter_t'(int_round) + sweep_term
      + sweep_carry - freq_limit;
  assign taken_limit_low_sum = freq_base + int_floor + filter_t'(int_round) + sweep_term
      + sweep_carry + freq_limit - filter_t'(1);
  assign taken_sweep_high_sum = freq_base + int_floor + filter_t'(int_round) + sweep_term
      + sweep_carry - sweep_limit;
  assign taken_sweep_low_sum = freq_base + int_floor + filter_t'(int_round) + sweep_term
      + sweep_carry + sweep_limit - filter_t'(1);
  assign held_limit_high_sum = freq_base - freq_limit;
  assign held_limit_low_sum = freq_base + freq_limit - filter_t'(1);
  assign held_sweep_high_sum = freq_base - sweep_limit;
  assign held_sweep_low_sum = freq_base + sweep_limit - filter_t'(1);
  assign taken_clip_low_sum = freq_base + int_floor + filter_t'(int_round) + sweep_term
      + sweep_carry + freq_limit;
  assign held_clip_low_sum = freq_base + freq_limit;

  assign freq_sum = ok_o ? taken_sum : freq_base;
  assign limit_high = !(ok_o ? taken_limit_high_sum[FILTER_W-1] : held_limit_high_sum[FILTER_W-1]);
  assign limit_low = ok_o ? taken_limit_low_sum[FILTER_W-1] : held_limit_low_sum[FILTER_W-1];
  assign sweep_high = !(ok_o ? taken_sweep_high_sum[FILTER_W-1] : held_sweep_high_sum[FILTER_W-1]);
  assign sweep_low = ok_o ? taken_sweep_low_sum[FILTER_W-1] : held_sweep_low_sum[FILTER_W-1];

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

  // Register the limit flag for the status logic
  // The flag leaves the loop from a flop, because the path from the shift fields through the
  // integrator sums to the status logic does not fit the port budget of the unit. The flag
  // stays quiet during the data-path reset.
  logic at_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_limit_q <= 1'b0;
    end else begin
      at_limit_q <= released_i && enable_i && (limit_high || limit_low);
    end
  end

  assign at_limit_o = at_limit_q;

  // Measure the movement past the clamp
  // clip = f1 - freq is taken from sums beside the integrator, so it adds no stage to the
  // recursion. Above the limit it is the high limit sum itself. Below it a sum of its own
  // replaces the low limit sum, which is one less.
  filter_t clip;

  always_comb begin
    if (!enable_i) begin
      clip = '0;
    end else if (limit_high) begin
      clip = ok_o ? taken_limit_high_sum : held_limit_high_sum;
    end else if (limit_low) begin
      clip = ok_o ? taken_clip_low_sum : held_clip_low_sum;
    end else begin
      clip = '0;
    end
  end

  // Turn the sweep
  logic turn_high;
  logic turn_low;
  logic dir_next;

  assign turn_high = sweep_on && (limit_high || sweep_high);
  assign turn_low  = sweep_on && (limit_low || sweep_low);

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
  assign pull_bits = int_term ^ {PULL_W{!dir_base}};
  assign pull_carry = dir_base ? pull_t'(1) : pull_t'(2);
  assign pull = (ok_o && sweep_on) ? pull_bits + ~need + pull_carry : '0;

  // Register the loop state
  // The increment is clamped in the next cycle from the registered terms, so that the gain
  // shifts behind the configuration inputs and the clamp do not share a cycle. A loss of lock
  // in the lock detector writes the direction upward over this cycle's update, and the lock
  // terms keep the update itself, so that no turn is counted for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q     <= '0;
      dir_q      <= 1'b0;
      enable_q   <= 1'b0;
      prop_q     <= '0;
      freq_inc_q <= '0;
    end else begin
      freq_q     <= freq_next;
      dir_q      <= dir_next && !sweep_up_i;
      enable_q   <= enable_i;
      prop_q     <= prop_term;
      freq_inc_q <= enable_i ? FREQ_W'(freq_base) : '0;
    end
  end

  // Clamp the phase increment
  // The sum is wide enough for pd << 7, so it never wraps ahead of the clamp.
  prop_t inc_sum;
  inc_t  inc;

  assign inc_sum = prop_t'(freq_inc_q) + prop_q;

  always_comb begin
    if (inc_sum > INC_MAX) begin
      inc = inc_t'(INC_MAX);
    end else if (inc_sum < -INC_MAX) begin
      inc = inc_t'(-INC_MAX);
    end else begin
      inc = inc_t'(inc_sum);
    end
  end

  // Register the terms of the lock detector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_ok_o        <= 1'b0;
      lock_err_count_o <= '0;
      lock_freq_o      <= '0;
      lock_turn_o      <= 1'b0;
      lock_down_o      <= 1'b0;
      lock_pull_o      <= '0;
      lock_clip_o      <= '0;
    end else begin
      lock_ok_o        <= ok_o;
      lock_err_count_o <= err_count_i;
      lock_freq_o      <= freq_next;
      lock_turn_o      <= enable_i && (dir_next != dir_base);
      lock_down_o      <= dir_next;
      lock_pull_o      <= pull;
      lock_clip_o      <= clip;
    end
  end

  assign freq_o = freq_q;
  assign inc_o  = PH_W'(inc);

endmodule
