// Iteration control checker

module bal_iter_ctrl_chk
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic        [      DEC_BUFS-1:0]                         entry_free,
    input logic        [      DEC_BUFS-1:0]                         entry_loading,
    input logic        [      DEC_BUFS-1:0]                         entry_holds_intrinsic,
    input logic        [      DEC_BUFS-1:0]                         entry_decoding,
    input logic        [      DEC_BUFS-1:0][INTRINSIC_BUF_BITS-1:0] entry_intrinsic_buf,
    input logic        [      DEC_BUFS-1:0][          JOB_BITS-1:0] entry_job,
    input logic        [INTRINSIC_BUFS-1:0]                         intrinsic_busy,
    input logic        [        FRAMES-1:0]                         frame_active,
    input logic        [        FRAMES-1:0][      DEC_BUF_BITS-1:0] frame_entry,
    input logic        [        FRAMES-1:0][       SLOT_TAG_BITS:0] frame_outstanding,
    input logic        [        FRAMES-1:0]                         frame_issuing,
    input logic                                                     issue_now,
    input logic                                                     issue_frame,
    input logic        [     SLOT_BITS-1:0]                         issue_slot,
    input logic        [   SLOT_TAG_BITS:0]                         in_flight,
    input logic                                                     job_valid,
    input logic                                                     abort_valid,
    input logic        [      JOB_BITS-1:0]                         abort_job,
    input logic                                                     job_ready,
    input logic                                                     result_valid,
    input logic                                                     result_ready,
    input job_result_t                                              result,
    input logic                                                     load_valid,
    input logic                                                     load_ready,
    input load_cmd_t                                                load,
    input logic                                                     out_valid,
    input logic                                                     out_ready,
    input out_cmd_t                                                 out,
    input logic                                                     start_frame,
    input logic        [       DC_BITS-1:0]                         start_dc,
    input logic        [        FRAMES-1:0]                         frame_finish,
    input status_e     [        FRAMES-1:0]                         frame_status,
    input logic        [        FRAMES-1:0][         ITER_BITS-1:0] frame_iterations,
    input logic        [        FRAMES-1:0][         ITER_BITS-1:0] frame_limit,
    input logic        [        FRAMES-1:0][   READ_COUNT_BITS-1:0] frame_reads,
    input logic                                                     addr_slot_valid,
    input logic        [    PHASE_BITS-1:0]                         addr_slot_phases_m1
);

  logic [          7:0] jobs_held_q;
  logic                 last_issue_frame_q;
  logic [SLOT_BITS-1:0] last_issue_slot_q;

  // One load at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_loading));

  // An intrinsic buffer is busy exactly while one job holds it
  for (genvar i = 0; i < INTRINSIC_BUFS; i++) begin : g_intrinsic
    logic [DEC_BUFS-1:0] holders;
    for (genvar e = 0; e < DEC_BUFS; e++) begin : g_entry
      assign holders[e] = entry_holds_intrinsic[e] && (entry_intrinsic_buf[e] == INTRINSIC_BUF_BITS'(i));
    end
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holders));
    assert property (@(posedge clk) disable iff (!rst_n) intrinsic_busy[i] == (|holders));
  end

  // Two decoding frames never share a job, and each holds a decoding job
  assert property (@(posedge clk) disable iff (!rst_n)
    !(frame_active[0] && frame_active[1] && frame_entry[0] == frame_entry[1]));
  for (genvar f = 0; f < FRAMES; f++) begin : g_frame
    assert property (@(posedge clk) disable iff (!rst_n) frame_active[f] |-> entry_decoding[frame_entry[f]]);
    assert property (@(posedge clk) disable iff (!rst_n) !frame_active[f] |-> frame_outstanding[f] == '0);
  end

  // A row issues only after its frame's previous row has released
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_now && issue_slot == '0 |-> frame_outstanding[issue_frame] == '0);

  // One row issue at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(frame_issuing));

  // Slots of a row issue in order, with no other frame between them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_issue_frame_q <= 1'b0;
      last_issue_slot_q  <= '0;
    end else if (issue_now) begin
      last_issue_frame_q <= issue_frame;
      last_issue_slot_q  <= issue_slot;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_now && issue_slot != '0 |-> issue_frame == last_issue_frame_q && issue_slot == last_issue_slot_q + 1'b1);

  // Slots in flight bounded
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= (SLOT_TAG_BITS + 1)'(SLOT_TAGS));

  // Handshakes hold their payload
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !result_ready |=> result_valid && $stable(
      result
  ));
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && !load_ready |=> load_valid && $stable(
      load
  ));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out
  ));

  // A load never names a decision buffer that is still held
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !entry_free[load.dec_buf]);

  // One result per job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_held_q <= '0;
    end else begin
      jobs_held_q <= jobs_held_q + 8'(job_valid && job_ready) - 8'(result_valid && result_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) jobs_held_q == 8'($countones(~entry_free)));

  // Cover points

  logic [DC_BITS-1:0] last_start_dc_q;
  logic               started_q;

  // Last started frame's dc
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_start_dc_q <= '0;
      started_q <= 1'b0;
    end else if (start_frame) begin
      last_start_dc_q <= start_dc;
      started_q <= 1'b1;
    end
  end

  dc12_after_dc24 :
  cover property (@(posedge clk) disable iff (!rst_n)
    start_frame && started_q && last_start_dc_q == DC_BITS'(24) && start_dc == DC_BITS'(12));
  dc24_after_dc12 :
  cover property (@(posedge clk) disable iff (!rst_n)
    start_frame && started_q && last_start_dc_q == DC_BITS'(12) && start_dc == DC_BITS'(24));
  both_frames_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) &frame_active);
  four_jobs_held :
  cover property (@(posedge clk) disable iff (!rst_n) entry_free == '0);
  soft_load_seven_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
    load_valid && load_ready && load.job.read_count == READ_COUNT_BITS'(READS_MAX));
  bank_conflict_slot :
  cover property (@(posedge clk) disable iff (!rst_n) addr_slot_valid && addr_slot_phases_m1 != '0);
  four_phase_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    addr_slot_valid && addr_slot_phases_m1 == PHASE_BITS'(3));

  // Mark loaded jobs that wait for a frame area, and frames that wait for their row turn
  logic [DEC_BUFS-1:0] entry_waits_for_frame;
  logic [DEC_BUFS-1:0] entry_waits_for_turn;

  always_comb begin
    for (int e = 0; e < DEC_BUFS; e++) begin
      entry_waits_for_frame[e] = entry_holds_intrinsic[e] && !entry_loading[e] && !entry_decoding[e] && &frame_active;
      entry_waits_for_turn[e] = 1'b0;
      for (int f = 0; f < FRAMES; f++) begin
        if (frame_active[f] && frame_entry[f] == DEC_BUF_BITS'(e) && !frame_issuing[f] &&
            frame_outstanding[f] == '0) begin
          entry_waits_for_turn[e] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < DEC_BUFS; e++) begin : g_entry_cover
    abort_loaded_before_decode :
    cover property (@(posedge clk) disable iff (!rst_n)
      abort_valid && !entry_free[e] && entry_job[e] == abort_job && entry_waits_for_frame[e]);
    abort_waiting_for_turn :
    cover property (@(posedge clk) disable iff (!rst_n)
      abort_valid && !entry_free[e] && entry_job[e] == abort_job && entry_waits_for_turn[e]);
  end

  for (genvar f = 0; f < FRAMES; f++) begin : g_frame_cover
    converged_first_iteration :
    cover property (@(posedge clk) disable iff (!rst_n)
      frame_finish[f] && frame_status[f] == STATUS_OK && frame_iterations[f] == ITER_BITS'(1));
    early_stop :
    cover property (@(posedge clk) disable iff (!rst_n)
      frame_finish[f] && frame_status[f] == STATUS_OK && frame_iterations[f] > ITER_BITS'(1) &&
      frame_iterations[f] < frame_limit[f]);
    iteration_limit :
    cover property (@(posedge clk) disable iff (!rst_n)
      frame_finish[f] && frame_status[f] == STATUS_UNCORRECTABLE);
    abort_mid_hard_decode :
    cover property (@(posedge clk) disable iff (!rst_n)
      frame_finish[f] && frame_status[f] == STATUS_ABORTED && frame_reads[f] <= READ_COUNT_BITS'(1));
    abort_mid_soft_decode :
    cover property (@(posedge clk) disable iff (!rst_n)
      frame_finish[f] && frame_status[f] == STATUS_ABORTED && frame_reads[f] > READ_COUNT_BITS'(1));
  end

endmodule

bind bal_iter_ctrl bal_iter_ctrl_chk u_bal_iter_ctrl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entry_free({
      entry_q[3].state == ENTRY_FREE,
      entry_q[2].state == ENTRY_FREE,
      entry_q[1].state == ENTRY_FREE,
      entry_q[0].state == ENTRY_FREE
    }),
    .entry_loading({
      entry_q[3].state inside {ENTRY_CODE, ENTRY_CODE_WAIT, ENTRY_LOAD_CMD, ENTRY_LOAD},
      entry_q[2].state inside {ENTRY_CODE, ENTRY_CODE_WAIT, ENTRY_LOAD_CMD, ENTRY_LOAD},
      entry_q[1].state inside {ENTRY_CODE, ENTRY_CODE_WAIT, ENTRY_LOAD_CMD, ENTRY_LOAD},
      entry_q[0].state inside {ENTRY_CODE, ENTRY_CODE_WAIT, ENTRY_LOAD_CMD, ENTRY_LOAD}
    }),
    .entry_holds_intrinsic({
      entry_q[3].state inside {[ENTRY_CODE : ENTRY_DECODE]},
      entry_q[2].state inside {[ENTRY_CODE : ENTRY_DECODE]},
      entry_q[1].state inside {[ENTRY_CODE : ENTRY_DECODE]},
      entry_q[0].state inside {[ENTRY_CODE : ENTRY_DECODE]}
    }),
    .entry_decoding({
      entry_q[3].state == ENTRY_DECODE,
      entry_q[2].state == ENTRY_DECODE,
      entry_q[1].state == ENTRY_DECODE,
      entry_q[0].state == ENTRY_DECODE
    }),
    .entry_intrinsic_buf({
      entry_q[3].intrinsic_buf,
      entry_q[2].intrinsic_buf,
      entry_q[1].intrinsic_buf,
      entry_q[0].intrinsic_buf
    }),
    .entry_job({job_q[3].job, job_q[2].job, job_q[1].job, job_q[0].job}),
    .intrinsic_busy(intrinsic_busy_q),
    .frame_active({frame_q[1].state != FRAME_FREE, frame_q[0].state != FRAME_FREE}),
    .frame_entry({frame_q[1].entry, frame_q[0].entry}),
    .frame_outstanding({frame_q[1].outstanding, frame_q[0].outstanding}),
    .frame_issuing({frame_q[1].state == FRAME_ISSUE, frame_q[0].state == FRAME_ISSUE}),
    .issue_now(issue_now),
    .issue_frame(issue_frame),
    .issue_slot(issue_slot),
    .in_flight(in_flight_q),
    .job_valid(scheduler_core_job_valid),
    .abort_valid(scheduler_core_abort_valid),
    .abort_job(scheduler_core_abort_job),
    .job_ready(scheduler_core_job_ready),
    .result_valid(core_scheduler_result_valid),
    .result_ready(core_scheduler_result_ready),
    .result(core_scheduler_result),
    .load_valid(ctrl_load_valid),
    .load_ready(ctrl_load_ready),
    .load(ctrl_load),
    .out_valid(ctrl_out_valid),
    .out_ready(ctrl_out_ready),
    .out(ctrl_out),
    .start_frame(start_frame),
    .start_dc(code_q[ready_entry].dc),
    .frame_finish(frame_finish),
    .frame_status(frame_status),
    .frame_iterations(frame_iterations),
    .frame_limit(frame_limit),
    .frame_reads({job_q[frame_q[1].entry].read_count, job_q[frame_q[0].entry].read_count}),
    .addr_slot_valid(addr_slot_valid),
    .addr_slot_phases_m1(addr_slot_phases_m1)
);
