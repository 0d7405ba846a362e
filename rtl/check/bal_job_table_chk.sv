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
    input logic                                                  clk,
    input logic                                                  rst_n,
    input job_state_e  [          JOBS-1:0]                      job_state,
    input logic        [          JOBS-1:0][      UNIT_BITS-1:0] job_unit,
    input logic        [          JOBS-1:0]                      in_queue_q,
    input logic        [          JOBS-1:0]                      record_due_q,
    input logic        [JOB_COUNT_BITS-1:0]                      jobs_q,
    input logic                                                  accept_fire,
    input logic        [      JOB_BITS-1:0]                      free_entry,
    input logic                                                  result_fire,
    input logic        [      JOB_BITS-1:0]                      result_job,
    input logic                                                  emit_fire,
    input logic        [      JOB_BITS-1:0]                      emit_job_q,
    input logic                                                  abort_hit_queued,
    input logic        [      JOB_BITS-1:0]                      abort_pick,
    input logic                                                  launch,
    input logic        [      JOB_BITS-1:0]                      launch_job,
    input logic        [         UNITS-1:0]                      abort_pulse_q,
    input logic        [      JOB_BITS-1:0]                      abort_job_q,
    input logic                                                  record_push,
    input logic                                                  record_push_ready,
    input logic        [         CORES-1:0]                      scheduler_core_job_valid,
    input logic        [         CORES-1:0]                      scheduler_core_job_ready,
    input core_job_t   [         CORES-1:0]                      scheduler_core_job,
    input logic        [         CORES-1:0]                      core_scheduler_result_valid,
    input job_result_t [         CORES-1:0]                      core_scheduler_result,
    input logic                                                  scheduler_enc_job_valid,
    input logic                                                  scheduler_enc_job_ready,
    input enc_job_t                                              scheduler_enc_job,
    input logic                                                  enc_scheduler_result_valid,
    input logic        [      JOB_BITS-1:0]                      enc_result_job,
    input logic                                                  fetch_job_table_desc_valid,
    input logic                                                  job_table_fetch_desc_ready,
    input desc_t                                                 fetch_job_table_desc,
    input logic                                                  fetch_job_table_desc_invalid,
    input logic                                                  regs_job_table_abort_valid,
    input logic                                                  job_table_regs_abort_ready,
    input logic        [      TAG_BITS-1:0]                      regs_job_table_abort_tag,
    input logic                                                  recovery_head_valid,
    input logic        [      JOB_BITS-1:0]                      recovery_head,
    input logic                                                  recovery_job_table_entry_available,
    input cpl_record_t                                           record,
    input logic        [         CORES-1:0]                      core_scheduler_result_ready,
    input logic                                                  enc_scheduler_result_ready,
    input logic                                                  regs_job_table_hold,
    input logic        [         RUNGS-1:0][READ_COUNT_BITS-1:0] ladder_reads,
    input logic                                                  job_table_recovery_take_valid,
    input logic        [      JOB_BITS-1:0]                      job_table_recovery_take_job,
    input logic                                                  recovery_job_table_ready_valid,
    input logic                                                  job_table_recovery_ready_ready,
    input logic        [      JOB_BITS-1:0]                      recovery_job_table_ready_job,
    input logic                                                  recovery_job_table_fail_valid,
    input logic                                                  job_table_recovery_fail_ready,
    input logic        [      JOB_BITS-1:0]                      recovery_job_table_fail_job,
    input logic                                                  job_table_cpl_valid,
    input logic                                                  cpl_job_table_ready,
    input logic        [      TAG_BITS-1:0]                      job_table_cpl_tag,
    input logic        [     RING_BITS-1:0]                      job_table_cpl_ring,
    input logic                                                  job_table_cpl_invalid,
    input cpl_record_t                                           job_table_cpl_record,
    input logic                                                  record_written,
    input logic        [ RR_ENTRY_BITS-1:0]                      recovery_job_table_entry,
    input logic                                                  job_table_recovery_start_valid,
    input logic        [ RR_ENTRY_BITS-1:0]                      job_table_recovery_start_entry,
    input logic                                                  ready_push,
    input logic                                                  job_table_recovery_next_valid,
    input logic        [ RR_ENTRY_BITS-1:0]                      job_table_recovery_next_entry,
    input logic        [      JOB_BITS-1:0]                      next_job,
    input logic        [    RR_ENTRIES-1:0]                      job_table_recovery_end,
    input logic        [ RR_ENTRY_BITS-1:0]                      recovery_job_table_fail_entry,
    input logic                                                  recovery_job_table_fail_timeout,
    input logic                                                  fail_record,
    input logic        [    RR_ENTRIES-1:0]                      recovery_job_table_failed,
    input logic        [          JOBS-1:0]                      entry_valid_q,
    input logic        [          JOBS-1:0][  RR_ENTRY_BITS-1:0] entry_q,
    input logic        [         UNITS-1:0]                      launch_units,
    input logic                                                  dec_push,
    input logic                                                  dec_push_ready,
    input logic        [      JOB_BITS-1:0]                      dec_push_job,
    input logic                                                  enc_push,
    input logic                                                  enc_push_ready,
    input logic                                                  recovery_push,
    input logic                                                  recovery_push_ready,
    input logic                                                  dec_pop,
    input logic                                                  enc_pop,
    input logic                                                  recovery_pop,
    input logic                                                  dec_head_valid,
    input logic        [      JOB_BITS-1:0]                      dec_head,
    input logic                                                  enc_head_valid,
    input logic        [      JOB_BITS-1:0]                      enc_head,
    input logic                                                  abort_scan,
    input logic        [          JOBS-1:0]                      match_q,
    input logic                                                  emit_valid_q,
    input logic        [          JOBS-1:0]                      abort_seen_q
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
  logic [JOBS-1:0][ TAG_BITS-1:0] tag_q;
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

  // Jobs on a unit that the abort has reached
  // The scan works from the snapshot taken in the match cycle, and no job
  // reaches a unit during an abort, so a matched job still on a unit in the
  // scan was on it in the match cycle.
  localparam logic [UNIT_BITS-1:0] RECOVERY = UNIT_BITS'(CORES + 1);

  logic [JOBS-1:0] abort_reached_q;
  logic [JOBS-1:0] abort_reached;
  logic [JOBS-1:0] abort_reaches;

  always_comb begin
    for (int i = 0; i < JOBS; i++) begin
      abort_reaches[i] = abort_scan && match_q[i] && job_state[i] == JOB_RUNNING && job_unit[i] != RECOVERY;
      abort_reached[i] = abort_reached_q[i] || abort_reaches[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_reached_q <= '0;
    end else begin
      abort_reached_q <= abort_reached_q | abort_reaches;
      if (accept_fire) abort_reached_q[free_entry] <= 1'b0;
    end
  end

  // A job that the abort has reached never goes on to its next rung
  assert property (@(posedge clk) disable iff (!rst_n) job_table_recovery_next_valid |-> !abort_reached[next_job]);

  // Shared shadows and port events
  logic                                     record_channel_busy;
  logic                                     record_fire;
  logic                                     take_fire;
  logic                                     ready_fire;
  logic                                     fail_fire;
  logic                                     record_room;
  sequencer_e [JOBS-1:0]                    sequencer_q;
  logic       [JOBS-1:0][RR_ENTRY_BITS-1:0] sequencer_entry_q;
  logic       [JOBS-1:0]                    sequencer_held;
  logic       [JOBS-1:0][    RUNG_BITS-1:0] rung_q;

  // Name the port events
  assign record_channel_busy = job_table_cpl_valid;
  assign record_fire         = job_table_cpl_valid && cpl_job_table_ready;
  assign take_fire           = job_table_recovery_take_valid;
  assign ready_fire          = recovery_job_table_ready_valid && job_table_recovery_ready_ready;
  assign fail_fire           = recovery_job_table_fail_valid && job_table_recovery_fail_ready;

  // Bound the ladder and the next rung
  bal_job_ladder_chk #(
      .CORES(CORES)
  ) u_ladder (
      .clk(clk),
      .rst_n(rst_n),
      .accept_fire(accept_fire),
      .free_entry(free_entry),
      .abort_hit_queued(abort_hit_queued),
      .abort_pick(abort_pick),
      .scheduler_core_job_valid(scheduler_core_job_valid),
      .scheduler_core_job_ready(scheduler_core_job_ready),
      .scheduler_core_job(scheduler_core_job),
      .core_scheduler_result_valid(core_scheduler_result_valid),
      .core_scheduler_result(core_scheduler_result),
      .scheduler_enc_job_valid(scheduler_enc_job_valid),
      .scheduler_enc_job_ready(scheduler_enc_job_ready),
      .scheduler_enc_job(scheduler_enc_job),
      .enc_scheduler_result_valid(enc_scheduler_result_valid),
      .enc_result_job(enc_result_job),
      .fetch_job_table_desc(fetch_job_table_desc),
      .fetch_job_table_desc_invalid(fetch_job_table_desc_invalid),
      .regs_job_table_abort_valid(regs_job_table_abort_valid),
      .recovery_job_table_entry_available(recovery_job_table_entry_available),
      .core_scheduler_result_ready(core_scheduler_result_ready),
      .enc_scheduler_result_ready(enc_scheduler_result_ready),
      .regs_job_table_hold(regs_job_table_hold),
      .ladder_reads(ladder_reads),
      .job_table_recovery_take_job(job_table_recovery_take_job),
      .recovery_job_table_ready_valid(recovery_job_table_ready_valid),
      .job_table_recovery_ready_ready(job_table_recovery_ready_ready),
      .recovery_job_table_ready_job(recovery_job_table_ready_job),
      .recovery_job_table_fail_valid(recovery_job_table_fail_valid),
      .job_table_recovery_fail_ready(job_table_recovery_fail_ready),
      .recovery_job_table_fail_job(recovery_job_table_fail_job),
      .job_table_recovery_next_valid(job_table_recovery_next_valid),
      .job_table_recovery_next_entry(job_table_recovery_next_entry),
      .next_job(next_job),
      .owed_q(owed_q),
      .recover_q(recover_q),
      .encode_q(encode_q),
      .ladder_q(ladder_q),
      .record_channel_busy(record_channel_busy),
      .take_fire(take_fire),
      .ready_fire(ready_fire),
      .fail_fire(fail_fire),
      .record_room(record_room),
      .sequencer_entry_q(sequencer_entry_q),
      .abort_reached(abort_reached),
      .record_push(record_push),
      .record(record),
      .job_table_recovery_end(job_table_recovery_end)
  );

  // Follow the records
  bal_job_record_chk u_record (
      .clk(clk),
      .rst_n(rst_n),
      .result_fire(result_fire),
      .result_job(result_job),
      .emit_fire(emit_fire),
      .emit_job_q(emit_job_q),
      .record(record),
      .regs_job_table_hold(regs_job_table_hold),
      .job_table_cpl_valid(job_table_cpl_valid),
      .job_table_cpl_tag(job_table_cpl_tag),
      .job_table_cpl_ring(job_table_cpl_ring),
      .job_table_cpl_invalid(job_table_cpl_invalid),
      .job_table_cpl_record(job_table_cpl_record),
      .record_written(record_written),
      .invalid_q(invalid_q),
      .tag_q(tag_q),
      .ring_q(ring_q),
      .record_channel_busy(record_channel_busy),
      .record_fire(record_fire),
      .record_room(record_room)
  );

  // Check the sequencer rules
  bal_job_sequencer_chk u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .job_state(job_state),
      .accept_fire(accept_fire),
      .free_entry(free_entry),
      .result_fire(result_fire),
      .result_job(result_job),
      .emit_fire(emit_fire),
      .emit_job_q(emit_job_q),
      .abort_hit_queued(abort_hit_queued),
      .abort_pick(abort_pick),
      .record_push(record_push),
      .recovery_job_table_entry_available(recovery_job_table_entry_available),
      .record(record),
      .job_table_recovery_take_job(job_table_recovery_take_job),
      .recovery_job_table_ready_valid(recovery_job_table_ready_valid),
      .recovery_job_table_ready_job(recovery_job_table_ready_job),
      .recovery_job_table_fail_valid(recovery_job_table_fail_valid),
      .recovery_job_table_fail_job(recovery_job_table_fail_job),
      .recovery_job_table_entry(recovery_job_table_entry),
      .job_table_recovery_start_valid(job_table_recovery_start_valid),
      .job_table_recovery_start_entry(job_table_recovery_start_entry),
      .ready_push(ready_push),
      .job_table_recovery_next_valid(job_table_recovery_next_valid),
      .job_table_recovery_next_entry(job_table_recovery_next_entry),
      .next_job(next_job),
      .job_table_recovery_end(job_table_recovery_end),
      .recovery_job_table_fail_entry(recovery_job_table_fail_entry),
      .recovery_job_table_fail_timeout(recovery_job_table_fail_timeout),
      .fail_record(fail_record),
      .recovery_job_table_failed(recovery_job_table_failed),
      .recover_q(recover_q),
      .encode_q(encode_q),
      .take_fire(take_fire),
      .ready_fire(ready_fire),
      .fail_fire(fail_fire),
      .sequencer_q(sequencer_q),
      .sequencer_entry_q(sequencer_entry_q),
      .sequencer_held(sequencer_held),
      .rung_q(rung_q)
  );

  // Check the induction invariants
  bal_job_invariant_chk #(
      .CORES(CORES),
      .UNITS(UNITS),
      .UNIT_BITS(UNIT_BITS)
  ) u_invariant (
      .clk(clk),
      .rst_n(rst_n),
      .job_state(job_state),
      .job_unit(job_unit),
      .in_queue_q(in_queue_q),
      .record_due_q(record_due_q),
      .free_entry(free_entry),
      .emit_job_q(emit_job_q),
      .launch(launch),
      .launch_job(launch_job),
      .scheduler_core_job_valid(scheduler_core_job_valid),
      .scheduler_core_job_ready(scheduler_core_job_ready),
      .scheduler_core_job(scheduler_core_job),
      .core_scheduler_result_valid(core_scheduler_result_valid),
      .core_scheduler_result(core_scheduler_result),
      .scheduler_enc_job_valid(scheduler_enc_job_valid),
      .scheduler_enc_job_ready(scheduler_enc_job_ready),
      .scheduler_enc_job(scheduler_enc_job),
      .enc_scheduler_result_valid(enc_scheduler_result_valid),
      .enc_result_job(enc_result_job),
      .recovery_head_valid(recovery_head_valid),
      .recovery_head(recovery_head),
      .core_scheduler_result_ready(core_scheduler_result_ready),
      .enc_scheduler_result_ready(enc_scheduler_result_ready),
      .entry_valid_q(entry_valid_q),
      .entry_q(entry_q),
      .launch_units(launch_units),
      .dec_push(dec_push),
      .dec_push_job(dec_push_job),
      .enc_push(enc_push),
      .recovery_push(recovery_push),
      .dec_pop(dec_pop),
      .enc_pop(enc_pop),
      .recovery_pop(recovery_pop),
      .dec_head_valid(dec_head_valid),
      .dec_head(dec_head),
      .enc_head_valid(enc_head_valid),
      .enc_head(enc_head),
      .abort_scan(abort_scan),
      .match_q(match_q),
      .emit_valid_q(emit_valid_q),
      .recover_q(recover_q),
      .encode_q(encode_q),
      .ladder_q(ladder_q),
      .sequencer_q(sequencer_q),
      .sequencer_entry_q(sequencer_entry_q),
      .sequencer_held(sequencer_held),
      .rung_q(rung_q),
      .abort_seen_q(abort_seen_q),
      .abort_reached_q(abort_reached_q),
      .abort_reaches(abort_reaches)
  );

  // Cover points
  table_full :
  cover property (@(posedge clk) disable iff (!rst_n) jobs_q == JOB_COUNT_BITS'(JOBS));
  recover_waits_for_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
    recovery_head_valid && job_state[recovery_head] == JOB_QUEUED && !recovery_job_table_entry_available);
  abort_of_queued_job :
  cover property (@(posedge clk) disable iff (!rst_n) abort_hit_queued);
  abort_of_running_job :
  cover property (@(posedge clk) disable iff (!rst_n) abort_pulse_q != '0);
  abort_meets_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_job_table_abort_valid && fetch_job_table_desc_valid);
  if (CORES > 1) begin : g_cores_cover
    both_cores_take_jobs :
    cover property (@(posedge clk) disable iff (!rst_n)
      &(scheduler_core_job_valid & scheduler_core_job_ready));
  end

