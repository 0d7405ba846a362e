// Statistics checker

module bal_stats_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned CORES = 2
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 regs_stats_rd_valid,
    input logic                                                 stats_regs_rd_valid,
    input logic                                                 clear_q,
    input logic        [         CORES-1:0]                     core_stats_result_valid,
    input job_result_t [         CORES-1:0]                     core_stats_result,
    input logic        [               3:0][     STAT_BITS-1:0] status_count_q,
    input logic        [     STAT_WIDE-1:0][STAT_WIDE_BITS-1:0] wide_count_q,
    input logic                                                 regs_stats_clear,
    input stat_sel_t                                            regs_stats_rd_sel,
    input logic        [AXIL_DATA_BITS-1:0]                     stats_regs_rd_data,
    input logic                                                 cpl_stats_commit_valid,
    // The counters take only the status and the two bit counts of a record
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_record_t                                          cpl_stats_commit_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [         CORES-1:0]                     core_stats_busy,
    input logic                                                 recovery_stats_stale
);

  // Every read is answered exactly two cycles after its request
  assert property (@(posedge clk) disable iff (!rst_n) regs_stats_rd_valid |-> ##2 stats_regs_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n) stats_regs_rd_valid |-> $past(
      regs_stats_rd_valid, 2
  ));

  // A read is not requested while one is in flight
  assert property (@(posedge clk) disable iff (!rst_n) regs_stats_rd_valid |=> !regs_stats_rd_valid ##1
                                                        !regs_stats_rd_valid);

  // Nonzero iterations on convergence
  for (genvar c = 0; c < CORES; c++) begin : g_result
    assert property (@(posedge clk) disable iff (!rst_n)
      core_stats_result_valid[c] && (core_stats_result[c].status == STATUS_OK) |->
        (core_stats_result[c].iterations != '0));
  end

  // Counters only grow between clears
  for (genvar s = 0; s < 4; s++) begin : g_status
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        clear_q
    ) |-> (status_count_q[s] >= $past(
        status_count_q[s]
    )));
  end

  for (genvar w = 0; w < STAT_WIDE; w++) begin : g_wide
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        clear_q
    ) |-> (wide_count_q[w] >= $past(
        wide_count_q[w]
    )));
  end

  // Port model of every counter
  // The saturated event counts up to each cycle and up to four cycles earlier
  // bound what a read may return.
  localparam int unsigned COUNTERS = 4 + 2 + STAT_CORES + STAT_CORES * STAT_BINS + 1;
  localparam int unsigned STALE_INDEX = COUNTERS - 1;
  localparam int unsigned SETTLE = 4;

  longint unsigned       events_q        [COUNTERS];
  longint unsigned       history_q       [COUNTERS] [SETTLE];
  longint unsigned       adds            [COUNTERS];
  int                    since_clear_q;
  logic            [1:0] read_q;
  stat_sel_t             read_sel_q      [       2];
  longint unsigned       read_low_q      [       2];
  longint unsigned       read_high_q     [       2];
  int                    latch_counter_q;
  longint unsigned       latch_low_q;
  longint unsigned       latch_high_q;

  // Name the counter of a select, whichever word it reads
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int counter_of(stat_sel_t sel);
    unique case (sel.group)
      STAT_GROUP_STATUS:      return int'(sel.index[1:0]);
      STAT_GROUP_ZERO_TO_ONE: return 4;
      STAT_GROUP_ONE_TO_ZERO: return 5;
      STAT_GROUP_CORE_BUSY:   return 6 + int'(sel.core);
      STAT_GROUP_HISTOGRAM:   return 6 + STAT_CORES + STAT_BINS * int'(sel.core) + int'(sel.index);
      default:                return STALE_INDEX;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic longint unsigned limit_of(int counter);
    return (counter inside {4, 5, 6, 7}) ? 64'hFFFF_FFFF_FFFF : 64'hFFFF_FFFF;
  endfunction

  // Add this cycle's events
  always_comb begin
    foreach (adds[i]) adds[i] = 0;
    if (cpl_stats_commit_valid) begin
      adds[int'(cpl_stats_commit_record.status)] = 1;
      adds[4] = longint'(cpl_stats_commit_record.zero_to_one);
      adds[5] = longint'(cpl_stats_commit_record.one_to_zero);
    end
    for (int c = 0; c < CORES; c++) begin
      if (core_stats_busy[c]) adds[6+c] = 1;
      if (core_stats_result_valid[c] && core_stats_result[c].status == STATUS_UNCORRECTABLE)
        adds[6+STAT_CORES+STAT_BINS*c] = 1;
      if (core_stats_result_valid[c] && core_stats_result[c].status == STATUS_OK)
        adds[6+STAT_CORES+STAT_BINS*c+int'(core_stats_result[c].iterations)] = 1;
    end
    if (recovery_stats_stale) adds[STALE_INDEX] = 1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (events_q[i]) events_q[i] <= 0;
      foreach (history_q[i, j]) history_q[i][j] <= 0;
      since_clear_q   <= 0;
      read_q          <= '0;
      latch_counter_q <= -1;
    end else begin
      // A clear drops every earlier event, and events of the clear cycle count after it
      for (int i = 0; i < COUNTERS; i++) begin
        events_q[i] <= (regs_stats_clear ? 0 : events_q[i]) + adds[i];
        history_q[i][0] <= regs_stats_clear ? 0 : events_q[i];
        for (int j = 1; j < SETTLE; j++)
        history_q[i][j] <= regs_stats_clear ? 0 : history_q[i][j-1];
      end
      since_clear_q <= regs_stats_clear ? 0 : (since_clear_q < 1000 ? since_clear_q + 1 : since_clear_q);

      // Sample the bounds at the handshake and keep them for the answer
      read_q <= {read_q[0], regs_stats_rd_valid};
      read_sel_q[0] <= regs_stats_rd_sel;
      read_sel_q[1] <= read_sel_q[0];
      read_low_q[0] <= history_q[counter_of(regs_stats_rd_sel)][SETTLE-1];
      read_high_q[0] <= events_q[counter_of(
          regs_stats_rd_sel
      )] + adds[counter_of(
          regs_stats_rd_sel
      )];
      read_low_q[1] <= read_low_q[0];
      read_high_q[1] <= read_high_q[0];
      if (regs_stats_rd_valid && !regs_stats_rd_sel.high &&
          regs_stats_rd_sel.group inside {STAT_GROUP_ZERO_TO_ONE, STAT_GROUP_ONE_TO_ZERO, STAT_GROUP_CORE_BUSY}) begin
        latch_counter_q <= counter_of(regs_stats_rd_sel);
        latch_low_q <= history_q[counter_of(regs_stats_rd_sel)][SETTLE-1];
        latch_high_q <= events_q[counter_of(
            regs_stats_rd_sel
        )] + adds[counter_of(
            regs_stats_rd_sel
        )];
      end
    end
  end

  function automatic longint unsigned saturated(longint unsigned value, int counter);
    return (value > limit_of(counter)) ? limit_of(counter) : value;
  endfunction

  // Check answers against bounds
  logic            answer_checked;
  logic            answer_in_bounds;
  longint unsigned answer;
  longint unsigned low_bound;
  longint unsigned high_bound;
  int              answer_counter;

  always_comb begin
    answer_counter   = counter_of(read_sel_q[1]);
    answer_checked   = read_q[1] && since_clear_q > int'(SETTLE) + 2;
    answer           = longint'(stats_regs_rd_data);
    low_bound        = saturated(read_low_q[1], answer_counter);
    high_bound       = saturated(read_high_q[1], answer_counter);
    answer_in_bounds = 1'b1;
    if (read_sel_q[1].group inside {STAT_GROUP_ZERO_TO_ONE, STAT_GROUP_ONE_TO_ZERO, STAT_GROUP_CORE_BUSY}) begin
      if (!read_sel_q[1].high) begin
        // The low word alone, unless a carry into the high word may have come between the bounds
        if (low_bound[63:32] == high_bound[63:32])
          answer_in_bounds = answer >= (low_bound & 64'hFFFF_FFFF) && answer <= (high_bound & 64'hFFFF_FFFF);
      end else if (latch_counter_q == answer_counter) begin
        // The high word latched by the last low read of this counter
        answer_in_bounds = answer >= (saturated(latch_low_q, answer_counter) >> 32) &&
            answer <= (saturated(latch_high_q, answer_counter) >> 32);
      end else begin
        answer_in_bounds = answer >= (low_bound >> 32) && answer <= (high_bound >> 32);
      end
    end else begin
      answer_in_bounds = answer >= low_bound && answer <= high_bound;
    end
  end

  // A read returns its counter within the events it may see, held at the largest value
  assert property (@(posedge clk) disable iff (!rst_n) answer_checked |-> answer_in_bounds);

  // A counter at its largest value stays there until a clear
  for (genvar s = 0; s < 4; s++) begin : g_status_saturate
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        clear_q
    ) && $past(
        status_count_q[s]
    ) == '1 |-> status_count_q[s] == '1);
  end

  for (genvar w = 0; w < STAT_WIDE; w++) begin : g_wide_saturate
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        clear_q
    ) && $past(
        wide_count_q[w]
    ) == '1 |-> wide_count_q[w] == '1);
  end

endmodule

bind bal_stats bal_stats_chk #(
    .CORES(CORES)
) u_bal_stats_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .regs_stats_rd_valid    (regs_stats_rd_valid),
    .stats_regs_rd_valid    (stats_regs_rd_valid),
    .clear_q                (clear_q),
    .core_stats_result_valid(core_stats_result_valid),
    .core_stats_result      (core_stats_result),
    .status_count_q         (status_count_q),
    .wide_count_q           (wide_count_q),
    .regs_stats_clear       (regs_stats_clear),
    .regs_stats_rd_sel      (regs_stats_rd_sel),
    .stats_regs_rd_data     (stats_regs_rd_data),
    .cpl_stats_commit_valid (cpl_stats_commit_valid),
    .cpl_stats_commit_record(cpl_stats_commit_record),
    .core_stats_busy        (core_stats_busy),
    .recovery_stats_stale   (recovery_stats_stale)
);
