// Level table checker

module jw_front_level_checker
  import jw_rxdsp_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input jw_thr_bank_t                    thr_stage_i,
    input logic                            thr_swap_i,
    input logic                            thr_busy_i,
    input logic                            thr_pending_i,
    input jw_thr_bank_t                    table_bank,
    input logic                            issue,
    input logic                            upd_valid_q,
    input logic                            table_epoch_q,
    input logic                            cand_epoch,
    input logic                            thr_mark_s7,
    input logic                            upd_mark_s7,
    input jw_thr_tables_t                  tables_o,
    input jw_thr_bank_t                    bank_active_o,
    input logic                            cdr_enable_i,
    input logic                            captured_i,
    input jw_search_status_t               search_status_o,
    input logic              [ALPHA_W-1:0] search_adapt_value,
    input logic                            adapt_search_reload,
    input logic              [ALPHA_W-1:0] cand_alpha
);

  localparam int SETTLE_CYCLES = 2;
  localparam int HISTORY_W = $clog2(SETTLE_CYCLES + 2);
  localparam int MARK_DELAY = 3;

  // Track how long the table bank has held still
  jw_thr_bank_t                   bank_prev;
  jw_thr_bank_t                   active_prev;
  jw_thr_tables_t                 tables_expected;
  logic           [HISTORY_W-1:0] bank_still;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_still <= '0;
    end else if (table_bank != bank_prev) begin
      bank_still <= '0;
    end else if (bank_still != HISTORY_W'(SETTLE_CYCLES)) begin
      bank_still <= bank_still + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    bank_prev   <= table_bank;
    active_prev <= bank_active_o;
  end

  assign tables_expected = jw_thr_tables(table_bank);

  // Count the cycles in which the held search value has reached the alpha accumulator
  localparam int HELD_CYCLES = 3;
  localparam int HELD_W = $clog2(HELD_CYCLES + 1);
  logic [ HELD_W-1:0] held_run;
  logic [ALPHA_W-1:0] search_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_run <= '0;
    end else if (search_status_o.state != SEARCH_HELD || adapt_search_reload
        || (cdr_enable_i && !captured_i) || search_adapt_value != search_prev) begin
      held_run <= '0;
    end else if (held_run != HELD_W'(HELD_CYCLES)) begin
      held_run <= held_run + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    search_prev <= search_adapt_value;
  end

  // The assertions sample the asynchronous reset, which is intended
  /* verilator lint_off SYNCASYNCNET */

  // Staged tables follow the table bank two cycles later
  a_tables_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_still >= HISTORY_W'(SETTLE_CYCLES - 1)) && (table_bank == bank_prev)
      |-> (tables_o == tables_expected))
  else $error("staged tables do not match the table bank");

  // The active bank loads on a marked word only
  a_bank_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      thr_mark_s7 || upd_mark_s7 |=> (bank_active_o == bank_prev))
  else $error("active bank not loaded on the mark");

  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !thr_mark_s7 && !upd_mark_s7 |=> (bank_active_o == active_prev))
  else $error("active bank changed without a mark");

  // Updates wait for an idle bank and never meet a swap
  a_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> !thr_busy_i && !thr_pending_i && !thr_swap_i)
  else $error("table update issued while the threshold bank was busy");

  a_issue_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> cand_epoch == table_epoch_q)
  else $error("table update issued from an old epoch");

  // The update mark follows the issue on the S7 word
  a_mark_delay :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ##MARK_DELAY upd_mark_s7)
  else $error("update mark missing three cycles after the issue");

  // The table bank holds while a mark is in flight
  a_bank_busy_still :
  assert property (@(posedge clk) disable iff (!rst_n) thr_busy_i && $past(
      thr_busy_i
  ) |-> table_bank == bank_prev)
  else $error("table bank changed while a mark was in flight");

  a_update_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) thr_swap_i |=> !upd_valid_q)
  else $error("a swap did not drop the last update");

  // A held search whose value is in the tables asks for no alpha update
  a_held_no_alpha_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_run == HELD_W'(HELD_CYCLES) && table_bank.alpha == search_adapt_value
      |-> cand_alpha == table_bank.alpha)
  else $error("held alpha search asked for an alpha update");

  a_stage_follow :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_valid_q |-> table_bank == thr_stage_i)
  else $error("table bank differs from the staging bank without an update");
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind jw_level_est jw_front_level_checker u_level_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .thr_stage_i        (thr_stage_i),
    .thr_swap_i         (thr_swap_i),
    .thr_busy_i         (thr_busy_i),
    .thr_pending_i      (thr_pending_i),
    .table_bank         (table_bank),
    .issue              (issue),
    .upd_valid_q        (upd_valid_q),
    .table_epoch_q      (table_epoch_q),
    .cand_epoch         (cand_epoch),
    .thr_mark_s7        (y_flags_o.thr_mark),
    .upd_mark_s7        (y_flags_o.upd_mark),
    .tables_o           (tables_o),
    .bank_active_o      (bank_active_o),
    .cdr_enable_i       (cdr_enable_i),
    .captured_i         (captured_i),
    .search_status_o    (search_status_o),
    .search_adapt_value (search_adapt_value),
    .adapt_search_reload(adapt_search_reload),
    .cand_alpha         (cand_alpha)
);
