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
    input logic          [N_LANES-1:0] lane_set_i,
    input jw_e_t         [N_LANES-1:0] e_i,
    input logic          [N_LANES-1:0] sat_lane_i,
    input logic                        tap_mark_i,
    input logic          [ALPHA_W-1:0] table_alpha_i,
    input logic                        considered_i
);

  logic search_formal_on;
  logic [ALPHA_W-1:0] search_formal_value;
  jw_search_step_t search_formal_step;
  jw_search_status_t search_formal_status;

  jw_alpha_search #(
      .N_LANES(N_LANES)
  ) u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_i          (cfg_i),
      .cdr_lock_i     (cdr_lock_i),
      .restore_i      (restore_i),
      .first_capture_i(first_capture_i),
      .reload_i       (reload_i),
      .lane_set_i     (lane_set_i),
      .e_i            (e_i),
      .sat_lane_i     (sat_lane_i),
      .tap_mark_i     (tap_mark_i),
      .table_alpha_i  (table_alpha_i),
      .considered_i   (considered_i),
      .search_on_o    (search_formal_on),
      .value_o        (search_formal_value),
      .step_o         (search_formal_step),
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
  logic moving_prev;
  logic up_prev;
  logic blocked_prev;
  logic entering_prev;
  logic rst_prev;

  always_ff @(posedge clk) begin
    state_prev <= search_formal_status.state;
    centre_prev <= search_formal_status.centre;
    value_prev <= search_formal_value;
    alpha_max_prev <= cfg_i.alpha_max;
    moving_prev    <= u_search.step && !u_search.restart && !u_search.blocked
        && (u_search.step_down || u_search.step_up);
    up_prev <= u_search.step_up;
    blocked_prev <= u_search.step && !u_search.restart && u_search.blocked;
    entering_prev <= u_search.entering;
    rst_prev <= rst_n;
  end

  always_comb begin
    // Keep the search value within 0 to alpha_max
    assert (search_formal_value <= cfg_i.alpha_max);
    assert (search_formal_on == (search_formal_status.state != SEARCH_PRE));

    // Keep at most one block in the compare, and count nothing while it runs
    assert ((u_search.compare_valid_q & (u_search.compare_valid_q - 1'b1)) == '0);
    if (u_search.in_flight) begin
      assert (!u_search.counts);
      assert (u_search.count_q == '0);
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

      // Change the centre only at the start, within alpha_max, and at a step
      if (!entering_prev && !moving_prev) begin
        assert (search_formal_status.centre == centre_prev);
      end
      if (entering_prev) begin
        assert (search_formal_status.centre <= alpha_max_prev);
      end

      // Step by one grid step and pulse c[5] with it
      if (moving_prev) begin
        assert (search_formal_step.valid && search_formal_step.up == up_prev);
        if (up_prev) begin
          assert ((ALPHA_W + 1)'(search_formal_status.centre) == (ALPHA_W + 1)'(centre_prev) + 1'b1);
        end else begin
          assert ((ALPHA_W + 1)'(search_formal_status.centre) + 1'b1 == (ALPHA_W + 1)'(centre_prev));
        end
      end else begin
        assert (!search_formal_step.valid);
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
      cover (moving_prev && !up_prev);
      cover (blocked_prev);
      cover (state_prev == SEARCH_RUN && search_formal_status.state == SEARCH_HELD);
    end
  end

endmodule
