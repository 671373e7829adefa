// APB access and read mux

module jw_reg_access
  import jw_rxdsp_pkg::*;
  import jw_reg_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT,
    parameter bit MLSE_EN = 1'b1,
    parameter bit MON_EN  = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_apb_n,
    input  logic                           apb_released_i,
    input  logic                           dp_released_i,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // Byte lanes within a word are selected by PSTRB, so paddr bits 1:0 are ignored
    input  addr_t                          paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  word_t                          pwdata,
    input  strobe_t                        pstrb,
    output logic                           pready,
    output word_t                          prdata,
    output logic                           pslverr,
    input  logic                           lane_wait,
    input  logic                           swap_wait,
    input  word_t                          config_rdata_i,
    input  word_t                          status_rdata_i,
    input  word_t                          shadow_rdata_i,
    input  word_t                          lane_rdata_i,
    input  word_t                          mon_rdata_i,
    output logic                           access,
    output logic                           write_done,
    output reg_sel_e                       sel_q,
    output logic        [        N_RW-1:0] rw_hit_q,
    output bank_index_t                    bank_index_q,
    output logic        [  LANE_SEL_W-1:0] lane_array_q,
    output logic        [LANE_INDEX_W-1:0] lane_index_q,
    output logic        [       IRQ_W-1:0] command_bits,
    output logic                           thr_pending_o,
    output logic                           tap_pending_o,
    output jw_mon_req_t                    mon_req_o
);

  localparam logic [LANE_INDEX_W:0] LANE_COUNT = (LANE_INDEX_W + 1)'(N_LANES);

  logic                           read_done;
  logic                           setup;
  word_t                          read_value;

  addr_t                          addr_aligned;
  window_t                        addr_window;
  reg_sel_e                       addr_sel;
  logic        [        N_RW-1:0] addr_rw_hit;
  bank_index_t                    addr_bank_index;
  logic        [  LANE_SEL_W-1:0] addr_lane_array;
  logic        [LANE_INDEX_W-1:0] addr_lane_index;
  logic                           addr_read_only;
  logic                           addr_error;
  logic                           addr_datapath;
  logic        [ MON_INDEX_W-1:0] addr_mon_index;
  logic        [             1:0] addr_mon_kind;

  logic                           error_q;
  logic                           datapath_q;
  logic                           datapath_wait;
  logic        [ MON_INDEX_W-1:0] mon_index_q;
  logic                           reset_met_q;
  logic                           swap_dropped;
  logic                           access_error;

  // Decode the address
  assign addr_aligned = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign addr_window = addr_aligned[APB_ADDR_W-1:BANK_WINDOW_LSB];
  assign addr_bank_index = addr_aligned[BANK_WINDOW_LSB-1:2];
  assign addr_lane_array = addr_aligned[LANE_ARRAY_LSB+:LANE_SEL_W];
  assign addr_lane_index = addr_aligned[2+:LANE_INDEX_W];
  assign addr_mon_index = addr_aligned[2+:MON_INDEX_W];
  assign addr_mon_kind = jw_mon_reg_kind(addr_mon_index);

  for (genvar r = 0; r < N_RW; r++) begin : g_rw_hit
    localparam rw_reg_t Reg = rw_reg(r);
    assign addr_rw_hit[r] = addr_aligned == Reg.offset;
  end

  always_comb begin
    addr_sel = SEL_NONE;
    unique case (addr_aligned)
      ADDR_ID:            addr_sel = SEL_ID;
      ADDR_BUILD:         addr_sel = SEL_BUILD;
      ADDR_LANES:         addr_sel = SEL_LANES;
      ADDR_IRQ_STATUS:    addr_sel = SEL_IRQ_STATUS;
      ADDR_STATUS:        addr_sel = SEL_STATUS;
      ADDR_SWAP:          addr_sel = SEL_SWAP;
      ADDR_AGC_CODE:      addr_sel = SEL_AGC_CODE;
      ADDR_BL_VALUE:      addr_sel = SEL_BL_VALUE;
      ADDR_ADC_SAT_CNT:   addr_sel = SEL_ADC_SAT_CNT;
      ADDR_FFE_SAT_CNT:   addr_sel = SEL_FFE_SAT_CNT;
      ADDR_ERR_SAT_CNT:   addr_sel = SEL_ERR_SAT_CNT;
      ADDR_CDR_FREQ:      addr_sel = SEL_CDR_FREQ;
      ADDR_CDR_PHASE:     addr_sel = SEL_CDR_PHASE;
      ADDR_CDR_FD_STATUS: addr_sel = SEL_CDR_FD_STATUS;
      ADDR_PRBS_ERR_CNT:  addr_sel = SEL_PRBS_ERR_CNT;
      ADDR_PRBS_LOS_CNT:  addr_sel = SEL_PRBS_LOS_CNT;
      ADDR_LEVEL_UPD_CNT: addr_sel = SEL_LEVEL_UPD_CNT;
      ADDR_SEARCH_STATUS: addr_sel = SEL_SEARCH_STATUS;
      default:            ;
    endcase

    if (|addr_rw_hit) addr_sel = SEL_RW;
    if (addr_window == TAP_SHADOW_WINDOW && addr_bank_index < TAP_WORDS) addr_sel = SEL_TAP_SHADOW;
    if (addr_window == TAP_ACTIVE_WINDOW && addr_bank_index < TAP_WORDS) addr_sel = SEL_TAP_ACTIVE;
    if (addr_window == THR_SHADOW_WINDOW && addr_bank_index < THR_WORDS) addr_sel = SEL_THR_SHADOW;
    if (addr_window == THR_ACTIVE_WINDOW && addr_bank_index < THR_WORDS) addr_sel = SEL_THR_ACTIVE;

    if (addr_aligned[LANE_REGION_BIT] && addr_lane_array != LANE_UNUSED
        && {1'b0, addr_lane_index} < LANE_COUNT) begin
      addr_sel = SEL_LANE;
    end

    if (MON_EN && addr_aligned[APB_ADDR_W-1:MON_WINDOW_LSB] == MON_WINDOW && addr_mon_kind[1]) begin
      addr_sel = SEL_MON;
    end
  end

  always_comb begin
    unique case (addr_sel)
      SEL_ID, SEL_BUILD, SEL_LANES, SEL_STATUS, SEL_BL_VALUE, SEL_CDR_FREQ, SEL_CDR_PHASE,
          SEL_CDR_FD_STATUS, SEL_TAP_ACTIVE, SEL_THR_ACTIVE:
      addr_read_only = 1'b1;
      SEL_MON: addr_read_only = addr_mon_kind[0];
      SEL_SEARCH_STATUS: addr_read_only = 1'b1;
      default: addr_read_only = 1'b0;
    endcase
  end

  assign addr_error = (addr_sel == SEL_NONE) || (pwrite && addr_read_only);

  // Find targets whose logic is reset by the data-path reset
  always_comb begin
    unique case (addr_sel)
      SEL_STATUS, SEL_AGC_CODE, SEL_BL_VALUE, SEL_ADC_SAT_CNT, SEL_FFE_SAT_CNT, SEL_ERR_SAT_CNT,
          SEL_CDR_FREQ, SEL_CDR_PHASE, SEL_CDR_FD_STATUS, SEL_PRBS_ERR_CNT, SEL_PRBS_LOS_CNT,
          SEL_LEVEL_UPD_CNT, SEL_SEARCH_STATUS, SEL_TAP_ACTIVE, SEL_THR_ACTIVE, SEL_LANE:
      addr_datapath = 1'b1;
      SEL_MON: addr_datapath = addr_mon_index == MON_IDX_CMD || addr_mon_index > MON_IDX_HIST_SEL;
      default: addr_datapath = 1'b0;
    endcase
  end

  // APB holds the address and direction from the setup phase on, so the decode is registered
  // there to keep paddr out of the access-phase paths. These flops have no reset because every
  // access phase follows the setup phase that loaded them, also when presetn falls in between.
  assign setup = psel && !penable;

  always_ff @(posedge clk) begin
    if (setup) begin
      sel_q <= addr_sel;
      rw_hit_q <= addr_rw_hit;
      bank_index_q <= addr_bank_index;
      lane_array_q <= addr_lane_array;
      lane_index_q <= addr_lane_index;
      error_q <= addr_error;
      datapath_q <= addr_datapath;
      mon_index_q <= addr_mon_index;
    end
  end

  // Register a threshold swap request in its setup phase and keep it until the access completes
  // The level update logic reads it and holds off its updates, so a waiting request waits for at
  // most the one mark already in flight. The flop keeps the APB pins out of the update logic.
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      thr_pending_o <= 1'b0;
    end else if (setup) begin
      thr_pending_o <= addr_sel == SEL_SWAP && pwrite && pwdata[THR_SWAP_BIT] && pstrb[0];
    end else if (!access || pready) begin
      thr_pending_o <= 1'b0;
    end
  end

  // Register a tap swap request the same way, so that it holds off a bank restore
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      tap_pending_o <= 1'b0;
    end else if (setup) begin
      tap_pending_o <= addr_sel == SEL_SWAP && pwrite && pwdata[0] && pstrb[0];
    end else if (!access || pready) begin
      tap_pending_o <= 1'b0;
    end
  end

  // Flag a transfer that met the register-block reset
  // The reset clears thr_pending_o and the shadows, so a swap write that met it is ended with
  // PSLVERR instead of waiting for its bank without holding off the level updates.
  always_ff @(posedge clk or negedge rst_apb_n) begin
    if (!rst_apb_n) begin
      reset_met_q <= 1'b1;
    end else if (!access || pready) begin
      reset_met_q <= 1'b0;
    end
  end

  assign swap_dropped = reset_met_q && sel_q == SEL_SWAP && pwrite;
  assign access_error = error_q || swap_dropped;

  // Hold PREADY for per-lane reads, for swaps of a bank in flight and for data-path targets in
  // the data-path reset
  assign access = psel && penable;
  assign datapath_wait = datapath_q && !dp_released_i;
  assign pready = apb_released_i && access
      && (access_error || !(lane_wait || swap_wait || datapath_wait));
  assign pslverr = pready && access_error;
  assign write_done = pready && pwrite && !access_error;
  assign read_done = pready && !pwrite && !access_error;

  // Select the read data
  always_comb begin
    read_value = '0;
    unique case (sel_q)
      SEL_RW: read_value = config_rdata_i;
      SEL_ID: read_value = ID_VALUE;
      SEL_BUILD: begin
        read_value[0] = MLSE_EN;
        read_value[1] = MON_EN;
        read_value[15:8] = 8'(MLSE_WARM);
        read_value[23:16] = 8'(MLSE_LOOK);
      end
      SEL_LANES: read_value = word_t'(N_LANES);
      SEL_IRQ_STATUS, SEL_STATUS, SEL_AGC_CODE, SEL_BL_VALUE, SEL_ADC_SAT_CNT, SEL_FFE_SAT_CNT,
          SEL_ERR_SAT_CNT, SEL_CDR_FREQ, SEL_CDR_PHASE, SEL_CDR_FD_STATUS, SEL_PRBS_ERR_CNT,
          SEL_PRBS_LOS_CNT, SEL_LEVEL_UPD_CNT:
      read_value = status_rdata_i;
      SEL_SWAP, SEL_TAP_SHADOW, SEL_TAP_ACTIVE, SEL_THR_SHADOW, SEL_THR_ACTIVE:
      read_value = shadow_rdata_i;
      SEL_LANE: read_value = lane_rdata_i;
      SEL_MON: read_value = mon_rdata_i;
      SEL_SEARCH_STATUS: read_value = status_rdata_i;
      default: ;
    endcase
  end

  assign prdata = read_done ? read_value : '0;

  // Monitor register port
  assign mon_req_o.write = write_done && sel_q == SEL_MON;
  assign mon_req_o.read = read_done && sel_q == SEL_MON;
  assign mon_req_o.index = mon_index_q;
  assign mon_req_o.wdata = pwdata;
  assign mon_req_o.strb = pstrb;

  // Mask the command bits with their byte strobe
  assign command_bits = pwdata[IRQ_W-1:0] & {IRQ_W{pstrb[0]}};

endmodule
