// Slot, table and ladder use

module bal_job_usage
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         job_table_usage_accept,
    input  logic    [   OPCODE_BITS-1:0] job_table_usage_accept_opcode,
    input  logic    [CODE_SLOT_BITS-1:0] job_table_usage_accept_slot,
    input  logic    [LLR_TABLE_BITS-1:0] job_table_usage_accept_table,
    input  logic    [     RUNG_BITS-1:0] job_table_usage_accept_ladder,
    input  logic                         job_table_usage_release_a,
    input  logic    [CODE_SLOT_BITS-1:0] job_table_usage_release_a_slot,
    input  logic                         job_table_usage_release_a_uses,
    input  logic    [LLR_TABLE_BITS-1:0] job_table_usage_release_a_table,
    input  logic                         job_table_usage_release_a_recover,
    input  logic    [     RUNG_BITS-1:0] job_table_usage_release_a_last,
    input  logic                         job_table_usage_release_b,
    input  logic    [CODE_SLOT_BITS-1:0] job_table_usage_release_b_slot,
    input  logic                         job_table_usage_release_b_uses,
    input  logic    [LLR_TABLE_BITS-1:0] job_table_usage_release_b_table,
    input  logic                         job_table_usage_release_b_recover,
    input  logic    [     RUNG_BITS-1:0] job_table_usage_release_b_last,
    // Each reader takes only its own fields of the shared ladder.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ladder_t                      regs_ladder,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [    CODE_SLOTS-1:0] job_table_slot_busy,
    output logic    [    LLR_TABLES-1:0] job_table_regs_llr_busy,
    output logic                         job_table_regs_recover_busy
);

  localparam int unsigned TABLE_COUNT_BITS = JOB_BITS + 1;

  logic [      CODE_SLOTS-1:0][ SLOT_COUNT_BITS-1:0] slot_count_q;
  logic [      LLR_TABLES-1:0][TABLE_COUNT_BITS-1:0] table_count_q;
  logic [           RUNGS-1:0][TABLE_COUNT_BITS-1:0] rung_count_q;
  logic [TABLE_COUNT_BITS-1:0]                       recover_count_q;

  // Count LLR table use
  // Every decode job counts on its own table. Ladder tables count for the rungs
  // that live RECOVER jobs can still reach.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_count_q   <= '0;
      rung_count_q    <= '0;
      recover_count_q <= '0;
    end else begin
      for (int t = 0; t < LLR_TABLES; t++) begin
        table_count_q[t] <= table_count_q[t]
            + TABLE_COUNT_BITS'(job_table_usage_accept && (job_table_usage_accept_opcode != OP_ENCODE) &&
                                (job_table_usage_accept_table == LLR_TABLE_BITS'(t)))
            - TABLE_COUNT_BITS'(job_table_usage_release_a && job_table_usage_release_a_uses && (job_table_usage_release_a_table == LLR_TABLE_BITS'(t)))
            - TABLE_COUNT_BITS'(job_table_usage_release_b && job_table_usage_release_b_uses && (job_table_usage_release_b_table == LLR_TABLE_BITS'(t)));
      end
      for (int k = 1; k < RUNGS; k++) begin
        rung_count_q[k] <= rung_count_q[k]
            + TABLE_COUNT_BITS'(job_table_usage_accept && (job_table_usage_accept_opcode == OP_RECOVER) &&
                                (job_table_usage_accept_ladder >= RUNG_BITS'(k)))
            - TABLE_COUNT_BITS'(job_table_usage_release_a && job_table_usage_release_a_recover && (job_table_usage_release_a_last >= RUNG_BITS'(k)))
            - TABLE_COUNT_BITS'(job_table_usage_release_b && job_table_usage_release_b_recover && (job_table_usage_release_b_last >= RUNG_BITS'(k)));
      end
      recover_count_q <= recover_count_q
          + TABLE_COUNT_BITS'(job_table_usage_accept && (job_table_usage_accept_opcode == OP_RECOVER))
          - TABLE_COUNT_BITS'(job_table_usage_release_a && job_table_usage_release_a_recover)
          - TABLE_COUNT_BITS'(job_table_usage_release_b && job_table_usage_release_b_recover);
    end
  end

  always_comb begin
    for (int t = 0; t < LLR_TABLES; t++) begin
      job_table_regs_llr_busy[t] = (table_count_q[t] != '0);
      for (int k = 1; k < RUNGS; k++) begin
        if ((rung_count_q[k] != '0) && (regs_ladder.llr_table[k] == LLR_TABLE_BITS'(t)))
          job_table_regs_llr_busy[t] = 1'b1;
      end
    end
  end

  assign job_table_regs_recover_busy = (recover_count_q != '0);

  // Count slot use until the terminal status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else begin
      for (int s = 0; s < CODE_SLOTS; s++) begin
        slot_count_q[s] <= slot_count_q[s]
                         + SLOT_COUNT_BITS'(job_table_usage_accept && job_table_usage_accept_slot == CODE_SLOT_BITS'(s))
                         - SLOT_COUNT_BITS'(job_table_usage_release_a && job_table_usage_release_a_slot == CODE_SLOT_BITS'(s))
                         - SLOT_COUNT_BITS'(job_table_usage_release_b && job_table_usage_release_b_slot == CODE_SLOT_BITS'(s));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < CODE_SLOTS; s++) job_table_slot_busy[s] = (slot_count_q[s] != '0);
  end

endmodule
