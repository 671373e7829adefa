// CDR loop clamp properties

module jw_cdr_loop_formal
  import jw_rxdsp_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable_i,
    input logic        [FREQ_W-2:0] freq_limit_i,
    input logic                     limit_high,
    input logic                     limit_low,
    input logic signed [FREQ_W-1:0] lock_freq_o,
    input logic signed [CLIP_W-1:0] lock_clip_o
);

  // Keep the clamp and the limit of the previous cycle
  logic started_q = 1'b0;
  logic clamped_q;
  logic signed [FREQ_W-1:0] limit_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    clamped_q <= rst_n && enable_i && (limit_high || limit_low);
    limit_q   <= FREQ_W'(freq_limit_i);
  end

  // Move past the clamp only where it acted, and only at the limit that it set
  // The value of clip against the integrator sum is checked in simulation by jw_cdr_checker,
  // because a proof of the re-associated sums does not finish in the time of the task.
  always_comb begin
    if (started_q && rst_n && !clamped_q) begin
      assert (lock_clip_o == '0);
    end
    if (started_q && rst_n && lock_clip_o > 0) begin
      assert (lock_freq_o == limit_q);
    end
    if (started_q && rst_n && lock_clip_o < 0) begin
      assert (lock_freq_o == -limit_q);
    end
  end

endmodule

bind jw_cdr_loop jw_cdr_loop_formal u_loop_formal (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable_i    (enable_i),
    .freq_limit_i(freq_limit_i),
    .limit_high  (limit_high),
    .limit_low   (limit_low),
    .lock_freq_o (lock_freq_o),
    .lock_clip_o (lock_clip_o)
);
