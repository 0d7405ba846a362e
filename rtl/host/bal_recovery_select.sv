// Recovery entry selection

module bal_recovery_select
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned ENTRIES = RR_ENTRIES
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    output logic                                      awake,
    input  logic                                      job_table_recovery_take_valid,
    input  logic                                      job_table_recovery_start_valid,
    input  logic   [RR_ENTRY_BITS-1:0]                job_table_recovery_start_entry,
    input  logic                                      job_table_recovery_next_valid,
    input  logic   [RR_ENTRY_BITS-1:0]                job_table_recovery_next_entry,
    output logic                                      recovery_job_table_entry_available,
    output logic   [RR_ENTRY_BITS-1:0]                recovery_job_table_entry,
    output logic                                      recovery_job_table_ready_valid,
    input  logic                                      job_table_recovery_ready_ready,
    output logic   [     JOB_BITS-1:0]                recovery_job_table_ready_job,
    output logic                                      recovery_job_table_fail_valid,
    input  logic                                      job_table_recovery_fail_ready,
    output logic   [RR_ENTRY_BITS-1:0]                recovery_job_table_fail_entry,
    output logic   [     JOB_BITS-1:0]                recovery_job_table_fail_job,
    output logic                                      recovery_job_table_fail_timeout,
    output logic   [      ENTRIES-1:0]                recovery_job_table_failed,
    input  logic                                      req_load,
    input  logic                                      req_fire,
    input  logic                                      rsp_take,
    input  logic                                      rsp_zombie,
    input  logic                                      rsp_error_q,
    // Only the entry field of each id is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rr_id_t                                    req_id,
    input  rr_id_t                                    rsp_id_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      timeout_fire,
    input  logic   [RR_ENTRY_BITS-1:0]                timeout_head_entry,
    output logic                                      timeout_live,
    output logic                                      timeout_suppress,
    input  logic                                      release_load,
    input  logic   [RR_ENTRY_BITS-1:0]                release_entry,
    output logic   [    READS_MAX-1:0]                release_held,
    output logic                                      end_valid,
    output logic   [RR_ENTRY_BITS-1:0]                end_pick,
    output logic   [RR_ENTRY_BITS-1:0]                issue_pick,
    input  logic   [      ENTRIES-1:0]                available_entries,
    input  logic   [      ENTRIES-1:0]                issue_entries,
    input  logic   [      ENTRIES-1:0]                ready_entries,
    input  logic   [      ENTRIES-1:0]                fail_entries,
    input  logic   [      ENTRIES-1:0]                end_entries,
    input  logic   [      ENTRIES-1:0][ JOB_BITS-1:0] entry_job,
    input  logic   [      ENTRIES-1:0]                entry_fail_timeout,
    input  logic   [      ENTRIES-1:0][READS_MAX-1:0] entry_held,
    input  logic   [      ENTRIES-1:0]                entry_timeout_match,
    output logic   [      ENTRIES-1:0]                entry_take,
    output logic   [      ENTRIES-1:0]                entry_start,
    output logic   [      ENTRIES-1:0]                entry_issue,
    output logic   [      ENTRIES-1:0]                entry_number_write,
    output logic   [      ENTRIES-1:0]                entry_response_take,
    output logic   [      ENTRIES-1:0]                entry_zombie_clear,
    output logic   [      ENTRIES-1:0]                entry_timeout,
    output logic   [      ENTRIES-1:0]                entry_ready_take,
    output logic   [      ENTRIES-1:0]                entry_next,
    output logic   [      ENTRIES-1:0]                entry_fail_take,
    output logic   [      ENTRIES-1:0]                entry_release,
    output logic   [      ENTRIES-1:0]                failing_entries
);

  // Lowest set bit
  function automatic logic [RR_ENTRY_BITS-1:0] first_set(logic [ENTRIES-1:0] vector);
    logic [RR_ENTRY_BITS-1:0] index;
    index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) index = RR_ENTRY_BITS'(i);
    end
    return index;
  endfunction

  logic                     awake_q;
  logic [RR_ENTRY_BITS-1:0] ready_pick;
  logic [RR_ENTRY_BITS-1:0] fail_pick;
  logic                     ready_fire;
  logic                     fail_fire;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  assign awake = awake_q;

  // Select the entry of each event
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_take[e] = job_table_recovery_take_valid && (recovery_job_table_entry == RR_ENTRY_BITS'(e));
      entry_start[e] = job_table_recovery_start_valid && (job_table_recovery_start_entry == RR_ENTRY_BITS'(e));
      entry_issue[e] = req_load && (issue_pick == RR_ENTRY_BITS'(e));
      entry_number_write[e] = req_fire && (req_id.entry == RR_ENTRY_BITS'(e));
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

  // Let a response to the head's entry in the same cycle go first
  assign timeout_live = entry_timeout_match[timeout_head_entry];
  assign timeout_suppress = rsp_take && (rsp_id_q.entry == timeout_head_entry);

  // Release the buffers of an ended ladder
  assign end_valid = (end_entries != '0);
  assign release_held = entry_held[release_entry];

endmodule
