// CDR loop filter

module jw_cdr_loop
  import jw_rxdsp_pkg::*;
#(
    parameter int LANE_COUNT_W = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable_i,
    input  logic                           acq_enable_i,
    input  logic        [             4:0] kp_shift_i,
    input  logic        [             4:0] ki_shift_i,
    input  logic        [             7:0] tr_min_i,
    input  logic        [      FREQ_W-2:0] freq_limit_i,
    input  logic        [            15:0] sweep_step_i,
    input  logic        [      FREQ_W-2:0] sweep_limit_i,
    input  logic                           valid_i,
    input  logic signed [        PD_W-1:0] pd_sum_i,
    input  logic        [LANE_COUNT_W-1:0] tr_count_i,
    input  logic                           captured_i,
    input  logic signed [      FREQ_W-1:0] freq_start_i,
    input  logic        [            23:0] freq_thr_i,
    output logic                           ok_o,
    output logic signed [        PH_W-1:0] inc_o,
    output logic signed [      FREQ_W-1:0] freq_o,
    output logic signed [      FREQ_W-1:0] freq_next_o,
    output logic                           freq_steady_o,
    output logic                           at_limit_o,
    output logic                           sweep_on_o,
    output logic                           sweep_down_o
);

  localparam int FILTER_W = PD_W + 1;
  localparam int INC_W = PH_FRAC + $clog2(PI_STEP_MAX + 1) + 1;

  typedef logic signed [FILTER_W-1:0] filter_t;
  typedef logic signed [INC_W-1:0] inc_t;
  typedef logic signed [FILTER_W:0] move_t;

  localparam filter_t INC_MAX = filter_t'(PI_STEP_MAX * (2 ** PH_FRAC));

  logic signed [FREQ_W-1:0] freq_q;
  logic dir_q;
  inc_t inc_q;

  // Qualify the word
  assign ok_o = valid_i && enable_i && (int'(tr_count_i) >= int'(tr_min_i));

  // Form the loop terms
  // Shift before gating with ok, so that the shifters run in parallel with the ok compare.
  logic signed [PD_W-1:0] pd_prop;
  logic signed [PD_W-1:0] pd_int;
  logic sweep_on;
  filter_t sweep;
  filter_t prop_term;
  filter_t int_term;
  filter_t sweep_term;

  assign pd_prop = pd_sum_i >>> kp_shift_i;
  assign pd_int = pd_sum_i >>> ki_shift_i;
  assign sweep_on = acq_enable_i && !captured_i && (sweep_step_i != '0);
  assign sweep = !sweep_on ? '0 : dir_q ? -filter_t'(sweep_step_i) : filter_t'(sweep_step_i);
  assign prop_term = ok_o ? filter_t'(pd_prop) : '0;
  assign int_term = ok_o ? filter_t'(pd_int) : '0;
  assign sweep_term = ok_o ? sweep : '0;

  // Clamp the phase increment
  filter_t inc_sum;
  inc_t inc_next;

  assign inc_sum = filter_t'(freq_q) + prop_term;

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
  // sign bit in parallel with the new value and the recursion holds one carry chain.
  filter_t freq_limit;
  filter_t sweep_limit;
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

  assign freq_limit = filter_t'(freq_limit_i);
  assign sweep_limit = filter_t'(sweep_limit_i);
  assign freq_sum = filter_t'(freq_q) + int_term + sweep_term;
  assign limit_high_sum = filter_t'(freq_q) + int_term + sweep_term - freq_limit;
  assign limit_low_sum = filter_t'(freq_q) + int_term + sweep_term + freq_limit - filter_t'(1);
  assign sweep_high_sum = filter_t'(freq_q) + int_term + sweep_term - sweep_limit;
  assign sweep_low_sum = filter_t'(freq_q) + int_term + sweep_term + sweep_limit - filter_t'(1);
  assign limit_high = !limit_high_sum[FILTER_W-1];
  assign limit_low = limit_low_sum[FILTER_W-1];

  always_comb begin
    if (!enable_i) begin
      freq_next_o = '0;
    end else if (limit_high) begin
      freq_next_o = FREQ_W'(freq_limit);
    end else if (limit_low) begin
      freq_next_o = FREQ_W'(-freq_limit);
    end else begin
      freq_next_o = FREQ_W'(freq_sum);
    end
  end

  assign at_limit_o = enable_i && (limit_high || limit_low);

  // Test the frequency movement
  // Test the three possible new values against the window start in parallel and pick one.
  // The sweep is left out, because it runs only while not captured, when no window is good.
  move_t move_thr;
  move_t move_start;
  move_t move_limit;
  move_t free_high_sum;
  move_t free_low_sum;
  move_t top_high_sum;
  move_t top_low_sum;
  move_t bottom_high_sum;
  move_t bottom_low_sum;
  logic  free_steady;
  logic  top_steady;
  logic  bottom_steady;

  assign move_thr = move_t'(freq_thr_i);
  assign move_start = move_t'(freq_start_i);
  assign move_limit = move_t'(freq_limit_i);
  assign free_high_sum = move_t'(freq_q) + move_t'(int_term) - move_start - move_thr - move_t'(1);
  assign free_low_sum = move_t'(freq_q) + move_t'(int_term) - move_start + move_thr;
  assign top_high_sum = move_limit - move_start - move_thr - move_t'(1);
  assign top_low_sum = move_limit - move_start + move_thr;
  assign bottom_high_sum = -move_limit - move_start - move_thr - move_t'(1);
  assign bottom_low_sum = -move_limit - move_start + move_thr;
  assign free_steady = free_high_sum[FILTER_W] && !free_low_sum[FILTER_W];
  assign top_steady = top_high_sum[FILTER_W] && !top_low_sum[FILTER_W];
  assign bottom_steady = bottom_high_sum[FILTER_W] && !bottom_low_sum[FILTER_W];
  assign freq_steady_o = limit_high ? top_steady : limit_low ? bottom_steady : free_steady;

  // Turn the sweep
  logic dir_next;

  always_comb begin
    dir_next = dir_q;
    if (sweep_on && !sweep_high_sum[FILTER_W-1]) begin
      dir_next = 1'b1;
    end
    if (sweep_on && sweep_low_sum[FILTER_W-1]) begin
      dir_next = 1'b0;
    end
    if (!enable_i) begin
      dir_next = 1'b0;
    end
  end

  // Register the loop state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= '0;
      dir_q  <= 1'b0;
      inc_q  <= '0;
    end else begin
      freq_q <= freq_next_o;
      dir_q  <= dir_next;
      inc_q  <= inc_next;
    end
  end

  assign freq_o = freq_q;
  assign sweep_on_o = sweep_on;
  assign sweep_down_o = dir_q;
  assign inc_o = PH_W'(inc_q);

endmodule
