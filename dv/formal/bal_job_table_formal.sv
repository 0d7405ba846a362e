// Job table proof harness

module bal_job_table_formal
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fetch_jt_desc_valid,
    input desc_t                          fetch_jt_desc,
    input logic                           fetch_jt_desc_invalid,
    input logic                           regs_jt_hold,
    input logic                           regs_jt_abort_valid,
    input logic [TAG_BITS-1:0]            regs_jt_abort_tag,
    input logic [CODE_SLOTS-1:0][LLR_TABLE_BITS-1:0] code_slot_hard_table,
    input logic [1:0]                     sched_core_job_ready,
    input logic [1:0]                     core_sched_result_valid,
    input job_result_t [1:0]              core_sched_result,
    input logic                           sched_enc_job_ready,
    input logic                           enc_sched_result_valid,
    input job_result_t                    enc_sched_result,
    input logic                           cpl_jt_ready,
    input logic                           watch_pick
);

  localparam int unsigned CORES = 2;
  localparam int unsigned UNITS = CORES + 1;
  localparam logic [1:0] FREE = 2'd0;
  localparam int unsigned AHEAD_BITS = $clog2(CPL_QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_PENDING,
    WATCH_QUEUED,
    WATCH_DONE
  } watch_e;

  logic                                          jt_fetch_desc_ready;
  logic        [JOB_COUNT_BITS-1:0]              jt_fetch_free;
  logic                                          jt_regs_abort_ready;
  logic        [JOB_COUNT_BITS-1:0]              jt_regs_jobs;
  logic        [    CODE_SLOTS-1:0]              jt_slot_busy;
  logic        [         CORES-1:0]              sched_core_job_valid;
  core_job_t   [         CORES-1:0]              sched_core_job;
  logic        [         CORES-1:0]              sched_core_abort_valid;
  logic        [         CORES-1:0][JOB_BITS-1:0] sched_core_abort_job;
  logic        [         CORES-1:0]              core_sched_result_ready;
  logic                                          sched_enc_job_valid;
  enc_job_t                                      sched_enc_job;
  logic                                          sched_enc_abort_valid;
  logic        [      JOB_BITS-1:0]              sched_enc_abort_job;
  logic                                          enc_sched_result_ready;
  logic                                          jt_cpl_valid;
  cpl_rec_t                                      jt_cpl_rec;

  bal_job_table #(
      .BUILD  (BUILD_LARGE),
      .ENTRIES(ENTRIES)
  ) u_table (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fetch_jt_desc_valid    (fetch_jt_desc_valid),
      .jt_fetch_desc_ready    (jt_fetch_desc_ready),
      .fetch_jt_desc          (fetch_jt_desc),
      .fetch_jt_desc_invalid  (fetch_jt_desc_invalid),
      .jt_fetch_free          (jt_fetch_free),
      .regs_jt_hold           (regs_jt_hold),
      .regs_jt_abort_valid    (regs_jt_abort_valid),
      .jt_regs_abort_ready    (jt_regs_abort_ready),
      .regs_jt_abort_tag      (regs_jt_abort_tag),
      .jt_regs_jobs           (jt_regs_jobs),
      .jt_slot_busy           (jt_slot_busy),
      .code_slot_hard_table   (code_slot_hard_table),
      .sched_core_job_valid   (sched_core_job_valid),
      .sched_core_job_ready   (sched_core_job_ready),
      .sched_core_job         (sched_core_job),
      .sched_core_abort_valid (sched_core_abort_valid),
      .sched_core_abort_job   (sched_core_abort_job),
      .core_sched_result_valid(core_sched_result_valid),
      .core_sched_result_ready(core_sched_result_ready),
      .core_sched_result      (core_sched_result),
      .sched_enc_job_valid    (sched_enc_job_valid),
      .sched_enc_job_ready    (sched_enc_job_ready),
      .sched_enc_job          (sched_enc_job),
      .sched_enc_abort_valid  (sched_enc_abort_valid),
      .sched_enc_abort_job    (sched_enc_abort_job),
      .enc_sched_result_valid (enc_sched_result_valid),
      .enc_sched_result_ready (enc_sched_result_ready),
      .enc_sched_result       (enc_sched_result),
      .jt_cpl_valid           (jt_cpl_valid),
      .cpl_jt_ready           (cpl_jt_ready),
      .jt_cpl_rec             (jt_cpl_rec),
      .regs_ladder            ('0),
      .jt_regs_llr_busy       (),
      .jt_regs_recover_busy   (),
      .rec_jt_entry_avail     (1'b0),
      .rec_jt_entry           ('0),
      .jt_rec_take_valid      (),
      .jt_rec_take_job        (),
      .jt_rec_start_valid     (),
      .jt_rec_start_entry     (),
      .jt_rec_start_die       (),
      .jt_rec_start_block     (),
      .jt_rec_start_page      (),
      .rec_jt_ready_valid     (1'b0),
      .jt_rec_ready_ready     (),
      .rec_jt_ready_job       ('0),
      .jt_rec_src_valid       (),
      .jt_rec_src_entry       (),
      .rec_jt_src             ('0),
      .jt_rec_next_valid      (),
      .jt_rec_next_entry      (),
      .jt_rec_end             (),
      .rec_jt_fail_valid      (1'b0),
      .jt_rec_fail_ready      (),
      .rec_jt_fail_entry      ('0),
      .rec_jt_fail_job        ('0),
      .rec_jt_fail_timeout    (1'b0)
  );

  // Constrain the job table's inputs
  `include "bal_job_table_env.svh"

  // Follow one accepted job, chosen freely, to the completion writer
  watch_e                      watch_q = WATCH_IDLE;
  logic [JOB_BITS-1:0]         watch_entry_q;
  logic [TAG_BITS-1:0]         watch_tag_q;
  logic                        watch_terminal_q;
  logic                        watch_reused_q;
  logic [AHEAD_BITS-1:0]       watch_ahead_q;
  logic [AHEAD_BITS-1:0]       queue_count_q = '0;
  logic                        watch_accept;
  logic                        watch_record;
  logic                        watch_terminal;
  logic                        record_pop;

  assign record_pop = jt_cpl_valid && cpl_jt_ready;
  assign watch_accept = u_table.accept_fire && watch_pick && (watch_q == WATCH_IDLE);
  assign watch_record = u_table.record_push &&
                        ((u_table.result_fire && u_table.result_job == watch_entry_q) ||
                         (u_table.emit_fire && u_table.emit_job_q == watch_entry_q));
  assign watch_terminal = (u_table.result_fire && u_table.result_job == watch_entry_q) ||
                          (u_table.abort_hit_queued && u_table.abort_pick == watch_entry_q);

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
            watch_entry_q    <= u_table.alloc;
            watch_tag_q      <= fetch_jt_desc.tag;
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

      if (watch_q inside {WATCH_QUEUED, WATCH_DONE} && u_table.accept_fire && u_table.alloc == watch_entry_q)
        watch_reused_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Lost: the watched entry stays live until its record leaves
      if (watch_q == WATCH_PENDING) begin
        assert (u_table.state_q[watch_entry_q[$clog2(ENTRIES)-1:0]] != FREE);
        assert (!(u_table.accept_fire && u_table.alloc == watch_entry_q));
      end

      // Duplicated: one terminal status and one record per job
      if (watch_q != WATCH_IDLE) begin
        assert (!(watch_terminal && watch_terminal_q && watch_q == WATCH_PENDING));
        if (watch_q != WATCH_PENDING && !watch_reused_q) begin
          assert (!watch_terminal);
          assert (!((u_table.result_fire && u_table.result_job == watch_entry_q) ||
                    (u_table.emit_fire && u_table.emit_job_q == watch_entry_q)));
        end
      end

      // The record carries the job's tag in and out of the queue
      if (watch_q == WATCH_PENDING && watch_record) assert (u_table.record.tag == watch_tag_q);
      if (watch_q == WATCH_QUEUED && record_pop && watch_ahead_q == '0) assert (jt_cpl_rec.tag == watch_tag_q);
      if (watch_q == WATCH_QUEUED) assert (watch_ahead_q < queue_count_q);
    end
  end

endmodule
