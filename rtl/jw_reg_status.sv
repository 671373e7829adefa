// Status, interrupts and counter commands

module jw_reg_status
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_apb_n,
    input  logic                        write_done,
    input  logic       [AGC_CODE_W-1:0] agc_code_wdata,
    input  logic                        agc_code_strobe,
    input  reg_sel_e                    sel_q,
    input  logic       [     IRQ_W-1:0] command_bits,
    input  logic       [     IRQ_W-1:0] irq_enable_d,
    input  jw_status_t                  status_i,
    output word_t                       rdata_o,
    output jw_cmd_t                     cmd_o,
    output logic                        irq_o
);

  logic    [IRQ_W-1:0] irq_status_q;
  logic    [IRQ_W-1:0] irq_status_d;
  logic    [IRQ_W-1:0] irq_event;
  logic    [IRQ_W-1:0] irq_clear;
  logic                irq_q;
  jw_cmd_t             cmd;
  word_t               read_value;

  // Sticky interrupt status, the event winning over a clear
  assign irq_event = {
    status_i.agc_overload,
    status_i.prbs_sync_lost,
    status_i.cdr_freq_at_limit,
    status_i.cdr_lock_lost
  };
  assign irq_clear = (write_done && sel_q == SEL_IRQ_STATUS) ? command_bits : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;

  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      irq_status_q <= '0;
    end else if (|irq_event || |irq_clear) begin
      irq_status_q <= irq_status_d;
    end
  end

  // Register the interrupt from next-state values, so it matches the status bits every cycle
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Select the status read data
  always_comb begin
    read_value = '0;
    unique case (sel_q)
      SEL_IRQ_STATUS:    read_value[IRQ_W-1:0] = irq_status_q;
      SEL_STATUS: begin
        read_value[0] = status_i.cdr_lock;
        read_value[1] = status_i.cdr_captured;
        read_value[2] = status_i.cdr_freq_at_limit;
        read_value[3] = status_i.prbs_sync;
        read_value[4] = status_i.cdr_tracking;
      end
      SEL_AGC_CODE:      read_value[AGC_CODE_W-1:0] = status_i.agc_code;
      SEL_BL_VALUE:      read_value = word_t'(status_i.bl_value);
      SEL_ADC_SAT_CNT:   read_value = status_i.adc_sat_count;
      SEL_FFE_SAT_CNT:   read_value = status_i.ffe_sat_count;
      SEL_ERR_SAT_CNT:   read_value = status_i.err_sat_count;
      SEL_CDR_FREQ:      read_value = word_t'(status_i.cdr_freq);
      SEL_CDR_PHASE:     read_value[PH_W-1:0] = status_i.cdr_phase;
      SEL_CDR_FD_STATUS: begin
        read_value[FD_GEAR_W-1:0] = status_i.cdr_fd_gear;
        read_value[8] = status_i.cdr_fd_running;
        read_value[9] = status_i.cdr_slewing;
      end
      SEL_PRBS_ERR_CNT:  read_value = status_i.prbs_err_count;
      SEL_PRBS_LOS_CNT:  read_value = status_i.prbs_los_count;
      SEL_LEVEL_UPD_CNT: read_value = status_i.level_upd_count;
      SEL_SEARCH_STATUS: begin
        read_value[5:0]   = status_i.alpha_search.centre;
        read_value[9:8]   = status_i.alpha_search.state;
        read_value[15:12] = status_i.alpha_search.reversals;
        read_value[31:16] = status_i.alpha_search.blocks;
      end
      default:           ;
    endcase
  end

  assign rdata_o = read_value;

  // Command pulses in the completing cycle
  always_comb begin
    cmd = '0;
    cmd.clear_adc_sat = write_done && sel_q == SEL_ADC_SAT_CNT;
    cmd.clear_ffe_sat = write_done && sel_q == SEL_FFE_SAT_CNT;
    cmd.clear_err_sat = write_done && sel_q == SEL_ERR_SAT_CNT;
    cmd.clear_prbs_err = write_done && sel_q == SEL_PRBS_ERR_CNT;
    cmd.clear_prbs_los = write_done && sel_q == SEL_PRBS_LOS_CNT;
    cmd.clear_level_upd = write_done && sel_q == SEL_LEVEL_UPD_CNT;
    cmd.agc_code_write = write_done && sel_q == SEL_AGC_CODE && agc_code_strobe;
    cmd.agc_code_value = cmd.agc_code_write ? agc_code_wdata : '0;
  end

  assign cmd_o = cmd;

endmodule
