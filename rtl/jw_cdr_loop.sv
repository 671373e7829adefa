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
    input  logic                           valid_i,
    input  logic signed [        PD_W-1:0] pd_sum_i,
    input  logic        [LANE_COUNT_W-1:0] tr_count_i,
    input  logic        [LANE_COUNT_W-1:0] err_count_i,
    input  logic                           tracking_i,
    input  logic                           captured_i,
    input  logic                           slew_stepping_i,
    input  logic                           slew_holding_i,
    input  logic                           drive_valid_i,
    input  logic signed [      FREQ_W-1:0] drive_i,
    output logic                           ok_o,
    output logic signed [        PH_W-1:0] inc_o,
    output logic signed [      FREQ_W-1:0] freq_o,
    output logic                           at_limit_o,
    output logic                           lock_ok_o,
    output logic        [LANE_COUNT_W-1:0] lock_err_count_o,
    output logic signed [      FREQ_W-1:0] lock_freq_o,
    output logic signed [      CLIP_W-1:0] lock_clip_o
);

  localparam int FILTER_W = CLIP_W;

  // Check that the integrator sum holds freq plus the largest terms
  if (CLIP_W < ((FREQ_W > PD_W) ? FREQ_W : PD_W) + 2) begin : g_width_check
    $error("CLIP_W must exceed the wider of FREQ_W and PD_W by 2");
  end
  localparam int INC_W = PH_FRAC + $clog2(PI_STEP_MAX + 1) + 1;
  localparam int PROP_W = PD_W + 8;
  localparam int SHIFT_W = 5;
  localparam int ROUND_W = ((PROP_W > 2 ** SHIFT_W) ? PROP_W : 2 ** SHIFT_W) + 1;
  localparam int INDEX_W = $clog2(ROUND_W);

  typedef logic signed [FILTER_W-1:0] filter_t;
  typedef logic signed [INC_W-1:0] inc_t;
  typedef logic signed [PROP_W-1:0] prop_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  localparam prop_t INC_MAX = prop_t'(PI_STEP_MAX * (2 ** PH_FRAC));
  localparam prop_t SLEW = prop_t'(CDR_SLEW_STEP * (2 ** PH_FRAC));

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

  // Start from 0
  // Every disabled cycle and the reset write 0 to freq, so the first enabled cycle needs no
  // preset.
  filter_t freq_limit;
  filter_t freq_base;

  assign freq_limit = filter_t'(freq_limit_i);
  assign freq_base  = filter_t'(freq_q);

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

  // Slew against the learned frequency in place of the proportional term
  // The proportional term stays 0 through the wait after the steps, so that the phase moves at
  // freq alone while the words of the slew leave the detector.
  prop_t slew_term;

  assign slew_term = freq_q[FREQ_W-1] ? SLEW : -SLEW;
  assign prop_term = (enable_i && slew_stepping_i) ? slew_term : (!ok_o || slew_holding_i) ? '0 :
      tracking_i ? track_shifted + prop_t'(track_round) : acq_shifted + prop_t'(acq_round);

  // Form the integral and drive terms
  // The integral term of P is off in frequency acquisition and during a slew, where the drive of
  // the frequency detector steers the integrator. The integral term enters the sums below as
  // its floor and a carry. The sums are formed both for a word that the integrator takes and
  // for one that it does not, and ok selects late, because ok follows the count compare.
  shift_t int_shift;
  filter_t int_floor;
  logic int_round;
  logic int_allowed;
  logic int_on;
  filter_t drive_term;

  assign int_shift = tracking_i ? ki_shift_i : acq_ki_shift_i;
  assign int_floor = filter_t'(floor_shift(pd_wide, int_shift));
  assign int_round = round_bit(pd_wide, int_shift);
  assign int_allowed = !slew_holding_i && (captured_i || !acq_enable_i);
  assign int_on = ok_o && int_allowed;
  assign drive_term = drive_valid_i ? filter_t'(drive_i) : '0;

  // Update the frequency integrator
  // Each bound is tested on its own sum of the integrator terms, so that every compare is a
  // sign bit in parallel with the new value and the recursion holds one carry chain.
  filter_t taken_sum;
  filter_t taken_high_sum;
  filter_t taken_low_sum;
  filter_t taken_clip_low_sum;
  filter_t held_sum;
  filter_t held_high_sum;
  filter_t held_low_sum;
  filter_t held_clip_low_sum;
  // The limit tests cover the top bits of the free sums.
  /* verilator lint_off UNUSEDSIGNAL */
  filter_t freq_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic limit_high;
  logic limit_low;
  logic signed [FREQ_W-1:0] freq_next;

  assign taken_sum = freq_base + int_floor + filter_t'(int_round) + drive_term;
  assign taken_high_sum = freq_base + int_floor + filter_t'(int_round) + drive_term - freq_limit;
  assign taken_low_sum = freq_base + int_floor + filter_t'(int_round) + drive_term + freq_limit
      - filter_t'(1);
  assign taken_clip_low_sum = freq_base + int_floor + filter_t'(int_round) + drive_term
      + freq_limit;
  assign held_sum = freq_base + drive_term;
  assign held_high_sum = freq_base + drive_term - freq_limit;
  assign held_low_sum = freq_base + drive_term + freq_limit - filter_t'(1);
  assign held_clip_low_sum = freq_base + drive_term + freq_limit;

  assign freq_sum = int_on ? taken_sum : held_sum;
  assign limit_high = !(int_on ? taken_high_sum[FILTER_W-1] : held_high_sum[FILTER_W-1]);
  assign limit_low = int_on ? taken_low_sum[FILTER_W-1] : held_low_sum[FILTER_W-1];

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
      clip = int_on ? taken_high_sum : held_high_sum;
    end else if (limit_low) begin
      clip = int_on ? taken_clip_low_sum : held_clip_low_sum;
    end else begin
      clip = '0;
    end
  end

  // Register the loop state
  // The increment is clamped in the next cycle from the registered terms, so that the gain
  // shifts behind the configuration inputs and the clamp do not share a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q     <= '0;
      prop_q     <= '0;
      freq_inc_q <= '0;
    end else begin
      freq_q     <= freq_next;
      prop_q     <= prop_term;
      freq_inc_q <= enable_i ? freq_q : '0;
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
      lock_clip_o      <= '0;
    end else begin
      lock_ok_o        <= ok_o;
      lock_err_count_o <= err_count_i;
      lock_freq_o      <= freq_next;
      lock_clip_o      <= clip;
    end
  end

  assign freq_o = freq_q;
  assign inc_o  = PH_W'(inc);

endmodule
