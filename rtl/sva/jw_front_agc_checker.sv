// AGC and baseline checker

module jw_front_agc_checker
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         agc_enable,
    input logic        [           2:0] agc_step,
    input logic                         agc_code_write,
    input logic        [AGC_CODE_W-1:0] agc_code_value,
    input logic                         bl_enable,
    input logic                         x_valid_s3,
    input logic        [AGC_CODE_W-1:0] agc_code_o,
    input logic signed [  BL_ACC_W-1:0] bl_value_o,
    input logic                         agc_considered,
    input logic                         agc_window_end,
    input logic                         agc_clip_end,
    input logic                         agc_acc_zero,
    input logic                         bl_considered
);

  localparam int BL_STEP_MAX = (2 ** (E_W - 1)) * N_LANES;

  // Keep the previous loop values
  logic        [AGC_CODE_W-1:0] agc_code_prev;
  logic        [AGC_CODE_W-1:0] agc_code_value_prev;
  logic        [           2:0] agc_step_prev;
  logic signed [  BL_ACC_W-1:0] bl_value_prev;
  logic        [  AGC_CODE_W:0] agc_code_change;
  logic signed [    BL_ACC_W:0] bl_value_change;

  always_ff @(posedge clk) begin
    agc_code_prev <= agc_code_o;
    agc_code_value_prev <= agc_code_value;
    agc_step_prev <= agc_step;
    bl_value_prev <= bl_value_o;
  end

  assign agc_code_change = (agc_code_o >= agc_code_prev)
      ? (AGC_CODE_W + 1)'(agc_code_o - agc_code_prev)
      : (AGC_CODE_W + 1)'(agc_code_prev - agc_code_o);
  assign bl_value_change = (BL_ACC_W + 1)'(bl_value_o) - (BL_ACC_W + 1)'(bl_value_prev);

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // Words in reset are invalid
  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !x_valid_s3)
  else $error("valid flag set in reset");

  // The code moves only on a window end, a full clip run or a write
  a_agc_code_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !agc_code_write && !(agc_considered && agc_window_end) && !agc_clip_end
      |=> (agc_code_o == agc_code_prev))
  else $error("AGC code moved outside a window end");

  a_agc_code_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !agc_code_write && agc_considered && agc_window_end |=>
      (agc_code_change <= (AGC_CODE_W + 1)'(agc_step_prev)))
  else $error("AGC code stepped by more than agc_step");

  a_agc_code_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_code_write |=> (agc_code_o == agc_code_value_prev))
  else $error("AGC code write lost");

  // A disabled AGC empties its window
  a_agc_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !agc_enable |=> agc_acc_zero)
  else $error("AGC window not cleared while disabled");

  // The baseline moves only on a considered word and never wraps
  a_bl_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !bl_enable |=> (bl_value_o == '0))
  else $error("baseline not cleared while disabled");

  a_bl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bl_enable && !bl_considered |=> (bl_value_o == bl_value_prev))
  else $error("baseline moved without a considered word");

  a_bl_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      bl_considered |=> (bl_value_change >= (BL_ACC_W + 1)'(-BL_STEP_MAX))
      && (bl_value_change <= (BL_ACC_W + 1)'(BL_STEP_MAX)))
  else $error("baseline wrapped");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_agc_baseline jw_front_agc_checker #(
    .N_LANES(N_LANES)
) u_agc_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .agc_enable    (cfg_i.agc_enable),
    .agc_step      (cfg_i.agc_step),
    .agc_code_write(cmd_i.agc_code_write),
    .agc_code_value(cmd_i.agc_code_value),
    .bl_enable     (cfg_i.bl_enable),
    .x_valid_s3    (x_flags_o.valid),
    .agc_code_o    (agc_code_o),
    .bl_value_o    (bl_value_o),
    .agc_considered(agc_considered),
    .agc_window_end(agc_window_end),
    .agc_clip_end  (agc_clip_end),
    .agc_acc_zero  ((agc_acc_q == '0) && (agc_cnt_q == '0)),
    .bl_considered (bl_considered)
);