endmodule

bind bal_job_table bal_job_table_chk #(
    .CORES    (CORES),
    .UNITS    (UNITS),
    .UNIT_BITS(UNIT_BITS)
) u_bal_job_table_chk (
    .clk                               (clk),
    .rst_n                             (rst_n),
    .job_state                         (state_q),
    .job_unit                          (unit_q),
    .in_queue_q                        (in_queue_q),
    .record_due_q                      (record_due_q),
    .jobs_q                            (jobs_q),
    .accept_fire                       (accept_fire),
    .free_entry                        (free_entry),
    .result_fire                       (release_a),
    .result_job                        (release_a_job),
    .emit_fire                         (emit_fire),
    .emit_job_q                        (emit_job_q),
    .abort_hit_queued                  (release_b),
    .abort_pick                        (abort_pick),
    .launch                            (launch),
    .launch_job                        (launch_job),
    .abort_pulse_q                     (abort_pulse_q),
    .abort_job_q                       (abort_job_q),
    .record_push                       (record_push),
    .record_push_ready                 (record_push_ready),
    .scheduler_core_job_valid          (scheduler_core_job_valid),
    .scheduler_core_job_ready          (scheduler_core_job_ready),
    .scheduler_core_job                (scheduler_core_job),
    .core_scheduler_result_valid       (core_scheduler_result_valid),
    .core_scheduler_result             (core_scheduler_result),
    .scheduler_enc_job_valid           (scheduler_enc_job_valid),
    .scheduler_enc_job_ready           (scheduler_enc_job_ready),
    .scheduler_enc_job                 (scheduler_enc_job),
    .enc_scheduler_result_valid        (enc_scheduler_result_valid),
    .enc_result_job                    (enc_scheduler_result.job),
    .fetch_job_table_desc_valid        (fetch_job_table_desc_valid),
    .job_table_fetch_desc_ready        (job_table_fetch_desc_ready),
    .fetch_job_table_desc              (fetch_job_table_desc),
    .fetch_job_table_desc_invalid      (fetch_job_table_desc_invalid),
    .regs_job_table_abort_valid        (regs_job_table_abort_valid),
    .job_table_regs_abort_ready        (job_table_regs_abort_ready),
    .regs_job_table_abort_tag          (regs_job_table_abort_tag),
    .recovery_head_valid               (recovery_head_valid),
    .recovery_head                     (recovery_head),
    .recovery_job_table_entry_available(recovery_job_table_entry_available),
    .record                            (record),
    .core_scheduler_result_ready       (core_scheduler_result_ready),
    .enc_scheduler_result_ready        (enc_scheduler_result_ready),
    .regs_job_table_hold               (regs_job_table_hold),
    .ladder_reads                      (regs_ladder.reads),
    .job_table_recovery_take_valid     (job_table_recovery_take_valid),
    .job_table_recovery_take_job       (job_table_recovery_take_job),
    .recovery_job_table_ready_valid    (recovery_job_table_ready_valid),
    .job_table_recovery_ready_ready    (job_table_recovery_ready_ready),
    .recovery_job_table_ready_job      (recovery_job_table_ready_job),
    .recovery_job_table_fail_valid     (recovery_job_table_fail_valid),
    .job_table_recovery_fail_ready     (job_table_recovery_fail_ready),
    .recovery_job_table_fail_job       (recovery_job_table_fail_job),
    .job_table_cpl_valid               (job_table_cpl_valid),
    .cpl_job_table_ready               (cpl_job_table_ready),
    .job_table_cpl_tag                 (job_table_cpl_record.tag),
    .job_table_cpl_ring                (job_table_cpl_record.ring),
    .job_table_cpl_invalid             (job_table_cpl_record.invalid),
    .job_table_cpl_record              (job_table_cpl_record),
    .record_written                    (record_queue_push),
    .recovery_job_table_entry          (recovery_job_table_entry),
    .job_table_recovery_start_valid    (job_table_recovery_start_valid),
    .job_table_recovery_start_entry    (job_table_recovery_start_entry),
    .ready_push                        (ready_push),
    .job_table_recovery_next_valid     (job_table_recovery_next_valid),
    .job_table_recovery_next_entry     (job_table_recovery_next_entry),
    .next_job                          (result_job),
    .job_table_recovery_end            (job_table_recovery_end),
    .recovery_job_table_fail_entry     (recovery_job_table_fail_entry),
    .recovery_job_table_fail_timeout   (recovery_job_table_fail_timeout),
    .fail_record                       (fail_record),
    .recovery_job_table_failed         (recovery_job_table_failed),
    .entry_valid_q                     (entry_valid_q),
    .entry_q                           (entry_q),
    .launch_units                      (UNITS'(1) << launch_unit),
    .dec_push                          (dec_push),
    .dec_push_ready                    (u_dec_queue.push_ready),
    .dec_push_job                      (ready_push ? recovery_job_table_ready_job : free_entry),
    .enc_push                          (enc_push),
    .enc_push_ready                    (u_enc_queue.push_ready),
    .recovery_push                     (recovery_push),
    .recovery_push_ready               (u_recovery_queue.push_ready),
    .dec_pop                           (dec_pop),
    .enc_pop                           (enc_pop),
    .recovery_pop                      (recovery_pop),
    .dec_head_valid                    (dec_head_valid),
    .dec_head                          (dec_head),
    .enc_head_valid                    (enc_head_valid),
    .enc_head                          (enc_head),
    .abort_scan                        (abort_q == ABORT_SCAN),
    .match_q                           (match_q),
    .emit_valid_q                      (emit_valid_q),
    .abort_seen_q                      (abort_seen_q)
);
