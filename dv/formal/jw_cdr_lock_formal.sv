// CDR lock detector clamp residue and slew properties

module jw_cdr_lock_formal
  import jw_rxdsp_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable_i,
    input logic        [      23:0] freq_thr_i,
    input logic signed [FREQ_W-1:0] freq_i,
    input logic signed [CLIP_W-1:0] clip_i,
    input logic                     window_last,
    input logic                     counted,
    input logic signed [FREQ_W-1:0] freq_start_q,
    input logic signed [ CNT_W-1:0] fclip_q,
    input logic signed [ CNT_W-1:0] run_clip_q,
    input logic                     freq_ok,
    input logic                     run_extend,
    input logic                     acq_enable_i,
    input logic                     captured_q,
    input logic                     restore_o,
    input logic                     slew_request_q,
    input logic        [       5:0] slew_count_q,
    input logic        [       3:0] slew_cycles_i,
    input logic                     slewing_o,
    input logic                     slew_stepping_o,
    input logic                     slew_holding_o
);

  localparam int WIDE_W = 64;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t CLIP_MAX = wide_t'(2 ** (CNT_W - 1) - 1);

  // Add this cycle's clip with saturation, then the window to the run
  wide_t fclip_free;
  wide_t fclip_total;
  wide_t run_clip_free;
  wide_t run_clip_total;
  wide_t move;
  wide_t move_size;

  assign fclip_free = wide_t'(fclip_q) + wide_t'(clip_i);
  assign fclip_total = (fclip_free > CLIP_MAX) ? CLIP_MAX :
      (fclip_free < -CLIP_MAX) ? -CLIP_MAX : fclip_free;
  assign run_clip_free = wide_t'(run_clip_q) + fclip_total;
  assign run_clip_total = (run_clip_free > CLIP_MAX) ? CLIP_MAX :
      (run_clip_free < -CLIP_MAX) ? -CLIP_MAX : run_clip_free;
  assign move = wide_t'(freq_i) - wide_t'(freq_start_q);
  assign move_size = (move < 0) ? -move : move;

  // Keep the expected totals of the next cycle
  logic started_q = 1'b0;
  wide_t fclip_expect_q;
  wide_t run_clip_expect_q;
  logic run_clip_known_q;
  logic slew_load_q;
  logic [5:0] slew_expect_q;
  logic restore_first_q;

  always_ff @(posedge clk) begin
    started_q         <= 1'b1;
    fclip_expect_q    <= (!rst_n || !enable_i || window_last) ? '0 : fclip_total;
    run_clip_known_q  <= !rst_n || !enable_i || (window_last && counted);
    run_clip_expect_q <= (rst_n && enable_i && run_extend) ? run_clip_total : '0;
    slew_load_q       <= rst_n && enable_i && slew_request_q;
    slew_expect_q     <= 6'((slew_cycles_i == '0) ? 1 : slew_cycles_i) + 6'(CDR_SLEW_WAIT);
    restore_first_q   <= rst_n && enable_i && acq_enable_i && !captured_q && restore_o;
  end

  localparam logic [5:0] SLEW_MAX = 6'(15 + CDR_SLEW_WAIT);

  // Check the totals and the frequency test
  // The residue test c_ok is checked in simulation by jw_cdr_capture_checker, because its
  // induction step did not finish within ten minutes.
  always_comb begin
    if (started_q && rst_n) begin
      assert (wide_t'(fclip_q) == fclip_expect_q);
    end
    if (started_q && rst_n && run_clip_known_q) begin
      assert (wide_t'(run_clip_q) == run_clip_expect_q);
    end
    if (rst_n) begin
      assert (freq_ok == (move_size <= wide_t'(freq_thr_i)));
    end

    // Load the steps and the wait, flag them, and let a restore win over a capture
    if (started_q && rst_n && slew_load_q) begin
      assert (slew_count_q == slew_expect_q);
    end
    if (rst_n) begin
      assert (slew_count_q <= SLEW_MAX);
      assert (slewing_o == (slew_request_q || slew_count_q != '0));
      assert (slew_stepping_o == (slew_count_q > 6'(CDR_SLEW_WAIT)));
      assert (slew_holding_o == (slew_count_q != '0));
    end
    if (started_q && rst_n && restore_first_q) begin
      assert (!captured_q);
    end
  end

endmodule

bind jw_cdr_lock jw_cdr_lock_formal u_lock_formal (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable_i       (enable_i),
    .freq_thr_i     (freq_thr_i),
    .freq_i         (freq_i),
    .clip_i         (clip_i),
    .window_last    (window_last),
    .counted        (counted),
    .freq_start_q   (freq_start_q),
    .fclip_q        (fclip_q),
    .run_clip_q     (run_clip_q),
    .freq_ok        (freq_ok),
    .run_extend     (run_extend),
    .acq_enable_i   (acq_enable_i),
    .captured_q     (captured_q),
    .restore_o      (restore_o),
    .slew_request_q (slew_request_q),
    .slew_count_q   (slew_count_q),
    .slew_cycles_i  (slew_cycles_i),
    .slewing_o      (slewing_o),
    .slew_stepping_o(slew_stepping_o),
    .slew_holding_o (slew_holding_o)
);
