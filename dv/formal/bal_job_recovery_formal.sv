// Job table and recovery sequencer proof harness

module bal_job_recovery_formal
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fetch_job_table_desc_valid,
    input desc_t                          fetch_job_table_desc,
    input logic                           fetch_job_table_desc_invalid,
    input logic                           regs_job_table_hold,
    input logic                           regs_job_table_abort_valid,
    input logic [TAG_BITS-1:0]            regs_job_table_abort_tag,
    input logic [CODE_SLOTS-1:0][LLR_TABLE_BITS-1:0] code_slot_hard_table,
    input logic [1:0]                     scheduler_core_job_ready,
    input logic [1:0]                     core_scheduler_result_valid,
    input job_result_t [1:0]              core_scheduler_result,
    input logic                           scheduler_enc_job_ready,
    input logic                           enc_scheduler_result_valid,
    input job_result_t                    enc_scheduler_result,
    input logic                           cpl_job_table_ready,
    input logic [TAG_BITS-1:0]            watch_tag,
    input logic                           rr_req_ready,
    input logic                           rr_rsp_valid,
    input logic [RR_ID_BITS-1:0]          rr_rsp_id,
    input logic                           rr_rsp_error,
    input logic [AXI_ADDR_BITS-1:0]       rr_rsp_addr,
    input logic                           rr_rel_ready
);

  localparam int unsigned CORES = 2;
  localparam int unsigned UNITS = CORES + 1;
  localparam logic [1:0] FREE = 2'd0;
  localparam int unsigned AHEAD_BITS = $clog2(CPL_QUEUE_DEPTH + 1);
  localparam logic [RR_TIMEOUT_BITS-1:0] TIMEOUT = 3;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_PENDING,
    WATCH_QUEUED,
    WATCH_DONE
  } watch_e;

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

  // Table and sequencer links
  logic                                          recovery_job_table_entry_available;
  logic        [ RR_ENTRY_BITS-1:0]              recovery_job_table_entry;
  logic                                          job_table_recovery_take_valid;
  logic        [      JOB_BITS-1:0]              job_table_recovery_take_job;
  logic                                          job_table_recovery_start_valid;
  logic        [ RR_ENTRY_BITS-1:0]              job_table_recovery_start_entry;
  logic        [   RR_DIE_BITS-1:0]              job_table_recovery_start_die;
  logic        [ RR_BLOCK_BITS-1:0]              job_table_recovery_start_block;
  logic        [  RR_PAGE_BITS-1:0]              job_table_recovery_start_page;
  logic                                          recovery_job_table_ready_valid;
  logic                                          job_table_recovery_ready_ready;
  logic        [      JOB_BITS-1:0]              recovery_job_table_ready_job;
  logic                                          job_table_recovery_src_valid;
  logic        [ RR_ENTRY_BITS-1:0]              job_table_recovery_src_entry;
  logic        [     READS_MAX-1:0][AXI_ADDR_BITS-1:0] recovery_job_table_src;
  logic                                          job_table_recovery_next_valid;
  logic        [ RR_ENTRY_BITS-1:0]              job_table_recovery_next_entry;
  logic        [    RR_ENTRIES-1:0]              job_table_recovery_end;
  logic                                          recovery_job_table_fail_valid;
  logic                                          job_table_recovery_fail_ready;
  logic        [ RR_ENTRY_BITS-1:0]              recovery_job_table_fail_entry;
  logic        [      JOB_BITS-1:0]              recovery_job_table_fail_job;
  logic                                          recovery_job_table_fail_timeout;
  logic        [    RR_ENTRIES-1:0]              recovery_job_table_failed;
  logic                                          rr_req_valid;
  logic        [    RR_ID_BITS-1:0]              rr_req_id;
  logic        [   RR_DIE_BITS-1:0]              rr_req_die;
  logic        [ RR_BLOCK_BITS-1:0]              rr_req_block;
  logic        [  RR_PAGE_BITS-1:0]              rr_req_page;
  logic        [RR_THRESH_BITS-1:0]              rr_req_thresh;
  logic                                          rr_rsp_ready;
  logic                                          rr_rel_valid;
  logic        [ AXI_ADDR_BITS-1:0]              rr_rel_addr;

  // Fixed register values
  // The ladder has three rungs of one, two and four reads, with a short timeout and a fixed epoch.
  // Constants let synthesis fold the ladder and deadline logic, which keeps each step of the proof small.
  ladder_t                    regs_ladder;
  logic [RR_EPOCH_BITS-1:0]   regs_recovery_epoch;
  logic [RR_TIMEOUT_BITS-1:0] regs_recovery_timeout;
  logic [TAG_BITS-1:0]        watch_tag_q;
  logic [CODE_SLOTS-1:0][LLR_TABLE_BITS-1:0] hard_table_q;
  logic                       regs_held_q = 1'b0;

  always_comb begin
    regs_ladder              = '0;
    regs_ladder.length       = RUNG_BITS'(3);
    regs_ladder.reads[0]     = READ_COUNT_BITS'(1);
    regs_ladder.reads[1]     = READ_COUNT_BITS'(2);
    regs_ladder.reads[2]     = READ_COUNT_BITS'(4);
    regs_ladder.llr_table[1] = LLR_TABLE_BITS'(5);
    regs_ladder.llr_table[2] = LLR_TABLE_BITS'(9);
    for (int r = 0; r < READS_MAX; r++) regs_ladder.thresh[r] = RR_THRESH_BITS'(8'h10 + r);
    regs_recovery_epoch   = RR_EPOCH_BITS'(5);
    regs_recovery_timeout = TIMEOUT;
  end

  always_ff @(posedge clk) begin
    regs_held_q  <= 1'b1;
    watch_tag_q  <= watch_tag;
    hard_table_q <= code_slot_hard_table;
  end

  always_comb begin
    if (regs_held_q) begin
      assume (watch_tag == watch_tag_q);
      assume (code_slot_hard_table == hard_table_q);
    end
  end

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
      .job_table_recovery_start_die       (job_table_recovery_start_die),
      .job_table_recovery_start_block     (job_table_recovery_start_block),
      .job_table_recovery_start_page      (job_table_recovery_start_page),
      `BAL_JOB_TABLE_RECOVERY_PORTS
  );

  bal_recovery u_recovery (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .regs_recovery_halt                (1'b0),
      .regs_recovery_epoch               (regs_recovery_epoch),
      .regs_recovery_epoch_write         (1'b0),
      .regs_recovery_timeout             (regs_recovery_timeout),
      .regs_ladder                       (regs_ladder),
      .recovery_stats_stale              (),
      .recovery_regs_req_offered         (),
      .recovery_job_table_entry_available(recovery_job_table_entry_available),
      .recovery_job_table_entry          (recovery_job_table_entry),
      .job_table_recovery_take_valid     (job_table_recovery_take_valid),
      .job_table_recovery_take_job       (job_table_recovery_take_job),
      .job_table_recovery_start_valid    (job_table_recovery_start_valid),
      .job_table_recovery_start_entry    (job_table_recovery_start_entry),
      .job_table_recovery_start_die      (job_table_recovery_start_die),
      .job_table_recovery_start_block    (job_table_recovery_start_block),
      .job_table_recovery_start_page     (job_table_recovery_start_page),
      .recovery_job_table_ready_valid    (recovery_job_table_ready_valid),
      .job_table_recovery_ready_ready    (job_table_recovery_ready_ready),
      .recovery_job_table_ready_job      (recovery_job_table_ready_job),
      .job_table_recovery_src_valid      (job_table_recovery_src_valid),
      .job_table_recovery_src_entry      (job_table_recovery_src_entry),
      .recovery_job_table_src            (recovery_job_table_src),
      .job_table_recovery_next_valid     (job_table_recovery_next_valid),
      .job_table_recovery_next_entry     (job_table_recovery_next_entry),
      .job_table_recovery_end            (job_table_recovery_end),
      .recovery_job_table_fail_valid     (recovery_job_table_fail_valid),
      .job_table_recovery_fail_ready     (job_table_recovery_fail_ready),
      .recovery_job_table_fail_entry     (recovery_job_table_fail_entry),
      .recovery_job_table_fail_job       (recovery_job_table_fail_job),
      .recovery_job_table_fail_timeout   (recovery_job_table_fail_timeout),
      .recovery_job_table_failed         (recovery_job_table_failed),
      .rr_req_valid                      (rr_req_valid),
      .rr_req_ready                      (rr_req_ready),
      .rr_req_id                         (rr_req_id),
      .rr_req_die                        (rr_req_die),
      .rr_req_block                      (rr_req_block),
      .rr_req_page                       (rr_req_page),
      .rr_req_threshold                  (rr_req_thresh),
      .rr_rsp_valid                      (rr_rsp_valid),
      .rr_rsp_ready                      (rr_rsp_ready),
      .rr_rsp_id                         (rr_rsp_id),
      .rr_rsp_error                      (rr_rsp_error),
      .rr_rsp_addr                       (rr_rsp_addr),
      .rr_release_valid                  (rr_rel_valid),
      .rr_release_ready                  (rr_rel_ready),
      .rr_release_addr                   (rr_rel_addr)
  );

  // Only descriptors that validation passes reach the table as valid
  always_comb begin
    if (fetch_job_table_desc_valid && !fetch_job_table_desc_invalid) begin
      assume (fetch_job_table_desc.opcode inside {OP_ENCODE, OP_DECODE_HARD, OP_DECODE_SOFT, OP_RECOVER});
      if (fetch_job_table_desc.opcode == OP_RECOVER) assume (fetch_job_table_desc.ladder < regs_ladder.length);
      if (fetch_job_table_desc.opcode == OP_DECODE_SOFT)
        assume (fetch_job_table_desc.reads != '0 && fetch_job_table_desc.reads <= 4'(READS_MAX));
    end
  end

  // Sequencer answers hold until taken
  logic                     rsp_wait_q = 1'b0;
  logic [RR_ID_BITS-1:0]    rsp_id_q;
  logic                     rsp_error_q;
  logic [AXI_ADDR_BITS-1:0] rsp_addr_q;

  always_ff @(posedge clk) begin
    rsp_wait_q  <= rst_n && rr_rsp_valid && !rr_rsp_ready;
    rsp_id_q    <= rr_rsp_id;
    rsp_error_q <= rr_rsp_error;
    rsp_addr_q  <= rr_rsp_addr;
  end

  always_comb begin
    if (rsp_wait_q) begin
      assume (rr_rsp_valid);
      assume (rr_rsp_id == rsp_id_q);
      assume (rr_rsp_error == rsp_error_q);
      assume (rr_rsp_addr == rsp_addr_q);
    end
  end

  // Registered re-read channel state
  logic                      rr_req_hold_q = 1'b0;
  logic [RR_ID_BITS-1:0]     rr_req_id_q;
  logic [RR_THRESH_BITS-1:0] rr_req_thresh_q;

  always_ff @(posedge clk) begin
    rr_req_hold_q   <= rst_n && rr_req_valid && !rr_req_ready;
    rr_req_id_q     <= rr_req_id;
    rr_req_thresh_q <= rr_req_thresh;
  end

  // Follow one accepted job, the only one with its tag, to the completion writer
  watch_e                      watch_q = WATCH_IDLE;
  logic [JOB_BITS-1:0]         watch_entry_q;
  desc_t                       watch_desc_q;
  logic                        watch_terminal_q;
  logic                        watch_reused_q;
  logic [AHEAD_BITS-1:0]       watch_ahead_q;
  logic [AHEAD_BITS-1:0]       queue_count_q = '0;
  logic                        desc_take;
  logic                        watch_accept;
  logic                        watch_record;
  logic                        watch_terminal;
  logic                        watch_pop;
  logic                        record_pop;
  logic [$clog2(ENTRIES)-1:0]  watch_index;

  assign desc_take      = fetch_job_table_desc_valid && job_table_fetch_desc_ready;
  assign record_pop     = job_table_cpl_valid && cpl_job_table_ready;
  assign watch_index    = watch_entry_q[$clog2(ENTRIES)-1:0];
  assign watch_accept   = u_table.accept_fire && fetch_job_table_desc.tag == watch_tag;
  assign watch_record   = u_table.record_push && u_table.record.tag == watch_tag;
  assign watch_pop      = record_pop && job_table_cpl_record.tag == watch_tag;
  assign watch_terminal = (u_table.release_a && u_table.release_a_job == watch_entry_q) ||
                          (u_table.release_b && u_table.release_b_job == watch_entry_q);

  // The watched tag is carried by one accepted descriptor only, and a valid one
  always_comb begin
    if (desc_take && fetch_job_table_desc.tag == watch_tag) begin
      assume (watch_q == WATCH_IDLE);
      assume (!fetch_job_table_desc_invalid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q       <= WATCH_IDLE;
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + AHEAD_BITS'(u_table.record_push) - AHEAD_BITS'(record_pop);

      unique case (watch_q)
        WATCH_IDLE: begin
          if (watch_accept) begin
            watch_q          <= WATCH_PENDING;
            watch_entry_q    <= u_table.free_entry;
            watch_desc_q     <= fetch_job_table_desc;
            watch_terminal_q <= 1'b0;
            watch_reused_q   <= 1'b0;
          end
        end
        WATCH_PENDING: begin
          if (watch_terminal) watch_terminal_q <= 1'b1;
          if (watch_record) begin
            watch_q       <= WATCH_QUEUED;
            watch_ahead_q <= queue_count_q - AHEAD_BITS'(record_pop);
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

      // Allow one terminal status and one record per job (no duplicate)
      if (watch_q == WATCH_PENDING) assert (!(watch_terminal && watch_terminal_q));
      if (watch_q == WATCH_PENDING && watch_record) assert (watch_terminal || watch_terminal_q);
      if (watch_q inside {WATCH_QUEUED, WATCH_DONE}) begin
        assert (!watch_record);
        if (!watch_reused_q) assert (!watch_terminal);
      end
      if (watch_pop) assert (watch_q == WATCH_QUEUED && watch_ahead_q == '0);

      // The record carries the job's fields in and out of the queue
      if (watch_q == WATCH_PENDING && watch_record) begin
        assert (u_table.record.ring == watch_desc_q.ring);
        if (watch_desc_q.opcode == OP_RECOVER) begin
          assert (u_table.record.rung <= watch_desc_q.ladder);
        end else begin
          assert (u_table.record.rung == '0);
          assert (!u_table.record.rr_error && !u_table.record.rr_timeout);
        end
        if (u_table.record.rr_error || u_table.record.rr_timeout) begin
          assert (u_table.record.status == STATUS_UNCORRECTABLE);
          assert (u_table.record.iterations == '0 && u_table.record.corrected == '0);
          assert (u_table.record.zero_to_one == '0 && u_table.record.one_to_zero == '0);
        end
      end
      if (watch_q == WATCH_QUEUED && record_pop && watch_ahead_q == '0) begin
        assert (job_table_cpl_record.tag == watch_tag);
        assert (job_table_cpl_record.ring == watch_desc_q.ring);
      end
      if (watch_q == WATCH_QUEUED) assert (watch_ahead_q < queue_count_q);

      // Re-read requests hold until taken
      if (rr_req_hold_q) begin
        assert (rr_req_valid);
        assert (rr_req_id == rr_req_id_q);
        assert (rr_req_thresh == rr_req_thresh_q);
      end
    end
  end

  // Reach a terminal status, a queued record, a queued RECOVER record and a record handed on
  always_comb begin
    if (rst_n) begin
      cover (watch_q == WATCH_PENDING && watch_terminal);
      cover (watch_q == WATCH_PENDING && watch_record);
      cover (watch_q == WATCH_PENDING && watch_record && watch_desc_q.opcode == OP_RECOVER);
      cover (watch_pop);
    end
  end

endmodule
