// Job table proof harness

module bal_job_table_formal
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          fetch_job_table_desc_valid,
    input desc_t                                         fetch_job_table_desc,
    input logic                                          fetch_job_table_desc_invalid,
    input logic                                          regs_job_table_hold,
    input logic                                          regs_job_table_abort_valid,
    input logic [TAG_BITS-1:0]                           regs_job_table_abort_tag,
    input logic [CODE_SLOTS-1:0][LLR_TABLE_BITS-1:0]     code_slot_hard_table,
    input ladder_t                                       regs_ladder,
    input logic [1:0]                                    scheduler_core_job_ready,
    input logic [1:0]                                    core_scheduler_result_valid,
    input job_result_t [1:0]                             core_scheduler_result,
    input logic                                          scheduler_enc_job_ready,
    input logic                                          enc_scheduler_result_valid,
    input job_result_t                                   enc_scheduler_result,
    input logic                                          cpl_job_table_ready,
    input logic                                          recovery_job_table_entry_available,
    input logic [RR_ENTRY_BITS-1:0]                      recovery_job_table_entry,
    input logic                                          recovery_job_table_ready_valid,
    input logic [JOB_BITS-1:0]                           recovery_job_table_ready_job,
    input logic [READS_MAX-1:0][AXI_ADDR_BITS-1:0]       recovery_job_table_src,
    input logic                                          recovery_job_table_fail_valid,
    input logic [RR_ENTRY_BITS-1:0]                      recovery_job_table_fail_entry,
    input logic [JOB_BITS-1:0]                           recovery_job_table_fail_job,
    input logic                                          recovery_job_table_fail_timeout,
    input logic [ENTRIES-1:0]                            seq_fail_now,
    input logic                                          watch_pick
);

  localparam int unsigned CORES = 2;
  localparam int unsigned UNITS = CORES + 1;
  localparam int unsigned INDEX_BITS = $clog2(ENTRIES);
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] QUEUED = 2'd1;
  localparam int unsigned AHEAD_BITS = $clog2(CPL_QUEUE_DEPTH + 1);
  localparam logic [1:0] ABORT_SCAN = 2'd2;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_PENDING,
    WATCH_QUEUED,
    WATCH_DONE
  } watch_e;

  // Sequencer's view of each job: no waiting entry, re-reads of a rung
  // outstanding, attempt handed to the table, or ladder ended by a failure
  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_READS,
    SEQ_DECODE,
    SEQ_FAILED
  } seq_e;

  typedef enum logic [1:0] {
    END_RESULT,
    END_ABORT,
    END_FAIL
  } end_e;

  logic                                          job_table_fetch_desc_ready;
  logic        [JOB_COUNT_BITS-1:0]              job_table_fetch_free;
  logic                                          job_table_regs_abort_ready;
  logic        [JOB_COUNT_BITS-1:0]              job_table_regs_jobs;
  logic        [    CODE_SLOTS-1:0]              job_table_slot_busy;
  logic        [         CORES-1:0]              scheduler_core_job_valid;
  core_job_t   [         CORES-1:0]              scheduler_core_job;
  logic        [         CORES-1:0]              scheduler_core_abort_valid;
  logic        [         CORES-1:0][JOB_BITS-1:0] scheduler_core_abort_job;
  logic        [         CORES-1:0]              core_scheduler_result_ready;
  logic                                          scheduler_enc_job_valid;
  enc_job_t                                      scheduler_enc_job;
  logic                                          scheduler_enc_abort_valid;
  logic        [      JOB_BITS-1:0]              scheduler_enc_abort_job;
  logic                                          enc_scheduler_result_ready;
  logic                                          job_table_cpl_valid;
  cpl_record_t                                   job_table_cpl_record;
  logic                                          job_table_recovery_take_valid;
  logic        [      JOB_BITS-1:0]              job_table_recovery_take_job;
  logic                                          job_table_recovery_start_valid;
  logic        [ RR_ENTRY_BITS-1:0]              job_table_recovery_start_entry;
  logic                                          job_table_recovery_ready_ready;
  logic                                          job_table_recovery_src_valid;
  logic        [ RR_ENTRY_BITS-1:0]              job_table_recovery_src_entry;
  logic                                          job_table_recovery_next_valid;
  logic        [ RR_ENTRY_BITS-1:0]              job_table_recovery_next_entry;
  logic        [    RR_ENTRIES-1:0]              job_table_recovery_end;
  logic                                          job_table_recovery_fail_ready;
  logic        [    RR_ENTRIES-1:0]              recovery_job_table_failed;

  // Constrain the job table's inputs
  `include "bal_job_table_env.svh"

  bal_job_table #(
      .BUILD  (BUILD_LARGE),
      .ENTRIES(ENTRIES)
  ) u_table (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .fetch_job_table_desc_valid         (fetch_job_table_desc_valid),
      .job_table_fetch_desc_ready         (job_table_fetch_desc_ready),
      .fetch_job_table_desc               (fetch_job_table_desc),
      .fetch_job_table_desc_invalid       (fetch_job_table_desc_invalid),
      .job_table_fetch_free               (job_table_fetch_free),
      .regs_job_table_hold                (regs_job_table_hold),
      .regs_job_table_abort_valid         (regs_job_table_abort_valid),
      .job_table_regs_abort_ready         (job_table_regs_abort_ready),
      .regs_job_table_abort_tag           (regs_job_table_abort_tag),
      .job_table_regs_jobs                (job_table_regs_jobs),
      .job_table_slot_busy                (job_table_slot_busy),
      .code_slot_hard_table               (code_slot_hard_table),
      .scheduler_core_job_valid           (scheduler_core_job_valid),
      .scheduler_core_job_ready           (scheduler_core_job_ready),
      .scheduler_core_job                 (scheduler_core_job),
      .scheduler_core_abort_valid         (scheduler_core_abort_valid),
      .scheduler_core_abort_job           (scheduler_core_abort_job),
      .core_scheduler_result_valid        (core_scheduler_result_valid),
      .core_scheduler_result_ready        (core_scheduler_result_ready),
      .core_scheduler_result              (core_scheduler_result),
      .scheduler_enc_job_valid            (scheduler_enc_job_valid),
      .scheduler_enc_job_ready            (scheduler_enc_job_ready),
      .scheduler_enc_job                  (scheduler_enc_job),
      .scheduler_enc_abort_valid          (scheduler_enc_abort_valid),
      .scheduler_enc_abort_job            (scheduler_enc_abort_job),
      .enc_scheduler_result_valid         (enc_scheduler_result_valid),
      .enc_scheduler_result_ready         (enc_scheduler_result_ready),
      .enc_scheduler_result               (enc_scheduler_result),
      .job_table_cpl_valid                (job_table_cpl_valid),
      .cpl_job_table_ready                (cpl_job_table_ready),
      .job_table_cpl_record               (job_table_cpl_record),
      .regs_ladder                        (regs_ladder),
      .job_table_regs_llr_busy            (),
      .job_table_regs_recover_busy        (),
      .recovery_job_table_entry_available (recovery_job_table_entry_available),
      .recovery_job_table_entry           (recovery_job_table_entry),
      .job_table_recovery_take_valid      (job_table_recovery_take_valid),
      .job_table_recovery_take_job        (job_table_recovery_take_job),
      .job_table_recovery_start_valid     (job_table_recovery_start_valid),
      .job_table_recovery_start_entry     (job_table_recovery_start_entry),
      .job_table_recovery_start_die       (),
      .job_table_recovery_start_block     (),
      .job_table_recovery_start_page      (),
      `BAL_JOB_TABLE_RECOVERY_PORTS
  );

  // Validation passes only known opcodes
  always_comb begin
    if (fetch_job_table_desc_valid && !fetch_job_table_desc_invalid)
      assume (fetch_job_table_desc.opcode inside {OP_ENCODE, OP_DECODE_HARD, OP_DECODE_SOFT, OP_RECOVER});
  end

  // Model the recovery sequencer's side of each job. A RECOVER job holds its
  // waiting entry from the take until its terminal status. The sequencer
  // offers an attempt, or ends the ladder on a re-read error or timeout, only
  // while the job waits on the re-reads of a rung. After a failure the entry
  // shows as failed until the table takes the failure.
  seq_e [ENTRIES-1:0]                     seq_q;
  logic [ENTRIES-1:0][RR_ENTRY_BITS-1:0]  seq_entry_q;
  logic [ENTRIES-1:0]                     seq_failing;
  logic [ENTRIES-1:0]                     seq_held;
  logic [ENTRIES-1:0]                     seq_end;
  logic [ENTRIES-1:0]                     seq_release;
  logic [RR_ENTRIES-1:0]                  end_expected;
  logic                                   ready_fire;
  logic                                   fail_fire;
  logic                                   take_q;
  logic [RR_ENTRY_BITS-1:0]               take_entry_q;

  assign ready_fire = recovery_job_table_ready_valid && job_table_recovery_ready_ready;
  assign fail_fire  = recovery_job_table_fail_valid && job_table_recovery_fail_ready;

  always_comb begin
    recovery_job_table_failed = '0;
    end_expected              = '0;
    for (int j = 0; j < ENTRIES; j++) begin
      seq_held[j]    = (seq_q[j] != SEQ_IDLE);
      seq_failing[j] = (seq_q[j] == SEQ_READS) && seq_fail_now[j] &&
                       !(recovery_job_table_ready_valid && recovery_job_table_ready_job == JOB_BITS'(j));
      if (seq_q[j] == SEQ_FAILED || seq_failing[j]) recovery_job_table_failed[seq_entry_q[j]] = 1'b1;

      // A result or an abort that sets the terminal status gives the entry back
      seq_release[j] = (u_table.release_a && !u_table.fail_record && u_table.release_a_job == JOB_BITS'(j)) ||
                       (u_table.release_b && u_table.release_b_job == JOB_BITS'(j));
      seq_end[j]     = seq_q[j] inside {SEQ_READS, SEQ_DECODE} && seq_release[j];
      if (seq_end[j]) end_expected[seq_entry_q[j]] = 1'b1;
    end
  end

  always_comb begin
    if (recovery_job_table_entry_available) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (seq_held[j]) assume (recovery_job_table_entry != seq_entry_q[j]);
      end
    end
    if (recovery_job_table_ready_valid) begin
      assume (recovery_job_table_ready_job < JOB_BITS'(ENTRIES));
      assume (seq_q[recovery_job_table_ready_job[INDEX_BITS-1:0]] == SEQ_READS);
    end
    if (recovery_job_table_fail_valid) begin
      assume (recovery_job_table_fail_job < JOB_BITS'(ENTRIES));
      assume (seq_q[recovery_job_table_fail_job[INDEX_BITS-1:0]] == SEQ_FAILED);
      assume (recovery_job_table_fail_entry == seq_entry_q[recovery_job_table_fail_job[INDEX_BITS-1:0]]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q        <= {ENTRIES{SEQ_IDLE}};
      take_q       <= 1'b0;
      take_entry_q <= '0;
    end else begin
      take_q       <= job_table_recovery_take_valid;
      take_entry_q <= recovery_job_table_entry;
      for (int j = 0; j < ENTRIES; j++) begin
        if (seq_failing[j] && !job_table_recovery_end[seq_entry_q[j]]) seq_q[j] <= SEQ_FAILED;
        if (ready_fire && recovery_job_table_ready_job == JOB_BITS'(j) && !job_table_recovery_end[seq_entry_q[j]]) seq_q[j] <= SEQ_DECODE;
        if (job_table_recovery_next_valid && seq_q[j] == SEQ_DECODE && job_table_recovery_next_entry == seq_entry_q[j]) seq_q[j] <= SEQ_READS;
        if (fail_fire && recovery_job_table_fail_job == JOB_BITS'(j)) seq_q[j] <= SEQ_IDLE;
        if (seq_held[j] && job_table_recovery_end[seq_entry_q[j]]) seq_q[j] <= SEQ_IDLE;
        if (job_table_recovery_take_valid && job_table_recovery_take_job == JOB_BITS'(j)) begin
          seq_q[j]       <= SEQ_READS;
          seq_entry_q[j] <= recovery_job_table_entry;
        end
      end
    end
  end

  // Follow one accepted job, chosen freely, to the completion writer
  watch_e                      watch_q = WATCH_IDLE;
  logic [JOB_BITS-1:0]         watch_entry_q;
  logic [INDEX_BITS-1:0]       watch_index;
  desc_t                       watch_desc_q;
  logic [RUNG_BITS-1:0]        watch_rung_q;
  logic                        watch_terminal_q;
  end_e                        watch_end_q;
  logic                        watch_timeout_q;
  logic                        watch_reused_q;
  logic                        watch_next_q;
  logic                        watch_abort_seen_q;
  cpl_record_t                 watch_recovery_q;
  logic [AHEAD_BITS-1:0]       watch_ahead_q;
  logic [AHEAD_BITS-1:0]       queue_count_q = '0;
  logic                        record_write;
  logic                        record_pop;
  logic                        watch_accept;
  logic                        watch_record;
  logic                        watch_terminal;
  logic                        watch_result;
  logic                        watch_abort;
  logic                        watch_fail;
  logic                        watch_next;

  assign record_write   = u_table.record_queue_push;
  assign record_pop     = job_table_cpl_valid && cpl_job_table_ready;
  assign watch_index    = watch_entry_q[INDEX_BITS-1:0];
  assign watch_accept   = u_table.accept_fire && watch_pick && (watch_q == WATCH_IDLE);
  assign watch_result   = u_table.release_a && !u_table.fail_record && u_table.release_a_job == watch_entry_q;
  assign watch_fail     = u_table.fail_record && u_table.release_a_job == watch_entry_q;
  assign watch_abort    = u_table.release_b && u_table.release_b_job == watch_entry_q;
  assign watch_terminal = watch_result || watch_fail || watch_abort;
  assign watch_next     = u_table.result_fire && u_table.result_continue && u_table.result_job == watch_entry_q;
  assign watch_record   = record_write &&
                          ((u_table.result_fire && u_table.result_job == watch_entry_q) ||
                           (u_table.emit_fire && u_table.emit_job_q == watch_entry_q) ||
                           (u_table.fail_grant && u_table.recovery_job_table_fail_job == watch_entry_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q       <= WATCH_IDLE;
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + AHEAD_BITS'(record_write) - AHEAD_BITS'(record_pop);

      unique case (watch_q)
        WATCH_IDLE: begin
          if (watch_accept) begin
            watch_q            <= WATCH_PENDING;
            watch_entry_q      <= u_table.free_entry;
            watch_desc_q       <= fetch_job_table_desc;
            watch_rung_q       <= '0;
            watch_terminal_q   <= 1'b0;
            watch_reused_q     <= 1'b0;
            watch_next_q       <= 1'b0;
            watch_abort_seen_q <= 1'b0;
          end
        end
        WATCH_PENDING: begin
          if (watch_terminal) begin
            watch_terminal_q <= 1'b1;
            watch_end_q      <= watch_abort ? END_ABORT : watch_fail ? END_FAIL : END_RESULT;
            watch_timeout_q  <= recovery_job_table_fail_timeout;
          end
          if (watch_next) begin
            watch_rung_q <= watch_rung_q + 1'b1;
            watch_next_q <= 1'b1;
          end
          if (u_table.abort_q == ABORT_SCAN && u_table.match_q != '0 && u_table.abort_pick == watch_entry_q)
            watch_abort_seen_q <= 1'b1;
          if (watch_record) begin
            watch_q          <= WATCH_QUEUED;
            watch_recovery_q <= u_table.record;
            watch_ahead_q    <= queue_count_q - AHEAD_BITS'(record_pop);
          end
        end
        WATCH_QUEUED: begin
          if (record_pop) begin
            if (watch_ahead_q == '0) watch_q <= WATCH_DONE;
            else watch_ahead_q <= watch_ahead_q - 1'b1;
          end
        end
        default: ;
      endcase

      if (watch_q inside {WATCH_QUEUED, WATCH_DONE} && u_table.accept_fire && u_table.free_entry == watch_entry_q)
        watch_reused_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Keep the watched entry live until its record is queued (no record lost)
      if (watch_q == WATCH_PENDING) begin
        assert (u_table.state_q[watch_index] != FREE);
        assert (!(u_table.accept_fire && u_table.free_entry == watch_entry_q));
      end

      // Allow one terminal status, then one record, per job (no duplicate)
      if (watch_q == WATCH_PENDING) assert (!(watch_terminal && watch_terminal_q));
      assert (!(u_table.release_a && u_table.release_b && u_table.release_a_job == u_table.release_b_job));
      if (watch_q == WATCH_PENDING && watch_record) assert (watch_terminal || watch_terminal_q);
      if (watch_q inside {WATCH_QUEUED, WATCH_DONE} && !watch_reused_q) begin
        assert (!watch_terminal);
        assert (!watch_record);
      end

      // Record fields into the queue
      if (watch_q == WATCH_PENDING && watch_record) begin
        assert (u_table.record.tag == watch_desc_q.tag);
        assert (u_table.record.ring == watch_desc_q.ring);
        if (!watch_result) assert (!u_table.record.invalid);
        assert (u_table.record.rung == watch_rung_q);
        if (watch_desc_q.opcode == OP_RECOVER) assert (watch_rung_q <= watch_desc_q.ladder);
        if (watch_fail || (watch_terminal_q && watch_end_q == END_FAIL)) begin
          assert (u_table.record.status == STATUS_UNCORRECTABLE);
          assert (u_table.record.rr_error == !recovery_job_table_fail_timeout);
          assert (u_table.record.rr_timeout == recovery_job_table_fail_timeout);
        end else begin
          assert (!u_table.record.rr_error && !u_table.record.rr_timeout);
        end
        if (watch_abort || (watch_terminal_q && watch_end_q == END_ABORT))
          assert (u_table.record.status == STATUS_ABORTED);
        if (u_table.record.status inside {STATUS_ABORTED, STATUS_AXI_ERROR} || watch_desc_q.opcode == OP_ENCODE ||
            u_table.record.rr_error || u_table.record.rr_timeout) begin
          assert (u_table.record.iterations == '0 && u_table.record.corrected == '0);
          assert (u_table.record.zero_to_one == '0 && u_table.record.one_to_zero == '0);
        end
      end

      // Record leaves the queue unchanged
      if (watch_q == WATCH_QUEUED) assert (watch_ahead_q < queue_count_q);
      if (watch_q == WATCH_QUEUED && record_pop && watch_ahead_q == '0) assert (job_table_cpl_record == watch_recovery_q);

      // The table takes only an offered waiting entry, and only for a RECOVER job without one
      if (job_table_recovery_take_valid) begin
        assert (recovery_job_table_entry_available);
        assert (job_table_recovery_take_job < JOB_BITS'(ENTRIES));
        assert (!seq_held[job_table_recovery_take_job[INDEX_BITS-1:0]]);
        assert (u_table.state_q[job_table_recovery_take_job[INDEX_BITS-1:0]] == QUEUED);
        assert (u_table.recover_q[job_table_recovery_take_job[INDEX_BITS-1:0]]);
      end

      // Site one cycle after take
      assert (job_table_recovery_start_valid == take_q);
      if (take_q) assert (job_table_recovery_start_entry == take_entry_q);

      // A handed-over attempt is queued unless its job ends in the same cycle
      if (ready_fire && !job_table_recovery_end[seq_entry_q[recovery_job_table_ready_job[INDEX_BITS-1:0]]]) assert (u_table.ready_push);

      // A ladder ended by a re-read failure completes with that failure
      if (fail_fire) assert (u_table.fail_record);
      for (int j = 0; j < ENTRIES; j++) begin
        if (seq_q[j] == SEQ_FAILED) assert (!(u_table.release_b && u_table.release_b_job == JOB_BITS'(j)));
      end

      // The next rung goes to the entry whose attempt failed
      if (job_table_recovery_next_valid) begin
        assert (u_table.result_job < JOB_BITS'(ENTRIES));
        assert (seq_q[u_table.result_job[INDEX_BITS-1:0]] == SEQ_DECODE);
        assert (job_table_recovery_next_entry == seq_entry_q[u_table.result_job[INDEX_BITS-1:0]]);
      end

      // A waiting entry is given back exactly when its job's terminal status is set
      assert (job_table_recovery_end == end_expected);
      for (int j = 0; j < ENTRIES; j++) begin
        if (u_table.state_q[j] == FREE) assert (!seq_held[j]);
      end
    end
  end

  // Strengthen the properties for k-induction. These invariants relate the
  // entry states to the three job queues, the dispatch stage, the units'
  // holds, the sequencer model and the record queue, and are proved with them.
  localparam int unsigned PTR_BITS = INDEX_BITS;
  localparam int unsigned OCCURS_BITS = $clog2(3 * ENTRIES + 1);
  localparam logic [1:0] RUNNING = 2'd2;
  localparam logic [1:0] ABORTED = 2'd3;
  localparam logic [1:0] RECOVERY = 2'd3;

  logic [ENTRIES-1:0][OCCURS_BITS-1:0] occurs;
  logic [ENTRIES-1:0]      in_dec;
  logic [ENTRIES-1:0]      in_enc;
  logic [ENTRIES-1:0]      in_recovery;
  logic [JOB_COUNT_BITS-1:0] live_count;
  logic                    dispatch_busy;
  logic [INDEX_BITS-1:0]   dispatch_index;

  assign dispatch_busy  = (u_table.u_dispatch.dispatch_q != 2'd0);
  assign dispatch_index = u_table.u_dispatch.dispatch_job_q[INDEX_BITS-1:0];

  // Count queue places per entry
  always_comb begin
    occurs = '0;
    in_dec = '0;
    in_enc = '0;
    in_recovery = '0;
    live_count = '0;
    for (int j = 0; j < ENTRIES; j++) live_count += JOB_COUNT_BITS'(u_table.state_q[j] != FREE);
    for (int i = 0; i < ENTRIES; i++) begin
      logic [PTR_BITS-1:0] dec_slot;
      logic [PTR_BITS-1:0] enc_slot;
      logic [PTR_BITS-1:0] recovery_slot;
      dec_slot = u_table.u_dec_queue.read_ptr_q + PTR_BITS'(i);
      enc_slot = u_table.u_enc_queue.read_ptr_q + PTR_BITS'(i);
      recovery_slot = u_table.u_recovery_queue.read_ptr_q + PTR_BITS'(i);
      for (int j = 0; j < ENTRIES; j++) begin
        if (i < u_table.u_dec_queue.count_q && u_table.u_dec_queue.storage_q[dec_slot] == JOB_BITS'(j)) begin
          occurs[j] += OCCURS_BITS'(1);
          in_dec[j] = 1'b1;
        end
        if (i < u_table.u_enc_queue.count_q && u_table.u_enc_queue.storage_q[enc_slot] == JOB_BITS'(j)) begin
          occurs[j] += OCCURS_BITS'(1);
          in_enc[j] = 1'b1;
        end
        if (i < u_table.u_recovery_queue.count_q && u_table.u_recovery_queue.storage_q[recovery_slot] == JOB_BITS'(j)) begin
          occurs[j] += OCCURS_BITS'(1);
          in_recovery[j] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      // Occupancy and queue pointers
      assert (u_table.jobs_q == live_count);
      assert (queue_count_q == u_table.u_record.u_queue.count_q);
      assert (u_table.u_record.u_queue.count_q <= 4'(CPL_QUEUE_DEPTH));
      assert (u_table.u_record.u_queue.write_ptr_q == 3'(u_table.u_record.u_queue.read_ptr_q + u_table.u_record.u_queue.count_q));
      assert (u_table.u_dec_queue.count_q <= ENTRIES);
      assert (u_table.u_enc_queue.count_q <= ENTRIES);
      assert (u_table.u_recovery_queue.count_q <= ENTRIES);
      assert (u_table.u_dec_queue.write_ptr_q == PTR_BITS'(u_table.u_dec_queue.read_ptr_q + u_table.u_dec_queue.count_q));
      assert (u_table.u_enc_queue.write_ptr_q == PTR_BITS'(u_table.u_enc_queue.read_ptr_q + u_table.u_enc_queue.count_q));
      assert (u_table.u_recovery_queue.write_ptr_q == PTR_BITS'(u_table.u_recovery_queue.read_ptr_q + u_table.u_recovery_queue.count_q));
      for (int i = 0; i < ENTRIES; i++) begin
        if (i < u_table.u_dec_queue.count_q)
          assert (u_table.u_dec_queue.storage_q[PTR_BITS'(u_table.u_dec_queue.read_ptr_q + PTR_BITS'(i))] < JOB_BITS'(ENTRIES));
        if (i < u_table.u_enc_queue.count_q)
          assert (u_table.u_enc_queue.storage_q[PTR_BITS'(u_table.u_enc_queue.read_ptr_q + PTR_BITS'(i))] < JOB_BITS'(ENTRIES));
        if (i < u_table.u_recovery_queue.count_q)
          assert (u_table.u_recovery_queue.storage_q[PTR_BITS'(u_table.u_recovery_queue.read_ptr_q + PTR_BITS'(i))] < JOB_BITS'(ENTRIES));
      end

      // Entries, queues and dispatch stage
      for (int j = 0; j < ENTRIES; j++) begin
        assert (occurs[j] == OCCURS_BITS'(u_table.in_queue_q[j]));
        if (in_enc[j]) assert (!u_table.recover_q[j] && !u_table.uses_table_q[j]);
        if (in_dec[j]) assert (u_table.uses_table_q[j] && (u_table.recover_q[j] == u_table.entry_valid_q[j] || u_table.state_q[j] == ABORTED));
        if (in_recovery[j]) assert (u_table.recover_q[j] && !u_table.entry_valid_q[j]);
        if (in_dec[j] && u_table.recover_q[j] && u_table.state_q[j] == QUEUED) assert (seq_q[j] == SEQ_DECODE);
        if (u_table.state_q[j] == FREE)
          assert (!u_table.in_queue_q[j] && !u_table.record_due_q[j] && !u_table.entry_valid_q[j]);
        if (u_table.state_q[j] == QUEUED) assert (u_table.in_queue_q[j] && !u_table.record_due_q[j]);
        if (u_table.state_q[j] == RUNNING) assert (!u_table.in_queue_q[j] && !u_table.record_due_q[j]);
        if (u_table.state_q[j] == ABORTED) assert (u_table.record_due_q[j] || u_table.in_queue_q[j]);
        if (u_table.state_q[j] == ABORTED) assert (!u_table.entry_valid_q[j]);
        if (!u_table.recover_q[j]) assert (u_table.rung_q[j] == '0 && !u_table.entry_valid_q[j]);
        assert (u_table.rung_q[j] <= u_table.last_q[j]);
        if (u_table.state_q[j] != FREE && u_table.recover_q[j]) assert (u_table.uses_table_q[j]);
        if (u_table.state_q[j] == RUNNING) begin
          if (u_table.unit_q[j] == RECOVERY) begin
            assert (seq_q[j] inside {SEQ_READS, SEQ_FAILED});
          end else begin
            assert ((dispatch_busy && dispatch_index == j && u_table.u_dispatch.dispatch_unit_q == u_table.unit_q[j]) !=
                    held_q[u_table.unit_q[j]][j]);
          end
        end
        for (int u = 0; u < UNITS; u++) begin
          if (held_q[u][j]) assert (u_table.state_q[j] == RUNNING && u_table.unit_q[j] == 2'(u));
          if (held_q[u][j] && u == CORES) assert (!u_table.recover_q[j] && !u_table.uses_table_q[j]);
          if (held_q[u][j] && u < CORES) assert (u_table.uses_table_q[j]);
          if (held_q[u][j] && u < CORES && u_table.recover_q[j]) assert (seq_q[j] == SEQ_DECODE);
        end
        if (seq_q[j] inside {SEQ_READS, SEQ_FAILED})
          assert (u_table.state_q[j] == RUNNING && u_table.unit_q[j] == RECOVERY);
        if (seq_q[j] == SEQ_DECODE)
          assert ((u_table.state_q[j] == QUEUED && in_dec[j]) ||
                  (u_table.state_q[j] == RUNNING && u_table.unit_q[j] < 2'd2));
        if (u_table.recover_q[j] && u_table.entry_valid_q[j] && u_table.state_q[j] != FREE) assert (seq_held[j]);
        if (seq_held[j]) begin
          assert (u_table.entry_valid_q[j] && u_table.recover_q[j]);
          assert (u_table.entry_q[j] == seq_entry_q[j]);
          assert (u_table.state_q[j] inside {QUEUED, RUNNING});
        end
        for (int k = 0; k < ENTRIES; k++) begin
          if (k != j && seq_held[j] && seq_held[k]) assert (seq_entry_q[j] != seq_entry_q[k]);
        end
      end
      if (dispatch_busy) begin
        assert (u_table.u_dispatch.dispatch_job_q < JOB_BITS'(ENTRIES));
        assert (u_table.state_q[dispatch_index] == RUNNING);
        assert (u_table.unit_q[dispatch_index] == u_table.u_dispatch.dispatch_unit_q);
        assert (u_table.u_dispatch.dispatch_unit_q < 2'd3);
        assert ((u_table.u_dispatch.dispatch_unit_q == 2'd2) == !u_table.uses_table_q[dispatch_index]);
        assert (u_table.u_dispatch.dispatch_recover_q == u_table.recover_q[dispatch_index]);
        if (u_table.recover_q[dispatch_index]) assert (seq_q[dispatch_index] == SEQ_DECODE);
      end
      for (int u = 0; u < UNITS; u++) begin
        if (result_wait_q[u]) begin
          assert (result_q[u].job < JOB_BITS'(ENTRIES));
          assert (held_q[u][result_q[u].job[INDEX_BITS-1:0]]);
        end
      end

      // Abort and record emission
      if (u_table.abort_q != ABORT_SCAN) assert (u_table.match_q == '0);
      assert (u_table.abort_q != 2'd3);
      if (u_table.emit_valid_q) begin
        assert (u_table.emit_job_q < JOB_BITS'(ENTRIES));
        assert (u_table.record_due_q[u_table.emit_job_q[INDEX_BITS-1:0]]);
      end

      // Start follows take
      assert (u_table.recovery_start_q == take_q);
      if (take_q) begin
        assert (u_table.recovery_start_job_q < JOB_BITS'(ENTRIES));
        assert (u_table.entry_q[u_table.recovery_start_job_q[INDEX_BITS-1:0]] == take_entry_q);
      end

      // The watched job
      if (watch_q == WATCH_PENDING) begin
        assert (watch_entry_q < JOB_BITS'(ENTRIES));
        assert (u_table.tag_q[watch_index] == watch_desc_q.tag);
        assert (u_table.ring_q[watch_index] == watch_desc_q.ring);
        assert (u_table.recover_q[watch_index] == (watch_desc_q.opcode == OP_RECOVER));
        assert (u_table.uses_table_q[watch_index] == (watch_desc_q.opcode != OP_ENCODE));
        if (watch_desc_q.opcode == OP_RECOVER) assert (u_table.last_q[watch_index] == watch_desc_q.ladder);
        assert (u_table.rung_q[watch_index] == watch_rung_q);
        if (watch_terminal_q) begin
          assert (watch_end_q == END_ABORT);
          assert (u_table.state_q[watch_index] == ABORTED && u_table.record_due_q[watch_index]);
        end else begin
          assert (u_table.state_q[watch_index] inside {QUEUED, RUNNING});
        end
      end
      if (watch_q inside {WATCH_QUEUED, WATCH_DONE} && !watch_reused_q) begin
        assert (watch_entry_q < JOB_BITS'(ENTRIES));
        assert (u_table.state_q[watch_index] inside {FREE, ABORTED});
        assert (!u_table.record_due_q[watch_index] && !u_table.entry_valid_q[watch_index]);
      end
      if (watch_q == WATCH_QUEUED)
        assert (u_table.u_record.u_queue.storage_q[3'(u_table.u_record.u_queue.read_ptr_q + 3'(watch_ahead_q))] == watch_recovery_q);
    end
  end

  // Follow the jobs on a unit that the abort reaches. The scan works from the
  // match cycle's snapshot, and no job reaches a unit during an abort, so a
  // matched job still on a unit in the scan was on it in the match cycle.
  logic [ENTRIES-1:0] reached_q;
  logic [ENTRIES-1:0] reaches;
  logic [ENTRIES-1:0] reached;
  logic [  CORES-1:0] late_result;

  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      reaches[j] = (u_table.abort_q == ABORT_SCAN) && u_table.match_q[j] && (u_table.state_q[j] == RUNNING) &&
                   (u_table.unit_q[j] != RECOVERY);
      reached[j] = reached_q[j] || reaches[j];
    end

    // Name a taken result below the last rung of a job that the abort has reached
    for (int c = 0; c < CORES; c++) begin
      logic [INDEX_BITS-1:0] job;
      job = core_scheduler_result[c].job[INDEX_BITS-1:0];
      late_result[c] = core_scheduler_result_valid[c] && core_scheduler_result_ready[c] && reached[job] &&
                       u_table.recover_q[job] && (core_scheduler_result[c].status == STATUS_UNCORRECTABLE) &&
                       (u_table.rung_q[job] != u_table.last_q[job]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reached_q <= '0;
    end else begin
      reached_q <= reached_q | reaches;
      if (u_table.accept_fire) reached_q[u_table.free_entry[INDEX_BITS-1:0]] <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      // A job that the abort has reached never goes on to its next rung
      if (job_table_recovery_next_valid) assert (!reached[u_table.result_job[INDEX_BITS-1:0]]);

      // Its result below the last rung ends it ABORTED at the attempt's rung
      for (int c = 0; c < CORES; c++) begin
        if (late_result[c]) begin
          assert (!job_table_recovery_next_valid);
          assert (u_table.release_a && u_table.release_a_job == core_scheduler_result[c].job);
          assert (u_table.record_queue_push);
          assert (u_table.record.status == STATUS_ABORTED && !u_table.record.invalid);
          assert (u_table.record.rung == u_table.rung_q[core_scheduler_result[c].job[INDEX_BITS-1:0]]);
          assert (u_table.record.iterations == '0 && u_table.record.corrected == '0);
          assert (u_table.record.zero_to_one == '0 && u_table.record.one_to_zero == '0);
        end
      end

      // Helper invariants of the abort mark
      for (int j = 0; j < ENTRIES; j++) begin
        if (reaches[j]) assert (u_table.abort_seen_q[j]);
        if (reached_q[j])
          assert (u_table.state_q[j] == FREE ||
                  (u_table.state_q[j] == RUNNING && u_table.unit_q[j] != RECOVERY && u_table.abort_seen_q[j]));
        if (u_table.abort_seen_q[j]) assert (u_table.state_q[j] == RUNNING && u_table.unit_q[j] != RECOVERY);
      end
    end
  end

  // Reach a result that the abort turns into the job's end
  always_comb begin
    if (rst_n) cover (late_result != '0);
  end

  // Reach whole RECOVER flows: a failed rung then an abort, a failed rung
  // then a re-read error, an abort met by a re-read error, and a rung OK
  always_comb begin
    if (rst_n && watch_q == WATCH_QUEUED && record_pop && watch_ahead_q == '0 && watch_desc_q.opcode == OP_RECOVER) begin
      cover (watch_next_q && watch_recovery_q.status == STATUS_ABORTED);
      cover (watch_next_q && watch_recovery_q.rr_error);
      cover (watch_abort_seen_q && watch_end_q == END_FAIL);
      cover (watch_next_q && watch_recovery_q.status == STATUS_OK);
    end
  end

endmodule
