// Recovery sequencer checker

module bal_recovery_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RR_ENTRIES-1:0][2:0] state_q,
    input logic [RR_ENTRIES-1:0][RR_GEN_BITS-1:0] gen_q,
    input logic [RR_ENTRIES-1:0][READ_COUNT_BITS-1:0] next_read_q,
    input logic [RR_ENTRIES-1:0][READS_MAX-1:0] outstanding_q,
    input logic [RR_ENTRIES-1:0][READS_MAX-1:0] held_q,
    input logic [RR_ENTRIES-1:0][RR_GENS-1:0][READS_MAX-1:0] zombie_q,
    input logic rsp_take,
    input logic rsp_stale,
    input logic rsp_error_q,
    input logic [READS_MAX-1:0] release_mask_q,
    input logic [$clog2(RR_RELEASE_QUEUE+1)-1:0] rel_count,
    input logic rr_req_valid,
    input logic rr_req_ready,
    input logic [RR_ID_BITS-1:0] rr_req_id,
    input logic [RR_THRESH_BITS-1:0] rr_req_thresh,
    input logic rr_rsp_ready,
    input logic rr_rel_valid,
    input logic rr_rel_ready,
    input logic [AXI_ADDR_BITS-1:0] rr_rel_addr,
    input logic [RR_EPOCH_BITS-1:0] regs_rec_epoch,
    input logic regs_rec_epoch_write,
    input logic rsp_valid_q,
    input logic [RR_ID_BITS-1:0] rsp_id_q,
    input logic [RR_ENTRIES-1:0][RUNG_BITS-1:0] rung_q,
    input logic timeout_fire,
    input logic jt_rec_next_valid,
    input logic [RR_ENTRY_BITS-1:0] jt_rec_next_entry,
    input logic regs_rec_halt,
    input logic [RR_TIMEOUT_BITS-1:0] regs_rec_timeout,
    input logic [RUNGS-1:0][READ_COUNT_BITS-1:0] ladder_reads,
    input logic rec_jt_entry_avail,
    input logic [RR_ENTRY_BITS-1:0] rec_jt_entry,
    input logic jt_rec_take_valid,
    input logic [JOB_BITS-1:0] jt_rec_take_job,
    input logic rec_jt_ready_valid,
    input logic [JOB_BITS-1:0] rec_jt_ready_job,
    input logic rec_jt_fail_valid,
    input logic [RR_ENTRY_BITS-1:0] rec_jt_fail_entry,
    input logic [RR_ENTRIES-1:0] jt_rec_end,
    input logic timeout_queue_room
);

  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] ISSUE = 3'd2;
  localparam logic [2:0] DECODE = 3'd4;

  // Ids of the current epoch accepted and not yet answered
  logic [RR_ENTRIES-1:0][RR_GENS-1:0][READS_MAX-1:0] pending_q;
  rr_id_t request_id;
  rr_id_t response_id;

  assign request_id  = rr_req_id;
  assign response_id = rsp_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (regs_rec_epoch_write) begin
      pending_q <= '0;
    end else begin
      if (rsp_valid_q && (response_id.epoch == regs_rec_epoch)) begin
        pending_q[response_id.entry][response_id.gen][response_id.read] <= 1'b0;
      end
      if (rr_req_valid && rr_req_ready && (request_id.epoch == regs_rec_epoch)) begin
        pending_q[request_id.entry][request_id.gen][request_id.read] <= 1'b1;
      end
    end
  end

  // Buffers held by the sequencer
  logic [31:0] taken_q;
  logic [31:0] released_q;
  logic [31:0] holding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q    <= '0;
      released_q <= '0;
    end else begin
      taken_q    <= taken_q + 32'((rsp_take || rsp_stale) && !rsp_error_q);
      released_q <= released_q + 32'(rr_rel_valid && rr_rel_ready);
    end
  end

  always_comb begin
    holding = 32'(rel_count);
    for (int e = 0; e < RR_ENTRIES; e++) holding += 32'($countones(held_q[e]));
    holding += 32'($countones(release_mask_q));
  end

  // Every buffer taken is held or released, and none twice
  assert property (@(posedge clk) disable iff (!rst_n) taken_q - released_q == holding);

  // Held channels keep their payload
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_req_valid && !rr_req_ready |=> rr_req_valid && $stable(
      rr_req_id
  ) && $stable(
      rr_req_thresh
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_rel_valid && !rr_rel_ready |=> rr_rel_valid && $stable(
      rr_rel_addr
  ));

  // A response is taken only with room to release its buffer
  assert property (@(posedge clk) disable iff (!rst_n) rr_rsp_ready |-> 32'(rel_count) < RR_RELEASE_QUEUE - 2);

  for (genvar e = 0; e < RR_ENTRIES; e++) begin : g_entry
    // Only an issuing entry waits on reads, and only on reads it has issued
    assert property (@(posedge clk) disable iff (!rst_n) outstanding_q[e] != '0 |-> state_q[e] == ISSUE);
    assert property (@(posedge clk) disable iff (!rst_n)
      ((outstanding_q[e] | held_q[e]) >> next_read_q[e]) == '0);

    // A live id is never also reserved, and a read is never both waited on and held
    assert property (@(posedge clk) disable iff (!rst_n) (outstanding_q[e] & zombie_q[e][gen_q[e]]) == '0);
    assert property (@(posedge clk) disable iff (!rst_n) (outstanding_q[e] & held_q[e]) == '0);

    // An accepted id stays waited on or reserved until answered, and a reserved id is one still unanswered
    for (genvar g = 0; g < RR_GENS; g++) begin : g_gen
      for (genvar r = 0; r < READS_MAX; r++) begin : g_read
        assert property (@(posedge clk) disable iff (!rst_n)
          pending_q[e][g][r] |-> (outstanding_q[e][r] && gen_q[e] == RR_GEN_BITS'(g)) || zombie_q[e][g][r]);
        assert property (@(posedge clk) disable iff (!rst_n)
          zombie_q[e][g][r] |-> pending_q[e][g][r] ||
            (rr_req_valid && request_id.entry == RR_ENTRY_BITS'(e) && request_id.gen == RR_GEN_BITS'(g) &&
             request_id.read == RR_READ_BITS'(r)));
      end
    end
  end

  // Re-read phase of each rung. The ladder bound gives the sequencer
  // P_k + n_k + T + 8 + S cycles a rung, from the take of the entry (rung 0)
  // or the next-rung request of the job table to the attempt offered to the
  // job table, the failure offered, or the end of the job. The cycles of P_k
  // are left out, and the rest must stay within n_k + T + 8 + S, with T the
  // largest RR_TIMEOUT since the take. An entry that saw RR_TIMEOUT at 0 has
  // no bound. The port is shared by all entries, so a cycle in which it
  // carries another entry's request counts as P_k too.
  localparam int unsigned PHASE_BITS = 34;
  localparam int unsigned SEQUENCER_SHARE = 32;
  localparam int unsigned TIMEOUT_GRACE = 8;

  logic [RR_ENTRIES-1:0]                      phase_active_q;
  logic [RR_ENTRIES-1:0]                      phase_unbounded_q;
  logic [RR_ENTRIES-1:0][JOB_BITS-1:0]        phase_job_q;
  logic [RR_ENTRIES-1:0][RUNG_BITS-1:0]       phase_rung_q;
  logic [RR_ENTRIES-1:0][READ_COUNT_BITS:0]   phase_issued_q;
  logic [RR_ENTRIES-1:0][RR_TIMEOUT_BITS-1:0] phase_timeout_q;
  logic [RR_ENTRIES-1:0][PHASE_BITS-1:0]      phase_spent_q;
  logic [RR_ENTRIES-1:0][PHASE_BITS-1:0]      phase_waited_q;
  logic [RR_ENTRIES-1:0][READ_COUNT_BITS:0]   phase_reads;
  logic [RR_ENTRIES-1:0]                      phase_start;
  logic [RR_ENTRIES-1:0]                      phase_end;
  logic [RR_ENTRIES-1:0]                      phase_request_due;
  logic [RR_ENTRIES-1:0]                      phase_request_held;
  logic                                       request_fire;

  assign request_fire = rr_req_valid && rr_req_ready && request_id.epoch == regs_rec_epoch;

  // Name each entry's phase events and the reads its rung adds
  always_comb begin
    for (int e = 0; e < RR_ENTRIES; e++) begin
      phase_start[e] = (jt_rec_take_valid && rec_jt_entry == RR_ENTRY_BITS'(e)) ||
                       (jt_rec_next_valid && jt_rec_next_entry == RR_ENTRY_BITS'(e));
      phase_end[e] = (rec_jt_ready_valid && rec_jt_ready_job == phase_job_q[e]) ||
                     (rec_jt_fail_valid && rec_jt_fail_entry == RR_ENTRY_BITS'(e)) || jt_rec_end[e];
      if (phase_rung_q[e] == '0) begin
        phase_reads[e] = (READ_COUNT_BITS + 1)'(1);
      end else begin
        phase_reads[e] = (READ_COUNT_BITS + 1)'(ladder_reads[phase_rung_q[e]]) -
                         (READ_COUNT_BITS + 1)'(ladder_reads[phase_rung_q[e] - 1'b1]);
      end

      // Count a cycle as P_k while a read of the rung is due and the port is stalled or carries
      // another entry's request, the timeout queue is full or HALT is set
      phase_request_due[e] = phase_issued_q[e] < phase_reads[e];
      phase_request_held[e] = phase_request_due[e] &&
                              ((rr_req_valid && (!rr_req_ready || request_id.entry != RR_ENTRY_BITS'(e))) ||
                               !timeout_queue_room || regs_rec_halt);
    end
  end

  // Follow each entry through the re-read phase of its rungs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active_q    <= '0;
      phase_unbounded_q <= '0;
      phase_job_q       <= '0;
      phase_rung_q      <= '0;
      phase_issued_q    <= '0;
      phase_timeout_q   <= '0;
      phase_spent_q     <= '0;
      phase_waited_q    <= '0;
    end else begin
      for (int e = 0; e < RR_ENTRIES; e++) begin
        if (phase_active_q[e]) begin
          if (phase_request_held[e]) phase_waited_q[e] <= phase_waited_q[e] + 1'b1;
          else phase_spent_q[e] <= phase_spent_q[e] + 1'b1;
          if (request_fire && request_id.entry == RR_ENTRY_BITS'(e)) phase_issued_q[e] <= phase_issued_q[e] + 1'b1;
          if (regs_rec_timeout > phase_timeout_q[e]) phase_timeout_q[e] <= regs_rec_timeout;
          if (regs_rec_timeout == '0) phase_unbounded_q[e] <= 1'b1;
        end
        if (phase_end[e]) phase_active_q[e] <= 1'b0;
        if (phase_start[e]) begin
          phase_active_q[e]  <= 1'b1;
          phase_spent_q[e]   <= '0;
          phase_waited_q[e]  <= '0;
          phase_issued_q[e]  <= '0;
          phase_timeout_q[e] <= regs_rec_timeout;
          if (jt_rec_take_valid && rec_jt_entry == RR_ENTRY_BITS'(e)) begin
            phase_job_q[e]       <= jt_rec_take_job;
            phase_rung_q[e]      <= '0;
            phase_unbounded_q[e] <= regs_rec_timeout == '0;
          end else begin
            phase_rung_q[e] <= phase_rung_q[e] + 1'b1;
          end
        end
      end
    end
  end

  // Entries taken only when offered
  assert property (@(posedge clk) disable iff (!rst_n) jt_rec_take_valid |-> rec_jt_entry_avail);

  for (genvar e = 0; e < RR_ENTRIES; e++) begin : g_phase
    assert property (@(posedge clk) disable iff (!rst_n)
      phase_active_q[e] && !phase_unbounded_q[e] |->
        phase_spent_q[e] <= PHASE_BITS'(phase_reads[e]) + PHASE_BITS'(phase_timeout_q[e]) +
                            PHASE_BITS'(TIMEOUT_GRACE + SEQUENCER_SHARE))
    else $error("re-read phase of entry %0d (job %0d, rung %0d): %0d own cycles, %0d held, %0d of %0d reads issued, T %0d",
                e, phase_job_q[e], phase_rung_q[e], phase_spent_q[e], phase_waited_q[e], phase_issued_q[e],
                phase_reads[e], phase_timeout_q[e]);
  end

  // Cover points

  logic [RR_ENTRIES-1:0] entry_busy;
  logic [RR_ENTRIES-1:0] entry_soft_decode;

  // Mark the entries that hold a ladder and those whose soft rung decodes
  always_comb begin
    for (int e = 0; e < RR_ENTRIES; e++) begin
      entry_busy[e] = state_q[e] != FREE;
      entry_soft_decode[e] = state_q[e] == DECODE && rung_q[e] != '0;
    end
  end

  all_entries_waiting: cover property (@(posedge clk) disable iff (!rst_n) &entry_busy);
  reread_error: cover property (@(posedge clk) disable iff (!rst_n) rsp_take && rsp_error_q);
  reread_error_mid_soft_decode: cover property (@(posedge clk) disable iff (!rst_n)
    rsp_take && rsp_error_q && entry_soft_decode != '0);
  reread_timeout: cover property (@(posedge clk) disable iff (!rst_n) timeout_fire);
  stale_answer: cover property (@(posedge clk) disable iff (!rst_n) rsp_stale);
  stale_answer_mid_soft_decode: cover property (@(posedge clk) disable iff (!rst_n)
    rsp_stale && entry_soft_decode != '0);
  next_rung: cover property (@(posedge clk) disable iff (!rst_n) jt_rec_next_valid);

endmodule

bind bal_recovery bal_recovery_chk u_bal_recovery_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .state_q             (state_q),
    .gen_q               (gen_q),
    .next_read_q         (next_read_q),
    .outstanding_q       (outstanding_q),
    .held_q              (held_q),
    .zombie_q            (zombie_q),
    .rsp_take            (rsp_take),
    .rsp_stale           (rsp_stale),
    .rsp_error_q         (rsp_error_q),
    .release_mask_q      (release_mask_q),
    .rel_count           (rel_count),
    .rr_req_valid        (rr_req_valid),
    .rr_req_ready        (rr_req_ready),
    .rr_req_id           (rr_req_id),
    .rr_req_thresh       (rr_req_thresh),
    .rr_rsp_ready        (rr_rsp_ready),
    .rr_rel_valid        (rr_rel_valid),
    .rr_rel_ready        (rr_rel_ready),
    .rr_rel_addr         (rr_rel_addr),
    .regs_rec_epoch      (regs_rec_epoch),
    .regs_rec_epoch_write(regs_rec_epoch_write),
    .rsp_valid_q         (rsp_valid_q),
    .rsp_id_q            (rsp_id_q),
    .rung_q              (rung_q),
    .timeout_fire        (timeout_fire),
    .jt_rec_next_valid   (jt_rec_next_valid),
    .jt_rec_next_entry   (jt_rec_next_entry),
    .regs_rec_halt       (regs_rec_halt),
    .regs_rec_timeout    (regs_rec_timeout),
    .ladder_reads        (regs_ladder.reads),
    .rec_jt_entry_avail  (rec_jt_entry_avail),
    .rec_jt_entry        (rec_jt_entry),
    .jt_rec_take_valid   (jt_rec_take_valid),
    .jt_rec_take_job     (jt_rec_take_job),
    .rec_jt_ready_valid  (rec_jt_ready_valid),
    .rec_jt_ready_job    (rec_jt_ready_job),
    .rec_jt_fail_valid   (rec_jt_fail_valid),
    .rec_jt_fail_entry   (rec_jt_fail_entry),
    .jt_rec_end          (jt_rec_end),
    .timeout_queue_room  (u_timeout_queue.push_ready)
);
