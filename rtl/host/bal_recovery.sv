// Recovery sequencer

module bal_recovery
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned ENTRIES = RR_ENTRIES
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             regs_recovery_halt,
    input  logic    [  RR_EPOCH_BITS-1:0]                    regs_recovery_epoch,
    input  logic                                             regs_recovery_epoch_write,
    input  logic    [RR_TIMEOUT_BITS-1:0]                    regs_recovery_timeout,
    // Each reader takes only its own fields of the shared ladder.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ladder_t                                          regs_ladder,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             recovery_stats_stale,
    output logic                                             recovery_regs_req_offered,
    output logic                                             recovery_job_table_entry_available,
    output logic    [  RR_ENTRY_BITS-1:0]                    recovery_job_table_entry,
    input  logic                                             job_table_recovery_take_valid,
    input  logic    [       JOB_BITS-1:0]                    job_table_recovery_take_job,
    input  logic                                             job_table_recovery_start_valid,
    input  logic    [  RR_ENTRY_BITS-1:0]                    job_table_recovery_start_entry,
    input  logic    [    RR_DIE_BITS-1:0]                    job_table_recovery_start_die,
    input  logic    [  RR_BLOCK_BITS-1:0]                    job_table_recovery_start_block,
    input  logic    [   RR_PAGE_BITS-1:0]                    job_table_recovery_start_page,
    output logic                                             recovery_job_table_ready_valid,
    input  logic                                             job_table_recovery_ready_ready,
    output logic    [       JOB_BITS-1:0]                    recovery_job_table_ready_job,
    input  logic                                             job_table_recovery_src_valid,
    input  logic    [  RR_ENTRY_BITS-1:0]                    job_table_recovery_src_entry,
    output logic    [      READS_MAX-1:0][AXI_ADDR_BITS-1:0] recovery_job_table_src,
    input  logic                                             job_table_recovery_next_valid,
    input  logic    [  RR_ENTRY_BITS-1:0]                    job_table_recovery_next_entry,
    input  logic    [        ENTRIES-1:0]                    job_table_recovery_end,
    output logic                                             recovery_job_table_fail_valid,
    input  logic                                             job_table_recovery_fail_ready,
    output logic    [  RR_ENTRY_BITS-1:0]                    recovery_job_table_fail_entry,
    output logic    [       JOB_BITS-1:0]                    recovery_job_table_fail_job,
    output logic                                             recovery_job_table_fail_timeout,
    output logic    [        ENTRIES-1:0]                    recovery_job_table_failed,
    output logic                                             rr_req_valid,
    input  logic                                             rr_req_ready,
    output logic    [     RR_ID_BITS-1:0]                    rr_req_id,
    output logic    [    RR_DIE_BITS-1:0]                    rr_req_die,
    output logic    [  RR_BLOCK_BITS-1:0]                    rr_req_block,
    output logic    [   RR_PAGE_BITS-1:0]                    rr_req_page,
    output logic    [ RR_THRESH_BITS-1:0]                    rr_req_threshold,
    input  logic                                             rr_rsp_valid,
    output logic                                             rr_rsp_ready,
    input  logic    [     RR_ID_BITS-1:0]                    rr_rsp_id,
    input  logic                                             rr_rsp_error,
    input  logic    [  AXI_ADDR_BITS-1:0]                    rr_rsp_addr,
    output logic                                             rr_release_valid,
    input  logic                                             rr_release_ready,
    output logic    [  AXI_ADDR_BITS-1:0]                    rr_release_addr
);

  localparam int unsigned TIMEOUT_NUMBER_BITS = $clog2(2 * RR_TIMEOUT_QUEUE);
  localparam int unsigned TIMEOUT_COUNT_BITS = $clog2(RR_TIMEOUT_QUEUE + 1);
  localparam int unsigned RELEASE_COUNT_BITS = $clog2(RR_RELEASE_QUEUE + 1);

  // Lowest set bit
  function automatic logic [RR_ENTRY_BITS-1:0] first_set(logic [ENTRIES-1:0] vector);
    logic [RR_ENTRY_BITS-1:0] index;
    index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) index = RR_ENTRY_BITS'(i);
    end
    return index;
  endfunction

  logic awake_q;

  // Waiting entries
  logic [ENTRIES-1:0] entry_take;
  logic [ENTRIES-1:0] entry_start;
  logic [ENTRIES-1:0] entry_issue;
  logic [ENTRIES-1:0] entry_number_write;
  logic [ENTRIES-1:0] entry_response_take;
  logic [ENTRIES-1:0] entry_zombie_clear;
  logic [ENTRIES-1:0] entry_timeout;
  logic [ENTRIES-1:0] entry_ready_take;
  logic [ENTRIES-1:0] entry_next;
  logic [ENTRIES-1:0] entry_fail_take;
  logic [ENTRIES-1:0] entry_release;
  logic [ENTRIES-1:0] entry_response_match;
  logic [ENTRIES-1:0] entry_zombie_match;
  logic [ENTRIES-1:0] entry_timeout_match;
  logic [ENTRIES-1:0][JOB_BITS-1:0] entry_job;
  logic [ENTRIES-1:0][RR_GEN_BITS-1:0] entry_generation;
  logic [ENTRIES-1:0][READ_COUNT_BITS-1:0] entry_next_read;
  logic [ENTRIES-1:0][RR_DIE_BITS-1:0] entry_die;
  logic [ENTRIES-1:0][RR_BLOCK_BITS-1:0] entry_block;
  logic [ENTRIES-1:0][RR_PAGE_BITS-1:0] entry_page;
  logic [ENTRIES-1:0][READS_MAX-1:0] entry_held;
  logic [ENTRIES-1:0] entry_fail_timeout;
  entry_state_e [ENTRIES-1:0] entry_state;
  logic [ENTRIES-1:0][RUNG_BITS-1:0] entry_rung;
  logic [ENTRIES-1:0][READS_MAX-1:0] entry_outstanding;
  logic [ENTRIES-1:0][RR_GENS-1:0][READS_MAX-1:0] entry_zombie;

  // Entry picks
  logic [ENTRIES-1:0] available_entries;
  logic [ENTRIES-1:0] issue_entries;
  logic [ENTRIES-1:0] ready_entries;
  logic [ENTRIES-1:0] fail_entries;
  logic [ENTRIES-1:0] end_entries;
  logic [RR_ENTRY_BITS-1:0] issue_pick;
  logic [RR_ENTRY_BITS-1:0] ready_pick;
  logic [RR_ENTRY_BITS-1:0] fail_pick;
  logic [RR_ENTRY_BITS-1:0] end_pick;

  // Request stage
  logic req_valid_q;
  rr_id_t req_id_q;
  logic [RR_DIE_BITS-1:0] req_die_q;
  logic [RR_BLOCK_BITS-1:0] req_block_q;
  logic [RR_PAGE_BITS-1:0] req_page_q;
  logic [RR_THRESH_BITS-1:0] req_threshold_q;
  logic req_load;
  logic req_fire;
  logic [READ_COUNT_BITS-1:0] issue_read;

  // Response stage
  logic rsp_valid_q;
  rr_id_t rsp_id_q;
  logic rsp_error_q;
  logic [AXI_ADDR_BITS-1:0] rsp_addr_q;
  logic rsp_take;
  logic rsp_stale;
  logic rsp_zombie;

  // Timeout queue
  logic [TIMEOUT_NUMBER_BITS-1:0] timeout_number;
  logic [TIMEOUT_COUNT_BITS-1:0] timeout_count;
  logic [RR_ENTRY_BITS-1:0] timeout_head_entry;
  logic [RR_READ_BITS-1:0] timeout_head_read;
  logic [RR_GEN_BITS-1:0] timeout_head_generation;
  logic [TIMEOUT_NUMBER_BITS-1:0] timeout_head_number;
  logic timeout_live;
  logic timeout_suppress;
  logic timeout_fire;

  // Buffer release
  logic release_load;
  logic [RR_ENTRY_BITS-1:0] release_entry;
  logic [RELEASE_COUNT_BITS-1:0] release_count;
  logic fail_fire;
  logic ready_fire;

  // Ladders stopping this cycle
  logic [ENTRIES-1:0] failing_entries;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  // Select the entry of each event
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_take[e] = job_table_recovery_take_valid && (recovery_job_table_entry == RR_ENTRY_BITS'(e));
      entry_start[e] = job_table_recovery_start_valid && (job_table_recovery_start_entry == RR_ENTRY_BITS'(e));
      entry_issue[e] = req_load && (issue_pick == RR_ENTRY_BITS'(e));
      entry_number_write[e] = req_fire && (req_id_q.entry == RR_ENTRY_BITS'(e));
      entry_response_take[e] = rsp_take && (rsp_id_q.entry == RR_ENTRY_BITS'(e));
      entry_zombie_clear[e] = rsp_zombie && (rsp_id_q.entry == RR_ENTRY_BITS'(e));
      entry_timeout[e] = timeout_fire && (timeout_head_entry == RR_ENTRY_BITS'(e));
      entry_ready_take[e] = ready_fire && (ready_pick == RR_ENTRY_BITS'(e));
      entry_next[e] = job_table_recovery_next_valid && (job_table_recovery_next_entry == RR_ENTRY_BITS'(e));
      entry_fail_take[e] = fail_fire && (fail_pick == RR_ENTRY_BITS'(e));
      entry_release[e] = release_load && (release_entry == RR_ENTRY_BITS'(e));
      // Stop waiting at an error or a timeout
      failing_entries[e] = (rsp_take && rsp_error_q && (rsp_id_q.entry == RR_ENTRY_BITS'(e))) ||
                           (timeout_fire && (timeout_head_entry == RR_ENTRY_BITS'(e)));
    end
  end

  assign issue_pick = first_set(issue_entries);
  assign ready_pick = first_set(ready_entries);
  assign fail_pick = first_set(fail_entries);
  assign end_pick = first_set(end_entries);

  assign recovery_job_table_entry_available = awake_q && (available_entries != '0);
  assign recovery_job_table_entry = first_set(available_entries);

  // Offer complete attempts
  assign recovery_job_table_ready_valid = (ready_entries != '0);
  assign recovery_job_table_ready_job = entry_job[ready_pick];
  assign ready_fire = recovery_job_table_ready_valid && job_table_recovery_ready_ready;

  // Offer failed ladders
  assign recovery_job_table_fail_valid = (fail_entries != '0);
  assign recovery_job_table_fail_entry = fail_pick;
  assign recovery_job_table_fail_job = entry_job[fail_pick];
  assign recovery_job_table_fail_timeout = entry_fail_timeout[fail_pick];
  assign fail_fire = recovery_job_table_fail_valid && job_table_recovery_fail_ready;
  assign recovery_job_table_failed = fail_entries | failing_entries;

  // Load the next request, one read of one entry a cycle
  assign issue_read = entry_next_read[issue_pick];
  assign req_fire = req_valid_q && rr_req_ready;
  // Keep a timeout queue place for the request in the output register
  assign req_load   = (issue_entries != '0) && !regs_recovery_halt && (!req_valid_q || rr_req_ready) &&
                      (timeout_count + TIMEOUT_COUNT_BITS'(req_valid_q) < TIMEOUT_COUNT_BITS'(RR_TIMEOUT_QUEUE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_id_q.epoch  <= regs_recovery_epoch;
      req_id_q.entry  <= issue_pick;
      req_id_q.read   <= issue_read;
      req_id_q.gen    <= entry_generation[issue_pick];
      req_die_q       <= entry_die[issue_pick];
      req_block_q     <= entry_block[issue_pick];
      req_page_q      <= entry_page[issue_pick];
      req_threshold_q <= regs_ladder.thresh[issue_read];
    end
  end

  assign rr_req_valid              = req_valid_q;
  assign rr_req_id                 = req_id_q;
  assign rr_req_die                = req_die_q;
  assign rr_req_block              = req_block_q;
  assign rr_req_page               = req_page_q;
  assign rr_req_threshold          = req_threshold_q;
  assign recovery_regs_req_offered = req_valid_q;

  // Queue requests by deadline
  bal_recovery_timeout #(
      .NUMBER_BITS(TIMEOUT_NUMBER_BITS)
  ) u_timeout (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_recovery_timeout(regs_recovery_timeout),
      .req_fire             (req_fire),
      .req_entry            (req_id_q.entry),
      .req_read             (req_id_q.read),
      .req_generation       (req_id_q.gen),
      .number               (timeout_number),
      .count                (timeout_count),
      .head_entry           (timeout_head_entry),
      .head_read            (timeout_head_read),
      .head_generation      (timeout_head_generation),
      .head_number          (timeout_head_number),
      .head_live            (timeout_live),
      .head_suppress        (timeout_suppress),
      .fire                 (timeout_fire)
  );

  // Let a response to the head's entry in the same cycle go first
  assign timeout_live     = entry_timeout_match[timeout_head_entry];
  assign timeout_suppress = rsp_take && (rsp_id_q.entry == timeout_head_entry);

  // Register and match responses
  assign rr_rsp_ready     = awake_q && (release_count < RELEASE_COUNT_BITS'(RR_RELEASE_QUEUE - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= rr_rsp_valid && rr_rsp_ready;
  end

  always_ff @(posedge clk) begin
    if (rr_rsp_valid && rr_rsp_ready) begin
      rsp_id_q    <= rr_rsp_id;
      rsp_error_q <= rr_rsp_error;
      rsp_addr_q  <= rr_rsp_addr;
    end
  end

  assign rsp_take = rsp_valid_q && (rsp_id_q.epoch == regs_recovery_epoch) && entry_response_match[rsp_id_q.entry];
  assign rsp_stale = rsp_valid_q && !rsp_take;
  assign rsp_zombie = rsp_stale && (rsp_id_q.epoch == regs_recovery_epoch) &&
                      entry_zombie_match[rsp_id_q.entry];
  assign recovery_stats_stale = rsp_stale;

  // Hold the buffer addresses and release them
  bal_recovery_release #(
      .ENTRIES(ENTRIES)
  ) u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .response_store  (rsp_take && !rsp_error_q),
      .response_stale  (rsp_stale && !rsp_error_q),
      .response_entry  (rsp_id_q.entry),
      .response_read   (rsp_id_q.read),
      .response_addr   (rsp_addr_q),
      .source_valid    (job_table_recovery_src_valid),
      .source_entry    (job_table_recovery_src_entry),
      .source          (recovery_job_table_src),
      .end_valid       (end_entries != '0),
      .end_entry       (end_pick),
      .release_load    (release_load),
      .release_entry   (release_entry),
      .release_held    (entry_held[release_entry]),
      .count           (release_count),
      .rr_release_valid(rr_release_valid),
      .rr_release_ready(rr_release_ready),
      .rr_release_addr (rr_release_addr)
  );

  // Instantiate waiting entries
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    bal_recovery_entry #(
        .NUMBER_BITS(TIMEOUT_NUMBER_BITS)
    ) u_entry (
        .clk                (clk),
        .rst_n              (rst_n),
        .ladder_reads       (regs_ladder.reads),
        .epoch_write        (regs_recovery_epoch_write),
        .take               (entry_take[e]),
        .take_job           (job_table_recovery_take_job),
        .start              (entry_start[e]),
        .start_die          (job_table_recovery_start_die),
        .start_block        (job_table_recovery_start_block),
        .start_page         (job_table_recovery_start_page),
        .issue              (entry_issue[e]),
        .number_write       (entry_number_write[e]),
        .number_read        (req_id_q.read),
        .number             (timeout_number),
        .response_generation(rsp_id_q.gen),
        .response_read      (rsp_id_q.read),
        .response_error     (rsp_error_q),
        .response_take      (entry_response_take[e]),
        .zombie_clear       (entry_zombie_clear[e]),
        .response_match     (entry_response_match[e]),
        .zombie_match       (entry_zombie_match[e]),
        .timeout_generation (timeout_head_generation),
        .timeout_read       (timeout_head_read),
        .timeout_number     (timeout_head_number),
        .timeout            (entry_timeout[e]),
        .timeout_match      (entry_timeout_match[e]),
        .failing            (failing_entries[e]),
        .ready_take         (entry_ready_take[e]),
        .next               (entry_next[e]),
        .fail_take          (entry_fail_take[e]),
        .job_end            (job_table_recovery_end[e]),
        .release_done       (entry_release[e]),
        .available          (available_entries[e]),
        .issue_due          (issue_entries[e]),
        .ready              (ready_entries[e]),
        .failed             (fail_entries[e]),
        .ended              (end_entries[e]),
        .job                (entry_job[e]),
        .generation         (entry_generation[e]),
        .next_read          (entry_next_read[e]),
        .die                (entry_die[e]),
        .block              (entry_block[e]),
        .page               (entry_page[e]),
        .held               (entry_held[e]),
        .fail_timeout       (entry_fail_timeout[e]),
        .state              (entry_state[e]),
        .rung               (entry_rung[e]),
        .outstanding        (entry_outstanding[e]),
        .zombie             (entry_zombie[e])
    );
  end

endmodule
