// CDR frequency detector properties

module jw_cdr_freq_formal
  import jw_rxdsp_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           run,
    input logic        [   FD_GEAR_W-1:0] last_gear_i,
    input logic        [             4:0] gain_i,
    input logic        [   FD_GEAR_W-1:0] gear_q,
    input logic                           window_end,
    input logic                           pass,
    input logic                           capture_q,
    input logic                           in_run_f0,
    input logic                           init_q,
    input logic                           have_prev_q,
    input logic                           end_valid,
    input logic                           vector_valid,
    input logic                           scaled_valid,
    input logic                           products_valid,
    input logic signed [FD_PRODUCT_W-1:0] product_a,
    input logic signed [FD_PRODUCT_W-1:0] product_b,
    input logic                           drive_valid_o,
    input logic signed [      FREQ_W-1:0] drive_o
);

  localparam int WIDE_W = 40;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t DRIVE_MAX = wide_t'(2 ** (FREQ_W - 1) - 1);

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

  // Keep the state of the cycle before
  logic started_q = 1'b0;
  logic stopped_q;
  logic drive_known_q;
  wide_t drive_expect_q;
  logic [FD_GEAR_W-1:0] gear_before_q;
  logic [FD_GEAR_W-1:0] last_before_q;
  logic window_end_q;
  logic capture_allowed_q;

  always_ff @(posedge clk) begin
    started_q         <= 1'b1;
    stopped_q         <= rst_n && !run;
    drive_known_q     <= rst_n && run;
    drive_expect_q    <= products_valid ? expect_drive : '0;
    gear_before_q     <= gear_q;
    last_before_q     <= last_gear_i;
    window_end_q      <= rst_n && run && window_end;
    capture_allowed_q <= rst_n && run && window_end && pass && (gear_q == last_gear_i);
  end

  // Clear on a cycle without run, step the gear by one at a window end and never above the last
  // gear, capture only at the last gear, and form the drive from the products
  always_comb begin
    if (started_q && rst_n && stopped_q) begin
      assert (!in_run_f0 && !init_q && !have_prev_q && gear_q == '0 && !end_valid
              && !vector_valid && !scaled_valid && !products_valid && !capture_q
              && !drive_valid_o && drive_o == '0);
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
    if (started_q && rst_n && drive_known_q) begin
      assert (wide_t'(drive_o) == drive_expect_q);
    end
    if (rst_n) begin
      assert ((wide_t'(drive_o) <= DRIVE_MAX) && (wide_t'(drive_o) >= -DRIVE_MAX));
    end
  end

endmodule

bind jw_cdr_freq jw_cdr_freq_formal u_freq_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .last_gear_i   (last_gear_i),
    .gain_i        (gain_i),
    .gear_q        (gear_q),
    .window_end    (window_end),
    .pass          (pass),
    .capture_q     (capture_q),
    .in_run_f0     (in_run_f0),
    .init_q        (init_q),
    .have_prev_q   (have_prev_q),
    .end_valid     (end_f1.valid),
    .vector_valid  (vector_f2.valid),
    .scaled_valid  (scaled_f3.valid),
    .products_valid(products_f4.valid),
    .product_a     (products_f4.a),
    .product_b     (products_f4.b),
    .drive_valid_o (drive_valid_o),
    .drive_o       (drive_o)
);
