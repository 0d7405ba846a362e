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

  logic awake;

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
  logic end_valid;
  logic [RR_ENTRY_BITS-1:0] end_pick;

  // Request stage
  rr_id_t req_id;
  logic req_load;
  logic req_fire;

  // Response stage
  logic rsp_valid_q;
  rr_id_t rsp_id_q;
  logic rsp_error_q;
  logic [AXI_ADDR_BITS-1:0] rsp_addr_q;
  logic rsp_take;
  logic rsp_stale;
  logic rsp_zombie;
  logic response_store;
  logic response_stale;

  // Timeout queue
  logic [TIMEOUT_NUMBER_BITS-1:0] timeout_number;
  logic [TIMEOUT_COUNT_BITS-1:0] timeout_count;
  logic [RR_ENTRY_BITS-1:0] timeout_head_entry;
  logic [RR_READ_BITS-1:0] timeout_next_read;
  logic [RR_GEN_BITS-1:0] timeout_next_generation;
  logic [TIMEOUT_NUMBER_BITS-1:0] timeout_next_number;
  logic timeout_live;
  logic timeout_suppress;
  logic timeout_fire;

  // Buffer release
  logic release_load;
  logic [RR_ENTRY_BITS-1:0] release_entry;
  logic [READS_MAX-1:0] release_held;
  logic [RELEASE_COUNT_BITS-1:0] release_count;

  // Ladders stopping this cycle
  logic [ENTRIES-1:0] failing_entries;

  // Select the entry of each event
  bal_recovery_select #(
      .ENTRIES(ENTRIES)
  ) u_select (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .awake                             (awake),
      .job_table_recovery_take_valid     (job_table_recovery_take_valid),
      .job_table_recovery_start_valid    (job_table_recovery_start_valid),
      .job_table_recovery_start_entry    (job_table_recovery_start_entry),
      .job_table_recovery_next_valid     (job_table_recovery_next_valid),
      .job_table_recovery_next_entry     (job_table_recovery_next_entry),
      .recovery_job_table_entry_available(recovery_job_table_entry_available),
      .recovery_job_table_entry          (recovery_job_table_entry),
      .recovery_job_table_ready_valid    (recovery_job_table_ready_valid),
      .job_table_recovery_ready_ready    (job_table_recovery_ready_ready),
      .recovery_job_table_ready_job      (recovery_job_table_ready_job),
      .recovery_job_table_fail_valid     (recovery_job_table_fail_valid),
      .job_table_recovery_fail_ready     (job_table_recovery_fail_ready),
      .recovery_job_table_fail_entry     (recovery_job_table_fail_entry),
      .recovery_job_table_fail_job       (recovery_job_table_fail_job),
      .recovery_job_table_fail_timeout   (recovery_job_table_fail_timeout),
      .recovery_job_table_failed         (recovery_job_table_failed),
      .req_load                          (req_load),
      .req_fire                          (req_fire),
      .req_id                            (req_id),
      .rsp_take                          (rsp_take),
      .rsp_zombie                        (rsp_zombie),
      .rsp_error_q                       (rsp_error_q),
      .rsp_id_q                          (rsp_id_q),
      .timeout_fire                      (timeout_fire),
      .timeout_head_entry                (timeout_head_entry),
      .timeout_live                      (timeout_live),
      .timeout_suppress                  (timeout_suppress),
      .release_load                      (release_load),
      .release_entry                     (release_entry),
      .release_held                      (release_held),
      .end_valid                         (end_valid),
      .end_pick                          (end_pick),
      .issue_pick                        (issue_pick),
      .available_entries                 (available_entries),
      .issue_entries                     (issue_entries),
      .ready_entries                     (ready_entries),
      .fail_entries                      (fail_entries),
      .end_entries                       (end_entries),
      .entry_job                         (entry_job),
      .entry_fail_timeout                (entry_fail_timeout),
      .entry_held                        (entry_held),
      .entry_timeout_match               (entry_timeout_match),
      .entry_take                        (entry_take),
      .entry_start                       (entry_start),
      .entry_issue                       (entry_issue),
      .entry_number_write                (entry_number_write),
      .entry_response_take               (entry_response_take),
      .entry_zombie_clear                (entry_zombie_clear),
      .entry_timeout                     (entry_timeout),
      .entry_ready_take                  (entry_ready_take),
      .entry_next                        (entry_next),
      .entry_fail_take                   (entry_fail_take),
      .entry_release                     (entry_release),
      .failing_entries                   (failing_entries)
  );

  // Load and offer re-read requests
  bal_recovery_request #(
      .ENTRIES(ENTRIES)
  ) u_request (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_recovery_halt (regs_recovery_halt),
      .regs_recovery_epoch(regs_recovery_epoch),
      .ladder_thresh      (regs_ladder.thresh),
      .issue_entries      (issue_entries),
      .issue_pick         (issue_pick),
      .entry_generation   (entry_generation),
      .entry_next_read    (entry_next_read),
      .entry_die          (entry_die),
      .entry_block        (entry_block),
      .entry_page         (entry_page),
      .timeout_count      (timeout_count),
      .req_load           (req_load),
      .req_fire           (req_fire),
      .rr_req_valid       (rr_req_valid),
      .rr_req_ready       (rr_req_ready),
      .rr_req_id          (req_id),
      .rr_req_die         (rr_req_die),
      .rr_req_block       (rr_req_block),
      .rr_req_page        (rr_req_page),
      .rr_req_threshold   (rr_req_threshold)
  );

  assign rr_req_id                 = req_id;
  assign recovery_regs_req_offered = rr_req_valid;

  // Queue requests by deadline
  bal_recovery_timeout #(
      .NUMBER_BITS(TIMEOUT_NUMBER_BITS)
  ) u_timeout (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_recovery_timeout(regs_recovery_timeout),
      .req_fire             (req_fire),
      .req_entry            (req_id.entry),
      .req_read             (req_id.read),
      .req_generation       (req_id.gen),
      .number               (timeout_number),
      .count                (timeout_count),
      .head_entry           (timeout_head_entry),
      .next_read            (timeout_next_read),
      .next_generation      (timeout_next_generation),
      .next_number          (timeout_next_number),
      .head_live            (timeout_live),
      .head_suppress        (timeout_suppress),
      .fire                 (timeout_fire)
  );

  // Register and match responses
  bal_recovery_response #(
      .ENTRIES(ENTRIES)
  ) u_response (
      .clk                 (clk),
      .rst_n               (rst_n),
      .awake               (awake),
      .regs_recovery_epoch (regs_recovery_epoch),
      .release_count       (release_count),
      .rr_rsp_valid        (rr_rsp_valid),
      .rr_rsp_ready        (rr_rsp_ready),
      .rr_rsp_id           (rr_rsp_id),
      .rr_rsp_error        (rr_rsp_error),
      .rr_rsp_addr         (rr_rsp_addr),
      .entry_response_match(entry_response_match),
      .entry_zombie_match  (entry_zombie_match),
      .rsp_valid_q         (rsp_valid_q),
      .rsp_id_q            (rsp_id_q),
      .rsp_error_q         (rsp_error_q),
      .rsp_addr_q          (rsp_addr_q),
      .rsp_take            (rsp_take),
      .rsp_stale           (rsp_stale),
      .rsp_zombie          (rsp_zombie),
      .response_store      (response_store),
      .response_stale      (response_stale)
  );

  assign recovery_stats_stale = rsp_stale;

  // Hold the buffer addresses and release them
  bal_recovery_release #(
      .ENTRIES(ENTRIES)
  ) u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .response_store  (response_store),
      .response_stale  (response_stale),
      .response_entry  (rsp_id_q.entry),
      .response_read   (rsp_id_q.read),
      .response_addr   (rsp_addr_q),
      .source_valid    (job_table_recovery_src_valid),
      .source_entry    (job_table_recovery_src_entry),
      .source          (recovery_job_table_src),
      .end_valid       (end_valid),
      .end_entry       (end_pick),
      .release_load    (release_load),
      .release_entry   (release_entry),
      .release_held    (release_held),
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
        .clk                    (clk),
        .rst_n                  (rst_n),
        .ladder_reads           (regs_ladder.reads),
        .epoch_write            (regs_recovery_epoch_write),
        .take                   (entry_take[e]),
        .take_job               (job_table_recovery_take_job),
        .start                  (entry_start[e]),
        .start_die              (job_table_recovery_start_die),
        .start_block            (job_table_recovery_start_block),
        .start_page             (job_table_recovery_start_page),
        .issue                  (entry_issue[e]),
        .number_write           (entry_number_write[e]),
        .number_read            (req_id.read),
        .number                 (timeout_number),
        .response_generation    (rsp_id_q.gen),
        .response_read          (rsp_id_q.read),
        .response_error         (rsp_error_q),
        .response_take          (entry_response_take[e]),
        .zombie_clear           (entry_zombie_clear[e]),
        .response_match         (entry_response_match[e]),
        .zombie_match           (entry_zombie_match[e]),
        .timeout_next_generation(timeout_next_generation),
        .timeout_next_read      (timeout_next_read),
        .timeout_next_number    (timeout_next_number),
        .timeout                (entry_timeout[e]),
        .timeout_match          (entry_timeout_match[e]),
        .failing                (failing_entries[e]),
        .ready_take             (entry_ready_take[e]),
        .next                   (entry_next[e]),
        .fail_take              (entry_fail_take[e]),
        .job_end                (job_table_recovery_end[e]),
        .release_done           (entry_release[e]),
        .available              (available_entries[e]),
        .issue_due              (issue_entries[e]),
        .ready                  (ready_entries[e]),
        .failed                 (fail_entries[e]),
        .ended                  (end_entries[e]),
        .job                    (entry_job[e]),
        .generation             (entry_generation[e]),
        .next_read              (entry_next_read[e]),
        .die                    (entry_die[e]),
        .block                  (entry_block[e]),
        .page                   (entry_page[e]),
        .held                   (entry_held[e]),
        .fail_timeout           (entry_fail_timeout[e]),
        .state                  (entry_state[e]),
        .rung                   (entry_rung[e]),
        .outstanding            (entry_outstanding[e]),
        .zombie                 (entry_zombie[e])
    );
  end

endmodule
