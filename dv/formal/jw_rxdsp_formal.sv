// Valid words through the data path

module jw_rxdsp_formal
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = 16,
    parameter bit MLSE_EN = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     presetn,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [   APB_ADDR_W-1:0] paddr,
    input logic [   APB_DATA_W-1:0] pwdata,
    input logic [ APB_DATA_W/8-1:0] pstrb,
    input logic [              2:0] pprot,
    input logic                     adc_valid,
    input logic [N_LANES*ADC_W-1:0] adc_data
);

  localparam int OUT_LAT = MLSE_EN ? OUT_LAT_MLSE : OUT_LAT_DFE;

  logic rxdsp_formal_pready;
  logic rxdsp_formal_out_valid;

  jw_rxdsp #(
      .N_LANES(N_LANES),
      .MLSE_EN(MLSE_EN),
      .MON_EN (1'b0)
  ) u_rxdsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (rxdsp_formal_pready),
      .prdata       (),
      .pslverr      (),
      .adc_valid    (adc_valid),
      .adc_data     (adc_data),
      .afe_gain_code(),
      .pi_code      (),
      .adc_skew_est (),
      .out_valid    (rxdsp_formal_out_valid),
      .out_data     (),
      .cdr_lock     (),
      .irq          ()
  );

  // Start from both resets
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n && !presetn);
    end
  end

  // Leave the CDR bank restores out, so that the CDR stays outside the cone of the proof
  always_comb begin
    assume (!u_rxdsp.cdr_regs_restore);
  end

  // Synchronize the data-path reset as the reset rules state
  // Both pins low act at once, and rst_n alone acts and ends at the second rising edge.
  logic       both_low;
  logic [1:0] dp_pin_q;
  logic       dp_running;

  assign both_low = !rst_n && !presetn;

  always_ff @(posedge clk or posedge both_low) begin
    if (both_low) begin
      dp_pin_q <= '0;
    end else begin
      dp_pin_q <= {dp_pin_q[0], rst_n};
    end
  end

  assign dp_running = dp_pin_q[1];

  // Carry each accepted word past the stated latency
  // A data-path reset empties the pipeline, and a word enters only while the data path runs.
  // The FFE needs the S3 words that its taps reach around word m, and the MLSE needs the y
  // words on either side of its own, so the output of word m needs the words m-BEFORE to
  // m+AFTER.
  localparam int FFE_BEFORE = (N_TAPS - 1 - N_PRE + N_LANES - 1) / N_LANES;
  localparam int FFE_AFTER = (N_PRE + N_LANES - 1) / N_LANES;
  localparam int BEFORE = FFE_BEFORE + (MLSE_EN ? 1 : 0);
  localparam int AFTER = FFE_AFTER + (MLSE_EN ? 1 : 0);
  localparam int DEPTH = OUT_LAT + BEFORE;

  logic [DEPTH-1:0] word_q;

  always_ff @(posedge clk or negedge dp_running) begin
    if (!dp_running) begin
      word_q <= '0;
    end else begin
      word_q <= {word_q[DEPTH-2:0], adc_valid};
    end
  end

  // Expect the synchronized reset of the model
  always_comb begin
    if (started_q) begin
      assert (u_rxdsp.rst_dp_n == dp_running);
    end
  end

  // Expect an output word exactly when all of those words were accepted
  // Word m entered OUT_LAT cycles ago and sits at bit OUT_LAT-1, its successors below it.
  logic [BEFORE+AFTER:0] needed;

  assign needed = word_q[OUT_LAT-1+BEFORE:OUT_LAT-1-AFTER];

  always_comb begin
    if (started_q) begin
      assert (rxdsp_formal_out_valid == (dp_running && (&needed)));
    end
  end

  // Carry the bank marks and the level updates to the output register
  // A swap mark rides on the word of its own cycle. An update issued in cycle u marks the S7
  // word of cycle u + 3, which entered in cycle u - 4. The update decision is cut in the script,
  // so the updates come at any time.
  logic [OUT_LAT-1:0] tap_mark_q;
  logic [OUT_LAT-1:0] thr_mark_q;
  logic [OUT_LAT-1:0] update_q;

  always_ff @(posedge clk or negedge dp_running) begin
    if (!dp_running) begin
      tap_mark_q <= '0;
      thr_mark_q <= '0;
      update_q   <= '0;
    end else begin
      tap_mark_q <= {tap_mark_q[OUT_LAT-2:0], u_rxdsp.u_apb_regs.tap_swap_o};
      thr_mark_q <= {thr_mark_q[OUT_LAT-2:0], u_rxdsp.u_apb_regs.thr_swap_o};
      update_q   <= {update_q[OUT_LAT-2:0], u_rxdsp.u_apb_regs.thr_update_i};
    end
  end

  // Expect each bank back to idle when its marked word reaches the output register
  always_comb begin
    if (started_q) begin
      assert (u_rxdsp.u_apb_regs.tap_swap_done_i == (dp_running && tap_mark_q[OUT_LAT-1]));
      assert (u_rxdsp.u_apb_regs.thr_swap_done_i
          == (dp_running && (thr_mark_q[OUT_LAT-1] || update_q[OUT_LAT-5])));
    end
  end

  // Reach an output word and both kinds of threshold done
  always_comb begin
    if (started_q) begin
      cover (rxdsp_formal_out_valid);
      cover (u_rxdsp.u_apb_regs.tap_swap_done_i);
      cover (u_rxdsp.u_apb_regs.thr_swap_done_i && update_q[OUT_LAT-5]);
    end
  end

endmodule
