// Job table checker

module bal_job_table_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned CORES = 2,
    parameter int unsigned UNITS = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic        [          JOBS-1:0][1:0] state_q,
    input logic        [          JOBS-1:0][1:0] unit_q,
    input logic        [          JOBS-1:0]      in_queue_q,
    input logic        [          JOBS-1:0]      record_due_q,
    input logic        [JOB_COUNT_BITS-1:0]      jobs_q,
    input logic                                  accept_fire,
    input logic        [      JOB_BITS-1:0]      alloc,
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
    input logic        [         CORES-1:0]      sched_core_job_valid,
    input logic        [         CORES-1:0]      sched_core_job_ready,
    input core_job_t   [         CORES-1:0]      sched_core_job,
    input logic        [         CORES-1:0]      core_sched_result_valid,
    input job_result_t [         CORES-1:0]      core_sched_result,
    input logic                                  sched_enc_job_valid,
    input logic                                  sched_enc_job_ready,
    input enc_job_t                              sched_enc_job,
    input logic                                  enc_sched_result_valid,
    input logic        [      JOB_BITS-1:0]      enc_result_job,
    input logic                                  fetch_jt_desc_valid,
    input logic                                  jt_fetch_desc_ready,
    input desc_t                                 fetch_jt_desc,
    input logic                                  fetch_jt_desc_invalid,
    input logic                                  regs_jt_abort_valid,
    input logic                                  jt_regs_abort_ready,
    input logic        [      TAG_BITS-1:0]      regs_jt_abort_tag,
    input logic                                  rec_head_valid,
    input logic        [      JOB_BITS-1:0]      rec_head,
    input logic                                  rec_jt_entry_avail,
    input cpl_rec_t                              record
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] QUEUED = 2'd1;
  localparam logic [1:0] RUNNING = 2'd2;
  localparam logic [1:0] ABORTED = 2'd3;

  // Shadow of jobs whose record is still owed
  logic [JOBS-1:0] owed_q;
  logic [JOB_COUNT_BITS-1:0] live_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (accept_fire) owed_q[alloc] <= 1'b1;
      if (result_fire) owed_q[result_job] <= 1'b0;
      if (emit_fire) owed_q[emit_job_q] <= 1'b0;
    end
  end

  // Shadow of jobs whose terminal status is set
  logic [JOBS-1:0] terminal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      terminal_q <= '0;
    end else begin
      if (accept_fire) terminal_q[alloc] <= 1'b0;
      if (result_fire) terminal_q[result_job] <= 1'b1;
      if (abort_hit_queued) terminal_q[abort_pick] <= 1'b1;
    end
  end

  always_comb begin
    live_count = '0;
    for (int i = 0; i < JOBS; i++) live_count += JOB_COUNT_BITS'(state_q[i] != FREE);
  end

  // Occupancy matches the entry states
  assert property (@(posedge clk) disable iff (!rst_n) jobs_q == live_count);
  assert property (@(posedge clk) disable iff (!rst_n) jobs_q <= JOB_COUNT_BITS'(JOBS));

  // An entry is never taken while its record is owed
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_fire && owed_q[alloc]));
  assert property (@(posedge clk) disable iff (!rst_n) !(accept_fire && state_q[alloc] != FREE));

  // Every record retires an owed entry, so none is written twice
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && !owed_q[result_job]));
  assert property (@(posedge clk) disable iff (!rst_n) !(emit_fire && !owed_q[emit_job_q]));
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && emit_fire));

  // No entry is freed while its record is owed, so none is lost
  for (genvar i = 0; i < JOBS; i++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n) (state_q[i] == FREE) == !owed_q[i] || (state_q[i] == ABORTED));
    assert property (@(posedge clk) disable iff (!rst_n) !(state_q[i] == FREE && (owed_q[i] || in_queue_q[i] || record_due_q[i])));
    assert property (@(posedge clk) disable iff (!rst_n) !(state_q[i] == QUEUED && !in_queue_q[i]));
    assert property (@(posedge clk) disable iff (!rst_n) !(state_q[i] == RUNNING && (in_queue_q[i] || record_due_q[i])));
    assert property (@(posedge clk) disable iff (!rst_n) !(record_due_q[i] && state_q[i] != ABORTED));
    assert property (@(posedge clk) disable iff (!rst_n) !(record_due_q[i] && !owed_q[i]));
    assert property (@(posedge clk) disable iff (!rst_n) !(state_q[i] == ABORTED && !record_due_q[i] && owed_q[i]));

    // Legal moves of the terminal status
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        state_q[i]
    ) == FREE) |-> (state_q[i] inside {FREE, QUEUED}));
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        state_q[i]
    ) == QUEUED) |-> (state_q[i] inside {QUEUED, RUNNING, ABORTED}));
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        state_q[i]
    ) == RUNNING) |-> (state_q[i] inside {RUNNING, FREE, QUEUED, ABORTED}));
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        state_q[i]
    ) == ABORTED) |-> (state_q[i] inside {ABORTED, FREE}));
  end

  // A terminal status is set once per accepted job
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && terminal_q[result_job]));
  assert property (@(posedge clk) disable iff (!rst_n) !(abort_hit_queued && terminal_q[abort_pick]));
  assert property (@(posedge clk) disable iff (!rst_n) !(result_fire && abort_hit_queued && result_job == abort_pick));

  // Launches take queued entries only
  assert property (@(posedge clk) disable iff (!rst_n) !(launch && state_q[launch_job] != QUEUED));

  // Results name a job running on the same unit
  for (genvar c = 0; c < CORES; c++) begin : g_core
    assert property (@(posedge clk) disable iff (!rst_n)
      core_sched_result_valid[c] |-> (state_q[core_sched_result[c].job] == RUNNING) &&
                                     (unit_q[core_sched_result[c].job] == 2'(c)));
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_core_job_valid[c] && !sched_core_job_ready[c] |=> sched_core_job_valid[c] && $stable(
        sched_core_job[c]
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    enc_sched_result_valid |-> (state_q[enc_result_job] == RUNNING) && (unit_q[enc_result_job] == 2'(CORES)));
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_enc_job_valid && !sched_enc_job_ready |=> sched_enc_job_valid && $stable(
      sched_enc_job
  ));

  // Aborts reach running jobs only
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    assert property (@(posedge clk) disable iff (!rst_n)
      abort_pulse_q[u] |-> (state_q[abort_job_q] inside {RUNNING, FREE}));
  end

  // Inputs hold while waiting
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_jt_desc_valid && !jt_fetch_desc_ready |=> fetch_jt_desc_valid && $stable(
      fetch_jt_desc
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_jt_abort_valid && !jt_regs_abort_ready |=> regs_jt_abort_valid && $stable(
      regs_jt_abort_tag
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(record_push && !record_push_ready));

  // The fetcher clips each burst to the free entries at its start, so a full table never holds a valid descriptor
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fetch_jt_desc_valid && !fetch_jt_desc_invalid && jobs_q == JOB_COUNT_BITS'(JOBS)));

  // Shadow of the descriptor fields that each entry's record must carry
  logic [JOBS-1:0]                recover_q;
  logic [JOBS-1:0][RUNG_BITS-1:0] ladder_q;
  logic [JOBS-1:0][TAG_BITS-1:0]  tag_q;
  logic [JOBS-1:0][RING_BITS-1:0] ring_q;
  logic                           record_owner;
  logic                           record_recover_owner;

  always_ff @(posedge clk) begin
    if (accept_fire) begin
      recover_q[alloc] <= fetch_jt_desc.opcode == OP_RECOVER;
      ladder_q[alloc]  <= fetch_jt_desc.ladder;
      tag_q[alloc]     <= fetch_jt_desc.tag;
      ring_q[alloc]    <= fetch_jt_desc.ring;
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

  // A re-read failure ends UNCORRECTABLE with every count 0
  assert property (@(posedge clk) disable iff (!rst_n)
    record_push && (record.rr_error || record.rr_timeout) |->
      record.status == STATUS_UNCORRECTABLE && record.iterations == '0 && record.corrected == '0 &&
      record.zero_to_one == '0 && record.one_to_zero == '0);

  // Cover points
  table_full: cover property (@(posedge clk) disable iff (!rst_n) jobs_q == JOB_COUNT_BITS'(JOBS));
  recover_waits_for_entry: cover property (@(posedge clk) disable iff (!rst_n)
    rec_head_valid && state_q[rec_head] == QUEUED && !rec_jt_entry_avail);
  abort_of_queued_job: cover property (@(posedge clk) disable iff (!rst_n) abort_hit_queued);
  abort_of_running_job: cover property (@(posedge clk) disable iff (!rst_n) abort_pulse_q != '0);
  abort_meets_descriptor: cover property (@(posedge clk) disable iff (!rst_n)
    regs_jt_abort_valid && fetch_jt_desc_valid);
  if (CORES > 1) begin : g_cores_cover
    both_cores_take_jobs: cover property (@(posedge clk) disable iff (!rst_n)
      &(sched_core_job_valid & sched_core_job_ready));
  end

endmodule

bind bal_job_table bal_job_table_chk #(
    .CORES(CORES),
    .UNITS(UNITS)
) u_bal_job_table_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .state_q                (state_q),
    .unit_q                 (unit_q),
    .in_queue_q             (in_queue_q),
    .record_due_q           (record_due_q),
    .jobs_q                 (jobs_q),
    .accept_fire            (accept_fire),
    .alloc                  (alloc),
    .result_fire            (release_a),
    .result_job             (release_a_job),
    .emit_fire              (emit_fire),
    .emit_job_q             (emit_job_q),
    .abort_hit_queued       (release_b),
    .abort_pick             (abort_pick),
    .launch                 (launch),
    .launch_job             (launch_job),
    .abort_pulse_q          (abort_pulse_q),
    .abort_job_q            (abort_job_q),
    .record_push            (record_push),
    .record_push_ready      (record_push_ready),
    .sched_core_job_valid   (sched_core_job_valid),
    .sched_core_job_ready   (sched_core_job_ready),
    .sched_core_job         (sched_core_job),
    .core_sched_result_valid(core_sched_result_valid),
    .core_sched_result      (core_sched_result),
    .sched_enc_job_valid    (sched_enc_job_valid),
    .sched_enc_job_ready    (sched_enc_job_ready),
    .sched_enc_job          (sched_enc_job),
    .enc_sched_result_valid (enc_sched_result_valid),
    .enc_result_job         (enc_sched_result.job),
    .fetch_jt_desc_valid    (fetch_jt_desc_valid),
    .jt_fetch_desc_ready    (jt_fetch_desc_ready),
    .fetch_jt_desc          (fetch_jt_desc),
    .fetch_jt_desc_invalid  (fetch_jt_desc_invalid),
    .regs_jt_abort_valid    (regs_jt_abort_valid),
    .jt_regs_abort_ready    (jt_regs_abort_ready),
    .regs_jt_abort_tag      (regs_jt_abort_tag),
    .rec_head_valid         (rec_head_valid),
    .rec_head               (rec_head),
    .rec_jt_entry_avail     (rec_jt_entry_avail),
    .record                 (record)
);
