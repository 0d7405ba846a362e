// Job table checker

module bal_job_table_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_check_pkg::*;
#(
    parameter int unsigned CORES = 2,
    parameter int unsigned UNITS = 3,
    parameter int unsigned UNIT_BITS = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input job_state_e  [          JOBS-1:0]      job_state,
    input logic        [          JOBS-1:0][UNIT_BITS-1:0] job_unit,
    input logic        [          JOBS-1:0]      in_queue_q,
    input logic        [          JOBS-1:0]      record_due_q,
    input logic        [JOB_COUNT_BITS-1:0]      jobs_q,
    input logic                                  accept_fire,
    input logic        [      JOB_BITS-1:0]      free_entry,
    input logic                                  result_fire,
    input logic        [      JOB_BITS-1:0]      result_job,
    input logic                                  emit_fire,
    input logic        [      JOB_BITS-1:0]      emit_job_q,
    input logic                                  abort_hit_queued,
    input logic        [      JOB_BITS-1:0]      abort_pick,
    input logic                                  launch,
    input logic        [      JOB_BITS-1:0]      launch_job,
    input logic        [         UNITS-1:0]      abort_pulse_q,
    input logic        [      JOB_BITS-1:0]      abort_job_q,
    input logic                                  record_push,
    input logic                                  record_push_ready,
    input logic        [         CORES-1:0]      scheduler_core_job_valid,
    input logic        [         CORES-1:0]      scheduler_core_job_ready,
    input core_job_t   [         CORES-1:0]      scheduler_core_job,
    input logic        [         CORES-1:0]      core_scheduler_result_valid,
    input job_result_t [         CORES-1:0]      core_scheduler_result,
    input logic                                  scheduler_enc_job_valid,
    input logic                                  scheduler_enc_job_ready,
    input enc_job_t                              scheduler_enc_job,
    input logic                                  enc_scheduler_result_valid,
    input logic        [      JOB_BITS-1:0]      enc_result_job,
    input logic                                  fetch_job_table_desc_valid,
    input logic                                  job_table_fetch_desc_ready,
    input desc_t                                 fetch_job_table_desc,
    input logic                                  fetch_job_table_desc_invalid,
    input logic                                  regs_job_table_abort_valid,
    input logic                                  job_table_regs_abort_ready,
    input logic        [      TAG_BITS-1:0]      regs_job_table_abort_tag,
    input logic                                  recovery_head_valid,
    input logic        [      JOB_BITS-1:0]      recovery_head,
    input logic                                  recovery_job_table_entry_available,
    input cpl_record_t                           record,
    input logic        [         CORES-1:0]      core_scheduler_result_ready,
    input logic                                  enc_scheduler_result_ready,
    input logic                                  regs_job_table_hold,
    input logic        [         RUNGS-1:0][READ_COUNT_BITS-1:0] ladder_reads,
    input logic                                  job_table_recovery_take_valid,
    input logic        [      JOB_BITS-1:0]      job_table_recovery_take_job,
    input logic                                  recovery_job_table_ready_valid,
    input logic                                  job_table_recovery_ready_ready,
    input logic        [      JOB_BITS-1:0]      recovery_job_table_ready_job,
    input logic                                  recovery_job_table_fail_valid,
    input logic                                  job_table_recovery_fail_ready,
    input logic        [      JOB_BITS-1:0]      recovery_job_table_fail_job,
    input logic                                  job_table_cpl_valid,
    input logic                                  cpl_job_table_ready,
    input logic        [      TAG_BITS-1:0]      job_table_cpl_tag,
    input logic        [     RING_BITS-1:0]      job_table_cpl_ring,
    input logic                                  job_table_cpl_invalid,
    input cpl_record_t                           job_table_cpl_record,
    input logic                                  record_written,
    input logic        [ RR_ENTRY_BITS-1:0]      recovery_job_table_entry,
    input logic                                  job_table_recovery_start_valid,
    input logic        [ RR_ENTRY_BITS-1:0]      job_table_recovery_start_entry,
    input logic                                  ready_push,
    input logic                                  job_table_recovery_next_valid,
    input logic        [ RR_ENTRY_BITS-1:0]      job_table_recovery_next_entry,
    input logic        [      JOB_BITS-1:0]      next_job,
    input logic        [    RR_ENTRIES-1:0]      job_table_recovery_end,
    input logic        [ RR_ENTRY_BITS-1:0]      recovery_job_table_fail_entry,
    input logic                                  recovery_job_table_fail_timeout,
    input logic                                  fail_record,
    input logic        [    RR_ENTRIES-1:0]      recovery_job_table_failed,
    input logic        [          JOBS-1:0]      entry_valid_q,
    input logic        [          JOBS-1:0][RR_ENTRY_BITS-1:0] entry_q,
    input logic        [     UNITS-1:0]          launch_units,
    input logic                                  dec_push,
    input logic                                  dec_push_ready,
    input logic        [      JOB_BITS-1:0]      dec_push_job,
    input logic                                  enc_push,
    input logic                                  enc_push_ready,
    input logic                                  recovery_push,
    input logic                                  recovery_push_ready,
    input logic                                  dec_pop,
    input logic                                  enc_pop,
    input logic                                  recovery_pop,
    input logic                                  dec_head_valid,
    input logic        [      JOB_BITS-1:0]      dec_head,
    input logic                                  enc_head_valid,
    input logic        [      JOB_BITS-1:0]      enc_head,
    input logic                                  abort_scan,
    input logic        [          JOBS-1:0]      match_q,
    input logic                                  emit_valid_q
);

  // Shadow of owed records
  logic [JOBS-1:0] owed_q;
  logic [JOB_COUNT_BITS-1:0] live_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (accept_fire) owed_q[free_entry] <= 1'b1;
      if (result_fire) owed_q[result_job] <= 1'b0;
      if (emit_fire) owed_q[emit_job_q] <= 1'b0;
    end
  end

  // Shadow of terminal statuses
  logic [JOBS-1:0] terminal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terminal_q <= '0;
    end else begin
      if (accept_fire) terminal_q[free_entry] <= 1'b0;
      if (result_fire) terminal_q[result_job] <= 1'b1;
      if (abort_hit_queued) terminal_q[abort_pick] <= 1'b1;
    end
  end

  always_comb begin
    live_count = '0;
    for (int i = 0; i < JOBS; i++) live_count += JOB_COUNT_BITS'(job_state[i] != JOB_FREE);
  end

  // Occupancy matches the entry states
  assert property (@(posedge clk) disable iff (!rst_n) jobs_q == live_count);
  assert property (@(posedge clk) disable iff (!rst_n) jobs_q <= JOB_COUNT_BITS'(JOBS));

  // An entry is never taken while its record is owed
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_fire && owed_q[free_entry]));
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_fire && job_state[free_entry] != JOB_FREE));

  // Every record retires an owed entry, so none is written twice
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && !owed_q[result_job]));
  assert property (@(posedge clk) disable iff (!rst_n) !(emit_fire && !owed_q[emit_job_q]));
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && emit_fire));

  // No entry is freed while its record is owed, so none is lost
  for (genvar i = 0; i < JOBS; i++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) (job_state[i] == JOB_FREE) == !owed_q[i] || (job_state[i] == JOB_ABORTED));
    assert property (@(posedge clk) disable iff (!rst_n) !(job_state[i] == JOB_FREE && (owed_q[i] || in_queue_q[i] || record_due_q[i])));
    assert property (@(posedge clk) disable iff (!rst_n) !(job_state[i] == JOB_QUEUED && !in_queue_q[i]));
    assert property (@(posedge clk) disable iff (!rst_n) !(job_state[i] == JOB_RUNNING && (in_queue_q[i] || record_due_q[i])));
    assert property (@(posedge clk) disable iff (!rst_n) !(record_due_q[i] && job_state[i] != JOB_ABORTED));
    assert property (@(posedge clk) disable iff (!rst_n) !(record_due_q[i] && !owed_q[i]));
    assert property (@(posedge clk) disable iff (!rst_n) !(job_state[i] == JOB_ABORTED && !record_due_q[i] && owed_q[i]));

    // Legal moves of the terminal status
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        job_state[i]
    ) == JOB_FREE) |-> (job_state[i] inside {JOB_FREE, JOB_QUEUED}));
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        job_state[i]
    ) == JOB_QUEUED) |-> (job_state[i] inside {JOB_QUEUED, JOB_RUNNING, JOB_ABORTED}));
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        job_state[i]
    ) == JOB_RUNNING) |-> (job_state[i] inside {JOB_RUNNING, JOB_FREE, JOB_QUEUED, JOB_ABORTED}));
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        job_state[i]
    ) == JOB_ABORTED) |-> (job_state[i] inside {JOB_ABORTED, JOB_FREE}));
  end

  // One terminal status per job
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && terminal_q[result_job]));
  assert property (@(posedge clk) disable iff (!rst_n) !(abort_hit_queued && terminal_q[abort_pick]));
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && abort_hit_queued && result_job == abort_pick));

  // Launches take queued entries only
  assert property (@(posedge clk) disable iff (!rst_n) !(launch && job_state[launch_job] != JOB_QUEUED));

  // Results match running jobs
  for (genvar c = 0; c < CORES; c++) begin : g_core
    assert property (@(posedge clk) disable iff (!rst_n)
      core_scheduler_result_valid[c] |-> (job_state[core_scheduler_result[c].job] == JOB_RUNNING) &&
                                         (job_unit[core_scheduler_result[c].job] == UNIT_BITS'(c)));
    assert property (@(posedge clk) disable iff (!rst_n)
      scheduler_core_job_valid[c] && !scheduler_core_job_ready[c] |=> scheduler_core_job_valid[c] && $stable(
        scheduler_core_job[c]
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    enc_scheduler_result_valid |-> (job_state[enc_result_job] == JOB_RUNNING) && (job_unit[enc_result_job] == UNIT_BITS'(CORES)));
  assert property (@(posedge clk) disable iff (!rst_n)
    scheduler_enc_job_valid && !scheduler_enc_job_ready |=> scheduler_enc_job_valid && $stable(
      scheduler_enc_job
  ));

  // Aborts reach running jobs only
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    assert property (@(posedge clk) disable iff (!rst_n)
      abort_pulse_q[u] |-> (job_state[abort_job_q] inside {JOB_RUNNING, JOB_FREE}));
  end

  // Inputs hold while waiting
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_job_table_desc_valid && !job_table_fetch_desc_ready |=> fetch_job_table_desc_valid && $stable(
      fetch_job_table_desc
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_job_table_abort_valid && !job_table_regs_abort_ready |=> regs_job_table_abort_valid && $stable(
      regs_job_table_abort_tag
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(record_push && !record_push_ready));

  // Job queue pushes always find room
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_push && !dec_push_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !(enc_push && !enc_push_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !(recovery_push && !recovery_push_ready));

  // The fetcher clips each burst to the free entries at its start, so a full table never holds a valid descriptor
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fetch_job_table_desc_valid && !fetch_job_table_desc_invalid && jobs_q == JOB_COUNT_BITS'(JOBS)));

  // Shadow descriptor fields per entry
  logic [JOBS-1:0]                recover_q;
  logic [JOBS-1:0]                encode_q;
  logic [JOBS-1:0]                invalid_q;
  logic [JOBS-1:0][RUNG_BITS-1:0] ladder_q;
  logic [JOBS-1:0][TAG_BITS-1:0]  tag_q;
  logic [JOBS-1:0][RING_BITS-1:0] ring_q;
  logic                           record_owner;
  logic                           record_recover_owner;

  always_ff @(posedge clk) begin
    if (accept_fire) begin
      recover_q[free_entry] <= fetch_job_table_desc.opcode == OP_RECOVER;
      encode_q[free_entry]  <= fetch_job_table_desc.opcode == OP_ENCODE;
      invalid_q[free_entry] <= fetch_job_table_desc_invalid;
      ladder_q[free_entry]  <= fetch_job_table_desc.ladder;
      tag_q[free_entry]     <= fetch_job_table_desc.tag;
      ring_q[free_entry]    <= fetch_job_table_desc.ring;
    end
  end

  always_comb begin
    record_owner         = 1'b0;
    record_recover_owner = 1'b0;
    for (int i = 0; i < JOBS; i++) begin
      if (owed_q[i] && tag_q[i] == record.tag && ring_q[i] == record.ring) begin
        record_owner = 1'b1;
        if (recover_q[i] && record.rung <= ladder_q[i]) record_recover_owner = 1'b1;
      end
    end
  end

  // A record names a job owed one, with its tag and ring, unless its descriptor was invalid
  assert property (@(posedge clk) disable iff (!rst_n) record_push && !record.invalid |-> record_owner);

  // Only a RECOVER reports a rung or a re-read failure, and never a rung past its last
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push && (record.rung != '0 || record.rr_error || record.rr_timeout) |-> record_recover_owner);

  // Re-read failures report zero counts
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push && (record.rr_error || record.rr_timeout) |->
      record.status == STATUS_UNCORRECTABLE && record.iterations == '0 && record.corrected == '0 &&
      record.zero_to_one == '0 && record.one_to_zero == '0);

  // Ladder bound
  // The table's own cycles of a job are bounded by n_k + 8 + S per rung. Cycles
  // spent in the environment or in the sequencer's re-read phase are excluded.
  localparam int unsigned BOUND_BITS = 16;
  localparam int unsigned RUNG_SHARE = SEQUENCER_SHARE + TIMEOUT_GRACE;
  localparam int unsigned DISPATCH_GAP = 4;
  localparam int unsigned RECORD_SLACK = 16;

  typedef enum logic [2:0] {
    PHASE_ENTRY,
    PHASE_SEQUENCER,
    PHASE_DISPATCH,
    PHASE_UNIT,
    PHASE_DECIDED
  } phase_e;

  phase_e [JOBS-1:0]                 phase_q;
  logic   [JOBS-1:0][RUNG_BITS-1:0]  attempt_q;
  logic   [JOBS-1:0][BOUND_BITS-1:0] spent_q;
  logic   [JOBS-1:0][BOUND_BITS-1:0] allowance_q;
  logic   [JOBS-1:0]                 own_cycle;
  logic   [JOBS-1:0]                 other_dispatch;
  logic                              environment_cycle;
  logic                              record_channel_busy;
  logic                              record_fire;
  logic                              take_fire;
  logic                              ready_fire;
  logic                              fail_fire;
  logic                              core_ready_any;
  logic                              core_offer_any;
  logic   [CORES-1:0]                retry_follows;

  // Name the port events
  assign record_channel_busy = job_table_cpl_valid;
  assign record_fire         = job_table_cpl_valid && cpl_job_table_ready;
  assign take_fire           = job_table_recovery_take_valid;
  assign ready_fire          = recovery_job_table_ready_valid && job_table_recovery_ready_ready;
  assign fail_fire           = recovery_job_table_fail_valid && job_table_recovery_fail_ready;
  assign environment_cycle   = regs_job_table_hold || regs_job_table_abort_valid;
  assign core_ready_any      = |scheduler_core_job_ready;
  assign core_offer_any      = |scheduler_core_job_valid;

  // An UNCORRECTABLE attempt of a RECOVER below its last rung goes back to the sequencer
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      retry_follows[c] = recover_q[core_scheduler_result[c].job] &&
                         core_scheduler_result[c].status == STATUS_UNCORRECTABLE &&
                         attempt_q[core_scheduler_result[c].job] != ladder_q[core_scheduler_result[c].job];
    end
  end

  // Classify each job's cycle
  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      logic result_waiting;
      result_waiting = 1'b0;
      for (int c = 0; c < CORES; c++) begin
        if (core_scheduler_result_valid[c] && !core_scheduler_result_ready[c] &&
            core_scheduler_result[c].job == JOB_BITS'(i)) begin
          result_waiting = 1'b1;
        end
      end
      if (enc_scheduler_result_valid && !enc_scheduler_result_ready && enc_result_job == JOB_BITS'(i)) begin
        result_waiting = 1'b1;
      end

      other_dispatch[i] = 1'b0;
      if (encode_q[i]) begin
        other_dispatch[i] = scheduler_enc_job_valid && scheduler_enc_job_ready && scheduler_enc_job.job != JOB_BITS'(i);
      end else begin
        for (int c = 0; c < CORES; c++) begin
          if (scheduler_core_job_valid[c] && scheduler_core_job_ready[c] && scheduler_core_job[c].job != JOB_BITS'(i)) begin
            other_dispatch[i] = 1'b1;
          end
        end
      end

      unique case (phase_q[i])
        PHASE_ENTRY: own_cycle[i] = recovery_job_table_entry_available && !take_fire;
        PHASE_SEQUENCER:
        own_cycle[i] = (recovery_job_table_ready_valid && !job_table_recovery_ready_ready && recovery_job_table_ready_job == JOB_BITS'(i)) ||
                       (recovery_job_table_fail_valid && !job_table_recovery_fail_ready && recovery_job_table_fail_job == JOB_BITS'(i) &&
                        !record_channel_busy);
        PHASE_DISPATCH:
        own_cycle[i] = encode_q[i] ? scheduler_enc_job_ready && !scheduler_enc_job_valid : core_ready_any && !core_offer_any;
        PHASE_UNIT: own_cycle[i] = result_waiting && !record_channel_busy;
        default: own_cycle[i] = !record_channel_busy;
      endcase
      own_cycle[i] = own_cycle[i] && !environment_cycle;
    end
  end

  // Follow each job through its phases and count its own cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < JOBS; i++) phase_q[i] <= PHASE_DECIDED;
      attempt_q   <= '0;
      spent_q     <= '0;
      allowance_q <= '0;
    end else begin
      for (int i = 0; i < JOBS; i++) begin
        if (owed_q[i] && own_cycle[i] && spent_q[i] != '1) spent_q[i] <= spent_q[i] + 1'b1;
        if (owed_q[i] && phase_q[i] == PHASE_DISPATCH && other_dispatch[i]) begin
          allowance_q[i] <= allowance_q[i] + BOUND_BITS'(DISPATCH_GAP);
        end
      end

      // Take an entry and ask for re-reads
      if (take_fire) phase_q[job_table_recovery_take_job] <= PHASE_SEQUENCER;
      if (ready_fire) phase_q[recovery_job_table_ready_job] <= PHASE_DISPATCH;
      if (fail_fire) phase_q[recovery_job_table_fail_job] <= PHASE_DECIDED;

      // Hand out jobs, take results
      for (int c = 0; c < CORES; c++) begin
        if (scheduler_core_job_valid[c] && scheduler_core_job_ready[c]) phase_q[scheduler_core_job[c].job] <= PHASE_UNIT;
        if (core_scheduler_result_valid[c] && core_scheduler_result_ready[c]) begin
          attempt_q[core_scheduler_result[c].job] <= attempt_q[core_scheduler_result[c].job] + 1'b1;
          phase_q[core_scheduler_result[c].job]   <= retry_follows[c] ? PHASE_SEQUENCER : PHASE_DECIDED;
        end
      end
      if (scheduler_enc_job_valid && scheduler_enc_job_ready) phase_q[scheduler_enc_job.job] <= PHASE_UNIT;
      if (enc_scheduler_result_valid && enc_scheduler_result_ready) phase_q[enc_result_job] <= PHASE_DECIDED;
      if (abort_hit_queued) phase_q[abort_pick] <= PHASE_DECIDED;

      // Open a job's account at acceptance with the fixed share of its rungs
      if (accept_fire) begin
        attempt_q[free_entry] <= '0;
        spent_q[free_entry]   <= '0;
        if (fetch_job_table_desc_invalid) begin
          phase_q[free_entry]     <= PHASE_DECIDED;
          allowance_q[free_entry] <= BOUND_BITS'(RUNG_SHARE + 1);
        end else if (fetch_job_table_desc.opcode == OP_RECOVER) begin
          phase_q[free_entry]     <= PHASE_ENTRY;
          allowance_q[free_entry] <= BOUND_BITS'(ladder_reads[fetch_job_table_desc.ladder]) +
                                BOUND_BITS'(RUNG_SHARE) * (BOUND_BITS'(fetch_job_table_desc.ladder) + 1'b1);
        end else begin
          phase_q[free_entry]     <= PHASE_DISPATCH;
          allowance_q[free_entry] <= BOUND_BITS'(RUNG_SHARE + 1);
        end
      end
    end
  end

  // Every job keeps within its own share until its terminal status
  for (genvar i = 0; i < JOBS; i++) begin : g_bound
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[i] |-> spent_q[i] <= allowance_q[i]);
  end

  // Records owed to firmware, from the terminal status to the completion writer
  logic [JOBS-1:0]                 pending_q;
  logic [JOBS-1:0][TAG_BITS-1:0]   pending_tag_q;
  logic [JOBS-1:0][RING_BITS-1:0]  pending_ring_q;
  logic [JOBS-1:0]                 pending_invalid_q;
  logic [JOBS-1:0][BOUND_BITS-1:0] pending_wait_q;
  logic [JOBS-1:0]                 pending_match;
  logic [JOBS-1:0]                 pending_match_exact;
  logic [JOBS-1:0]                 pending_retire;
  logic [JOBS-1:0]                 pending_free;
  logic [JOBS-1:0]                 pending_insert;
  logic                            release_fire;
  logic [JOB_BITS-1:0]             release_job;
  logic                            release_match;
  logic                            release_bypass;

  assign release_fire  = result_fire || emit_fire;
  assign release_job   = result_fire ? result_job : emit_job_q;
  assign release_match = release_fire && tag_q[release_job] == job_table_cpl_tag && ring_q[release_job] == job_table_cpl_ring &&
                         (!invalid_q[release_job] || job_table_cpl_invalid);

  // Match the record handed on against the owed records, an exact match first
  always_comb begin
    for (int p = 0; p < JOBS; p++) begin
      pending_match[p] = pending_q[p] && pending_tag_q[p] == job_table_cpl_tag && pending_ring_q[p] == job_table_cpl_ring &&
                         (!pending_invalid_q[p] || job_table_cpl_invalid);
      pending_match_exact[p] = pending_match[p] && (pending_invalid_q[p] == job_table_cpl_invalid);
    end
    pending_retire = '0;
    if (record_fire) begin
      if (pending_match_exact != '0) pending_retire = pending_match_exact & (~pending_match_exact + 1'b1);
      else pending_retire = pending_match & (~pending_match + 1'b1);
    end
    release_bypass = record_fire && pending_match == '0 && release_match;
    pending_free   = ~pending_q;
    pending_insert = '0;
    if (release_fire && !release_bypass) pending_insert = pending_free & (~pending_free + 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      pending_wait_q <= '0;
    end else begin
      for (int p = 0; p < JOBS; p++) begin
        if (pending_q[p] && !record_channel_busy && !regs_job_table_hold && pending_wait_q[p] != '1) begin
          pending_wait_q[p] <= pending_wait_q[p] + 1'b1;
        end
        if (pending_retire[p]) pending_q[p] <= 1'b0;
        if (pending_insert[p]) begin
          pending_q[p]         <= 1'b1;
          pending_tag_q[p]     <= tag_q[release_job];
          pending_ring_q[p]    <= ring_q[release_job];
          pending_invalid_q[p] <= invalid_q[release_job];
          pending_wait_q[p]    <= '0;
        end
      end
    end
  end

  // A record reaches the completion writer within a few idle cycles of the record channel
  for (genvar p = 0; p < JOBS; p++) begin : g_record
    assert property (@(posedge clk) disable iff (!rst_n)
      pending_q[p] |-> pending_wait_q[p] <= BOUND_BITS'(RECORD_SLACK));
  end

  // One job per record
  assert property (@(posedge clk) disable iff (!rst_n)
    record_fire && !job_table_cpl_invalid |-> pending_match != '0 || release_match);
  assert property (@(posedge clk) disable iff (!rst_n) !(release_fire && pending_q == '1));

  // Sequencer view of each job
  // The job table proof assumes the sequencer rules below, so they are checked
  // here against the real sequencer.
  typedef enum logic [1:0] {
    SEQUENCER_IDLE,
    SEQUENCER_READS,
    SEQUENCER_DECODE,
    SEQUENCER_FAILED
  } sequencer_e;

  sequencer_e [JOBS-1:0]                     sequencer_q;
  logic [JOBS-1:0][RR_ENTRY_BITS-1:0]  sequencer_entry_q;
  logic [JOBS-1:0][RUNG_BITS-1:0]      rung_q;
  logic [JOBS-1:0]                     sequencer_held;
  logic [RR_ENTRIES-1:0]               end_expected;
  logic                                entry_offer_held;
  logic [RR_ENTRIES-1:0]               failed_allowed;

  always_comb begin
    end_expected     = '0;
    entry_offer_held = 1'b0;
    failed_allowed   = '0;
    for (int j = 0; j < JOBS; j++) begin
      sequencer_held[j] = (sequencer_q[j] != SEQUENCER_IDLE);
      if (sequencer_q[j] inside {SEQUENCER_READS, SEQUENCER_FAILED}) failed_allowed[sequencer_entry_q[j]] = 1'b1;
      if (sequencer_held[j] && sequencer_entry_q[j] == recovery_job_table_entry) entry_offer_held = 1'b1;
      if (sequencer_q[j] inside {SEQUENCER_READS, SEQUENCER_DECODE} &&
          ((result_fire && !fail_record && result_job == JOB_BITS'(j)) ||
           (abort_hit_queued && abort_pick == JOB_BITS'(j)))) begin
        end_expected[sequencer_entry_q[j]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequencer_q       <= {JOBS{SEQUENCER_IDLE}};
      sequencer_entry_q <= '0;
      rung_q      <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (sequencer_q[j] == SEQUENCER_READS && recovery_job_table_failed[sequencer_entry_q[j]] && !job_table_recovery_end[sequencer_entry_q[j]]) begin
          sequencer_q[j] <= SEQUENCER_FAILED;
        end
        if (ready_fire && recovery_job_table_ready_job == JOB_BITS'(j) && !job_table_recovery_end[sequencer_entry_q[j]])
          sequencer_q[j] <= SEQUENCER_DECODE;
        if (job_table_recovery_next_valid && next_job == JOB_BITS'(j) && sequencer_q[j] == SEQUENCER_DECODE) begin
          sequencer_q[j]  <= SEQUENCER_READS;
          rung_q[j] <= rung_q[j] + 1'b1;
        end
        if (fail_fire && recovery_job_table_fail_job == JOB_BITS'(j)) sequencer_q[j] <= SEQUENCER_IDLE;
        if (sequencer_held[j] && job_table_recovery_end[sequencer_entry_q[j]]) sequencer_q[j] <= SEQUENCER_IDLE;
        if (take_fire && job_table_recovery_take_job == JOB_BITS'(j)) begin
          sequencer_q[j]       <= SEQUENCER_READS;
          sequencer_entry_q[j] <= recovery_job_table_entry;
        end
        if (accept_fire && free_entry == JOB_BITS'(j)) rung_q[j] <= '0;
      end
    end
  end

  // Sequencer rules

  // Offered entries are held by no job
  assert property (@(posedge clk) disable iff (!rst_n) !(recovery_job_table_entry_available && entry_offer_held));

  // Attempts and failures come only from jobs waiting on re-reads
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_job_table_ready_valid |-> sequencer_q[recovery_job_table_ready_job] == SEQUENCER_READS && !recovery_job_table_failed[sequencer_entry_q[recovery_job_table_ready_job]]);
  assert property (@(posedge clk) disable iff (!rst_n)
    recovery_job_table_fail_valid |-> sequencer_q[recovery_job_table_fail_job] == SEQUENCER_FAILED && recovery_job_table_fail_entry == sequencer_entry_q[recovery_job_table_fail_job]);
  assert property (@(posedge clk) disable iff (!rst_n) (recovery_job_table_failed & ~failed_allowed) == '0);
  for (genvar j = 0; j < JOBS; j++) begin : g_failed
    assert property (@(posedge clk) disable iff (!rst_n) sequencer_q[j] == SEQUENCER_FAILED |-> recovery_job_table_failed[sequencer_entry_q[j]]);
  end

  // The table takes only an offered entry, for a queued RECOVER job without one
  assert property (@(posedge clk) disable iff (!rst_n)
    take_fire |-> recovery_job_table_entry_available && !sequencer_held[job_table_recovery_take_job] && job_state[job_table_recovery_take_job] == JOB_QUEUED &&
                  recover_q[job_table_recovery_take_job]);

  // Site one cycle after take
  assert property (@(posedge clk) disable iff (!rst_n)
    take_fire |=> job_table_recovery_start_valid && job_table_recovery_start_entry == $past(
      recovery_job_table_entry
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !take_fire |=> !job_table_recovery_start_valid);

  // A handed-over attempt is queued unless its job ends in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    ready_fire && !job_table_recovery_end[sequencer_entry_q[recovery_job_table_ready_job]] |-> ready_push);

  // A ladder ended by a re-read failure completes with that failure
  assert property (@(posedge clk) disable iff (!rst_n) fail_fire |-> fail_record);
  assert property (@(posedge clk) disable iff (!rst_n) !(abort_hit_queued && sequencer_q[abort_pick] == SEQUENCER_FAILED));
  assert property (@(posedge clk) disable iff (!rst_n)
    fail_record |-> record.status == STATUS_UNCORRECTABLE && record.rr_error == !recovery_job_table_fail_timeout &&
                    record.rr_timeout == recovery_job_table_fail_timeout && !record.invalid);

  // The next rung goes to the entry whose attempt failed
  assert property (@(posedge clk) disable iff (!rst_n)
    job_table_recovery_next_valid |-> sequencer_q[next_job] == SEQUENCER_DECODE && job_table_recovery_next_entry == sequencer_entry_q[next_job]);

  // A waiting entry is given back exactly when its job's terminal status is set
  assert property (@(posedge clk) disable iff (!rst_n) job_table_recovery_end == end_expected);
  for (genvar i = 0; i < JOBS; i++) begin : g_seq
    assert property (@(posedge clk) disable iff (!rst_n) job_state[i] == JOB_FREE |-> !sequencer_held[i]);
  end

  // Records give the rung reached, only a failure record has a re-read flag, and an abort record says JOB_ABORTED
  assert property (@(posedge clk) disable iff (!rst_n) result_fire |-> record.rung == rung_q[result_job]);
  assert property (@(posedge clk) disable iff (!rst_n)
    result_fire && !fail_record |-> !record.rr_error && !record.rr_timeout);
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_fire |-> record.rung == rung_q[emit_job_q] && record.status == STATUS_ABORTED && !record.invalid &&
                  !record.rr_error && !record.rr_timeout);

  // Counts only in records of decode results OK or UNCORRECTABLE
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push && (record.status inside {STATUS_ABORTED, STATUS_AXI_ERROR} ||
                    (result_fire && !fail_record && encode_q[result_job])) |->
      record.iterations == '0 && record.corrected == '0 && record.zero_to_one == '0 && record.one_to_zero == '0);

  // Records leave unchanged and ordered
  localparam int unsigned RECORD_PTR_BITS = $clog2(CPL_QUEUE_DEPTH);
  localparam int unsigned RECORD_COUNT_BITS = $clog2(CPL_QUEUE_DEPTH + 1);

  cpl_record_t [ CPL_QUEUE_DEPTH-1:0] shadow_record_q;
  logic        [ RECORD_PTR_BITS-1:0] shadow_head_q;
  logic        [ RECORD_PTR_BITS-1:0] shadow_tail_q;
  logic        [RECORD_COUNT_BITS-1:0] shadow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q  <= '0;
      shadow_tail_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (record_written) begin
        shadow_record_q[shadow_tail_q] <= record;
        shadow_tail_q                  <= shadow_tail_q + 1'b1;
      end
      if (record_fire) shadow_head_q <= shadow_head_q + 1'b1;
      shadow_count_q <= shadow_count_q + RECORD_COUNT_BITS'(record_written) - RECORD_COUNT_BITS'(record_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) job_table_cpl_valid == (shadow_count_q != '0));
  assert property (@(posedge clk) disable iff (!rst_n) record_fire |-> job_table_cpl_record == shadow_record_q[shadow_head_q]);

  // Next rung
  // A result that sends a RECOVER to its next rung waits at most CORES + 3
  // cycles with room in the record queue. Cycles with the queue full are excluded.
  localparam int unsigned NEXT_RUNG_WAIT = CORES + 3;

  logic                            record_room;
  logic [CORES-1:0]                next_due;
  logic [CORES-1:0][BOUND_BITS-1:0] next_wait_q;

  assign record_room = shadow_count_q != RECORD_COUNT_BITS'(CPL_QUEUE_DEPTH);
  assign next_due    = core_scheduler_result_valid & retry_follows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_wait_q <= '0;
    end else begin
      for (int c = 0; c < CORES; c++) begin
        if (!next_due[c] || core_scheduler_result_ready[c]) next_wait_q[c] <= '0;
        else if (record_room && next_wait_q[c] != '1) next_wait_q[c] <= next_wait_q[c] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < CORES; c++) begin : g_next_rung
    assert property (@(posedge clk) disable iff (!rst_n) next_wait_q[c] <= BOUND_BITS'(NEXT_RUNG_WAIT));
    assert property (@(posedge clk) disable iff (!rst_n)
      next_due[c] && core_scheduler_result_ready[c] |->
        job_table_recovery_next_valid && next_job == core_scheduler_result[c].job &&
        job_table_recovery_next_entry == sequencer_entry_q[core_scheduler_result[c].job]);
  end

  // Invariants that close the job table proof by k-induction, checked here
  // against independent models of the three job queues, the dispatch stage
  // and the units' holds
  localparam logic [UNIT_BITS-1:0] RECOVERY = UNIT_BITS'(CORES + 1);

  logic [JOBS-1:0]               in_dec_q;
  logic [JOBS-1:0]               in_enc_q;
  logic [JOBS-1:0]               in_recovery_q;
  logic                          stage_valid_q;
  logic [JOB_BITS-1:0]           stage_job_q;
  logic [UNIT_BITS-1:0]          stage_unit_q;
  logic [JOBS-1:0]               held_valid_q;
  logic [JOBS-1:0][UNIT_BITS-1:0] held_unit_q;
  logic                          offer_fire;
  logic [UNITS-1:0]              unit_take;
  logic [UNITS-1:0][JOB_BITS-1:0] unit_take_job;
  logic [UNITS-1:0]              unit_result;
  logic [UNITS-1:0][JOB_BITS-1:0] unit_result_job;
  logic [RR_ENTRIES-1:0][1:0]    entry_holders;

  // Name the unit handshakes
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      unit_take[c]       = scheduler_core_job_valid[c] && scheduler_core_job_ready[c];
      unit_take_job[c]   = scheduler_core_job[c].job;
      unit_result[c]     = core_scheduler_result_valid[c] && core_scheduler_result_ready[c];
      unit_result_job[c] = core_scheduler_result[c].job;
    end
    unit_take[CORES]       = scheduler_enc_job_valid && scheduler_enc_job_ready;
    unit_take_job[CORES]   = scheduler_enc_job.job;
    unit_result[CORES]     = enc_scheduler_result_valid && enc_scheduler_result_ready;
    unit_result_job[CORES] = enc_result_job;
    offer_fire             = unit_take != '0;
  end

  // Follow the job queues, each head the oldest job pushed
  bal_job_queue_model u_dec_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (dec_push),
      .push_job  (dec_push_job),
      .pop       (dec_pop),
      .head_valid(dec_head_valid),
      .head      (dec_head),
      .member    (in_dec_q)
  );

  bal_job_queue_model u_enc_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (enc_push),
      .push_job  (free_entry),
      .pop       (enc_pop),
      .head_valid(enc_head_valid),
      .head      (enc_head),
      .member    (in_enc_q)
  );

  bal_job_queue_model u_recovery_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (recovery_push),
      .push_job  (free_entry),
      .pop       (recovery_pop),
      .head_valid(recovery_head_valid),
      .head      (recovery_head),
      .member    (in_recovery_q)
  );

  // Follow dispatch stage and units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_job_q   <= '0;
      stage_unit_q  <= '0;
      held_valid_q  <= '0;
      held_unit_q   <= '0;
    end else begin
      if (offer_fire) stage_valid_q <= 1'b0;
      if (launch) begin
        stage_valid_q <= 1'b1;
        stage_job_q   <= launch_job;
        for (int u = 0; u < UNITS; u++) begin
          if (launch_units[u]) stage_unit_q <= UNIT_BITS'(u);
        end
      end

      for (int u = 0; u < UNITS; u++) begin
        if (unit_result[u]) held_valid_q[unit_result_job[u]] <= 1'b0;
      end
      for (int u = 0; u < UNITS; u++) begin
        if (unit_take[u]) begin
          held_valid_q[unit_take_job[u]] <= 1'b1;
          held_unit_q[unit_take_job[u]]  <= UNIT_BITS'(u);
        end
      end
    end
  end

  // Count holders per waiting entry
  always_comb begin
    entry_holders = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (sequencer_held[j]) entry_holders[sequencer_entry_q[j]] += 2'd1;
    end
  end

  // Each queued entry sits in exactly one queue of its kind
  for (genvar j = 0; j < JOBS; j++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n)
      2'(in_dec_q[j]) + 2'(in_enc_q[j]) + 2'(in_recovery_q[j]) == 2'(in_queue_q[j]));
    assert property (@(posedge clk) disable iff (!rst_n) in_enc_q[j] |-> encode_q[j] && !recover_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n) in_recovery_q[j] |-> recover_q[j] && !entry_valid_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      in_dec_q[j] |-> !encode_q[j] && (recover_q[j] == entry_valid_q[j] || job_state[j] == JOB_ABORTED));
    assert property (@(posedge clk) disable iff (!rst_n)
      in_dec_q[j] && recover_q[j] && job_state[j] == JOB_QUEUED |-> sequencer_q[j] == SEQUENCER_DECODE);

    // Entry fields
    assert property (@(posedge clk) disable iff (!rst_n) job_state[j] inside {JOB_FREE, JOB_ABORTED} |-> !entry_valid_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n) job_state[j] == JOB_ABORTED |-> record_due_q[j] || in_queue_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] != JOB_FREE && !recover_q[j] |-> rung_q[j] == '0 && !entry_valid_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] != JOB_FREE && recover_q[j] |-> rung_q[j] <= ladder_q[j] && !encode_q[j]);

    // A job on a unit is in the dispatch stage or held by that unit, never both
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] == JOB_RUNNING && job_unit[j] != RECOVERY |->
        (stage_valid_q && stage_job_q == JOB_BITS'(j) && stage_unit_q == job_unit[j]) !=
        (held_valid_q[j] && held_unit_q[j] == job_unit[j]));
    assert property (@(posedge clk) disable iff (!rst_n)
      held_valid_q[j] |-> job_state[j] == JOB_RUNNING && job_unit[j] == held_unit_q[j] &&
                          (held_unit_q[j] == UNIT_BITS'(CORES)) == encode_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      held_valid_q[j] && recover_q[j] |-> sequencer_q[j] == SEQUENCER_DECODE);

    // The sequencer's view agrees with the entry
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_q[j] inside {SEQUENCER_READS, SEQUENCER_FAILED} |-> job_state[j] == JOB_RUNNING && job_unit[j] == RECOVERY);
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] == JOB_RUNNING && job_unit[j] == RECOVERY |-> sequencer_q[j] inside {SEQUENCER_READS, SEQUENCER_FAILED});
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_q[j] == SEQUENCER_DECODE |-> (job_state[j] == JOB_QUEUED && in_dec_q[j]) || (job_state[j] == JOB_RUNNING && job_unit[j] < UNIT_BITS'(CORES)));
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_held[j] == (entry_valid_q[j] && job_state[j] != JOB_FREE));
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_held[j] |-> recover_q[j] && entry_q[j] == sequencer_entry_q[j] && job_state[j] inside {JOB_QUEUED, JOB_RUNNING});
  end

  // The dispatch stage holds a running job for the unit it was launched to
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q |-> job_state[stage_job_q] == JOB_RUNNING && job_unit[stage_job_q] == stage_unit_q &&
                      (stage_unit_q == UNIT_BITS'(CORES)) == encode_q[stage_job_q] &&
                      (!recover_q[stage_job_q] || sequencer_q[stage_job_q] == SEQUENCER_DECODE));
  assert property (@(posedge clk) disable iff (!rst_n) offer_fire |-> stage_valid_q);

  // Units answer held jobs only
  for (genvar u = 0; u < UNITS; u++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_result[u] |-> held_valid_q[unit_result_job[u]] && held_unit_q[unit_result_job[u]] == UNIT_BITS'(u));
  end

  // One holder per waiting entry
  for (genvar e = 0; e < RR_ENTRIES; e++) begin : g_holders
    assert property (@(posedge clk) disable iff (!rst_n) entry_holders[e] <= 2'd1);
  end

  // The abort scan works from its own snapshot, and emission from an owed record
  assert property (@(posedge clk) disable iff (!rst_n) !abort_scan |-> match_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) emit_valid_q |-> record_due_q[emit_job_q]);

  // Cover points
  table_full: cover property (@(posedge clk) disable iff (!rst_n) jobs_q == JOB_COUNT_BITS'(JOBS));
  recover_waits_for_entry: cover property (@(posedge clk) disable iff (!rst_n)
    recovery_head_valid && job_state[recovery_head] == JOB_QUEUED && !recovery_job_table_entry_available);
  abort_of_queued_job: cover property (@(posedge clk) disable iff (!rst_n) abort_hit_queued);
  abort_of_running_job: cover property (@(posedge clk) disable iff (!rst_n) abort_pulse_q != '0);
  abort_meets_descriptor: cover property (@(posedge clk) disable iff (!rst_n)
    regs_job_table_abort_valid && fetch_job_table_desc_valid);
  if (CORES > 1) begin : g_cores_cover
    both_cores_take_jobs: cover property (@(posedge clk) disable iff (!rst_n)
      &(scheduler_core_job_valid & scheduler_core_job_ready));
  end

endmodule

bind bal_job_table bal_job_table_chk #(
    .CORES    (CORES),
    .UNITS    (UNITS),
    .UNIT_BITS(UNIT_BITS)
) u_bal_job_table_chk (
    .clk                                (clk),
    .rst_n                              (rst_n),
    .job_state                          (state_q),
    .job_unit                           (unit_q),
    .in_queue_q                         (in_queue_q),
    .record_due_q                       (record_due_q),
    .jobs_q                             (jobs_q),
    .accept_fire                        (accept_fire),
    .free_entry                              (free_entry),
    .result_fire                        (release_a),
    .result_job                         (release_a_job),
    .emit_fire                          (emit_fire),
    .emit_job_q                         (emit_job_q),
    .abort_hit_queued                   (release_b),
    .abort_pick                         (abort_pick),
    .launch                             (launch),
    .launch_job                         (launch_job),
    .abort_pulse_q                      (abort_pulse_q),
    .abort_job_q                        (abort_job_q),
    .record_push                        (record_push),
    .record_push_ready                  (record_push_ready),
    .scheduler_core_job_valid           (scheduler_core_job_valid),
    .scheduler_core_job_ready           (scheduler_core_job_ready),
    .scheduler_core_job                 (scheduler_core_job),
    .core_scheduler_result_valid        (core_scheduler_result_valid),
    .core_scheduler_result              (core_scheduler_result),
    .scheduler_enc_job_valid            (scheduler_enc_job_valid),
    .scheduler_enc_job_ready            (scheduler_enc_job_ready),
    .scheduler_enc_job                  (scheduler_enc_job),
    .enc_scheduler_result_valid         (enc_scheduler_result_valid),
    .enc_result_job                     (enc_scheduler_result.job),
    .fetch_job_table_desc_valid         (fetch_job_table_desc_valid),
    .job_table_fetch_desc_ready         (job_table_fetch_desc_ready),
    .fetch_job_table_desc               (fetch_job_table_desc),
    .fetch_job_table_desc_invalid       (fetch_job_table_desc_invalid),
    .regs_job_table_abort_valid         (regs_job_table_abort_valid),
    .job_table_regs_abort_ready         (job_table_regs_abort_ready),
    .regs_job_table_abort_tag           (regs_job_table_abort_tag),
    .recovery_head_valid                (recovery_head_valid),
    .recovery_head                      (recovery_head),
    .recovery_job_table_entry_available (recovery_job_table_entry_available),
    .record                             (record),
    .core_scheduler_result_ready        (core_scheduler_result_ready),
    .enc_scheduler_result_ready         (enc_scheduler_result_ready),
    .regs_job_table_hold                (regs_job_table_hold),
    .ladder_reads                       (regs_ladder.reads),
    .job_table_recovery_take_valid      (job_table_recovery_take_valid),
    .job_table_recovery_take_job        (job_table_recovery_take_job),
    .recovery_job_table_ready_valid     (recovery_job_table_ready_valid),
    .job_table_recovery_ready_ready     (job_table_recovery_ready_ready),
    .recovery_job_table_ready_job       (recovery_job_table_ready_job),
    .recovery_job_table_fail_valid      (recovery_job_table_fail_valid),
    .job_table_recovery_fail_ready      (job_table_recovery_fail_ready),
    .recovery_job_table_fail_job        (recovery_job_table_fail_job),
    .job_table_cpl_valid                (job_table_cpl_valid),
    .cpl_job_table_ready                (cpl_job_table_ready),
    .job_table_cpl_tag                  (job_table_cpl_record.tag),
    .job_table_cpl_ring                 (job_table_cpl_record.ring),
    .job_table_cpl_invalid              (job_table_cpl_record.invalid),
    .job_table_cpl_record               (job_table_cpl_record),
    .record_written                     (record_queue_push),
    .recovery_job_table_entry           (recovery_job_table_entry),
    .job_table_recovery_start_valid     (job_table_recovery_start_valid),
    .job_table_recovery_start_entry     (job_table_recovery_start_entry),
    .ready_push                         (ready_push),
    .job_table_recovery_next_valid      (job_table_recovery_next_valid),
    .job_table_recovery_next_entry      (job_table_recovery_next_entry),
    .next_job                           (result_job),
    .job_table_recovery_end             (job_table_recovery_end),
    .recovery_job_table_fail_entry      (recovery_job_table_fail_entry),
    .recovery_job_table_fail_timeout    (recovery_job_table_fail_timeout),
    .fail_record                        (fail_record),
    .recovery_job_table_failed          (recovery_job_table_failed),
    .entry_valid_q                      (entry_valid_q),
    .entry_q                            (entry_q),
    .launch_units                       (UNITS'(1) << launch_unit),
    .dec_push                           (dec_push),
    .dec_push_ready                     (u_dec_queue.push_ready),
    .dec_push_job                       (ready_push ? recovery_job_table_ready_job : free_entry),
    .enc_push                           (enc_push),
    .enc_push_ready                     (u_enc_queue.push_ready),
    .recovery_push                      (recovery_push),
    .recovery_push_ready                (u_recovery_queue.push_ready),
    .dec_pop                            (dec_pop),
    .enc_pop                            (enc_pop),
    .recovery_pop                       (recovery_pop),
    .dec_head_valid                     (dec_head_valid),
    .dec_head                           (dec_head),
    .enc_head_valid                     (enc_head_valid),
    .enc_head                           (enc_head),
    .abort_scan                         (abort_q == ABORT_SCAN),
    .match_q                            (match_q),
    .emit_valid_q                       (emit_valid_q)
);
