// Per-lane estimator access

module jw_reg_lane
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_apb_n,
    input  logic                        apb_released_i,
    input  logic                        dp_released_i,
    input  logic                        access,
    input  logic                        write_done,
    input  logic                        pwrite,
    input  word_t                       pwdata,
    input  strobe_t                     pstrb,
    input  reg_sel_e                    sel_q,
    input  logic     [  LANE_SEL_W-1:0] lane_array_q,
    input  logic     [LANE_INDEX_W-1:0] lane_index_q,
    output logic                        lane_wait,
    output word_t                       rdata_o,
    output logic                        lane_wr_o,
    output logic     [  LANE_SEL_W-1:0] lane_sel_o,
    output logic     [LANE_INDEX_W-1:0] lane_index_o,
    output logic     [      GAIN_W-1:0] lane_wdata_o,
    output logic                        lane_rd_o,
    input  logic     [      GAIN_W-1:0] lane_rdata_i
);

  logic  [LANE_STEP_W-1:0] lane_step_q;
  logic                    lane_read_needed;
  logic                    lane_gain_partial;
  logic                    lane_write_strobed;
  word_t                   lane_read_value;

  // Merged words carry bits above their fields, which are never used
  /* verilator lint_off UNUSEDSIGNAL */
  word_t                   lane_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold PREADY for per-lane reads
  assign lane_gain_partial = lane_array_q == LANE_GAIN && ^pstrb[1:0];
  assign lane_read_needed = sel_q == SEL_LANE && (!pwrite || lane_gain_partial);
  assign lane_wait = lane_read_needed && lane_step_q != LANE_STEP_LAST;

  // Count the cycles of a per-lane read
  // The data-path reset clears the lane and its read capture, so a read that meets it starts
  // again in the first cycle after the reset ends.
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      lane_step_q <= '0;
    end else if (lane_read_needed || lane_step_q != '0) begin
      lane_step_q <= (access && lane_wait && dp_released_i) ? lane_step_q + 1'b1 : '0;
    end
  end

  // Per-lane port
  assign lane_sel_o = lane_array_q;
  assign lane_index_o = lane_index_q;
  assign lane_rd_o = apb_released_i && dp_released_i && access && lane_read_needed
      && lane_step_q == '0;

  // Extend the returned field to a word
  always_comb begin
    lane_read_value = '0;
    lane_read_value[GAIN_W-1:0] = lane_rdata_i;
    if (lane_array_q == LANE_OFFSET) begin
      lane_read_value = word_t'($signed(lane_rdata_i[OFFSET_W-1:0]));
    end else if (lane_array_q == LANE_SKEW) begin
      lane_read_value = word_t'($signed(lane_rdata_i[SKEW_W-1:0]));
    end
  end

  assign rdata_o = lane_read_value;

  // A partial GAIN write reads the lane first, so the unstrobed byte keeps its value
  always_comb begin
    lane_merged = strobe_merge({{(APB_DATA_W - GAIN_W) {1'b0}}, lane_rdata_i}, pwdata, pstrb);
    lane_wdata_o = lane_merged[GAIN_W-1:0];
    lane_write_strobed = pstrb[0] || pstrb[1];
    if (lane_array_q == LANE_OFFSET) begin
      lane_wdata_o = {{(GAIN_W - OFFSET_W) {1'b0}}, lane_merged[OFFSET_W-1:0]};
      lane_write_strobed = pstrb[0];
    end else if (lane_array_q == LANE_SKEW) begin
      lane_wdata_o = {{(GAIN_W - SKEW_W) {1'b0}}, lane_merged[SKEW_W-1:0]};
      lane_write_strobed = pstrb[0];
    end
  end

  assign lane_wr_o = write_done && sel_q == SEL_LANE && lane_write_strobed;

endmodule
