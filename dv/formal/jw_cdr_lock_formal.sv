// CDR lock detector clamp residue properties

module jw_cdr_lock_formal
  import jw_rxdsp_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable_i,
    input logic        [       4:0] ki_shift_i,
    input logic        [       4:0] clip_shift_i,
    input logic        [      23:0] freq_thr_i,
    input logic                     ok_i,
    input logic signed [FREQ_W-1:0] freq_i,
    input logic signed [CLIP_W-1:0] clip_i,
    input logic                     window_last,
    input logic                     counted,
    input logic signed [FREQ_W-1:0] freq_start_q,
    input logic signed [ CNT_W-1:0] fclip_q,
    input logic signed [ CNT_W-1:0] run_clip_q,
    input logic        [      23:0] words_total_q,
    input logic                     freq_ok,
    input logic                     clip_ok,
    input logic                     run_extend
);

  localparam int WIDE_W = 64;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t CLIP_MAX = wide_t'(2 ** (CNT_W - 1) - 1);

  // Add this cycle's clip with saturation, then the window to the run
  wide_t fclip_free;
  wide_t fclip_total;
  wide_t run_clip_free;
  wide_t run_clip_total;
  logic [23:0] run_words_total;
  wide_t move;
  wide_t move_size;
  logic [WIDE_W-1:0] clip_scaled;
  logic [WIDE_W-1:0] words_scaled;

  assign fclip_free = wide_t'(fclip_q) + wide_t'(clip_i);
  assign fclip_total = (fclip_free > CLIP_MAX) ? CLIP_MAX :
      (fclip_free < -CLIP_MAX) ? -CLIP_MAX : fclip_free;
  assign run_clip_free = wide_t'(run_clip_q) + fclip_total;
  assign run_clip_total = (run_clip_free > CLIP_MAX) ? CLIP_MAX :
      (run_clip_free < -CLIP_MAX) ? -CLIP_MAX : run_clip_free;
  assign run_words_total = (ok_i && words_total_q != '1) ? words_total_q + 1'b1 : words_total_q;
  assign move = wide_t'(freq_i) - wide_t'(freq_start_q);
  assign move_size = (move < 0) ? -move : move;
  assign clip_scaled = ((run_clip_total < 0) ? -run_clip_total : run_clip_total) << ki_shift_i;
  assign words_scaled = WIDE_W'(run_words_total) << clip_shift_i;

  // Keep the expected totals of the next cycle
  logic  started_q = 1'b0;
  wide_t fclip_expect_q;
  wide_t run_clip_expect_q;
  logic  run_clip_known_q;

  always_ff @(posedge clk) begin
    started_q         <= 1'b1;
    fclip_expect_q    <= (!rst_n || !enable_i || window_last) ? '0 : fclip_total;
    run_clip_known_q  <= !rst_n || !enable_i || (window_last && counted);
    run_clip_expect_q <= (rst_n && enable_i && run_extend) ? run_clip_total : '0;
  end

  // Check the totals and both window tests
  always_comb begin
    if (started_q && rst_n) begin
      assert (wide_t'(fclip_q) == fclip_expect_q);
    end
    if (started_q && rst_n && run_clip_known_q) begin
      assert (wide_t'(run_clip_q) == run_clip_expect_q);
    end
    if (rst_n) begin
      assert (freq_ok == (move_size <= wide_t'(freq_thr_i)));
      assert (clip_ok == (clip_scaled <= words_scaled));
    end
  end

endmodule

bind jw_cdr_lock jw_cdr_lock_formal u_lock_formal (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable_i     (enable_i),
    .ki_shift_i   (ki_shift_i),
    .clip_shift_i (clip_shift_i),
    .freq_thr_i   (freq_thr_i),
    .ok_i         (ok_i),
    .freq_i       (freq_i),
    .clip_i       (clip_i),
    .window_last  (window_last),
    .counted      (counted),
    .freq_start_q (freq_start_q),
    .fclip_q      (fclip_q),
    .run_clip_q   (run_clip_q),
    .words_total_q(words_total_q),
    .freq_ok      (freq_ok),
    .clip_ok      (clip_ok),
    .run_extend   (run_extend)
);
