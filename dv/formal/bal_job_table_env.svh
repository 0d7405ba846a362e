// Job table inputs of the job table proofs

// Shared job table recovery ports
`define BAL_JOB_TABLE_RECOVERY_PORTS \
      .recovery_job_table_ready_valid  (recovery_job_table_ready_valid),  \
      .job_table_recovery_ready_ready  (job_table_recovery_ready_ready),  \
      .recovery_job_table_ready_job    (recovery_job_table_ready_job),    \
      .job_table_recovery_src_valid    (job_table_recovery_src_valid),    \
      .job_table_recovery_src_entry    (job_table_recovery_src_entry),    \
      .recovery_job_table_src          (recovery_job_table_src),          \
      .job_table_recovery_next_valid   (job_table_recovery_next_valid),   \
      .job_table_recovery_next_entry   (job_table_recovery_next_entry),   \
      .job_table_recovery_end          (job_table_recovery_end),          \
      .recovery_job_table_fail_valid   (recovery_job_table_fail_valid),   \
      .job_table_recovery_fail_ready   (job_table_recovery_fail_ready),   \
      .recovery_job_table_fail_entry   (recovery_job_table_fail_entry),   \
      .recovery_job_table_fail_job     (recovery_job_table_fail_job),     \
      .recovery_job_table_fail_timeout (recovery_job_table_fail_timeout), \
      .recovery_job_table_failed       (recovery_job_table_failed)

  // Reset in cycle 0 only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb assume (rst_n == started_q);

  // Hold requests until taken
  logic      desc_wait_q = 1'b0;
  desc_t     desc_q;
  logic      desc_invalid_q;
  logic      abort_wait_q = 1'b0;
  logic [TAG_BITS-1:0] abort_tag_q;

  always_ff @(posedge clk) begin
    desc_wait_q    <= rst_n && fetch_job_table_desc_valid && !job_table_fetch_desc_ready;
    desc_q         <= fetch_job_table_desc;
    desc_invalid_q <= fetch_job_table_desc_invalid;
    abort_wait_q   <= rst_n && regs_job_table_abort_valid && !job_table_regs_abort_ready;
    abort_tag_q    <= regs_job_table_abort_tag;
  end

  always_comb begin
    if (desc_wait_q) begin
      assume (fetch_job_table_desc_valid);
      assume (fetch_job_table_desc == desc_q);
      assume (fetch_job_table_desc_invalid == desc_invalid_q);
    end
    if (abort_wait_q) begin
      assume (regs_job_table_abort_valid);
      assume (regs_job_table_abort_tag == abort_tag_q);
    end
  end

  // Units answer given jobs only
  logic [UNITS-1:0][ENTRIES-1:0] held_q = '0;
  logic [UNITS-1:0]              result_wait_q = '0;
  job_result_t [UNITS-1:0]       result_q;
  logic [UNITS-1:0]              unit_result_valid;
  logic [UNITS-1:0]              unit_result_ready;
  job_result_t [UNITS-1:0]       unit_result;
  logic [UNITS-1:0]              unit_take;
  logic [UNITS-1:0][JOB_BITS-1:0] unit_take_job;

  always_comb begin
    for (int c = 0; c < CORES; c++) begin
      unit_result_valid[c] = core_scheduler_result_valid[c];
      unit_result_ready[c] = core_scheduler_result_ready[c];
      unit_result[c]       = core_scheduler_result[c];
      unit_take[c]         = scheduler_core_job_valid[c] && scheduler_core_job_ready[c];
      unit_take_job[c]     = scheduler_core_job[c].job;
    end
    unit_result_valid[CORES] = enc_scheduler_result_valid;
    unit_result_ready[CORES] = enc_scheduler_result_ready;
    unit_result[CORES]       = enc_scheduler_result;
    unit_take[CORES]         = scheduler_enc_job_valid && scheduler_enc_job_ready;
    unit_take_job[CORES]     = scheduler_enc_job.job;
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      result_wait_q[u] <= rst_n && unit_result_valid[u] && !unit_result_ready[u];
      result_q[u]      <= unit_result[u];
      for (int j = 0; j < ENTRIES; j++) begin
        if (!rst_n) held_q[u][j] <= 1'b0;
        else if (unit_take[u] && unit_take_job[u] == JOB_BITS'(j)) held_q[u][j] <= 1'b1;
        else if (unit_result_valid[u] && unit_result_ready[u] && unit_result[u].job == JOB_BITS'(j))
          held_q[u][j] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      if (unit_result_valid[u]) begin
        assume (unit_result[u].job < JOB_BITS'(ENTRIES));
        assume (held_q[u][unit_result[u].job[$clog2(ENTRIES)-1:0]]);
      end
      if (result_wait_q[u]) begin
        assume (unit_result_valid[u]);
        assume (unit_result[u] == result_q[u]);
      end
    end
  end
