// MLSE assertions

module jw_mlse_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                       clk,
    input logic                       rst_n,
    input jw_flags_t                  flags_i,
    input jw_flags_t                  flags_o,
    input jw_d_t     [   N_LANES-1:0] d_i,
    input jw_d_t     [   N_LANES-1:0] d_o,
    input logic                       epoch_s11,
    input logic      [MLSE_STEPS-2:1] step_epoch_q
);

  localparam int FILLED = MLSE_LAT + 1;
  localparam int COUNT_W = $clog2(FILLED + 1);

  // Count cycles since reset, saturating once three words have passed
  logic [COUNT_W-1:0] run_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles <= '0;
    end else if (run_cycles != COUNT_W'(FILLED)) begin
      run_cycles <= run_cycles + 1'b1;
    end
  end

  // Keep the input flags of the words in flight
  jw_flags_t [FILLED:1] flags_history;

  always_ff @(posedge clk) begin
    flags_history <= {flags_history[FILLED-1:1], flags_i};
  end

  // Check the flags against the input words
  jw_flags_t word_flags;

  always_comb begin
    word_flags = flags_history[MLSE_LAT];
    word_flags.valid = flags_history[MLSE_LAT+1].valid && flags_history[MLSE_LAT].valid
        && flags_history[MLSE_LAT-1].valid;
  end

  // Assertions hold through reset too, because every flop they read resets to a quiet value
  a_flags_latency :
  assert property (@(posedge clk)
      run_cycles >= COUNT_W'(MLSE_LAT) |->
      {flags_o.sat, flags_o.tap_mark, flags_o.thr_mark, flags_o.upd_mark}
      == {word_flags.sat, word_flags.tap_mark, word_flags.thr_mark, word_flags.upd_mark})
  else $error("flags do not follow the input by MLSE_LAT cycles");

  a_valid_words :
  assert property (@(posedge clk) run_cycles == COUNT_W'(FILLED) |-> flags_o.valid == word_flags.valid)
  else $error("output valid is not the AND of words m-1, m and m+1");

  a_reset_flush :
  assert property (@(posedge clk) run_cycles < COUNT_W'(MLSE_LAT) |-> flags_o == '0)
  else $error("flags left the MLSE before the pipeline refilled after reset");

  a_reset_valid :
  assert property (@(posedge clk) run_cycles == COUNT_W'(MLSE_LAT) |-> !flags_o.valid)
  else $error("output valid depends on a word from before reset");

  // A new table from a swap or an update must not overwrite the bank of a word still in the trellis
  a_bank_free :
  assert property (@(posedge clk)
      flags_i.thr_mark || flags_i.upd_mark |-> step_epoch_q == {(MLSE_STEPS - 2) {epoch_s11}})
  else $error("threshold mark arrived while an older table was still in use");

  // Keep the DFE decisions of the words in flight
  jw_d_t [MLSE_LAT:1][N_LANES-1:0] dfe_history;

  always_ff @(posedge clk) begin
    dfe_history <= {dfe_history[MLSE_LAT-1:1], d_i};
  end

  // A word with a full-scale sample on which the trellis left the DFE path
  c_sat_burst_other_path :
  cover property (@(posedge clk) run_cycles == COUNT_W'(FILLED) && flags_o.valid && flags_o.sat
      && (d_o != dfe_history[MLSE_LAT]));

endmodule

bind jw_mlse jw_mlse_checker #(
    .N_LANES(N_LANES)
) u_mlse_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flags_i     (flags_i),
    .flags_o     (flags_o),
    .d_i         (d_i),
    .d_o         (d_o),
    .epoch_s11   (epoch_s11),
    .step_epoch_q(step_epoch_q[MLSE_STEPS-2:1])
);
