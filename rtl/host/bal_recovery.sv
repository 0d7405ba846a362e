// Recovery sequencer

module bal_recovery
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             regs_rec_halt,
    input  logic    [  RR_EPOCH_BITS-1:0]                    regs_rec_epoch,
    input  logic                                             regs_rec_epoch_write,
    input  logic    [RR_TIMEOUT_BITS-1:0]                    regs_rec_timeout,
    // Each reader takes only its own fields of the shared ladder.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ladder_t                                          regs_ladder,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             rec_stats_stale,
    output logic                                             rec_regs_req_offered,
    output logic                                             rec_jt_entry_avail,
    output logic    [  RR_ENTRY_BITS-1:0]                    rec_jt_entry,
    input  logic                                             jt_rec_take_valid,
    input  logic    [       JOB_BITS-1:0]                    jt_rec_take_job,
    input  logic                                             jt_rec_start_valid,
    input  logic    [  RR_ENTRY_BITS-1:0]                    jt_rec_start_entry,
    input  logic    [    RR_DIE_BITS-1:0]                    jt_rec_start_die,
    input  logic    [  RR_BLOCK_BITS-1:0]                    jt_rec_start_block,
    input  logic    [   RR_PAGE_BITS-1:0]                    jt_rec_start_page,
    output logic                                             rec_jt_ready_valid,
    input  logic                                             jt_rec_ready_ready,
    output logic    [       JOB_BITS-1:0]                    rec_jt_ready_job,
    input  logic                                             jt_rec_src_valid,
    input  logic    [  RR_ENTRY_BITS-1:0]                    jt_rec_src_entry,
    output logic    [      READS_MAX-1:0][AXI_ADDR_BITS-1:0] rec_jt_src,
    input  logic                                             jt_rec_next_valid,
    input  logic    [  RR_ENTRY_BITS-1:0]                    jt_rec_next_entry,
    input  logic    [     RR_ENTRIES-1:0]                    jt_rec_end,
    output logic                                             rec_jt_fail_valid,
    input  logic                                             jt_rec_fail_ready,
    output logic    [  RR_ENTRY_BITS-1:0]                    rec_jt_fail_entry,
    output logic    [       JOB_BITS-1:0]                    rec_jt_fail_job,
    output logic                                             rec_jt_fail_timeout,
    output logic    [     RR_ENTRIES-1:0]                    rec_jt_failed,
    output logic                                             rr_req_valid,
    input  logic                                             rr_req_ready,
    output logic    [     RR_ID_BITS-1:0]                    rr_req_id,
    output logic    [    RR_DIE_BITS-1:0]                    rr_req_die,
    output logic    [  RR_BLOCK_BITS-1:0]                    rr_req_block,
    output logic    [   RR_PAGE_BITS-1:0]                    rr_req_page,
    output logic    [ RR_THRESH_BITS-1:0]                    rr_req_thresh,
    input  logic                                             rr_rsp_valid,
    output logic                                             rr_rsp_ready,
    input  logic    [     RR_ID_BITS-1:0]                    rr_rsp_id,
    input  logic                                             rr_rsp_error,
    input  logic    [  AXI_ADDR_BITS-1:0]                    rr_rsp_addr,
    output logic                                             rr_rel_valid,
    input  logic                                             rr_rel_ready,
    output logic    [  AXI_ADDR_BITS-1:0]                    rr_rel_addr
);

  localparam int unsigned TQ_SEQ_BITS = $clog2(2 * RR_TIMEOUT_QUEUE);
  localparam int unsigned TQ_BITS = RR_TIMEOUT_BITS + RR_ENTRY_BITS + RR_READ_BITS + RR_GEN_BITS + TQ_SEQ_BITS;
  localparam int unsigned TQ_COUNT_BITS = $clog2(RR_TIMEOUT_QUEUE + 1);
  localparam int unsigned REL_COUNT_BITS = $clog2(RR_RELEASE_QUEUE + 1);

  typedef enum logic [2:0] {
    ENTRY_FREE,
    ENTRY_START,
    ENTRY_ISSUE,
    ENTRY_READY,
    ENTRY_DECODE,
    ENTRY_FAIL,
    ENTRY_END
  } entry_state_e;

  // Request waiting for its timeout
  typedef struct packed {
    logic [RR_TIMEOUT_BITS-1:0] deadline;
    logic [RR_ENTRY_BITS-1:0]   entry;
    logic [RR_READ_BITS-1:0]    read;
    logic [RR_GEN_BITS-1:0]     gen;
    logic [TQ_SEQ_BITS-1:0]     seq;
  } tq_item_t;

  // Lowest set bit
  function automatic logic [RR_ENTRY_BITS-1:0] first_set(logic [RR_ENTRIES-1:0] vector);
    logic [RR_ENTRY_BITS-1:0] index;
    index = '0;
    for (int i = RR_ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) index = RR_ENTRY_BITS'(i);
    end
    return index;
  endfunction

  logic                                                                     awake_q;
  logic         [RR_TIMEOUT_BITS-1:0]                                       now_q;

  // Waiting entries
  entry_state_e [     RR_ENTRIES-1:0]                                       state_q;
  logic         [     RR_ENTRIES-1:0][       JOB_BITS-1:0]                  job_q;
  logic         [     RR_ENTRIES-1:0][    RR_GEN_BITS-1:0]                  gen_q;
  logic         [     RR_ENTRIES-1:0][      RUNG_BITS-1:0]                  rung_q;
  logic         [     RR_ENTRIES-1:0][READ_COUNT_BITS-1:0]                  next_read_q;
  logic         [     RR_ENTRIES-1:0][READ_COUNT_BITS-1:0]                  target_q;
  logic         [     RR_ENTRIES-1:0][      READS_MAX-1:0]                  outstanding_q;
  logic         [     RR_ENTRIES-1:0][      READS_MAX-1:0]                  held_q;
  logic         [     RR_ENTRIES-1:0]                                       fail_timeout_q;
  logic         [     RR_ENTRIES-1:0][    RR_DIE_BITS-1:0]                  die_q;
  logic         [     RR_ENTRIES-1:0][  RR_BLOCK_BITS-1:0]                  block_q;
  logic         [     RR_ENTRIES-1:0][   RR_PAGE_BITS-1:0]                  page_q;
  logic         [     RR_ENTRIES-1:0][        RR_GENS-1:0][  READS_MAX-1:0] zombie_q;

  // Entry picks
  logic         [     RR_ENTRIES-1:0]                                       avail_entries;
  logic         [     RR_ENTRIES-1:0]                                       issue_entries;
  logic         [     RR_ENTRIES-1:0]                                       ready_entries;
  logic         [     RR_ENTRIES-1:0]                                       fail_entries;
  logic         [     RR_ENTRIES-1:0]                                       end_entries;
  logic         [  RR_ENTRY_BITS-1:0]                                       issue_pick;
  logic         [  RR_ENTRY_BITS-1:0]                                       ready_pick;
  logic         [  RR_ENTRY_BITS-1:0]                                       fail_pick;
  logic         [  RR_ENTRY_BITS-1:0]                                       end_pick;

  // Request stage
  logic                                                                     req_valid_q;
  rr_id_t                                                                   req_id_q;
  logic         [    RR_DIE_BITS-1:0]                                       req_die_q;
  logic         [  RR_BLOCK_BITS-1:0]                                       req_block_q;
  logic         [   RR_PAGE_BITS-1:0]                                       req_page_q;
  logic         [ RR_THRESH_BITS-1:0]                                       req_thresh_q;
  logic                                                                     req_load;
  logic                                                                     req_fire;
  logic         [READ_COUNT_BITS-1:0]                                       issue_read;

  // Response stage
  logic                                                                     rsp_valid_q;
  rr_id_t                                                                   rsp_id_q;
  logic                                                                     rsp_error_q;
  logic         [  AXI_ADDR_BITS-1:0]                                       rsp_addr_q;
  logic                                                                     rsp_take;
  logic                                                                     rsp_stale;
  logic                                                                     rsp_zombie;

  // Timeout queue
  logic                                                                     tq_push;
  tq_item_t                                                                 tq_push_item;
  logic                                                                     tq_head_valid;
  tq_item_t                                                                 tq_head;
  logic                                                                     tq_pop;
  logic         [  TQ_COUNT_BITS-1:0]                                       tq_count;
  logic                                                                     tq_live;
  logic                                                                     tq_expired;
  logic                                                                     tq_suppress;
  logic                                                                     timeout_fire;
  logic                                                                     timeout_on;
  logic         [    TQ_SEQ_BITS-1:0]                                       tq_seq_q;
  logic         [     RR_ENTRIES-1:0][      READS_MAX-1:0][TQ_SEQ_BITS-1:0] tq_last_q;

  // Buffer banks and release
  logic         [      READS_MAX-1:0][  AXI_ADDR_BITS-1:0]                  bank_read_data;
  logic                                                                     bank_read;
  logic         [  RR_ENTRY_BITS-1:0]                                       bank_read_entry;
  logic                                                                     release_start;
  logic                                                                     release_load_q;
  logic         [  RR_ENTRY_BITS-1:0]                                       release_entry_q;
  logic         [      READS_MAX-1:0]                                       release_mask_q;
  logic         [      READS_MAX-1:0][  AXI_ADDR_BITS-1:0]                  release_addr_q;
  logic         [   RR_READ_BITS-1:0]                                       release_read;
  logic                                                                     release_engine_push;
  logic                                                                     rel_push;
  logic         [  AXI_ADDR_BITS-1:0]                                       rel_push_addr;
  logic                                                                     rel_push_ready;
  logic         [ REL_COUNT_BITS-1:0]                                       rel_count;
  logic                                                                     fail_fire;
  logic                                                                     ready_fire;

  // Ladders stopping this cycle
  logic         [     RR_ENTRIES-1:0]                                       failing_entries;
  logic         [     RR_ENTRIES-1:0]                                       retire_entries;
  logic         [     RR_ENTRIES-1:0][      READS_MAX-1:0]                  retire_ids;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  // Free-running time base for deadlines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // Classify entries
  always_comb begin
    for (int e = 0; e < RR_ENTRIES; e++) begin
      avail_entries[e] = (state_q[e] == ENTRY_FREE) && (zombie_q[e][gen_q[e]+1'b1] == '0);
      issue_entries[e] = (state_q[e] == ENTRY_ISSUE) && (next_read_q[e] != target_q[e]);
      ready_entries[e] = (state_q[e] == ENTRY_READY);
      fail_entries[e]  = (state_q[e] == ENTRY_FAIL);
      end_entries[e]   = (state_q[e] == ENTRY_END);
    end
  end

  assign issue_pick = first_set(issue_entries);
  assign ready_pick = first_set(ready_entries);
  assign fail_pick = first_set(fail_entries);
  assign end_pick = first_set(end_entries);

  assign rec_jt_entry_avail = awake_q && (avail_entries != '0);
  assign rec_jt_entry = first_set(avail_entries);

  // Offer complete attempts
  assign rec_jt_ready_valid = (ready_entries != '0);
  assign rec_jt_ready_job = job_q[ready_pick];
  assign ready_fire = rec_jt_ready_valid && jt_rec_ready_ready;

  // Offer failed ladders
  assign rec_jt_fail_valid = (fail_entries != '0);
  assign rec_jt_fail_entry = fail_pick;
  assign rec_jt_fail_job = job_q[fail_pick];
  assign rec_jt_fail_timeout = fail_timeout_q[fail_pick];
  assign fail_fire = rec_jt_fail_valid && jt_rec_fail_ready;
  assign rec_jt_failed = fail_entries | failing_entries;

  // Load the next request, one read of one entry a cycle
  assign timeout_on = (regs_rec_timeout != '0);
  assign issue_read = next_read_q[issue_pick];
  assign req_fire = req_valid_q && rr_req_ready;
  // Keep a timeout queue place for the request in the output register
  assign req_load   = (issue_entries != '0) && !regs_rec_halt && (!req_valid_q || rr_req_ready) &&
                      (tq_count + TQ_COUNT_BITS'(req_valid_q) < TQ_COUNT_BITS'(RR_TIMEOUT_QUEUE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_id_q.epoch <= regs_rec_epoch;
      req_id_q.entry <= issue_pick;
      req_id_q.read  <= issue_read;
      req_id_q.gen   <= gen_q[issue_pick];
      req_die_q      <= die_q[issue_pick];
      req_block_q    <= block_q[issue_pick];
      req_page_q     <= page_q[issue_pick];
      req_thresh_q   <= regs_ladder.thresh[issue_read];
    end
  end

  assign rr_req_valid          = req_valid_q;
  assign rr_req_id             = req_id_q;
  assign rr_req_die            = req_die_q;
  assign rr_req_block          = req_block_q;
  assign rr_req_page           = req_page_q;
  assign rr_req_thresh         = req_thresh_q;
  assign rec_regs_req_offered  = req_valid_q;

  // Queue requests by deadline
  assign tq_push               = req_fire && timeout_on;
  assign tq_push_item.deadline = now_q + regs_rec_timeout;
  assign tq_push_item.entry    = req_id_q.entry;
  assign tq_push_item.read     = req_id_q.read;
  assign tq_push_item.gen      = req_id_q.gen;
  assign tq_push_item.seq      = tq_seq_q;

  // Number the queued requests and remember the last number of each entry and read. A queue item
  // counts only while it is the last of its entry and read, because after 16 takes of an entry an
  // item left behind a slow head would otherwise match a new request with the same generation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_seq_q  <= '0;
      tq_last_q <= '0;
    end else if (req_fire) begin
      tq_last_q[req_id_q.entry][req_id_q.read] <= tq_seq_q;
      if (tq_push) tq_seq_q <= tq_seq_q + 1'b1;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  bal_fifo #(
      .WIDTH(TQ_BITS),
      .DEPTH(RR_TIMEOUT_QUEUE)
  ) u_timeout_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tq_push),
      .push_ready(),
      .push_data (tq_push_item),
      .pop_valid (tq_head_valid),
      .pop_ready (tq_pop),
      .pop_data  (tq_head),
      .count     (tq_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Retire answered heads and time out expired ones. A response to the same
  // entry in this cycle goes first.
  assign tq_live = (state_q[tq_head.entry] == ENTRY_ISSUE) && (gen_q[tq_head.entry] == tq_head.gen) &&
                   outstanding_q[tq_head.entry][tq_head.read] &&
                   (tq_last_q[tq_head.entry][tq_head.read] == tq_head.seq);
  assign tq_expired = !now_q_before(tq_head.deadline);
  assign tq_suppress = rsp_take && (rsp_id_q.entry == tq_head.entry);
  assign timeout_fire = tq_head_valid && tq_live && tq_expired && !tq_suppress;
  assign tq_pop = tq_head_valid && (!tq_live || timeout_fire);

  function automatic logic now_q_before(logic [RR_TIMEOUT_BITS-1:0] deadline);
    logic [RR_TIMEOUT_BITS-1:0] difference;
    difference = now_q - deadline;
    return difference[RR_TIMEOUT_BITS-1];
  endfunction

  // Register and match responses
  assign rr_rsp_ready = awake_q && (rel_count < REL_COUNT_BITS'(RR_RELEASE_QUEUE - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= rr_rsp_valid && rr_rsp_ready;
  end

  always_ff @(posedge clk) begin
    if (rr_rsp_valid && rr_rsp_ready) begin
      rsp_id_q    <= rr_rsp_id;
      rsp_error_q <= rr_rsp_error;
      rsp_addr_q  <= rr_rsp_addr;
    end
  end

  assign rsp_take = rsp_valid_q && (rsp_id_q.epoch == regs_rec_epoch) &&
                    (state_q[rsp_id_q.entry] == ENTRY_ISSUE) && (gen_q[rsp_id_q.entry] == rsp_id_q.gen) &&
                    outstanding_q[rsp_id_q.entry][rsp_id_q.read];
  assign rsp_stale = rsp_valid_q && !rsp_take;
  assign rsp_zombie = rsp_stale && (rsp_id_q.epoch == regs_rec_epoch) &&
                      zombie_q[rsp_id_q.entry][rsp_id_q.gen][rsp_id_q.read];
  assign rec_stats_stale = rsp_stale;

  // Buffer address banks
  assign bank_read = jt_rec_src_valid || release_start;
  assign bank_read_entry = jt_rec_src_valid ? jt_rec_src_entry : end_pick;

  for (genvar r = 0; r < READS_MAX; r++) begin : g_bank
    bal_ram_1r1w #(
        .WIDTH(AXI_ADDR_BITS),
        .DEPTH(RR_ENTRIES)
    ) u_bank (
        .clk         (clk),
        .write_enable(rsp_take && !rsp_error_q && (rsp_id_q.read == RR_READ_BITS'(r))),
        .write_addr  (rsp_id_q.entry),
        .write_data  (rsp_addr_q),
        .read_enable (bank_read),
        .read_addr   (bank_read_entry),
        .read_data   (bank_read_data[r])
    );
  end

  assign rec_jt_src = bank_read_data;

  // Release the buffers of ended entries, one entry at a time
  assign release_start = !jt_rec_src_valid && (end_entries != '0) && !release_load_q && (release_mask_q == '0);

  always_comb begin
    release_read = '0;
    for (int r = READS_MAX - 1; r >= 0; r--) begin
      if (release_mask_q[r]) release_read = RR_READ_BITS'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_load_q  <= 1'b0;
      release_entry_q <= '0;
      release_mask_q  <= '0;
    end else begin
      release_load_q <= release_start;
      if (release_start) release_entry_q <= end_pick;
      if (release_load_q) begin
        release_mask_q <= held_q[release_entry_q];
      end else if (release_engine_push && rel_push_ready) begin
        release_mask_q[release_read] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_load_q) release_addr_q <= bank_read_data;
  end

  // Stale buffers go first, held buffers fill the other cycles
  assign release_engine_push = (release_mask_q != '0) && !(rsp_stale && !rsp_error_q);
  assign rel_push = (rsp_stale && !rsp_error_q) || release_engine_push;
  assign rel_push_addr = (rsp_stale && !rsp_error_q) ? rsp_addr_q : release_addr_q[release_read];

  bal_fifo #(
      .WIDTH(AXI_ADDR_BITS),
      .DEPTH(RR_RELEASE_QUEUE)
  ) u_release_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rel_push),
      .push_ready(rel_push_ready),
      .push_data (rel_push_addr),
      .pop_valid (rr_rel_valid),
      .pop_ready (rr_rel_ready),
      .pop_data  (rr_rel_addr),
      .count     (rel_count)
  );

  // Stop waiting at an error, a timeout or the end of the job, counting a read issued in the same cycle
  // and leaving out the read answered in it
  always_comb begin
    for (int e = 0; e < RR_ENTRIES; e++) begin
      failing_entries[e] = (rsp_take && rsp_error_q && (rsp_id_q.entry == RR_ENTRY_BITS'(e))) ||
                           (timeout_fire && (tq_head.entry == RR_ENTRY_BITS'(e)));
      retire_entries[e] = failing_entries[e] ||
                          (jt_rec_end[e] && (state_q[e] != ENTRY_FREE) && (state_q[e] != ENTRY_END));
      retire_ids[e] = outstanding_q[e];
      if (req_load && (issue_pick == RR_ENTRY_BITS'(e))) retire_ids[e][issue_read] = 1'b1;
      if (rsp_take && (rsp_id_q.entry == RR_ENTRY_BITS'(e))) retire_ids[e][rsp_id_q.read] = 1'b0;
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= {RR_ENTRIES{ENTRY_FREE}};
      gen_q          <= '0;
      rung_q         <= '0;
      next_read_q    <= '0;
      target_q       <= '0;
      outstanding_q  <= '0;
      held_q         <= '0;
      fail_timeout_q <= '0;
      zombie_q       <= '0;
    end else begin
      // Take a free entry with a fresh generation
      if (jt_rec_take_valid) begin
        state_q[rec_jt_entry]        <= ENTRY_START;
        gen_q[rec_jt_entry]          <= gen_q[rec_jt_entry] + 1'b1;
        rung_q[rec_jt_entry]         <= '0;
        next_read_q[rec_jt_entry]    <= '0;
        target_q[rec_jt_entry]       <= regs_ladder.reads[0];
        held_q[rec_jt_entry]         <= '0;
        fail_timeout_q[rec_jt_entry] <= 1'b0;
      end

      if (jt_rec_start_valid && state_q[jt_rec_start_entry] == ENTRY_START) begin
        state_q[jt_rec_start_entry] <= ENTRY_ISSUE;
      end

      // Issue
      if (req_load) begin
        next_read_q[issue_pick]               <= next_read_q[issue_pick] + 1'b1;
        outstanding_q[issue_pick][issue_read] <= 1'b1;
      end

      // Every read arrived
      for (int e = 0; e < RR_ENTRIES; e++) begin
        if ((state_q[e] == ENTRY_ISSUE) && (next_read_q[e] == target_q[e]) && (outstanding_q[e] == '0)) begin
          state_q[e] <= ENTRY_READY;
        end
      end

      // Take responses, retire ids
      if (rsp_take) begin
        outstanding_q[rsp_id_q.entry][rsp_id_q.read] <= 1'b0;
        if (rsp_error_q) begin
          state_q[rsp_id_q.entry]        <= ENTRY_FAIL;
          fail_timeout_q[rsp_id_q.entry] <= 1'b0;
        end else begin
          held_q[rsp_id_q.entry][rsp_id_q.read] <= 1'b1;
        end
      end

      if (timeout_fire) begin
        state_q[tq_head.entry]        <= ENTRY_FAIL;
        fail_timeout_q[tq_head.entry] <= 1'b1;
      end

      if (ready_fire) state_q[ready_pick] <= ENTRY_DECODE;

      if (jt_rec_next_valid && state_q[jt_rec_next_entry] == ENTRY_DECODE) begin
        state_q[jt_rec_next_entry]  <= ENTRY_ISSUE;
        rung_q[jt_rec_next_entry]   <= rung_q[jt_rec_next_entry] + 1'b1;
        target_q[jt_rec_next_entry] <= regs_ladder.reads[rung_q[jt_rec_next_entry]+1'b1];
      end

      if (fail_fire) state_q[fail_pick] <= ENTRY_END;

      for (int e = 0; e < RR_ENTRIES; e++) begin
        if (jt_rec_end[e] && (state_q[e] != ENTRY_FREE) && (state_q[e] != ENTRY_END)) begin
          state_q[e] <= ENTRY_END;
        end
      end

      // Reserve abandoned ids
      for (int e = 0; e < RR_ENTRIES; e++) begin
        if (retire_entries[e]) begin
          zombie_q[e][gen_q[e]] <= zombie_q[e][gen_q[e]] | retire_ids[e];
          outstanding_q[e]      <= '0;
        end
      end

      if (rsp_zombie) zombie_q[rsp_id_q.entry][rsp_id_q.gen][rsp_id_q.read] <= 1'b0;

      if (release_load_q) begin
        state_q[release_entry_q] <= ENTRY_FREE;
        held_q[release_entry_q]  <= '0;
      end

      // A new epoch leaves no id that can be answered
      if (regs_rec_epoch_write) zombie_q <= '0;
    end
  end

  // Fields of a started job
  always_ff @(posedge clk) begin
    if (jt_rec_take_valid) job_q[rec_jt_entry] <= jt_rec_take_job;
    if (jt_rec_start_valid) begin
      die_q[jt_rec_start_entry]   <= jt_rec_start_die;
      block_q[jt_rec_start_entry] <= jt_rec_start_block;
      page_q[jt_rec_start_entry]  <= jt_rec_start_page;
    end
  end

endmodule
