// Job table

module bal_job_table
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int unsigned ENTRIES = JOBS,
    localparam int unsigned CORES = build_cores(BUILD)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 fetch_job_table_desc_valid,
    output logic                                                 job_table_fetch_desc_ready,
    input  desc_t                                                fetch_job_table_desc,
    input  logic                                                 fetch_job_table_desc_invalid,
    output logic        [JOB_COUNT_BITS-1:0]                     job_table_fetch_free,
    input  logic                                                 regs_job_table_hold,
    input  logic                                                 regs_job_table_abort_valid,
    output logic                                                 job_table_regs_abort_ready,
    input  logic        [      TAG_BITS-1:0]                     regs_job_table_abort_tag,
    output logic        [JOB_COUNT_BITS-1:0]                     job_table_regs_jobs,
    output logic        [    CODE_SLOTS-1:0]                     job_table_slot_busy,
    input  logic        [    CODE_SLOTS-1:0][LLR_TABLE_BITS-1:0] code_slot_hard_table,
    output logic        [         CORES-1:0]                     scheduler_core_job_valid,
    input  logic        [         CORES-1:0]                     scheduler_core_job_ready,
    output core_job_t   [         CORES-1:0]                     scheduler_core_job,
    output logic        [         CORES-1:0]                     scheduler_core_abort_valid,
    output logic        [         CORES-1:0][      JOB_BITS-1:0] scheduler_core_abort_job,
    input  logic        [         CORES-1:0]                     core_scheduler_result_valid,
    output logic        [         CORES-1:0]                     core_scheduler_result_ready,
    input  job_result_t [         CORES-1:0]                     core_scheduler_result,
    output logic                                                 scheduler_enc_job_valid,
    input  logic                                                 scheduler_enc_job_ready,
    output enc_job_t                                             scheduler_enc_job,
    output logic                                                 scheduler_enc_abort_valid,
    output logic        [      JOB_BITS-1:0]                     scheduler_enc_abort_job,
    input  logic                                                 enc_scheduler_result_valid,
    output logic                                                 enc_scheduler_result_ready,
    input  job_result_t                                          enc_scheduler_result,
    output logic                                                 job_table_cpl_valid,
    input  logic                                                 cpl_job_table_ready,
    output cpl_record_t                                          job_table_cpl_record,
    // Each reader takes only its own fields of the shared ladder.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ladder_t                                              regs_ladder,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [    LLR_TABLES-1:0]                     job_table_regs_llr_busy,
    output logic                                                 job_table_regs_recover_busy,
    input  logic                                                 recovery_job_table_entry_available,
    input  logic        [ RR_ENTRY_BITS-1:0]                     recovery_job_table_entry,
    output logic                                                 job_table_recovery_take_valid,
    output logic        [      JOB_BITS-1:0]                     job_table_recovery_take_job,
    output logic                                                 job_table_recovery_start_valid,
    output logic        [ RR_ENTRY_BITS-1:0]                     job_table_recovery_start_entry,
    output logic        [   RR_DIE_BITS-1:0]                     job_table_recovery_start_die,
    output logic        [ RR_BLOCK_BITS-1:0]                     job_table_recovery_start_block,
    output logic        [  RR_PAGE_BITS-1:0]                     job_table_recovery_start_page,
    input  logic                                                 recovery_job_table_ready_valid,
    output logic                                                 job_table_recovery_ready_ready,
    input  logic        [      JOB_BITS-1:0]                     recovery_job_table_ready_job,
    output logic                                                 job_table_recovery_src_valid,
    output logic        [ RR_ENTRY_BITS-1:0]                     job_table_recovery_src_entry,
    input  logic        [     READS_MAX-1:0][ AXI_ADDR_BITS-1:0] recovery_job_table_src,
    output logic                                                 job_table_recovery_next_valid,
    output logic        [ RR_ENTRY_BITS-1:0]                     job_table_recovery_next_entry,
    output logic        [    RR_ENTRIES-1:0]                     job_table_recovery_end,
    input  logic                                                 recovery_job_table_fail_valid,
    output logic                                                 job_table_recovery_fail_ready,
    input  logic        [ RR_ENTRY_BITS-1:0]                     recovery_job_table_fail_entry,
    input  logic        [      JOB_BITS-1:0]                     recovery_job_table_fail_job,
    input  logic                                                 recovery_job_table_fail_timeout,
    input  logic        [    RR_ENTRIES-1:0]                     recovery_job_table_failed
);

  localparam int unsigned UNITS = CORES + 1;
  localparam int unsigned UNIT_BITS = $clog2(CORES + 2);
  localparam int unsigned ENCODER = CORES;
  localparam int unsigned RECOVERY = CORES + 1;
  localparam int unsigned SITE_BITS = RR_DIE_BITS + RR_BLOCK_BITS + RR_PAGE_BITS;
  localparam int unsigned FREE_SOURCES = 4;
  localparam int unsigned FREE_COUNT_BITS = $clog2(FREE_SOURCES + 1);

  typedef enum logic [1:0] {
    ABORT_IDLE,
    ABORT_MATCH,
    ABORT_SCAN
  } abort_state_e;

  // Lowest set bit
  function automatic logic [JOB_BITS-1:0] first_set(logic [ENTRIES-1:0] vector);
    logic [JOB_BITS-1:0] index;
    index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) index = JOB_BITS'(i);
    end
    return index;
  endfunction

  // Entry state registers
  job_state_e   [        ENTRIES-1:0]                     state_q;
  logic         [        ENTRIES-1:0][     UNIT_BITS-1:0] unit_q;
  logic         [        ENTRIES-1:0][      TAG_BITS-1:0] tag_q;
  logic         [        ENTRIES-1:0][     RING_BITS-1:0] ring_q;
  logic         [        ENTRIES-1:0][CODE_SLOT_BITS-1:0] slot_q;
  logic         [        ENTRIES-1:0]                     in_queue_q;
  logic         [        ENTRIES-1:0]                     record_due_q;
  logic         [ JOB_COUNT_BITS-1:0]                     jobs_q;

  // Acceptance nets
  logic                                                   accept_open;
  logic                                                   any_free;
  logic         [        ENTRIES-1:0]                     free_entries;
  logic         [       JOB_BITS-1:0]                     free_entry;
  logic                                                   accept_fire;
  logic                                                   invalid_fire;
  job_payload_t                                           accept_payload;

  // Dispatch queues and pipeline
  logic                                                   dec_push;
  logic                                                   enc_push;
  logic                                                   dec_head_valid;
  logic                                                   enc_head_valid;
  logic         [       JOB_BITS-1:0]                     dec_head;
  logic         [       JOB_BITS-1:0]                     enc_head;
  logic                                                   dec_pop;
  logic                                                   enc_pop;
  logic                                                   dec_stale;
  logic                                                   enc_stale;
  logic                                                   dec_stale_pop;
  logic                                                   enc_stale_pop;
  logic                                                   launch_dec;
  logic                                                   launch_enc;
  logic                                                   launch;
  logic         [       JOB_BITS-1:0]                     launch_job;
  logic         [      UNIT_BITS-1:0]                     launch_unit;
  logic                                                   dispatch_idle;

  // Completion arbitration
  logic                                                   abort_grant;
  logic                                                   invalid_grant;
  logic         [          CORES-1:0]                     core_source_grant;
  logic                                                   enc_grant;
  logic                                                   fail_grant;
  logic                                                   record_push;
  logic                                                   record_push_ready;
  logic                                                   record_queue_push;
  cpl_record_t                                            record;
  logic                                                   result_fire;
  logic         [       JOB_BITS-1:0]                     result_job;
  logic                                                   emit_valid_q;
  logic         [       JOB_BITS-1:0]                     emit_job_q;
  logic                                                   emit_fire;

  // Abort scan state
  abort_state_e                                           abort_q;
  logic         [        ENTRIES-1:0]                     match_q;
  logic         [       JOB_BITS-1:0]                     abort_pick;
  logic                                                   abort_hit_queued;
  logic                                                   abort_hit_running;
  logic                                                   abort_on_recovery;
  logic         [          UNITS-1:0]                     abort_pulse_q;
  logic         [       JOB_BITS-1:0]                     abort_job_q;
  logic         [        ENTRIES-1:0]                     tag_match;
  logic         [        ENTRIES-1:0]                     abort_seen_q;

  // Frees and slot counts
  logic                                                   free_by_result;
  logic                                                   free_by_emit;
  logic                                                   free_by_dec_pop;
  logic                                                   free_by_enc_pop;
  logic         [FREE_COUNT_BITS-1:0]                     free_count;

  // RECOVER jobs
  logic         [        ENTRIES-1:0]                     recover_q;
  logic         [        ENTRIES-1:0]                     entry_valid_q;
  logic         [        ENTRIES-1:0][ RR_ENTRY_BITS-1:0] entry_q;
  logic         [        ENTRIES-1:0][     RUNG_BITS-1:0] rung_q;
  logic         [        ENTRIES-1:0][     RUNG_BITS-1:0] last_q;
  logic         [        ENTRIES-1:0]                     uses_table_q;
  logic         [        ENTRIES-1:0][LLR_TABLE_BITS-1:0] table_q;
  logic                                                   recovery_push;
  logic                                                   recovery_head_valid;
  logic         [       JOB_BITS-1:0]                     recovery_head;
  logic                                                   recovery_pop;
  logic                                                   recovery_stale;
  logic                                                   recovery_stale_pop;
  logic                                                   free_by_recovery_pop;
  logic                                                   recovery_take;
  logic                                                   recovery_start_q;
  logic         [       JOB_BITS-1:0]                     recovery_start_job_q;
  logic         [      SITE_BITS-1:0]                     site_read;
  logic                                                   ready_push;
  logic                                                   ready_blocked;
  logic                                                   result_continue;
  logic                                                   record_write;
  logic                                                   fail_fire;
  logic                                                   fail_record;
  logic                                                   abort_hit_waiting;
  logic                                                   release_a;
  logic         [       JOB_BITS-1:0]                     release_a_job;
  logic                                                   release_b;
  logic         [       JOB_BITS-1:0]                     release_b_job;

  // Waiting entry releases
  logic         [          CORES-1:0]                     core_below_last;
  logic         [          CORES-1:0]                     core_abort;
  logic         [          CORES-1:0]                     core_continue;
  logic         [          CORES-1:0][ RR_ENTRY_BITS-1:0] core_entry;
  logic         [          CORES-1:0]                     core_grant;
  logic         [          CORES-1:0][    RR_ENTRIES-1:0] core_end;
  logic         [     RR_ENTRIES-1:0]                     enc_end;
  logic         [     RR_ENTRIES-1:0]                     abort_end;

  // Accept descriptors, none during slot writes or an abort
  assign accept_open = !regs_job_table_hold && !regs_job_table_abort_valid && (abort_q == ABORT_IDLE);
  assign any_free = (jobs_q != JOB_COUNT_BITS'(ENTRIES));
  assign free_entry = first_set(free_entries);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) free_entries[i] = (state_q[i] == JOB_FREE);
  end

  assign accept_fire = fetch_job_table_desc_valid && !fetch_job_table_desc_invalid && accept_open && any_free;
  assign invalid_fire = invalid_grant && record_push;
  assign job_table_fetch_desc_ready = fetch_job_table_desc_invalid ? invalid_fire : (accept_open && any_free);

  always_comb begin
    accept_payload = '0;
    accept_payload.code_slot = fetch_job_table_desc.code_slot;
    accept_payload.read_count = (fetch_job_table_desc.opcode == OP_DECODE_SOFT) ?
                                READ_COUNT_BITS'(fetch_job_table_desc.reads) : READ_COUNT_BITS'(1);
    accept_payload.llr_table  = (fetch_job_table_desc.opcode == OP_DECODE_SOFT) ?
                                fetch_job_table_desc.llr_table : code_slot_hard_table[fetch_job_table_desc.code_slot];
    accept_payload.stride = fetch_job_table_desc.stride;
    accept_payload.src = fetch_job_table_desc.src;
    accept_payload.dst = fetch_job_table_desc.dst;
  end

  // Dispatch queues in acceptance order
  assign dec_push = (accept_fire && (fetch_job_table_desc.opcode inside {OP_DECODE_HARD, OP_DECODE_SOFT})) || ready_push;
  assign recovery_push = accept_fire && (fetch_job_table_desc.opcode == OP_RECOVER);
  assign enc_push = accept_fire && (fetch_job_table_desc.opcode == OP_ENCODE);

  // The queues hold one word per entry, so they are never full
  // verilator lint_off PINCONNECTEMPTY
  bal_fifo #(
      .WIDTH(JOB_BITS),
      .DEPTH(ENTRIES)
  ) u_dec_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dec_push),
      .push_ready(),
      .push_data (ready_push ? recovery_job_table_ready_job : free_entry),
      .pop_valid (dec_head_valid),
      .pop_ready (dec_pop),
      .pop_data  (dec_head),
      .count     ()
  );

  bal_fifo #(
      .WIDTH(JOB_BITS),
      .DEPTH(ENTRIES)
  ) u_enc_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(enc_push),
      .push_ready(),
      .push_data (free_entry),
      .pop_valid (enc_head_valid),
      .pop_ready (enc_pop),
      .pop_data  (enc_head),
      .count     ()
  );

  bal_fifo #(
      .WIDTH(JOB_BITS),
      .DEPTH(ENTRIES)
  ) u_recovery_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(recovery_push),
      .push_ready(),
      .push_data (free_entry),
      .pop_valid (recovery_head_valid),
      .pop_ready (recovery_pop),
      .pop_data  (recovery_head),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Read sites of RECOVER jobs when they take a waiting entry
  bal_ram_1r1w #(
      .WIDTH(SITE_BITS),
      .DEPTH(ENTRIES)
  ) u_site_ram (
      .clk(clk),
      .write_enable(recovery_push),
      .write_addr(free_entry),
      .write_data({
        fetch_job_table_desc.die, fetch_job_table_desc.block, fetch_job_table_desc.page
      }),
      .read_enable(recovery_take),
      .read_addr(recovery_head),
      .read_data(site_read)
  );

  // Start the oldest RECOVER job on a free waiting entry
  assign recovery_stale = recovery_head_valid && (state_q[recovery_head] == JOB_ABORTED);
  assign recovery_stale_pop = recovery_stale && !(emit_fire && emit_job_q == recovery_head);
  assign recovery_take      = recovery_head_valid && (state_q[recovery_head] == JOB_QUEUED) && recovery_job_table_entry_available &&
                         !regs_job_table_abort_valid && (abort_q == ABORT_IDLE);
  assign recovery_pop = recovery_take || recovery_stale_pop;

  assign job_table_recovery_take_valid = recovery_take;
  assign job_table_recovery_take_job = recovery_head;
  assign job_table_recovery_start_valid = recovery_start_q;
  assign job_table_recovery_start_entry = entry_q[recovery_start_job_q];
  assign {job_table_recovery_start_die, job_table_recovery_start_block, job_table_recovery_start_page} = site_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovery_start_q     <= 1'b0;
      recovery_start_job_q <= '0;
    end else begin
      recovery_start_q <= recovery_take;
      if (recovery_take) recovery_start_job_q <= recovery_head;
    end
  end

  // Queue an attempt whose reads have arrived, after any descriptor in the same cycle
  assign ready_blocked                  = accept_fire && (fetch_job_table_desc.opcode inside {OP_DECODE_HARD, OP_DECODE_SOFT});
  assign job_table_recovery_ready_ready = !ready_blocked;
  assign ready_push = recovery_job_table_ready_valid && !ready_blocked && (state_q[recovery_job_table_ready_job] == JOB_RUNNING) &&
                      (unit_q[recovery_job_table_ready_job] == UNIT_BITS'(RECOVERY)) &&
                      !(abort_hit_waiting && abort_pick == recovery_job_table_ready_job);

  // Drop aborted heads, but never in the cycle their record leaves
  assign dec_stale = dec_head_valid && (state_q[dec_head] == JOB_ABORTED);
  assign enc_stale = enc_head_valid && (state_q[enc_head] == JOB_ABORTED);
  assign dec_stale_pop = dec_stale && !(emit_fire && emit_job_q == dec_head);
  assign enc_stale_pop = enc_stale && !(emit_fire && emit_job_q == enc_head);

  // Hand out the oldest job
  bal_job_dispatch #(
      .BUILD  (BUILD),
      .ENTRIES(ENTRIES)
  ) u_dispatch (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .job_table_dispatch_hold       (regs_job_table_abort_valid || (abort_q != ABORT_IDLE)),
      .job_table_dispatch_store      (accept_fire),
      .job_table_dispatch_store_job  (free_entry),
      .job_table_dispatch_payload    (accept_payload),
      .job_table_dispatch_dec_valid  (dec_head_valid && !dec_stale),
      .job_table_dispatch_dec_job    (dec_head),
      .job_table_dispatch_enc_valid  (enc_head_valid && !enc_stale),
      .job_table_dispatch_enc_job    (enc_head),
      .job_table_dispatch_recover    (recover_q),
      .job_table_dispatch_rung       (rung_q),
      .job_table_dispatch_last       (last_q),
      .dispatch_job_table_idle       (dispatch_idle),
      .dispatch_job_table_launch_dec (launch_dec),
      .dispatch_job_table_launch_enc (launch_enc),
      .dispatch_job_table_launch_job (launch_job),
      .dispatch_job_table_launch_unit(launch_unit),
      .regs_ladder                   (regs_ladder),
      .recovery_job_table_src        (recovery_job_table_src),
      .scheduler_core_job_valid      (scheduler_core_job_valid),
      .scheduler_core_job_ready      (scheduler_core_job_ready),
      .scheduler_core_job            (scheduler_core_job),
      .scheduler_enc_job_valid       (scheduler_enc_job_valid),
      .scheduler_enc_job_ready       (scheduler_enc_job_ready),
      .scheduler_enc_job             (scheduler_enc_job)
  );

  assign launch  = launch_dec || launch_enc;
  assign dec_pop = launch_dec || dec_stale_pop;
  assign enc_pop = launch_enc || enc_stale_pop;

  // Abort pulses to the units
  for (genvar c = 0; c < CORES; c++) begin : g_core_abort
    assign scheduler_core_abort_valid[c] = abort_pulse_q[c];
    assign scheduler_core_abort_job[c]   = abort_job_q;
  end

  assign scheduler_enc_abort_valid = abort_pulse_q[ENCODER];
  assign scheduler_enc_abort_job = abort_job_q;

  // Read attempt buffers
  assign job_table_recovery_src_valid = launch && recover_q[launch_job];
  assign job_table_recovery_src_entry = entry_q[launch_job];

  // Collect records in rotation
  bal_job_record #(
      .BUILD  (BUILD),
      .ENTRIES(ENTRIES)
  ) u_record (
      .clk(clk),
      .rst_n(rst_n),
      .job_table_record_abort_valid(emit_valid_q),
      .job_table_record_abort_job(emit_job_q),
      .job_table_record_invalid_valid (fetch_job_table_desc_valid && fetch_job_table_desc_invalid && accept_open),
      .job_table_record_invalid_tag(fetch_job_table_desc.tag),
      .job_table_record_invalid_ring(fetch_job_table_desc.ring),
      .core_scheduler_result_valid(core_scheduler_result_valid),
      .core_scheduler_result(core_scheduler_result),
      .enc_scheduler_result_valid(enc_scheduler_result_valid),
      .enc_scheduler_result(enc_scheduler_result),
      .recovery_job_table_fail_valid(recovery_job_table_fail_valid),
      .recovery_job_table_fail_job(recovery_job_table_fail_job),
      .recovery_job_table_fail_timeout(recovery_job_table_fail_timeout),
      .job_table_record_core_abort(core_abort),
      .job_table_record_tag(tag_q),
      .job_table_record_ring(ring_q),
      .job_table_record_rung(rung_q),
      .job_table_record_write(record_queue_push),
      .record_job_table_room(record_push_ready),
      .record_job_table_push(record_push),
      .record_job_table_abort_grant(abort_grant),
      .record_job_table_invalid_grant(invalid_grant),
      .record_job_table_core_grant(core_source_grant),
      .record_job_table_enc_grant(enc_grant),
      .record_job_table_fail_grant(fail_grant),
      .record_job_table_result_fire(result_fire),
      .record_job_table_result_job(result_job),
      .record_job_table_record(record),
      .job_table_cpl_valid(job_table_cpl_valid),
      .cpl_job_table_ready(cpl_job_table_ready),
      .job_table_cpl_record(job_table_cpl_record)
  );

  assign record_write      = record_push && !result_continue;
  assign record_queue_push = record_write && (!fail_grant || fail_record);

  for (genvar c = 0; c < CORES; c++) begin : g_core_result
    assign core_scheduler_result_ready[c] = core_source_grant[c] && record_push_ready;
  end

  assign enc_scheduler_result_ready = enc_grant && record_push_ready;
  assign job_table_recovery_fail_ready = fail_grant && record_push_ready;
  assign fail_fire = job_table_recovery_fail_ready && recovery_job_table_fail_valid;
  assign fail_record = fail_fire && (state_q[recovery_job_table_fail_job] == JOB_RUNNING) &&
                       (unit_q[recovery_job_table_fail_job] == UNIT_BITS'(RECOVERY)) && entry_valid_q[recovery_job_table_fail_job] &&
                       (entry_q[recovery_job_table_fail_job] == recovery_job_table_fail_entry);

  // A failed RECOVER attempt below its last rung goes on to the next rung,
  // unless the abort has reached the job, which then ends ABORTED
  // Each core's outcome and waiting entry are decoded beside the arbiter and only
  // then selected by its grant, to keep the arbiter off the paths from the ports to
  // job_table_recovery_end and job_table_recovery_next_entry.
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      core_grant[c] = core_source_grant[c] && record_push_ready;
      core_entry[c] = entry_q[core_scheduler_result[c].job];
      core_below_last[c] = recover_q[core_scheduler_result[c].job] &&
                           (core_scheduler_result[c].status == STATUS_UNCORRECTABLE) &&
                           (rung_q[core_scheduler_result[c].job] != last_q[core_scheduler_result[c].job]);
      core_abort[c] = core_below_last[c] && abort_seen_q[core_scheduler_result[c].job];
      core_continue[c] = core_below_last[c] && !abort_seen_q[core_scheduler_result[c].job];
    end
  end

  always_comb begin
    job_table_recovery_next_entry = core_entry[0];
    for (int c = 1; c < CORES; c++) begin
      if (core_source_grant[c]) job_table_recovery_next_entry = core_entry[c];
    end
  end

  assign result_continue               = (core_grant & core_continue) != '0;
  assign job_table_recovery_next_valid = result_continue;

  // Emit records of aborted queued jobs one at a time
  assign emit_fire                     = abort_grant && record_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q <= 1'b0;
      emit_job_q   <= '0;
    end else if (emit_valid_q) begin
      if (emit_fire) emit_valid_q <= 1'b0;
    end else if (record_due_q != '0) begin
      emit_valid_q <= 1'b1;
      emit_job_q   <= first_set(record_due_q);
    end
  end

  // Snapshot the tag matches, then visit one entry a cycle
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) tag_match[i] = (tag_q[i] == regs_job_table_abort_tag);
  end

  assign abort_pick = first_set(match_q);

  assign abort_hit_queued           = (abort_q == ABORT_SCAN) && (match_q != '0) && (state_q[abort_pick] == JOB_QUEUED);
  assign abort_on_recovery = (unit_q[abort_pick] == UNIT_BITS'(RECOVERY));
  assign abort_hit_waiting          = (abort_q == ABORT_SCAN) && (match_q != '0) && (state_q[abort_pick] == JOB_RUNNING) &&
                               abort_on_recovery && !(entry_valid_q[abort_pick] && recovery_job_table_failed[entry_q[abort_pick]]);
  assign abort_hit_running          = (abort_q == ABORT_SCAN) && (match_q != '0) && (state_q[abort_pick] == JOB_RUNNING) &&
                               !abort_on_recovery;
  assign job_table_regs_abort_ready = (abort_q == ABORT_SCAN) && (match_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q       <= ABORT_IDLE;
      match_q       <= '0;
      abort_pulse_q <= '0;
      abort_job_q   <= '0;
    end else begin
      abort_pulse_q <= '0;
      unique case (abort_q)
        ABORT_IDLE: if (regs_job_table_abort_valid && dispatch_idle) abort_q <= ABORT_MATCH;
        ABORT_MATCH: begin
          for (int i = 0; i < ENTRIES; i++) begin
            match_q[i] <= (state_q[i] inside {JOB_QUEUED, JOB_RUNNING}) && tag_match[i];
          end
          abort_q <= ABORT_SCAN;
        end
        ABORT_SCAN: begin
          if (match_q == '0) begin
            abort_q <= ABORT_IDLE;
          end else begin
            match_q[abort_pick] <= 1'b0;
            if (abort_hit_running) begin
              for (int u = 0; u < UNITS; u++) begin
                if (unit_q[abort_pick] == UNIT_BITS'(u)) abort_pulse_q[u] <= 1'b1;
              end
              abort_job_q <= abort_pick;
            end
          end
        end
        default:    abort_q <= ABORT_IDLE;
      endcase
    end
  end

  // Mark the jobs on a unit that the abort reaches
  // The mark is set in the match cycle, so a result taken after it, also one
  // that waited for the arbiter before the scan's pulse, sees it. A result
  // taken in the match cycle itself comes first and clears it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= '0;
    end else begin
      if (abort_q == ABORT_MATCH) begin
        for (int i = 0; i < ENTRIES; i++) begin
          if ((state_q[i] == JOB_RUNNING) && (unit_q[i] != UNIT_BITS'(RECOVERY)) && tag_match[i])
            abort_seen_q[i] <= 1'b1;
        end
      end
      if (result_fire) abort_seen_q[result_job] <= 1'b0;
    end
  end

  // Free each entry on exactly one event
  assign free_by_result = (result_fire && !result_continue) || fail_record;
  assign free_by_emit = emit_fire && !in_queue_q[emit_job_q];
  assign free_by_dec_pop = dec_stale_pop && !record_due_q[dec_head];
  assign free_by_enc_pop = enc_stale_pop && !record_due_q[enc_head];
  assign free_by_recovery_pop = recovery_stale_pop && !record_due_q[recovery_head];
  assign free_count = FREE_COUNT_BITS'(free_by_result || free_by_emit) + FREE_COUNT_BITS'(free_by_dec_pop) +
                      FREE_COUNT_BITS'(free_by_enc_pop) + FREE_COUNT_BITS'(free_by_recovery_pop);

  // Update entry states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= {ENTRIES{JOB_FREE}};
      unit_q        <= '0;
      in_queue_q    <= '0;
      record_due_q  <= '0;
      jobs_q        <= '0;
      entry_valid_q <= '0;
      entry_q       <= '0;
      rung_q        <= '0;
    end else begin
      jobs_q <= jobs_q + JOB_COUNT_BITS'(accept_fire) - JOB_COUNT_BITS'(free_count);

      if (accept_fire) begin
        state_q[free_entry]       <= JOB_QUEUED;
        in_queue_q[free_entry]    <= 1'b1;
        entry_valid_q[free_entry] <= 1'b0;
        rung_q[free_entry]        <= '0;
      end

      if (recovery_take) begin
        state_q[recovery_head]       <= JOB_RUNNING;
        unit_q[recovery_head]        <= UNIT_BITS'(RECOVERY);
        in_queue_q[recovery_head]    <= 1'b0;
        entry_valid_q[recovery_head] <= 1'b1;
        entry_q[recovery_head]       <= recovery_job_table_entry;
      end

      if (ready_push) begin
        state_q[recovery_job_table_ready_job]    <= JOB_QUEUED;
        in_queue_q[recovery_job_table_ready_job] <= 1'b1;
      end

      if (launch) begin
        state_q[launch_job]    <= JOB_RUNNING;
        unit_q[launch_job]     <= launch_unit;
        in_queue_q[launch_job] <= 1'b0;
      end

      if (result_fire && result_continue) begin
        unit_q[result_job] <= UNIT_BITS'(RECOVERY);
        rung_q[result_job] <= rung_q[result_job] + 1'b1;
      end else if (result_fire) begin
        state_q[result_job]       <= JOB_FREE;
        entry_valid_q[result_job] <= 1'b0;
      end

      if (fail_record) begin
        state_q[recovery_job_table_fail_job]       <= JOB_FREE;
        entry_valid_q[recovery_job_table_fail_job] <= 1'b0;
      end

      if (abort_hit_queued || abort_hit_waiting) begin
        state_q[abort_pick]       <= JOB_ABORTED;
        record_due_q[abort_pick]  <= 1'b1;
        entry_valid_q[abort_pick] <= 1'b0;
      end

      if (emit_fire) begin
        record_due_q[emit_job_q] <= 1'b0;
        if (free_by_emit) state_q[emit_job_q] <= JOB_FREE;
      end

      if (dec_stale_pop) begin
        in_queue_q[dec_head] <= 1'b0;
        if (free_by_dec_pop) state_q[dec_head] <= JOB_FREE;
      end

      if (enc_stale_pop) begin
        in_queue_q[enc_head] <= 1'b0;
        if (free_by_enc_pop) state_q[enc_head] <= JOB_FREE;
      end

      if (recovery_stale_pop) begin
        in_queue_q[recovery_head] <= 1'b0;
        if (free_by_recovery_pop) state_q[recovery_head] <= JOB_FREE;
      end
    end
  end

  // Release waiting entries
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      core_end[c] = '0;
      if (!core_continue[c] && recover_q[core_scheduler_result[c].job] && entry_valid_q[core_scheduler_result[c].job]) begin
        core_end[c][entry_q[core_scheduler_result[c].job]] = 1'b1;
      end
    end

    enc_end = '0;
    if (recover_q[enc_scheduler_result.job] && entry_valid_q[enc_scheduler_result.job]) begin
      enc_end[entry_q[enc_scheduler_result.job]] = 1'b1;
    end

    abort_end = '0;
    if (entry_valid_q[abort_pick]) abort_end[entry_q[abort_pick]] = 1'b1;

    job_table_recovery_end = '0;
    for (int c = 0; c < CORES; c++) begin
      if (core_grant[c]) job_table_recovery_end = job_table_recovery_end | core_end[c];
    end
    if (enc_grant && record_push_ready) job_table_recovery_end = job_table_recovery_end | enc_end;
    if (abort_hit_queued || abort_hit_waiting)
      job_table_recovery_end = job_table_recovery_end | abort_end;
  end

  // Store fields of accepted jobs
  always_ff @(posedge clk) begin
    if (accept_fire) begin
      tag_q[free_entry] <= fetch_job_table_desc.tag;
      ring_q[free_entry] <= fetch_job_table_desc.ring;
      slot_q[free_entry] <= fetch_job_table_desc.code_slot;
      recover_q[free_entry] <= (fetch_job_table_desc.opcode == OP_RECOVER);
      last_q[free_entry]       <= (fetch_job_table_desc.opcode == OP_RECOVER) ? fetch_job_table_desc.ladder : '0;
      uses_table_q[free_entry] <= (fetch_job_table_desc.opcode != OP_ENCODE);
      table_q[free_entry] <= accept_payload.llr_table;
    end
  end

  // Release entries on terminal status, at most one from records and one from the abort scan
  assign release_a     = free_by_result;
  assign release_a_job = fail_record ? recovery_job_table_fail_job : result_job;
  assign release_b     = abort_hit_queued || abort_hit_waiting;
  assign release_b_job = abort_pick;

  // Slot, table and ladder use
  bal_job_usage u_usage (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .job_table_usage_accept           (accept_fire),
      .job_table_usage_accept_opcode    (fetch_job_table_desc.opcode),
      .job_table_usage_accept_slot      (fetch_job_table_desc.code_slot),
      .job_table_usage_accept_table     (accept_payload.llr_table),
      .job_table_usage_accept_ladder    (fetch_job_table_desc.ladder),
      .job_table_usage_release_a        (release_a),
      .job_table_usage_release_a_slot   (slot_q[release_a_job]),
      .job_table_usage_release_a_uses   (uses_table_q[release_a_job]),
      .job_table_usage_release_a_table  (table_q[release_a_job]),
      .job_table_usage_release_a_recover(recover_q[release_a_job]),
      .job_table_usage_release_a_last   (last_q[release_a_job]),
      .job_table_usage_release_b        (release_b),
      .job_table_usage_release_b_slot   (slot_q[release_b_job]),
      .job_table_usage_release_b_uses   (uses_table_q[release_b_job]),
      .job_table_usage_release_b_table  (table_q[release_b_job]),
      .job_table_usage_release_b_recover(recover_q[release_b_job]),
      .job_table_usage_release_b_last   (last_q[release_b_job]),
      .regs_ladder                      (regs_ladder),
      .job_table_slot_busy              (job_table_slot_busy),
      .job_table_regs_llr_busy          (job_table_regs_llr_busy),
      .job_table_regs_recover_busy      (job_table_regs_recover_busy)
  );

  assign job_table_regs_jobs  = jobs_q;
  assign job_table_fetch_free = JOB_COUNT_BITS'(ENTRIES) - jobs_q;

endmodule
