// Windowed MLSE

module jw_mlse
  import jw_rxdsp_pkg::*;
#(
    parameter int N_LANES = N_LANES_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  jw_y_t          [N_LANES-1:0] y_i,
    input  jw_d_t          [N_LANES-1:0] d_i,
    input  jw_flags_t                    flags_i,
    // Only the reference part of the tables is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  jw_thr_tables_t               tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output jw_d_t          [N_LANES-1:0] d_o,
    output jw_flags_t                    flags_o
);

  localparam int N_WINDOWS = N_LANES / MLSE_WIN;
  localparam int FLAG_STAGES = MLSE_LAT - 1;
  localparam jw_thr_tables_t TABLES_DEFAULT = jw_thr_tables(THR_BANK_DEFAULT);

  typedef jw_ref_t [N_LEVELS-1:0][N_LEVELS-1:0] ref_table_t;

  // Build checks
  if (N_LANES % MLSE_WIN != 0) begin : g_lanes_check
    $error("N_LANES must be a multiple of %0d", MLSE_WIN);
  end
  if (MLSE_WARM < 1 || MLSE_WARM >= N_LANES || MLSE_LOOK > N_LANES) begin : g_window_check
    $error("MLSE_WARM must lie in 1..N_LANES-1 and MLSE_LOOK in 0..N_LANES");
  end
  if (MLSE_LAT != MLSE_STEPS + 3) begin : g_latency_check
    $error("MLSE_LAT must be MLSE_STEPS + 3");
  end
  if ((2 ** (BM_DIFF_W - 1) - 1) ** 2 >= 2 ** BM_W) begin : g_branch_check
    $error("BM_W cannot hold the largest branch metric");
  end
  if (2 * (2 ** (BM_DIFF_W - 1) - 1) ** 2 >= 2 ** (PM_W - 1)) begin : g_metric_check
    $error("PM_W is too narrow for modulo path metrics");
  end

  // Hold word m and the tail of word m-1 while word m+1 is at the input.
  // Symbol and trellis flops have no reset, because every word flushes them within MLSE_LAT cycles.
  jw_y_t [  N_LANES-1:0] word_y_s11;
  jw_y_t [MLSE_WARM-1:0] tail_y_s11;

  always_ff @(posedge clk) begin
    word_y_s11 <= y_i;
    tail_y_s11 <= word_y_s11[N_LANES-1:N_LANES-MLSE_WARM];
  end

  // Keep the tentative decisions that start the warm-up of each window
  // Only the lanes just before each warm-up are read, and synthesis drops the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  jw_d_t [N_LANES-1:0] word_d_s11;
  jw_d_t [MLSE_WARM:0] tail_d_s11;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    word_d_s11 <= d_i;
    tail_d_s11 <= word_d_s11[N_LANES-1:N_LANES-MLSE_WARM-1];
  end

  // Swap in the staged references on a word marked by a swap or a table update
  ref_table_t [1:0] ref_bank;
  logic table_mark;
  logic epoch_s11;
  logic [1:0] bank_load;

  assign table_mark   = flags_i.thr_mark || flags_i.upd_mark;
  assign bank_load[0] = table_mark && epoch_s11;
  assign bank_load[1] = table_mark && !epoch_s11;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ref_bank[bank] <= TABLES_DEFAULT.ref_val;
      end else if (bank_load[bank]) begin
        ref_bank[bank] <= tables_i.ref_val;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_s11 <= 1'b0;
    end else if (table_mark) begin
      epoch_s11 <= !epoch_s11;
    end
  end

  // Carry the epoch of every word beside its trellis steps.
  // A bank is rewritten only after its last word has left the trellis, which needs marks at least
  // MLSE_STEPS-1 cycles apart. The in-flight rule of swaps and updates keeps them further apart.
  logic [MLSE_STEPS-1:0] step_epoch;
  logic [MLSE_STEPS-1:1] step_epoch_q;
  ref_table_t [MLSE_STEPS-1:0] step_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_epoch_q <= '0;
    end else begin
      step_epoch_q <= step_epoch[MLSE_STEPS-2:0];
    end
  end

  assign step_epoch = {step_epoch_q, epoch_s11};

  always_comb begin
    for (int step = 0; step < MLSE_STEPS; step++) begin
      step_ref[step] = ref_bank[step_epoch[step]];
    end
  end

  // Run the windows of word m
  jw_d_t [N_LANES-1:0] window_d;

  for (genvar window = 0; window < N_WINDOWS; window++) begin : g_window
    localparam int START = MLSE_WIN * window - MLSE_WARM - 1;
    jw_y_t [MLSE_STEPS-1:0] window_y;
    jw_d_t window_start;

    if (START < 0) begin : g_start_prev
      assign window_start = tail_d_s11[START+MLSE_WARM+1];
    end else begin : g_start_this
      assign window_start = word_d_s11[START];
    end

    // Gather symbols n0-W .. n0+15+T across the three words
    for (genvar step = 0; step < MLSE_STEPS; step++) begin : g_symbol
      localparam int OFFSET = MLSE_WIN * window - MLSE_WARM + step;
      if (OFFSET < 0) begin : g_prev
        assign window_y[step] = tail_y_s11[OFFSET+MLSE_WARM];
      end else if (OFFSET < N_LANES) begin : g_this
        assign window_y[step] = word_y_s11[OFFSET];
      end else begin : g_next
        assign window_y[step] = y_i[OFFSET-N_LANES];
      end
    end

    jw_mlse_window u_window (
        .clk    (clk),
        .y_i    (window_y),
        .start_i(window_start),
        .ref_i  (step_ref),
        .d_o    (window_d[MLSE_WIN*window+:MLSE_WIN])
    );
  end

  // Form the flags of word m from words m-1, m and m+1
  jw_flags_t flags_s11;
  logic prev_valid_s11;
  jw_flags_t word_flags;
  jw_flags_t [FLAG_STAGES-1:0] flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_s11 <= '0;
      prev_valid_s11 <= 1'b0;
    end else begin
      flags_s11 <= flags_i;
      prev_valid_s11 <= flags_s11.valid;
    end
  end

  always_comb begin
    word_flags = flags_s11;
    word_flags.valid = prev_valid_s11 && flags_s11.valid && flags_i.valid;
  end

  // Delay the flags to the decisions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      flags_q <= {flags_q[FLAG_STAGES-2:0], word_flags};
    end
  end

  // Register the decisions
  jw_d_t [N_LANES-1:0] d_q;

  always_ff @(posedge clk) begin
    d_q <= window_d;
  end

  assign d_o = d_q;
  assign flags_o = flags_q[FLAG_STAGES-1];

endmodule
