// FFE multiplier types

package jw_ffe_pkg;

  import jw_rxdsp_pkg::*;

  // Radix-4 Booth digits of a tap or a tap sum
  localparam int BOOTH_DIGITS = (TAP_W + 2) / 2;

  // Sub-filters of the two-parallel fast FIR
  localparam int N_HALF = N_TAPS / 2;
  localparam int PAIR_W = X_W + 1;
  localparam int PAIR_TAP_W = TAP_W + 1;
  localparam int ROW_W = X_W + 2;
  localparam int PAIR_ROW_W = PAIR_W + 2;

  // One-hot Booth digit, all clear for zero
  typedef struct packed {
    logic plus_one;
    logic plus_two;
    logic minus_one;
    logic minus_two;
  } jw_booth_t;

  typedef jw_booth_t [BOOTH_DIGITS-1:0] jw_tap_digits_t;

  typedef logic signed [PAIR_TAP_W-1:0] jw_pair_tap_t;
  typedef logic signed [PAIR_W-1:0] jw_pair_t;
  typedef logic signed [ROW_W-1:0] jw_row_t;
  typedef logic signed [PAIR_ROW_W-1:0] jw_pair_row_t;

  // Signed multiples of one sample and of one pair sum
  typedef struct packed {
    jw_row_t plus_one;
    jw_row_t plus_two;
    jw_row_t minus_one;
    jw_row_t minus_two;
  } jw_multiples_t;

  typedef struct packed {
    jw_pair_row_t plus_one;
    jw_pair_row_t plus_two;
    jw_pair_row_t minus_one;
    jw_pair_row_t minus_two;
  } jw_pair_multiples_t;

  // Recode a tap sum into radix-4 Booth digits
  // Taps are sign-extended to the width of a tap sum, so one recoder serves both.
  function automatic jw_tap_digits_t jw_booth_recode(input jw_pair_tap_t tap);
    jw_tap_digits_t digits;
    logic [PAIR_TAP_W+1:0] bits;
    bits = {tap[PAIR_TAP_W-1], tap, 1'b0};
    for (int j = 0; j < BOOTH_DIGITS; j++) begin
      digits[j] = '0;
      case (bits[2*j+:3])
        3'b001, 3'b010: digits[j].plus_one = 1'b1;
        3'b011: digits[j].plus_two = 1'b1;
        3'b100: digits[j].minus_two = 1'b1;
        3'b101, 3'b110: digits[j].minus_one = 1'b1;
        default: digits[j] = '0;
      endcase
    end
    return digits;
  endfunction

  // Form the nonzero digit multiples of a sample
  function automatic jw_multiples_t jw_sample_multiples(input jw_x_t x);
    jw_multiples_t multiples;
    jw_row_t wide;
    wide = jw_row_t'(x);
    multiples.plus_one = wide;
    multiples.plus_two = wide <<< 1;
    multiples.minus_one = -wide;
    multiples.minus_two = -(wide <<< 1);
    return multiples;
  endfunction

  // Form the nonzero digit multiples of a pair sum
  function automatic jw_pair_multiples_t jw_pair_multiples(input jw_pair_t sum);
    jw_pair_multiples_t multiples;
    jw_pair_row_t wide;
    wide = jw_pair_row_t'(sum);
    multiples.plus_one = wide;
    multiples.plus_two = wide <<< 1;
    multiples.minus_one = -wide;
    multiples.minus_two = -(wide <<< 1);
    return multiples;
  endfunction

endpackage
