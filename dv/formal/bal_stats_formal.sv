// Statistics counter proof harness

module bal_stats_formal
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter bit HIST = 1'b0
) (
    input logic                          clk,
    input logic                          regs_stats_rd_valid,
    input stat_sel_t                     regs_stats_rd_sel,
    input logic                          cpl_stats_commit_valid,
    input cpl_record_t                   cpl_stats_commit_record,
    input job_result_t [1:0]             core_stats_result,
    input logic        [1:0]             core_stats_result_valid,
    input logic        [1:0]             core_stats_busy,
    input logic                          recovery_stats_stale,
    input stat_sel_t                     watch_sel
);

  localparam int unsigned CORES = 2;
  localparam int unsigned SETTLE = 6;
  localparam int unsigned QUIET = 5;

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_FIRST_LO,
    PHASE_FIRST_HI_WAIT,
    PHASE_FIRST_HI,
    PHASE_COUNT,
    PHASE_SECOND_LO,
    PHASE_SECOND_HI_WAIT,
    PHASE_SECOND_HI
  } phase_e;

  logic                      stats_regs_rd_valid;
  logic [AXIL_DATA_BITS-1:0] stats_regs_rd_data;

  // No reset, so every counter, latch and pipeline register starts at any value.
  bal_stats #(
      .BUILD(BUILD_LARGE)
  ) u_stats (
      .clk                     (clk),
      .rst_n                   (1'b1),
      .regs_stats_clear        (1'b0),
      .regs_stats_rd_valid     (regs_stats_rd_valid),
      .regs_stats_rd_sel       (regs_stats_rd_sel),
      .stats_regs_rd_valid     (stats_regs_rd_valid),
      .stats_regs_rd_data      (stats_regs_rd_data),
      .cpl_stats_commit_valid  (cpl_stats_commit_valid),
      .cpl_stats_commit_record (cpl_stats_commit_record),
      .core_stats_result       (core_stats_result),
      .core_stats_result_valid (core_stats_result_valid),
      .core_stats_busy         (core_stats_busy),
      .recovery_stats_stale    (recovery_stats_stale)
  );

  // Classify the selects
  function automatic logic select_valid(stat_sel_t sel);
    return sel.group inside {STAT_GROUP_STATUS, STAT_GROUP_ZERO_TO_ONE, STAT_GROUP_ONE_TO_ZERO,
                             STAT_GROUP_CORE_BUSY, STAT_GROUP_HISTOGRAM, STAT_GROUP_RR_STALE} &&
           (sel.group != STAT_GROUP_STATUS || sel.index < 4) &&
           (sel.group inside {STAT_GROUP_ZERO_TO_ONE, STAT_GROUP_ONE_TO_ZERO, STAT_GROUP_CORE_BUSY} || !sel.high);
  endfunction

  function automatic logic select_wide(stat_sel_t sel);
    return sel.group inside {STAT_GROUP_ZERO_TO_ONE, STAT_GROUP_ONE_TO_ZERO, STAT_GROUP_CORE_BUSY};
  endfunction

  // Name the selected counter
  function automatic logic same_counter(stat_sel_t a, stat_sel_t b);
    logic same;
    same = a.group == b.group;
    if (a.group == STAT_GROUP_STATUS) same = same && a.index[1:0] == b.index[1:0];
    if (a.group == STAT_GROUP_CORE_BUSY) same = same && a.core == b.core;
    if (a.group == STAT_GROUP_HISTOGRAM) same = same && a.core == b.core && a.index == b.index;
    return same;
  endfunction

  // Hold the watched counter
  logic      started_q = 1'b0;
  stat_sel_t watch_q;
  logic      wide;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_q   <= watch_sel;
  end

  assign wide = select_wide(watch_sel);

  // A core reports at least one iteration for a converged decode
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      if (core_stats_result_valid[c] && core_stats_result[c].status == STATUS_OK)
        assume (core_stats_result[c].iterations != '0);
    end
  end

  always_comb begin
    assume (select_valid(watch_sel));
    assume (!watch_sel.high);
    assume ((watch_sel.group == STAT_GROUP_HISTOGRAM) == HIST);
    if (started_q) assume (watch_sel == watch_q);
  end

  // Add the watched counter's increment of this cycle, from the interface specification
  logic [63:0] increment;

  always_comb begin
    increment = '0;
    unique case (watch_sel.group)
      STAT_GROUP_STATUS:
      increment = 64'(cpl_stats_commit_valid && cpl_stats_commit_record.status == status_e'(watch_sel.index[1:0]));
      STAT_GROUP_ZERO_TO_ONE: if (cpl_stats_commit_valid) increment = 64'(cpl_stats_commit_record.zero_to_one);
      STAT_GROUP_ONE_TO_ZERO: if (cpl_stats_commit_valid) increment = 64'(cpl_stats_commit_record.one_to_zero);
      STAT_GROUP_CORE_BUSY: increment = 64'(core_stats_busy[watch_sel.core]);
      STAT_GROUP_HISTOGRAM: begin
        if (core_stats_result_valid[watch_sel.core]) begin
          if (watch_sel.index == '0)
            increment = 64'(core_stats_result[watch_sel.core].status == STATUS_UNCORRECTABLE);
          else
            increment = 64'(core_stats_result[watch_sel.core].status == STATUS_OK &&
                            core_stats_result[watch_sel.core].iterations == ITER_BITS'(watch_sel.index));
        end
      end
      STAT_GROUP_RR_STALE: increment = 64'(recovery_stats_stale);
      default: ;
    endcase
  end

  // Track the harness reads
  logic [7:0]      cycle_q = '0;
  logic            read_1_q = 1'b0;
  logic            read_2_q = 1'b0;
  stat_sel_t       sel_1_q;
  stat_sel_t       sel_2_q;
  logic [QUIET-1:0] event_history_q = '0;
  logic            watch_lo;
  logic            watch_hi;
  logic            wide_lo;

  always_ff @(posedge clk) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
    read_1_q        <= regs_stats_rd_valid;
    read_2_q        <= read_1_q;
    sel_1_q         <= regs_stats_rd_sel;
    sel_2_q         <= sel_1_q;
    event_history_q <= {event_history_q[QUIET-2:0], increment != '0};
  end

  assign watch_lo = regs_stats_rd_valid && same_counter(regs_stats_rd_sel, watch_sel) && !regs_stats_rd_sel.high;
  assign watch_hi = regs_stats_rd_valid && same_counter(regs_stats_rd_sel, watch_sel) && regs_stats_rd_sel.high;
  assign wide_lo  = regs_stats_rd_valid && select_wide(regs_stats_rd_sel) && !regs_stats_rd_sel.high;

  // Read the watched counter's low word only in a quiet window
  always_comb begin
    if (regs_stats_rd_valid) begin
      assume (same_counter(regs_stats_rd_sel, watch_sel));
      assume (select_wide(watch_sel) || !regs_stats_rd_sel.high);
      assume (cycle_q >= 8'(SETTLE));
      assume (!read_1_q && !read_2_q);
    end
    if (watch_lo) assume (event_history_q == '0 && increment == '0);
    if (read_1_q && same_counter(sel_1_q, watch_sel) && !sel_1_q.high) assume (increment == '0);
  end

  // Compare two samples of the watched counter with the events between them
  phase_e      phase_q = PHASE_IDLE;
  logic [31:0] first_lo_q;
  logic [15:0] first_hi_q;
  logic [31:0] second_lo_q;
  logic [63:0] added_q;
  logic [63:0] first_value;
  logic [63:0] second_value;
  logic [63:0] expected;
  logic [63:0] limit;
  logic        watch_response_lo;
  logic        watch_response_hi;

  assign watch_response_lo = read_2_q && same_counter(sel_2_q, watch_sel) && !sel_2_q.high;
  assign watch_response_hi = read_2_q && same_counter(sel_2_q, watch_sel) && sel_2_q.high;
  assign limit             = wide ? 64'h0000_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
  assign first_value       = wide ? {16'h0, first_hi_q, first_lo_q} : {32'h0, first_lo_q};
  assign expected          = (first_value + added_q > limit) ? limit : first_value + added_q;

  always_comb begin
    second_value = {32'h0, second_lo_q};
    if (phase_q == PHASE_SECOND_LO) second_value = {32'h0, stats_regs_rd_data};
    if (phase_q == PHASE_SECOND_HI) second_value = {16'h0, stats_regs_rd_data[15:0], second_lo_q};
  end

  // Start from the first sample with no watched event before it, and allow two event cycles after it, so
  // the solver compares one or two saturating additions from any starting value
  logic [1:0] event_cycles_q = '0;

  always_ff @(posedge clk) begin
    if (increment != '0 && event_cycles_q != 2'd3) event_cycles_q <= event_cycles_q + 1'b1;
  end

  always_comb begin
    if (phase_q == PHASE_IDLE || event_cycles_q >= 2'd2) assume (increment == '0);
  end

  // Keep the low word latched between a watched low read and its high read
  always_comb begin
    if (phase_q inside {PHASE_FIRST_HI_WAIT, PHASE_FIRST_HI, PHASE_SECOND_HI_WAIT, PHASE_SECOND_HI})
      assume (!wide_lo);
    if (phase_q inside {PHASE_FIRST_LO, PHASE_SECOND_LO}) assume (!regs_stats_rd_valid || !wide_lo);
  end

  always_ff @(posedge clk) begin
    if (phase_q inside {PHASE_FIRST_LO, PHASE_FIRST_HI_WAIT, PHASE_FIRST_HI, PHASE_COUNT})
      added_q <= added_q + increment;

    unique case (phase_q)
      PHASE_IDLE: begin
        added_q <= '0;
        if (watch_lo) phase_q <= PHASE_FIRST_LO;
      end
      PHASE_FIRST_LO: begin
        if (watch_response_lo) begin
          first_lo_q <= stats_regs_rd_data;
          phase_q    <= wide ? PHASE_FIRST_HI_WAIT : PHASE_COUNT;
        end
      end
      PHASE_FIRST_HI_WAIT: if (watch_hi) phase_q <= PHASE_FIRST_HI;
      PHASE_FIRST_HI: begin
        if (watch_response_hi) begin
          first_hi_q <= stats_regs_rd_data[15:0];
          phase_q    <= PHASE_COUNT;
        end
      end
      PHASE_COUNT: if (watch_lo) phase_q <= PHASE_SECOND_LO;
      PHASE_SECOND_LO: begin
        if (watch_response_lo) begin
          second_lo_q <= stats_regs_rd_data;
          phase_q     <= wide ? PHASE_SECOND_HI_WAIT : PHASE_IDLE;
        end
      end
      PHASE_SECOND_HI_WAIT: if (watch_hi) phase_q <= PHASE_SECOND_HI;
      PHASE_SECOND_HI: if (watch_response_hi) phase_q <= PHASE_IDLE;
      default: ;
    endcase
  end

  always_comb begin
    if (cycle_q >= 8'(SETTLE)) begin
      // Answers two cycles after requests
      assert (stats_regs_rd_valid == read_2_q);

      // A sample equals the first plus the events between, held at the largest value
      if (phase_q == PHASE_SECOND_LO && watch_response_lo && !wide) assert (second_value == expected);
      if (phase_q == PHASE_SECOND_HI && watch_response_hi) assert (second_value == expected);
    end
  end

  // Reach saturation and a carry
  always_comb begin
    if (cycle_q >= 8'(SETTLE)) begin
      cover (phase_q == PHASE_SECOND_HI && watch_response_hi && first_value + added_q > limit);
      cover (phase_q == PHASE_SECOND_LO && watch_response_lo && !wide && first_value + added_q > limit);
      cover (phase_q == PHASE_SECOND_HI && watch_response_hi && second_value[47:32] != first_value[47:32] &&
             expected < limit);
    end
  end

endmodule
