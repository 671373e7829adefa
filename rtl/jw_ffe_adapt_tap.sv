// FFE adaptation tap update

module jw_ffe_adapt_tap
  import jw_rxdsp_pkg::*;
#(
    parameter jw_tap_t RESET_TAP = '0,
    localparam int DELTA_W = ADAPT_ACC_W + 1,
    localparam int LEAK_AMOUNT_W = $clog2(ADAPT_ACC_W)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            mark_i,
    input  logic                            done_i,
    input  jw_tap_t                         stage_i,
    input  logic signed [      DELTA_W-1:0] delta_i,
    input  logic                            leak_on_i,
    input  logic        [LEAK_AMOUNT_W-1:0] leak_amount_i,
    input  logic                            pin_i,
    input  jw_tap_t                         anchor_i,
    input  logic                            freeze_i,
    input  logic                            hold_i,
    input  logic                            follow_i,
    input  logic                            follow_up_i,
    output jw_tap_t                         tap_o
);

  localparam int TOTAL_W = ADAPT_ACC_W + 2;
  localparam logic signed [TOTAL_W-1:0] ACC_MAX = TOTAL_W'(2 ** (ADAPT_ACC_W - 1) - 1);
  localparam logic signed [TOTAL_W-1:0] ACC_MIN = -TOTAL_W'(2 ** (ADAPT_ACC_W - 1));

  typedef logic signed [ADAPT_ACC_W-1:0] acc_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  function automatic acc_t acc_of_tap(input jw_tap_t tap);
    return {tap, {ADAPT_FRAC{1'b0}}};
  endfunction

  acc_t   acc;
  acc_t   acc_d;
  acc_t   base;
  acc_t   leak;
  total_t follow;
  total_t total;
  total_t follow_total;
  acc_t   adapted;
  acc_t   followed;
  logic   follows;

  // Start from the staged tap on a reload
  assign base = mark_i ? acc_of_tap(stage_i) : acc;

  // Follow a step of the alpha search by a 64th of the anchor, unless a reload or a freeze wins
  assign follows = follow_i && !mark_i && !freeze_i;
  assign follow = !follows ? '0 : follow_up_i ? TOTAL_W'(anchor_i) <<< (ADAPT_FRAC - ALPHA_W)
      : -(TOTAL_W'(anchor_i) <<< (ADAPT_FRAC - ALPHA_W));

  // Step, leak toward zero and saturate
  // Keep both arms signed, because an unsigned '0 would turn the arithmetic shift into a logical one
  assign leak = leak_on_i ? base >>> leak_amount_i : acc_t'(0);
  assign total = TOTAL_W'(base) - TOTAL_W'(delta_i) - TOTAL_W'(leak) + follow;
  assign follow_total = TOTAL_W'(base) + follow;
  assign adapted = acc_t'(jw_clamp(CLAMP_W'(total), CLAMP_W'(ACC_MIN), CLAMP_W'(ACC_MAX)));
  assign followed = acc_t'(jw_clamp(CLAMP_W'(follow_total), CLAMP_W'(ACC_MIN), CLAMP_W'(ACC_MAX)));

  // Pick the pinned, held or adapted value
  always_comb begin
    if (!done_i) acc_d = followed;
    else if (pin_i) acc_d = acc_of_tap(anchor_i);
    else if (freeze_i) acc_d = base;
    else if (hold_i) acc_d = followed;
    else acc_d = adapted;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc <= acc_of_tap(RESET_TAP);
    else if (mark_i || done_i || follows) acc <= acc_d;
  end

  assign tap_o = acc[ADAPT_ACC_W-1-:TAP_W];

endmodule
