// DFE against a serial slicer

module jw_dfe_formal
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input jw_y_t          [N_LANES-1:0] y_i,
    input jw_flags_t                    y_flags_i,
    input logic           [N_LANES-1:0] y_sat_lane_i,
    input jw_sat_limit_t                sat_limit_i,
    input jw_thr_tables_t               tables_i,
    input logic                         clear_sat_i
);

  localparam int DFE_LAT = STAGE_DFE - STAGE_Y;
  localparam int E_MAX = 2 ** (E_W - 1) - 1;
  localparam int E_MIN = -(2 ** (E_W - 1));
  localparam jw_thr_tables_t TABLES_DEFAULT = jw_thr_tables(THR_BANK_DEFAULT);

  typedef jw_ref_t [N_THR-1:0][N_LEVELS-1:0] spec_thr_t;
  typedef jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_table_t;

  jw_d_t     [N_LANES-1:0] dfe_formal_d;
  jw_e_t     [N_LANES-1:0] dfe_formal_e;
  jw_y_t     [N_LANES-1:0] dfe_formal_y;
  jw_d_t                   dfe_formal_d_prev;
  jw_flags_t               dfe_formal_flags;

  jw_dfe #(
      .N_LANES(N_LANES)
  ) u_dfe (
      .clk            (clk),
      .rst_n          (rst_n),
      .y_i            (y_i),
      .y_flags_i      (y_flags_i),
      .y_sat_lane_i   (y_sat_lane_i),
      .sat_limit_i    (sat_limit_i),
      .tables_i       (tables_i),
      .d_o            (dfe_formal_d),
      .e_o            (dfe_formal_e),
      .y_o            (dfe_formal_y),
      .d_prev_o       (dfe_formal_d_prev),
      .flags_o        (dfe_formal_flags),
      .sat_lane_o     (),
      .sat_over_o     (),
      .clear_sat_i    (clear_sat_i),
      .err_sat_count_o()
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

  // Count the cycles out of reset
  logic [DFE_LAT:0] running_q = '0;

  always_ff @(posedge clk) begin
    running_q <= {running_q[DFE_LAT-1:0], rst_n};
  end

  // Hold the tables in the cycle after a marked word, as the level estimator does
  logic           table_mark;
  logic           table_mark_q;
  jw_thr_tables_t tables_q;

  assign table_mark = y_flags_i.thr_mark || y_flags_i.upd_mark;

  always_ff @(posedge clk) begin
    table_mark_q <= table_mark;
    tables_q     <= tables_i;
  end

  always_comb begin
    if (started_q && rst_n && table_mark_q) begin
      assume (tables_i == tables_q);
    end
  end

  // Track the tables in effect for each word
  spec_thr_t  spec_thr_active_q;
  spec_thr_t  spec_thr_in_effect;
  ref_table_t ref_active_q;
  ref_table_t ref_in_effect;

  assign spec_thr_in_effect = table_mark ? tables_i.spec_thr : spec_thr_active_q;
  assign ref_in_effect = table_mark ? tables_i.ref_val : ref_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_thr_active_q <= TABLES_DEFAULT.spec_thr;
      ref_active_q      <= TABLES_DEFAULT.ref_val;
    end else if (table_mark) begin
      spec_thr_active_q <= tables_i.spec_thr;
      ref_active_q      <= tables_i.ref_val;
    end
  end

  // Decide the word one symbol at a time
  // Each lane is sliced against all four threshold sets and takes the set of the decision before
  // it. The slicers read the thresholds that the design selected, which the first lemma below
  // ties to the model, so that the solver compares identical comparators.
  jw_d_t                             carry_q;
  jw_d_t [N_LANES-1:0][N_LEVELS-1:0] slice_d;
  jw_d_t [N_LANES-1:0]               serial_d;

  always_comb begin
    jw_ref_t y_wide;
    for (int lane = 0; lane < N_LANES; lane++) begin
      y_wide = jw_ref_t'(y_i[lane]);
      for (int b = 0; b < N_LEVELS; b++) begin
        slice_d[lane][b] = D_W'(y_wide > u_dfe.compare_spec_thr[0][b])
            + D_W'(y_wide > u_dfe.compare_spec_thr[1][b])
            + D_W'(y_wide > u_dfe.compare_spec_thr[2][b]);
      end
    end
  end

  always_comb begin
    serial_d[0] = slice_d[0][carry_q];
    for (int lane = 1; lane < N_LANES; lane++) begin
      serial_d[lane] = slice_d[lane][serial_d[lane-1]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else begin
      carry_q <= serial_d[N_LANES-1];
    end
  end

  // Delay the reference to S10
  jw_d_t      [DFE_LAT-1:0][N_LANES-1:0] serial_d_q;
  jw_y_t      [DFE_LAT-1:0][N_LANES-1:0] y_q;
  jw_d_t      [DFE_LAT-1:0]              carry_used_q;
  jw_flags_t  [DFE_LAT-1:0]              flags_q;
  ref_table_t [DFE_LAT-1:0]              ref_q;

  always_ff @(posedge clk) begin
    serial_d_q   <= {serial_d_q[DFE_LAT-2:0], serial_d};
    y_q          <= {y_q[DFE_LAT-2:0], y_i};
    carry_used_q <= {carry_used_q[DFE_LAT-2:0], carry_q};
    flags_q      <= {flags_q[DFE_LAT-2:0], y_flags_i};
    ref_q        <= {ref_q[DFE_LAT-2:0], ref_in_effect};
  end

  // Form the errors of the S10 word from its decision pairs
  // The references are read from a copy of the design's error-stage table, which the second
  // lemma below ties to the model, for the same reason as the slicers.
  ref_table_t               ref_stage_q;
  jw_e_t      [N_LANES-1:0] serial_e;

  always_ff @(posedge clk) begin
    ref_stage_q <= u_dfe.ref_s9;
  end

  always_comb begin
    jw_d_t previous;
    logic signed [REF_W:0] diff;
    previous = dfe_formal_d_prev;
    for (int lane = 0; lane < N_LANES; lane++) begin
      diff = (REF_W + 1)'(dfe_formal_y[lane])
          - (REF_W + 1)'(ref_stage_q[dfe_formal_d[lane]][previous]);
      if (diff > (REF_W + 1)'(E_MAX)) begin
        serial_e[lane] = E_W'(E_MAX);
      end else if (diff < (REF_W + 1)'(E_MIN)) begin
        serial_e[lane] = E_W'(E_MIN);
      end else begin
        serial_e[lane] = E_W'(diff);
      end
      previous = dfe_formal_d[lane];
    end
  end

  // Check the lemmas on the tables
  always_comb begin
    if (started_q) begin
      assert (u_dfe.compare_spec_thr == spec_thr_in_effect);
    end
    if (started_q && rst_n && (&running_q[1:0])) begin
      assert (u_dfe.ref_s9 == ref_q[DFE_LAT-2]);
    end
  end

  // Compare every word that entered and left out of reset
  always_comb begin
    if (started_q && rst_n && (&running_q)) begin
      assert (dfe_formal_d == serial_d_q[DFE_LAT-1]);
      assert (dfe_formal_d_prev == carry_used_q[DFE_LAT-1]);
      assert (dfe_formal_e == serial_e);
      assert (dfe_formal_y == y_q[DFE_LAT-1]);
      assert (dfe_formal_flags == flags_q[DFE_LAT-1]);
    end
  end

  // Reach a marked word whose decisions span the levels
  always_comb begin
    if (started_q && rst_n && (&running_q)) begin
      cover (dfe_formal_flags.thr_mark && dfe_formal_d_prev == 2'd3 && dfe_formal_d[0] == 2'd0
          && dfe_formal_d[N_LANES-1] == 2'd2);
    end
  end

endmodule
