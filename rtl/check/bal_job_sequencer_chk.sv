// Job table sequencer checker

module bal_job_sequencer_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_check_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input job_state_e [JOBS-1:0] job_state,
    input logic accept_fire,
    input logic [JOB_BITS-1:0] free_entry,
    input logic result_fire,
    input logic [JOB_BITS-1:0] result_job,
    input logic emit_fire,
    input logic [JOB_BITS-1:0] emit_job_q,
    input logic abort_hit_queued,
    input logic [JOB_BITS-1:0] abort_pick,
    input logic record_push,
    input logic recovery_job_table_entry_available,
    // The rules read every record field except the tag and ring
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_record_t record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [JOB_BITS-1:0] job_table_recovery_take_job,
    input logic recovery_job_table_ready_valid,
    input logic [JOB_BITS-1:0] recovery_job_table_ready_job,
    input logic recovery_job_table_fail_valid,
    input logic [JOB_BITS-1:0] recovery_job_table_fail_job,
    input logic [RR_ENTRY_BITS-1:0] recovery_job_table_entry,
    input logic job_table_recovery_start_valid,
    input logic [RR_ENTRY_BITS-1:0] job_table_recovery_start_entry,
    input logic ready_push,
    input logic job_table_recovery_next_valid,
    input logic [RR_ENTRY_BITS-1:0] job_table_recovery_next_entry,
    input logic [JOB_BITS-1:0] next_job,
    input logic [RR_ENTRIES-1:0] job_table_recovery_end,
    input logic [RR_ENTRY_BITS-1:0] recovery_job_table_fail_entry,
    input logic recovery_job_table_fail_timeout,
    input logic fail_record,
    input logic [RR_ENTRIES-1:0] recovery_job_table_failed,
    input logic [JOBS-1:0] recover_q,
    input logic [JOBS-1:0] encode_q,
    input logic take_fire,
    input logic ready_fire,
    input logic fail_fire,
    output sequencer_e [JOBS-1:0] sequencer_q,
    output logic [JOBS-1:0][RR_ENTRY_BITS-1:0] sequencer_entry_q,
    output logic [JOBS-1:0] sequencer_held,
    output logic [JOBS-1:0][RUNG_BITS-1:0] rung_q
);

  // Sequencer view of each job
  // The job table proof assumes the sequencer rules below, so they are checked
  // here against the real sequencer.
  logic [RR_ENTRIES-1:0] end_expected;
  logic                  entry_offer_held;
  logic [RR_ENTRIES-1:0] failed_allowed;

  always_comb begin
    end_expected     = '0;
    entry_offer_held = 1'b0;
    failed_allowed   = '0;
    for (int j = 0; j < JOBS; j++) begin
      sequencer_held[j] = (sequencer_q[j] != SEQUENCER_IDLE);
      if (sequencer_q[j] inside {SEQUENCER_READS, SEQUENCER_FAILED})
        failed_allowed[sequencer_entry_q[j]] = 1'b1;
      if (sequencer_held[j] && sequencer_entry_q[j] == recovery_job_table_entry)
        entry_offer_held = 1'b1;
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
      rung_q            <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (sequencer_q[j] == SEQUENCER_READS && recovery_job_table_failed[sequencer_entry_q[j]] && !job_table_recovery_end[sequencer_entry_q[j]]) begin
          sequencer_q[j] <= SEQUENCER_FAILED;
        end
        if (ready_fire && recovery_job_table_ready_job == JOB_BITS'(j) && !job_table_recovery_end[sequencer_entry_q[j]])
          sequencer_q[j] <= SEQUENCER_DECODE;
        if (job_table_recovery_next_valid && next_job == JOB_BITS'(j) && sequencer_q[j] == SEQUENCER_DECODE) begin
          sequencer_q[j] <= SEQUENCER_READS;
          rung_q[j] <= rung_q[j] + 1'b1;
        end
        if (fail_fire && recovery_job_table_fail_job == JOB_BITS'(j))
          sequencer_q[j] <= SEQUENCER_IDLE;
        if (sequencer_held[j] && job_table_recovery_end[sequencer_entry_q[j]])
          sequencer_q[j] <= SEQUENCER_IDLE;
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

  // Records give the rung reached, only a failure record has a re-read flag, and an abort record says ABORTED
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

endmodule
