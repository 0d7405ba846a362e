// Job table invariant checker

module bal_job_invariant_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_check_pkg::*;
#(
    parameter int unsigned CORES = 2,
    parameter int unsigned UNITS = 3,
    parameter int unsigned UNIT_BITS = 2
) (
    input logic clk,
    input logic rst_n,
    input job_state_e [JOBS-1:0] job_state,
    input logic [JOBS-1:0][UNIT_BITS-1:0] job_unit,
    input logic [JOBS-1:0] in_queue_q,
    input logic [JOBS-1:0] record_due_q,
    input logic [JOB_BITS-1:0] free_entry,
    input logic [JOB_BITS-1:0] emit_job_q,
    input logic launch,
    input logic [JOB_BITS-1:0] launch_job,
    input logic [CORES-1:0] scheduler_core_job_valid,
    input logic [CORES-1:0] scheduler_core_job_ready,
    input core_job_t [CORES-1:0] scheduler_core_job,
    input logic [CORES-1:0] core_scheduler_result_valid,
    input job_result_t [CORES-1:0] core_scheduler_result,
    input logic scheduler_enc_job_valid,
    input logic scheduler_enc_job_ready,
    // The models read only the job number of an encoder job
    /* verilator lint_off UNUSEDSIGNAL */
    input enc_job_t scheduler_enc_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic enc_scheduler_result_valid,
    input logic [JOB_BITS-1:0] enc_result_job,
    input logic recovery_head_valid,
    input logic [JOB_BITS-1:0] recovery_head,
    input logic [CORES-1:0] core_scheduler_result_ready,
    input logic enc_scheduler_result_ready,
    input logic [JOBS-1:0] entry_valid_q,
    input logic [JOBS-1:0][RR_ENTRY_BITS-1:0] entry_q,
    input logic [UNITS-1:0] launch_units,
    input logic dec_push,
    input logic [JOB_BITS-1:0] dec_push_job,
    input logic enc_push,
    input logic recovery_push,
    input logic dec_pop,
    input logic enc_pop,
    input logic recovery_pop,
    input logic dec_head_valid,
    input logic [JOB_BITS-1:0] dec_head,
    input logic enc_head_valid,
    input logic [JOB_BITS-1:0] enc_head,
    input logic abort_scan,
    input logic [JOBS-1:0] match_q,
    input logic emit_valid_q,
    input logic [JOBS-1:0] recover_q,
    input logic [JOBS-1:0] encode_q,
    input logic [JOBS-1:0][RUNG_BITS-1:0] ladder_q,
    input sequencer_e [JOBS-1:0] sequencer_q,
    input logic [JOBS-1:0][RR_ENTRY_BITS-1:0] sequencer_entry_q,
    input logic [JOBS-1:0] sequencer_held,
    input logic [JOBS-1:0][RUNG_BITS-1:0] rung_q,
    input logic [JOBS-1:0] abort_seen_q,
    input logic [JOBS-1:0] abort_reached_q,
    input logic [JOBS-1:0] abort_reaches
);

  // Invariants that close the job table proof by k-induction, checked here
  // against independent models of the three job queues, the dispatch stage
  // and the units' holds
  localparam logic [UNIT_BITS-1:0] RECOVERY = UNIT_BITS'(CORES + 1);

  logic [      JOBS-1:0]                in_dec_q;
  logic [      JOBS-1:0]                in_enc_q;
  logic [      JOBS-1:0]                in_recovery_q;
  logic                                 stage_valid_q;
  logic [  JOB_BITS-1:0]                stage_job_q;
  logic [ UNIT_BITS-1:0]                stage_unit_q;
  logic [      JOBS-1:0]                held_valid_q;
  logic [      JOBS-1:0][UNIT_BITS-1:0] held_unit_q;
  logic                                 offer_fire;
  logic [     UNITS-1:0]                unit_take;
  logic [     UNITS-1:0][ JOB_BITS-1:0] unit_take_job;
  logic [     UNITS-1:0]                unit_result;
  logic [     UNITS-1:0][ JOB_BITS-1:0] unit_result_job;
  logic [RR_ENTRIES-1:0][          1:0] entry_holders;

  // Name the unit handshakes
  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      unit_take[c]       = scheduler_core_job_valid[c] && scheduler_core_job_ready[c];
      unit_take_job[c]   = scheduler_core_job[c].job;
      unit_result[c]     = core_scheduler_result_valid[c] && core_scheduler_result_ready[c];
      unit_result_job[c] = core_scheduler_result[c].job;
    end
    unit_take[CORES]       = scheduler_enc_job_valid && scheduler_enc_job_ready;
    unit_take_job[CORES]   = scheduler_enc_job.job;
    unit_result[CORES]     = enc_scheduler_result_valid && enc_scheduler_result_ready;
    unit_result_job[CORES] = enc_result_job;
    offer_fire             = unit_take != '0;
  end

  // Follow the job queues, each head the oldest job pushed
  bal_job_queue_model u_dec_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (dec_push),
      .push_job  (dec_push_job),
      .pop       (dec_pop),
      .head_valid(dec_head_valid),
      .head      (dec_head),
      .member    (in_dec_q)
  );

  bal_job_queue_model u_enc_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (enc_push),
      .push_job  (free_entry),
      .pop       (enc_pop),
      .head_valid(enc_head_valid),
      .head      (enc_head),
      .member    (in_enc_q)
  );

  bal_job_queue_model u_recovery_model (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (recovery_push),
      .push_job  (free_entry),
      .pop       (recovery_pop),
      .head_valid(recovery_head_valid),
      .head      (recovery_head),
      .member    (in_recovery_q)
  );

  // Follow dispatch stage and units
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_job_q   <= '0;
      stage_unit_q  <= '0;
      held_valid_q  <= '0;
      held_unit_q   <= '0;
    end else begin
      if (offer_fire) stage_valid_q <= 1'b0;
      if (launch) begin
        stage_valid_q <= 1'b1;
        stage_job_q   <= launch_job;
        for (int u = 0; u < UNITS; u++) begin
          if (launch_units[u]) stage_unit_q <= UNIT_BITS'(u);
        end
      end

      for (int u = 0; u < UNITS; u++) begin
        if (unit_result[u]) held_valid_q[unit_result_job[u]] <= 1'b0;
      end
      for (int u = 0; u < UNITS; u++) begin
        if (unit_take[u]) begin
          held_valid_q[unit_take_job[u]] <= 1'b1;
          held_unit_q[unit_take_job[u]]  <= UNIT_BITS'(u);
        end
      end
    end
  end

  // Count holders per waiting entry
  always_comb begin
    entry_holders = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (sequencer_held[j]) entry_holders[sequencer_entry_q[j]] += 2'd1;
    end
  end

  // Each queued entry sits in exactly one queue of its kind
  for (genvar j = 0; j < JOBS; j++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n)
      2'(in_dec_q[j]) + 2'(in_enc_q[j]) + 2'(in_recovery_q[j]) == 2'(in_queue_q[j]));
    assert property (@(posedge clk) disable iff (!rst_n) in_enc_q[j] |-> encode_q[j] && !recover_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n) in_recovery_q[j] |-> recover_q[j] && !entry_valid_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      in_dec_q[j] |-> !encode_q[j] && (recover_q[j] == entry_valid_q[j] || job_state[j] == JOB_ABORTED));
    assert property (@(posedge clk) disable iff (!rst_n)
      in_dec_q[j] && recover_q[j] && job_state[j] == JOB_QUEUED |-> sequencer_q[j] == SEQUENCER_DECODE);

    // Entry fields
    assert property (@(posedge clk) disable iff (!rst_n) job_state[j] inside {JOB_FREE, JOB_ABORTED} |-> !entry_valid_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n) job_state[j] == JOB_ABORTED |-> record_due_q[j] || in_queue_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] != JOB_FREE && !recover_q[j] |-> rung_q[j] == '0 && !entry_valid_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] != JOB_FREE && recover_q[j] |-> rung_q[j] <= ladder_q[j] && !encode_q[j]);

    // A job on a unit is in the dispatch stage or held by that unit, never both
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] == JOB_RUNNING && job_unit[j] != RECOVERY |->
        (stage_valid_q && stage_job_q == JOB_BITS'(j) && stage_unit_q == job_unit[j]) !=
        (held_valid_q[j] && held_unit_q[j] == job_unit[j]));
    assert property (@(posedge clk) disable iff (!rst_n)
      held_valid_q[j] |-> job_state[j] == JOB_RUNNING && job_unit[j] == held_unit_q[j] &&
                          (held_unit_q[j] == UNIT_BITS'(CORES)) == encode_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      held_valid_q[j] && recover_q[j] |-> sequencer_q[j] == SEQUENCER_DECODE);

    // The sequencer's view agrees with the entry
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_q[j] inside {SEQUENCER_READS, SEQUENCER_FAILED} |-> job_state[j] == JOB_RUNNING && job_unit[j] == RECOVERY);
    assert property (@(posedge clk) disable iff (!rst_n)
      job_state[j] == JOB_RUNNING && job_unit[j] == RECOVERY |-> sequencer_q[j] inside {SEQUENCER_READS, SEQUENCER_FAILED});
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_q[j] == SEQUENCER_DECODE |-> (job_state[j] == JOB_QUEUED && in_dec_q[j]) || (job_state[j] == JOB_RUNNING && job_unit[j] < UNIT_BITS'(CORES)));
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_held[j] == (entry_valid_q[j] && job_state[j] != JOB_FREE));
    assert property (@(posedge clk) disable iff (!rst_n)
      sequencer_held[j] |-> recover_q[j] && entry_q[j] == sequencer_entry_q[j] && job_state[j] inside {JOB_QUEUED, JOB_RUNNING});

    // The abort mark covers every job on a unit that the abort has reached
    assert property (@(posedge clk) disable iff (!rst_n) abort_reaches[j] |-> abort_seen_q[j]);
    assert property (@(posedge clk) disable iff (!rst_n)
      abort_reached_q[j] |-> job_state[j] == JOB_FREE || (job_state[j] == JOB_RUNNING && job_unit[j] != RECOVERY && abort_seen_q[j]));
    assert property (@(posedge clk) disable iff (!rst_n) abort_seen_q[j] |-> job_state[j] == JOB_RUNNING && job_unit[j] != RECOVERY);
  end

  // The dispatch stage holds a running job for the unit it was launched to
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q |-> job_state[stage_job_q] == JOB_RUNNING && job_unit[stage_job_q] == stage_unit_q &&
                      (stage_unit_q == UNIT_BITS'(CORES)) == encode_q[stage_job_q] &&
                      (!recover_q[stage_job_q] || sequencer_q[stage_job_q] == SEQUENCER_DECODE));
  assert property (@(posedge clk) disable iff (!rst_n) offer_fire |-> stage_valid_q);

  // Units answer held jobs only
  for (genvar u = 0; u < UNITS; u++) begin : g_hold
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_result[u] |-> held_valid_q[unit_result_job[u]] && held_unit_q[unit_result_job[u]] == UNIT_BITS'(u));
  end

  // One holder per waiting entry
  for (genvar e = 0; e < RR_ENTRIES; e++) begin : g_holders
    assert property (@(posedge clk) disable iff (!rst_n) entry_holders[e] <= 2'd1);
  end

  // The abort scan works from its own snapshot, and emission from an owed record
  assert property (@(posedge clk) disable iff (!rst_n) !abort_scan |-> match_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) emit_valid_q |-> record_due_q[emit_job_q]);

endmodule
