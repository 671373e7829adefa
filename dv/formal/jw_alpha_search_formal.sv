// Alpha search bound and state proof

module jw_alpha_search_formal
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input jw_level_cfg_t               cfg_i,
    input logic                        cdr_lock_i,
    input logic                        restore_i,
    input logic                        first_capture_i,
    input logic                        reload_i,
    input logic          [N_LANES-1:0] lane_ok_i,
    input jw_e_t         [N_LANES-1:0] e_i,
    input logic          [ALPHA_W-1:0] table_alpha_i,
    input logic                        considered_i
);

  logic search_formal_on;
  logic [ALPHA_W-1:0] search_formal_value;
  jw_search_status_t search_formal_status;

  jw_alpha_search #(
      .N_LANES(N_LANES),
      .MLSE_EN(1'b1)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_i          (cfg_i),
      .cdr_lock_i     (cdr_lock_i),
      .restore_i      (restore_i),
      .first_capture_i(first_capture_i),
      .reload_i       (reload_i),
      .lane_ok_i      (lane_ok_i),
      .e_i            (e_i),
      .table_alpha_i  (table_alpha_i),
      .considered_i   (considered_i),
      .search_on_o    (search_formal_on),
      .value_o        (search_formal_value),
      .status_o       (search_formal_status)
  );

  // Start from reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Keep the values of the cycle before
  jw_search_state_e state_prev;
  logic [ALPHA_W-1:0] centre_prev;
  logic [ALPHA_W-1:0] value_prev;
  logic [ALPHA_W-1:0] alpha_max_prev;
  logic step_prev;
  logic enter_prev;
  logic rst_prev;

  always_ff @(posedge clk) begin
    state_prev <= search_formal_status.state;
    centre_prev <= search_formal_status.centre;
    value_prev <= search_formal_value;
    alpha_max_prev <= cfg_i.alpha_max;
    step_prev <= u_search.step && !u_search.restart;
    enter_prev     <= search_formal_status.state == SEARCH_PRE && !u_search.restart
        && cdr_lock_i && !cfg_i.alpha_freeze;
    rst_prev <= rst_n;
  end

  always_comb begin
    // Keep the search value within 0 to alpha_max
    assert (search_formal_value <= cfg_i.alpha_max);
    assert (search_formal_on == (search_formal_status.state != SEARCH_PRE));

    // Keep at most one group in the compare, and count nothing while it runs
    assert ((u_search.compare_valid_q & (u_search.compare_valid_q - 1'b1)) == '0);
    if (u_search.in_flight) begin
      assert (!u_search.counts);
      assert (u_search.block_q == '0 && u_search.count_q == '0);
    end

    if (started_q && rst_n && rst_prev) begin
      // Move between states only as PRE to RUN to HELD, or back to PRE
      assert (search_formal_status.state != 2'd3);
      if (state_prev == SEARCH_PRE) begin
        assert (search_formal_status.state != SEARCH_HELD);
      end
      if (state_prev == SEARCH_HELD) begin
        assert (search_formal_status.state != SEARCH_RUN);
      end

      // Change the centre only at the start and at a step, within alpha_max
      if (search_formal_status.centre != centre_prev) begin
        assert (enter_prev || step_prev);
        assert (search_formal_status.centre <= alpha_max_prev);
      end

      // Step by one grid step at most
      if (step_prev && centre_prev <= alpha_max_prev) begin
        assert ((ALPHA_W + 1)'(search_formal_status.centre) <= (ALPHA_W + 1)'(centre_prev) + 1'b1);
        assert ((ALPHA_W + 1)'(search_formal_status.centre) + 1'b1 >= (ALPHA_W + 1)'(centre_prev));
      end

      // Hold the value steady in HELD
      if (state_prev == SEARCH_HELD && search_formal_status.state == SEARCH_HELD
          && cfg_i.alpha_max == alpha_max_prev) begin
        assert (search_formal_value == value_prev);
      end
    end
  end

  // Reach a step down, a step at the bound and the hold
  always_comb begin
    if (started_q && rst_n && rst_prev) begin
      cover (step_prev && (ALPHA_W + 1)'(search_formal_status.centre) + 1'b1
          == (ALPHA_W + 1)'(centre_prev));
      cover (step_prev && u_search.blocked);
      cover (state_prev == SEARCH_RUN && search_formal_status.state == SEARCH_HELD);
    end
  end

endmodule
