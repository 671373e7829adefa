// AGC and baseline saturation checker

module jw_agc_sat_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    agc_enable,
    input logic                                    agc_freeze,
    input logic                                    agc_hold_sat,
    input logic                                    bl_hold_sat,
    input jw_sat_limit_t                           sat_lane_limit,
    input logic                                    x_valid_s3,
    input logic          [            N_LANES-1:0] x_fs_o,
    input logic                                    amplitude_valid_s5,
    input logic                                    agc_considered,
    input logic                                    agc_clipped,
    input logic                                    agc_clip_end,
    input logic                                    agc_settled,
    input logic          [          AGC_RUN_W-1:0] agc_overload_run,
    input logic          [          AGC_RUN_W-1:0] agc_clip_run,
    input logic                                    agc_overload,
    input logic                                    agc_overload_o,
    input logic                                    agc_code_write,
    input logic          [         AGC_CODE_W-1:0] agc_code_down,
    input logic          [         AGC_CODE_W-1:0] agc_code,
    input logic                                    e_valid_s10,
    input logic          [            N_LANES-1:0] sat_lane_i,
    input logic                                    sat_over_i,
    input logic signed   [E_W+$clog2(N_LANES)-1:0] e_sum_s12,
    input logic                                    bl_considered
);

  localparam int COUNT_W = SAT_LIMIT_W + 1;

  // Count the full-scale samples of the S3 word and follow it to S5
  logic [COUNT_W-1:0] fs_count_s4;
  logic [COUNT_W-1:0] fs_count_s5;
  logic valid_s4;
  logic valid_s5;
  logic all_marked_s11;
  logic all_marked_s12;
  logic over_s11;
  logic over_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_count_s4    <= '0;
      fs_count_s5    <= '0;
      valid_s4       <= 1'b0;
      valid_s5       <= 1'b0;
      all_marked_s11 <= 1'b0;
      all_marked_s12 <= 1'b0;
      over_s11       <= 1'b0;
      over_s12       <= 1'b0;
    end else begin
      fs_count_s4    <= COUNT_W'($countones(x_fs_o));
      fs_count_s5    <= fs_count_s4;
      valid_s4       <= x_valid_s3;
      valid_s5       <= valid_s4;
      all_marked_s11 <= e_valid_s10 && (&sat_lane_i);
      all_marked_s12 <= all_marked_s11;
      over_s11       <= sat_over_i;
      over_s12       <= over_s11;
    end
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // A word over the limit is held and a word within it is taken
  a_agc_holds_over_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_hold_sat && (fs_count_s5 > COUNT_W'(sat_lane_limit)) |-> !agc_considered)
  else $error("AGC took a word over the saturation limit");

  a_agc_takes_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s5 && amplitude_valid_s5 && agc_enable && !agc_freeze
      && (!agc_hold_sat || (fs_count_s5 <= COUNT_W'(sat_lane_limit))) |-> agc_considered)
  else $error("AGC held a word within the saturation limit");

  // A full run of clipped words steps the gain down
  a_agc_clip_run_steps_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_clip_end && !agc_code_write |=> agc_code == $past(
      agc_code_down
  ))
  else $error("AGC ended a run of clipped words without a gain-down step");

  // After the first window a clipped word holds the code until the run passes overload_run
  a_agc_settled_clip_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_clipped && agc_settled && (agc_clip_run < agc_overload_run) && !agc_code_write
      |=> agc_code == $past(
      agc_code
  ))
  else $error("AGC stepped within an overload run");

  a_agc_overload_long_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_overload |-> agc_settled && (agc_clip_run >= agc_overload_run))
  else $error("AGC overload step before the run passed overload_run");

  a_agc_overload_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) agc_overload |=> agc_overload_o)
  else $error("AGC overload step not flagged");

  a_agc_overload_flag_only :
  assert property (@(posedge clk) disable iff (!rst_n) !agc_overload |=> !agc_overload_o)
  else $error("AGC overload flag without a step");

  // A considered word, a code write or a disable restarts the run
  a_agc_run_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_considered || agc_code_write || !agc_enable |=> agc_clip_run == '0)
  else $error("AGC clip run kept over a considered word, a code write or a disable");

  // The baseline sum leaves out marked lanes and holds on words over the limit
  a_bl_sum_marked :
  assert property (@(posedge clk) disable iff (!rst_n) all_marked_s12 |-> (e_sum_s12 == '0))
  else $error("baseline summed the error of a marked lane");

  a_bl_holds_over_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bl_hold_sat && over_s12 |-> !bl_considered)
  else $error("baseline took a word over the saturation limit");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_agc_baseline jw_agc_sat_checker #(
    .N_LANES(N_LANES)
) u_agc_sat_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .agc_enable        (cfg_i.agc_enable),
    .agc_freeze        (cfg_i.agc_freeze),
    .agc_hold_sat      (cfg_i.agc_hold_sat),
    .bl_hold_sat       (cfg_i.bl_hold_sat),
    .sat_lane_limit    (cfg_i.sat_lane_limit),
    .x_valid_s3        (x_flags_o.valid),
    .x_fs_o            (x_fs_o),
    .amplitude_valid_s5(amplitude_valid_s5),
    .agc_considered    (agc_considered),
    .agc_clipped       (agc_clipped),
    .agc_clip_end      (agc_clip_end),
    .agc_settled       (agc_settled_q),
    .agc_overload_run  (cfg_i.agc_overload_run),
    .agc_clip_run      (agc_clip_run_q),
    .agc_overload      (agc_overload),
    .agc_overload_o    (agc_overload_o),
    .agc_code_write    (cmd_i.agc_code_write),
    .agc_code_down     (agc_code_down),
    .agc_code          (agc_code_o),
    .e_valid_s10       (e_flags_i.valid),
    .sat_lane_i        (sat_lane_i),
    .sat_over_i        (sat_over_i),
    .e_sum_s12         (e_sum_s12),
    .bl_considered     (bl_considered)
);
