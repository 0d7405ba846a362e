// Statistics counters

module bal_stats
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned CORES = build_cores(BUILD)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             regs_stats_clear,
    input  logic                             regs_stats_rd_valid,
    input  stat_sel_t                        regs_stats_rd_sel,
    output logic                             stats_regs_rd_valid,
    output logic        [AXIL_DATA_BITS-1:0] stats_regs_rd_data,
    input  logic                             cpl_stats_commit_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the status and correction counts are counted
    input  cpl_record_t                      cpl_stats_commit_record,
    input  job_result_t [         CORES-1:0] core_stats_result,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [         CORES-1:0] core_stats_result_valid,
    input  logic        [         CORES-1:0] core_stats_busy,
    input  logic                             recovery_stats_stale
);

  localparam int unsigned STATUSES = 4;
  localparam int unsigned WIDE_BITS = $clog2(STAT_WIDE);
  localparam int unsigned HIGH_BITS = STAT_WIDE_BITS - STAT_BITS;
  localparam int unsigned AMOUNT_BITS = 14;
  localparam int unsigned ZERO_TO_ONE = 0;
  localparam int unsigned ONE_TO_ZERO = 1;
  localparam int unsigned CORE_BUSY = 2;

  // Saturating wide add
  function automatic logic [STAT_WIDE_BITS-1:0] wide_add(logic [STAT_WIDE_BITS-1:0] value,
                                                         logic [AMOUNT_BITS-1:0] amount);
    logic [STAT_WIDE_BITS:0] sum;
    sum = {1'b0, value} + (STAT_WIDE_BITS + 1)'(amount);
    return sum[STAT_WIDE_BITS] ? '1 : sum[STAT_WIDE_BITS-1:0];
  endfunction

  // Saturating increment
  function automatic logic [STAT_BITS-1:0] count_up(logic [STAT_BITS-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // Registered events
  logic                                                            clear_q;
  logic                                                            commit_valid_q;
  status_e                                                         commit_status_q;
  logic    [     STAT_WIDE-1:0][   AMOUNT_BITS-1:0]                wide_amount_q;
  logic    [     STAT_WIDE-1:0]                                    wide_event_q;
  logic                                                            stale_q;
  logic    [    STAT_CORES-1:0]                                    result_valid_q;
  logic    [    STAT_CORES-1:0][ STAT_BIN_BITS-1:0]                result_bin_q;

  // Counter registers
  logic    [      STATUSES-1:0][     STAT_BITS-1:0]                status_count_q;
  logic    [     STAT_WIDE-1:0][STAT_WIDE_BITS-1:0]                wide_count_q;
  logic    [     STAT_BITS-1:0]                                    stale_count_q;
  logic    [    STAT_CORES-1:0][     STAT_BINS-1:0][STAT_BITS-1:0] bin_q;

  // Histogram update stage
  logic    [    STAT_CORES-1:0]                                    update_valid_q;
  logic    [    STAT_CORES-1:0][ STAT_BIN_BITS-1:0]                update_bin_q;
  logic    [    STAT_CORES-1:0][     STAT_BITS-1:0]                update_value_q;
  logic    [    STAT_CORES-1:0][     STAT_BITS-1:0]                update_next;

  // Read stages
  logic                                                            read_valid_q;
  logic                                                            read_histogram_q;
  logic                                                            read_core_q;
  logic    [    STAT_CORES-1:0][     STAT_BITS-1:0]                read_bin_q;
  logic    [     STAT_BITS-1:0]                                    read_scalar_q;
  logic    [     STAT_BITS-1:0]                                    read_scalar;
  logic    [     WIDE_BITS-1:0]                                    read_wide;
  logic                                                            read_wide_high;
  logic                                                            read_wide_low;
  logic                                                            hold_valid_q;
  logic    [     WIDE_BITS-1:0]                                    hold_wide_q;
  logic    [     HIGH_BITS-1:0]                                    hold_high_q;
  logic                                                            data_valid_q;
  logic    [AXIL_DATA_BITS-1:0]                                    data_q;

  // Register events and clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q         <= 1'b0;
      commit_valid_q  <= 1'b0;
      commit_status_q <= STATUS_OK;
      wide_event_q    <= '0;
      wide_amount_q   <= '0;
      stale_q         <= 1'b0;
      result_valid_q  <= '0;
      result_bin_q    <= '0;
    end else begin
      clear_q                    <= regs_stats_clear;
      commit_valid_q             <= cpl_stats_commit_valid;
      commit_status_q            <= cpl_stats_commit_record.status;
      wide_event_q[ZERO_TO_ONE]  <= cpl_stats_commit_valid;
      wide_amount_q[ZERO_TO_ONE] <= cpl_stats_commit_record.zero_to_one;
      wide_event_q[ONE_TO_ZERO]  <= cpl_stats_commit_valid;
      wide_amount_q[ONE_TO_ZERO] <= cpl_stats_commit_record.one_to_zero;
      stale_q                    <= recovery_stats_stale;
      for (int c = 0; c < STAT_CORES; c++) begin
        wide_event_q[CORE_BUSY+c] <= (c < CORES) && core_stats_busy[c%CORES];
        wide_amount_q[CORE_BUSY+c] <= AMOUNT_BITS'(1);
        result_valid_q[c]          <= (c < CORES) && core_stats_result_valid[c%CORES] &&
                                      (core_stats_result[c%CORES].status inside {STATUS_OK, STATUS_UNCORRECTABLE});
        result_bin_q[c]            <= (core_stats_result[c%CORES].status == STATUS_OK) ?
                                      core_stats_result[c%CORES].iterations : '0;
      end
    end
  end

  // Record, sum, busy and stale counters
  // An event in the clear cycle counts after the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_count_q <= '0;
      wide_count_q   <= '0;
      stale_count_q  <= '0;
    end else begin
      for (int s = 0; s < STATUSES; s++) begin
        if (clear_q) begin
          status_count_q[s] <= STAT_BITS'(commit_valid_q && (commit_status_q == status_e'(s)));
        end else if (commit_valid_q && (commit_status_q == status_e'(s))) begin
          status_count_q[s] <= count_up(status_count_q[s]);
        end
      end

      for (int w = 0; w < STAT_WIDE; w++) begin
        if (clear_q) begin
          wide_count_q[w] <= wide_event_q[w] ? STAT_WIDE_BITS'(wide_amount_q[w]) : '0;
        end else if (wide_event_q[w]) begin
          wide_count_q[w] <= wide_add(wide_count_q[w], wide_amount_q[w]);
        end
      end

      if (clear_q) stale_count_q <= STAT_BITS'(stale_q);
      else if (stale_q) stale_count_q <= count_up(stale_count_q);
    end
  end

  // Fetch the bin, forwarding the write of the result before it
  always_comb begin
    for (int c = 0; c < STAT_CORES; c++) begin
      update_next[c] = bin_q[c][result_bin_q[c]];
      if (update_valid_q[c] && (update_bin_q[c] == result_bin_q[c])) begin
        update_next[c] = count_up(update_value_q[c]);
      end
      if (clear_q) update_next[c] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= '0;
      update_bin_q   <= '0;
      update_value_q <= '0;
    end else begin
      update_valid_q <= result_valid_q;
      for (int c = 0; c < STAT_CORES; c++) begin
        if (result_valid_q[c]) begin
          update_bin_q[c]   <= result_bin_q[c];
          update_value_q[c] <= update_next[c];
        end
      end
    end
  end

  // Write the bin back
  // A clear drops the result that came before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q <= '0;
    end else if (clear_q) begin
      bin_q <= '0;
    end else begin
      for (int c = 0; c < STAT_CORES; c++) begin
        if (update_valid_q[c]) bin_q[c][update_bin_q[c]] <= count_up(update_value_q[c]);
      end
    end
  end

  // Pick the scalar word
  assign read_wide      = (regs_stats_rd_sel.group == STAT_GROUP_CORE_BUSY) ? WIDE_BITS'(CORE_BUSY + regs_stats_rd_sel.core) :
                          (regs_stats_rd_sel.group == STAT_GROUP_ONE_TO_ZERO) ? WIDE_BITS'(ONE_TO_ZERO) :
                          WIDE_BITS'(ZERO_TO_ONE);
  assign read_wide_high = regs_stats_rd_sel.high;
  assign read_wide_low  = regs_stats_rd_valid && !regs_stats_rd_sel.high &&
                          (regs_stats_rd_sel.group inside {STAT_GROUP_ZERO_TO_ONE, STAT_GROUP_ONE_TO_ZERO,
                                                           STAT_GROUP_CORE_BUSY});

  always_comb begin
    read_scalar = '0;
    unique case (regs_stats_rd_sel.group)
      STAT_GROUP_STATUS:   read_scalar = status_count_q[regs_stats_rd_sel.index[1:0]];
      STAT_GROUP_RR_STALE: read_scalar = stale_count_q;
      STAT_GROUP_ZERO_TO_ONE, STAT_GROUP_ONE_TO_ZERO, STAT_GROUP_CORE_BUSY: begin
        if (!read_wide_high) begin
          read_scalar = wide_count_q[read_wide][STAT_BITS-1:0];
        end else if (hold_valid_q && (hold_wide_q == read_wide)) begin
          read_scalar = STAT_BITS'(hold_high_q);
        end else begin
          read_scalar = STAT_BITS'(wide_count_q[read_wide][STAT_WIDE_BITS-1:STAT_BITS]);
        end
      end
      default:             read_scalar = '0;
    endcase
  end

  // Select the counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_wide_q  <= '0;
      hold_high_q  <= '0;
    end else begin
      read_valid_q <= regs_stats_rd_valid;
      if (read_wide_low) begin
        hold_valid_q <= 1'b1;
        hold_wide_q  <= read_wide;
        hold_high_q  <= wide_count_q[read_wide][STAT_WIDE_BITS-1:STAT_BITS];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (regs_stats_rd_valid) begin
      read_histogram_q <= (regs_stats_rd_sel.group == STAT_GROUP_HISTOGRAM);
      read_core_q      <= regs_stats_rd_sel.core;
      read_scalar_q    <= read_scalar;
      for (int c = 0; c < STAT_CORES; c++) read_bin_q[c] <= bin_q[c][regs_stats_rd_sel.index];
    end
  end

  // Return the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_valid_q <= 1'b0;
    else data_valid_q <= read_valid_q;
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      if (read_histogram_q) data_q <= read_bin_q[read_core_q];
      else data_q <= read_scalar_q;
    end
  end

  assign stats_regs_rd_valid = data_valid_q;
  assign stats_regs_rd_data  = data_q;

endmodule
