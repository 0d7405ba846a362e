// Job table ladder bound checker

module bal_job_ladder_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_check_pkg::*;
#(
    parameter int unsigned CORES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic accept_fire,
    input logic [JOB_BITS-1:0] free_entry,
    input logic abort_hit_queued,
    input logic [JOB_BITS-1:0] abort_pick,
    input logic [CORES-1:0] scheduler_core_job_valid,
    input logic [CORES-1:0] scheduler_core_job_ready,
    input core_job_t [CORES-1:0] scheduler_core_job,
    input logic [CORES-1:0] core_scheduler_result_valid,
    input job_result_t [CORES-1:0] core_scheduler_result,
    input logic scheduler_enc_job_valid,
    input logic scheduler_enc_job_ready,
    // The bound reads only the job number of an encoder job and a few
    // descriptor fields
    /* verilator lint_off UNUSEDSIGNAL */
    input enc_job_t scheduler_enc_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic enc_scheduler_result_valid,
    input logic [JOB_BITS-1:0] enc_result_job,
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t fetch_job_table_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fetch_job_table_desc_invalid,
    input logic regs_job_table_abort_valid,
    input logic recovery_job_table_entry_available,
    input logic [CORES-1:0] core_scheduler_result_ready,
    input logic enc_scheduler_result_ready,
    input logic regs_job_table_hold,
    input logic [RUNGS-1:0][READ_COUNT_BITS-1:0] ladder_reads,
    input logic [JOB_BITS-1:0] job_table_recovery_take_job,
    input logic recovery_job_table_ready_valid,
    input logic job_table_recovery_ready_ready,
    input logic [JOB_BITS-1:0] recovery_job_table_ready_job,
    input logic recovery_job_table_fail_valid,
    input logic job_table_recovery_fail_ready,
    input logic [JOB_BITS-1:0] recovery_job_table_fail_job,
    input logic job_table_recovery_next_valid,
    input logic [RR_ENTRY_BITS-1:0] job_table_recovery_next_entry,
    input logic [JOB_BITS-1:0] next_job,
    input logic [JOBS-1:0] owed_q,
    input logic [JOBS-1:0] recover_q,
    input logic [JOBS-1:0] encode_q,
    input logic [JOBS-1:0][RUNG_BITS-1:0] ladder_q,
    input logic record_channel_busy,
    input logic take_fire,
    input logic ready_fire,
    input logic fail_fire,
    input logic record_room,
    input logic [JOBS-1:0][RR_ENTRY_BITS-1:0] sequencer_entry_q,
    input logic [JOBS-1:0] abort_reached,
    input logic record_push,
    // The aborted end reads only some of the record fields
    /* verilator lint_off UNUSEDSIGNAL */
    input cpl_record_t record,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RR_ENTRIES-1:0] job_table_recovery_end
);

  // Ladder bound
  // The table's own cycles of a job are bounded by n_k + 8 + S per rung. Cycles
  // spent in the environment or in the sequencer's re-read phase are excluded.
  localparam int unsigned RUNG_SHARE = SEQUENCER_SHARE + TIMEOUT_GRACE;
  localparam int unsigned DISPATCH_GAP = 4;

  typedef enum logic [2:0] {
    PHASE_ENTRY,
    PHASE_SEQUENCER,
    PHASE_DISPATCH,
    PHASE_UNIT,
    PHASE_DECIDED
  } phase_e;

  phase_e [ JOBS-1:0]                 phase_q;
  logic   [ JOBS-1:0][ RUNG_BITS-1:0] attempt_q;
  logic   [ JOBS-1:0][BOUND_BITS-1:0] spent_q;
  logic   [ JOBS-1:0][BOUND_BITS-1:0] allowance_q;
  logic   [ JOBS-1:0]                 own_cycle;
  logic   [ JOBS-1:0]                 other_dispatch;
  logic                               environment_cycle;
  logic                               core_ready_any;
  logic                               core_offer_any;
  logic   [CORES-1:0]                 retry_due;
  logic   [CORES-1:0]                 retry_follows;

  // Name the port conditions
  assign environment_cycle = regs_job_table_hold || regs_job_table_abort_valid;
  assign core_ready_any    = |scheduler_core_job_ready;
  assign core_offer_any    = |scheduler_core_job_valid;

  // An UNCORRECTABLE attempt of a RECOVER below its last rung goes back to the
  // sequencer, unless the abort has reached the job
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      retry_due[c] = recover_q[core_scheduler_result[c].job] &&
                     core_scheduler_result[c].status == STATUS_UNCORRECTABLE &&
                     attempt_q[core_scheduler_result[c].job] != ladder_q[core_scheduler_result[c].job];
      retry_follows[c] = retry_due[c] && !abort_reached[core_scheduler_result[c].job];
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
        if (scheduler_core_job_valid[c] && scheduler_core_job_ready[c])
          phase_q[scheduler_core_job[c].job] <= PHASE_UNIT;
        if (core_scheduler_result_valid[c] && core_scheduler_result_ready[c]) begin
          attempt_q[core_scheduler_result[c].job] <= attempt_q[core_scheduler_result[c].job] + 1'b1;
          phase_q[core_scheduler_result[c].job]   <= retry_follows[c] ? PHASE_SEQUENCER : PHASE_DECIDED;
        end
      end
      if (scheduler_enc_job_valid && scheduler_enc_job_ready)
        phase_q[scheduler_enc_job.job] <= PHASE_UNIT;
      if (enc_scheduler_result_valid && enc_scheduler_result_ready)
        phase_q[enc_result_job] <= PHASE_DECIDED;
      if (abort_hit_queued) phase_q[abort_pick] <= PHASE_DECIDED;

      // Open a job's account at acceptance with the fixed share of its rungs
      if (accept_fire) begin
        attempt_q[free_entry] <= '0;
        spent_q[free_entry]   <= '0;
        if (fetch_job_table_desc_invalid) begin
          phase_q[free_entry]     <= PHASE_DECIDED;
          allowance_q[free_entry] <= BOUND_BITS'(RUNG_SHARE + 1);
        end else if (fetch_job_table_desc.opcode == OP_RECOVER) begin
          phase_q[free_entry] <= PHASE_ENTRY;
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

  // Next rung
  // A result below the last rung waits at most CORES + 3 cycles with room in
  // the record queue. Cycles with the queue full are excluded.
  localparam int unsigned NEXT_RUNG_WAIT = CORES + 3;

  logic [CORES-1:0]                 next_due;
  logic [CORES-1:0][BOUND_BITS-1:0] next_wait_q;

  assign next_due = core_scheduler_result_valid & retry_due;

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

  // The take goes on to the next rung, or ends the job ABORTED at the rung
  // of the attempt once the abort has reached it
  for (genvar c = 0; c < CORES; c++) begin : g_next_rung
    assert property (@(posedge clk) disable iff (!rst_n) next_wait_q[c] <= BOUND_BITS'(NEXT_RUNG_WAIT));
    assert property (@(posedge clk) disable iff (!rst_n)
      next_due[c] && retry_follows[c] && core_scheduler_result_ready[c] |->
        job_table_recovery_next_valid && next_job == core_scheduler_result[c].job &&
        job_table_recovery_next_entry == sequencer_entry_q[core_scheduler_result[c].job]);
    assert property (@(posedge clk) disable iff (!rst_n)
      next_due[c] && !retry_follows[c] && core_scheduler_result_ready[c] |->
        !job_table_recovery_next_valid && record_push && record.status == STATUS_ABORTED && !record.invalid &&
        record.rung == attempt_q[core_scheduler_result[c].job] && record.iterations == '0 && record.corrected == '0 &&
        record.zero_to_one == '0 && record.one_to_zero == '0 &&
        job_table_recovery_end[sequencer_entry_q[core_scheduler_result[c].job]]);
    abort_ends_attempt :
    cover property (@(posedge clk) disable iff (!rst_n) next_due[c] && !retry_follows[c] && core_scheduler_result_ready[c]);
  end

endmodule
