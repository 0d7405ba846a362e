// Recovery sequencer checker

module bal_recovery_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_check_pkg::*;
#(
    parameter int unsigned ENTRIES = RR_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input entry_state_e [ENTRIES-1:0] entry_state,
    input logic [ENTRIES-1:0][RR_GEN_BITS-1:0] entry_generation,
    input logic [ENTRIES-1:0][READ_COUNT_BITS-1:0] entry_next_read,
    input logic [ENTRIES-1:0][READS_MAX-1:0] entry_outstanding,
    input logic [ENTRIES-1:0][READS_MAX-1:0] entry_held,
    input logic [ENTRIES-1:0][RR_GENS-1:0][READS_MAX-1:0] entry_zombie,
    input logic rsp_take,
    input logic rsp_stale,
    input logic rsp_error_q,
    input logic [READS_MAX-1:0] release_mask_q,
    input logic [$clog2(RR_RELEASE_QUEUE+1)-1:0] release_count,
    input logic rr_req_valid,
    input logic rr_req_ready,
    input logic [RR_ID_BITS-1:0] rr_req_id,
    input logic [RR_THRESH_BITS-1:0] rr_req_threshold,
    input logic rr_rsp_ready,
    input logic rr_release_valid,
    input logic rr_release_ready,
    input logic [AXI_ADDR_BITS-1:0] rr_release_addr,
    input logic [RR_EPOCH_BITS-1:0] regs_recovery_epoch,
    input logic regs_recovery_epoch_write,
    input logic rsp_valid_q,
    input logic [RR_ID_BITS-1:0] rsp_id_q,
    input logic [ENTRIES-1:0][RUNG_BITS-1:0] entry_rung,
    input logic timeout_fire,
    input logic job_table_recovery_next_valid,
    input logic [RR_ENTRY_BITS-1:0] job_table_recovery_next_entry,
    input logic regs_recovery_halt,
    input logic [RR_TIMEOUT_BITS-1:0] regs_recovery_timeout,
    input logic [RUNGS-1:0][READ_COUNT_BITS-1:0] ladder_reads,
    input logic recovery_job_table_entry_available,
    input logic [RR_ENTRY_BITS-1:0] recovery_job_table_entry,
    input logic job_table_recovery_take_valid,
    input logic [JOB_BITS-1:0] job_table_recovery_take_job,
    input logic recovery_job_table_ready_valid,
    input logic [JOB_BITS-1:0] recovery_job_table_ready_job,
    input logic recovery_job_table_fail_valid,
    input logic [RR_ENTRY_BITS-1:0] recovery_job_table_fail_entry,
    input logic [ENTRIES-1:0] job_table_recovery_end,
    input logic timeout_push,
    input logic timeout_pop,
    input logic [$clog2(RR_TIMEOUT_QUEUE+1)-1:0] timeout_count,
    input logic timeout_queue_room,
    input logic timeout_head_valid,
    input logic timeout_live,
    input logic timeout_suppress,
    input logic [RR_TIMEOUT_BITS-1:0] timeout_now,
    input logic [RR_TIMEOUT_BITS-1:0] timeout_head_deadline
);

  // Ids of the current epoch accepted and not yet answered
  logic [ENTRIES-1:0][RR_GENS-1:0][READS_MAX-1:0] pending_q;
  rr_id_t request_id;
  rr_id_t response_id;

  assign request_id  = rr_req_id;
  assign response_id = rsp_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (regs_recovery_epoch_write) begin
      pending_q <= '0;
    end else begin
      if (rsp_valid_q && (response_id.epoch == regs_recovery_epoch)) begin
        pending_q[response_id.entry][response_id.gen][response_id.read] <= 1'b0;
      end
      if (rr_req_valid && rr_req_ready && (request_id.epoch == regs_recovery_epoch)) begin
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
      released_q <= released_q + 32'(rr_release_valid && rr_release_ready);
    end
  end

  always_comb begin
    holding = 32'(release_count);
    for (int e = 0; e < ENTRIES; e++) holding += 32'($countones(entry_held[e]));
    holding += 32'($countones(release_mask_q));
  end

  // Every buffer taken is held or released, and none twice
  assert property (@(posedge clk) disable iff (!rst_n) taken_q - released_q == holding);

  // Held channels keep their payload
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_req_valid && !rr_req_ready |=> rr_req_valid && $stable(
      rr_req_id
  ) && $stable(
      rr_req_threshold
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_release_valid && !rr_release_ready |=> rr_release_valid && $stable(
      rr_release_addr
  ));

  // Timeout queue pushes always find room
  assert property (@(posedge clk) disable iff (!rst_n) !(timeout_push && !timeout_queue_room));

  // The head register holds an item whenever the queue does
  assert property (@(posedge clk) disable iff (!rst_n) timeout_head_valid == (timeout_count != '0));

  // A live head times out in the first cycle at or past its deadline
  // The queue decides the expiry a cycle ahead, so compare it with the
  // deadline test of the present cycle.
  logic [RR_TIMEOUT_BITS-1:0] timeout_overdue;

  assign timeout_overdue = timeout_now - timeout_head_deadline;

  assert property (@(posedge clk) disable iff (!rst_n)
    timeout_fire == (timeout_head_valid && timeout_live && !timeout_overdue[RR_TIMEOUT_BITS-1] && !timeout_suppress));

  // A response is taken only with room to release its buffer
  assert property (@(posedge clk) disable iff (!rst_n) rr_rsp_ready |-> 32'(release_count) < RR_RELEASE_QUEUE - 2);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    // Only an issuing entry waits on reads, and only on reads it has issued
    assert property (@(posedge clk) disable iff (!rst_n) entry_outstanding[e] != '0 |-> entry_state[e] == ENTRY_ISSUE);
    assert property (@(posedge clk) disable iff (!rst_n)
      ((entry_outstanding[e] | entry_held[e]) >> entry_next_read[e]) == '0);

    // A live id is never also reserved, and a read is never both waited on and held
    assert property (@(posedge clk) disable iff (!rst_n) (entry_outstanding[e] & entry_zombie[e][entry_generation[e]]) == '0);
    assert property (@(posedge clk) disable iff (!rst_n) (entry_outstanding[e] & entry_held[e]) == '0);

    // An accepted id stays waited on or reserved until answered, and a reserved id is one still unanswered
    for (genvar g = 0; g < RR_GENS; g++) begin : g_gen
      for (genvar r = 0; r < READS_MAX; r++) begin : g_read
        assert property (@(posedge clk) disable iff (!rst_n)
          pending_q[e][g][r] |-> (entry_outstanding[e][r] && entry_generation[e] == RR_GEN_BITS'(g)) || entry_zombie[e][g][r]);
        assert property (@(posedge clk) disable iff (!rst_n)
          entry_zombie[e][g][r] |-> pending_q[e][g][r] ||
            (rr_req_valid && request_id.entry == RR_ENTRY_BITS'(e) && request_id.gen == RR_GEN_BITS'(g) &&
             request_id.read == RR_READ_BITS'(r)));
      end
    end
  end

  // Timeouts that the queued requests were accepted with, in queue order
  localparam int unsigned QUEUE_PTR_BITS = $clog2(RR_TIMEOUT_QUEUE);

  logic [RR_TIMEOUT_QUEUE-1:0][RR_TIMEOUT_BITS-1:0] queued_timeout_q;
  logic [  QUEUE_PTR_BITS-1:0]                      queued_first_q;
  logic [    QUEUE_PTR_BITS:0]                      queued_count_q;
  logic [ RR_TIMEOUT_BITS-1:0]                      queued_largest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_first_q <= '0;
      queued_count_q <= '0;
    end else begin
      if (timeout_push) begin
        queued_timeout_q[QUEUE_PTR_BITS'(queued_first_q+QUEUE_PTR_BITS'(queued_count_q))] <= regs_recovery_timeout;
      end
      if (timeout_pop) queued_first_q <= queued_first_q + 1'b1;
      queued_count_q <= queued_count_q + (QUEUE_PTR_BITS + 1)'(timeout_push) - (QUEUE_PTR_BITS + 1)'(timeout_pop);
    end
  end

  always_comb begin
    queued_largest = '0;
    for (int i = 0; i < RR_TIMEOUT_QUEUE; i++) begin
      if ((QUEUE_PTR_BITS + 1)'(i) < queued_count_q &&
          queued_timeout_q[QUEUE_PTR_BITS'(queued_first_q+QUEUE_PTR_BITS'(i))] > queued_largest) begin
        queued_largest = queued_timeout_q[QUEUE_PTR_BITS'(queued_first_q+QUEUE_PTR_BITS'(i))];
      end
    end
  end

  // The copy follows the queue
  assert property (@(posedge clk) disable iff (!rst_n) queued_count_q == timeout_count);

  // Re-read phase of each rung
  // The sequencer cycles of a rung are bounded by n_k + T + 8 + S. T is the largest
  // of the RR_TIMEOUT values since the take and of the timeouts of the requests
  // queued at the take, because timeouts fire in acceptance order. Cycles counted
  // in P_k are excluded, and an entry that saw RR_TIMEOUT at 0 is not bounded.
  localparam int unsigned PHASE_BITS = 34;

  logic [ENTRIES-1:0]                      phase_active_q;
  logic [ENTRIES-1:0]                      phase_unbounded_q;
  logic [ENTRIES-1:0][       JOB_BITS-1:0] phase_job_q;
  logic [ENTRIES-1:0][      RUNG_BITS-1:0] phase_rung_q;
  logic [ENTRIES-1:0][  READ_COUNT_BITS:0] phase_issued_q;
  logic [ENTRIES-1:0][RR_TIMEOUT_BITS-1:0] job_timeout_q;
  logic [ENTRIES-1:0][     PHASE_BITS-1:0] phase_spent_q;
  logic [ENTRIES-1:0][     PHASE_BITS-1:0] phase_waited_q;
  logic [ENTRIES-1:0][  READ_COUNT_BITS:0] phase_reads;
  logic [ENTRIES-1:0]                      phase_start;
  logic [ENTRIES-1:0]                      phase_end;
  logic [ENTRIES-1:0]                      phase_request_due;
  logic [ENTRIES-1:0]                      phase_request_held;
  logic                                    request_fire;

  assign request_fire = rr_req_valid && rr_req_ready && request_id.epoch == regs_recovery_epoch;

  // Name each entry's phase events and the reads its rung adds
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      phase_start[e] = (job_table_recovery_take_valid && recovery_job_table_entry == RR_ENTRY_BITS'(e)) ||
                       (job_table_recovery_next_valid && job_table_recovery_next_entry == RR_ENTRY_BITS'(e));
      phase_end[e] = (recovery_job_table_ready_valid && recovery_job_table_ready_job == phase_job_q[e]) ||
                     (recovery_job_table_fail_valid && recovery_job_table_fail_entry == RR_ENTRY_BITS'(e)) || job_table_recovery_end[e];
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
                               !timeout_queue_room || regs_recovery_halt);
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
      job_timeout_q     <= '0;
      phase_spent_q     <= '0;
      phase_waited_q    <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (phase_active_q[e]) begin
          if (phase_request_held[e]) phase_waited_q[e] <= phase_waited_q[e] + 1'b1;
          else phase_spent_q[e] <= phase_spent_q[e] + 1'b1;
          if (request_fire && request_id.entry == RR_ENTRY_BITS'(e))
            phase_issued_q[e] <= phase_issued_q[e] + 1'b1;
          if (regs_recovery_timeout == '0) phase_unbounded_q[e] <= 1'b1;
        end
        if (regs_recovery_timeout > job_timeout_q[e]) job_timeout_q[e] <= regs_recovery_timeout;
        if (phase_end[e]) phase_active_q[e] <= 1'b0;
        if (phase_start[e]) begin
          phase_active_q[e] <= 1'b1;
          phase_spent_q[e]  <= '0;
          phase_waited_q[e] <= '0;
          phase_issued_q[e] <= '0;
          if (job_table_recovery_take_valid && recovery_job_table_entry == RR_ENTRY_BITS'(e)) begin
            job_timeout_q[e]     <= (queued_largest > regs_recovery_timeout) ? queued_largest : regs_recovery_timeout;
            phase_job_q[e] <= job_table_recovery_take_job;
            phase_rung_q[e] <= '0;
            phase_unbounded_q[e] <= regs_recovery_timeout == '0;
          end else begin
            phase_rung_q[e] <= phase_rung_q[e] + 1'b1;
          end
        end
      end
    end
  end

  // Entries taken only when offered
  assert property (@(posedge clk) disable iff (!rst_n) job_table_recovery_take_valid |-> recovery_job_table_entry_available);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_phase
    assert property (@(posedge clk) disable iff (!rst_n)
      phase_active_q[e] && !phase_unbounded_q[e] |->
        phase_spent_q[e] <= PHASE_BITS'(phase_reads[e]) + PHASE_BITS'(job_timeout_q[e]) +
                            PHASE_BITS'(TIMEOUT_GRACE + SEQUENCER_SHARE))
    else
      $error(
          "re-read phase of entry %0d (job %0d, rung %0d): %0d own cycles, %0d held, %0d of %0d reads issued, T %0d",
          e,
          phase_job_q[e],
          phase_rung_q[e],
          phase_spent_q[e],
          phase_waited_q[e],
          phase_issued_q[e],
          phase_reads[e],
          job_timeout_q[e]
      );
  end

  // Cover points

  logic [ENTRIES-1:0] entry_busy;
  logic [ENTRIES-1:0] entry_soft_decode;

  // Mark the entries that hold a ladder and those whose soft rung decodes
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_busy[e] = entry_state[e] != ENTRY_FREE;
      entry_soft_decode[e] = entry_state[e] == ENTRY_DECODE && entry_rung[e] != '0;
    end
  end

  all_entries_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) &entry_busy);
  reread_error :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take && rsp_error_q);
  reread_error_mid_soft_decode :
  cover property (@(posedge clk) disable iff (!rst_n)
    rsp_take && rsp_error_q && entry_soft_decode != '0);
  reread_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_fire);
  stale_answer :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_stale);
  stale_answer_mid_soft_decode :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_stale && entry_soft_decode != '0);
  next_rung :
  cover property (@(posedge clk) disable iff (!rst_n) job_table_recovery_next_valid);

endmodule

bind bal_recovery bal_recovery_chk #(
    .ENTRIES(ENTRIES)
) u_bal_recovery_chk (
    .clk                               (clk),
    .rst_n                             (rst_n),
    .entry_state                       (entry_state),
    .entry_generation                  (entry_generation),
    .entry_next_read                   (entry_next_read),
    .entry_outstanding                 (entry_outstanding),
    .entry_held                        (entry_held),
    .entry_zombie                      (entry_zombie),
    .rsp_take                          (rsp_take),
    .rsp_stale                         (rsp_stale),
    .rsp_error_q                       (rsp_error_q),
    .release_mask_q                    (u_release.release_mask_q),
    .release_count                     (release_count),
    .rr_req_valid                      (rr_req_valid),
    .rr_req_ready                      (rr_req_ready),
    .rr_req_id                         (rr_req_id),
    .rr_req_threshold                  (rr_req_threshold),
    .rr_rsp_ready                      (rr_rsp_ready),
    .rr_release_valid                  (rr_release_valid),
    .rr_release_ready                  (rr_release_ready),
    .rr_release_addr                   (rr_release_addr),
    .regs_recovery_epoch               (regs_recovery_epoch),
    .regs_recovery_epoch_write         (regs_recovery_epoch_write),
    .rsp_valid_q                       (rsp_valid_q),
    .rsp_id_q                          (rsp_id_q),
    .entry_rung                        (entry_rung),
    .timeout_fire                      (timeout_fire),
    .job_table_recovery_next_valid     (job_table_recovery_next_valid),
    .job_table_recovery_next_entry     (job_table_recovery_next_entry),
    .regs_recovery_halt                (regs_recovery_halt),
    .regs_recovery_timeout             (regs_recovery_timeout),
    .ladder_reads                      (regs_ladder.reads),
    .recovery_job_table_entry_available(recovery_job_table_entry_available),
    .recovery_job_table_entry          (recovery_job_table_entry),
    .job_table_recovery_take_valid     (job_table_recovery_take_valid),
    .job_table_recovery_take_job       (job_table_recovery_take_job),
    .recovery_job_table_ready_valid    (recovery_job_table_ready_valid),
    .recovery_job_table_ready_job      (recovery_job_table_ready_job),
    .recovery_job_table_fail_valid     (recovery_job_table_fail_valid),
    .recovery_job_table_fail_entry     (recovery_job_table_fail_entry),
    .job_table_recovery_end            (job_table_recovery_end),
    .timeout_push                      (u_timeout.push),
    .timeout_pop                       (u_timeout.pop),
    .timeout_count                     (timeout_count),
    .timeout_queue_room                (timeout_count != TIMEOUT_COUNT_BITS'(RR_TIMEOUT_QUEUE)),
    .timeout_head_valid                (u_timeout.head_valid_q),
    .timeout_live                      (timeout_live),
    .timeout_suppress                  (timeout_suppress),
    .timeout_now                       (u_timeout.now_q),
    .timeout_head_deadline             (u_timeout.head_q.deadline)
);
