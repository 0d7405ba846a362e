// Recovery ladder table

module bal_ladder_table
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_ladder_stage_rung_valid,
    input logic regs_ladder_stage_threshold_valid,
    input logic [RUNG_BITS-1:0] regs_ladder_index,
    input logic [AXIL_DATA_BITS-1:0] regs_ladder_data,
    input logic regs_ladder_commit_valid,
    input logic job_table_ladder_busy,
    output logic ladder_regs_commit_refused,
    output logic [RUNGS-1:0][RUNG_READS_BITS-1:0] ladder_regs_stage_reads,
    output logic [RUNGS-1:0][LLR_TABLE_BITS-1:0] ladder_regs_stage_table,
    output logic [READS_MAX-1:0][RR_THRESH_BITS-1:0] ladder_regs_stage_threshold,
    output logic [RUNGS-1:0][RUNG_READS_BITS-1:0] ladder_regs_active_reads,
    output ladder_error_e ladder_regs_error,
    output logic [RUNG_BITS-1:0] ladder_regs_error_rung,
    output ladder_t ladder
);

  logic          [    RUNGS-1:0][RUNG_READS_BITS-1:0] stage_reads_q;
  logic          [    RUNGS-1:0][ LLR_TABLE_BITS-1:0] stage_table_q;
  logic          [READS_MAX-1:0][ RR_THRESH_BITS-1:0] stage_threshold_q;
  logic          [    RUNGS-1:0][RUNG_READS_BITS-1:0] active_reads_q;
  logic          [    RUNGS-1:0][ LLR_TABLE_BITS-1:0] active_table_q;
  logic          [READS_MAX-1:0][ RR_THRESH_BITS-1:0] active_threshold_q;
  logic          [RUNG_BITS-1:0]                      length_q;
  ladder_error_e                                      error_q;
  logic          [RUNG_BITS-1:0]                      error_rung_q;

  ladder_error_e                                      check_error;
  logic          [RUNG_BITS-1:0]                      check_rung;
  logic          [RUNG_BITS-1:0]                      check_length;
  logic                                               commit_apply;

  // Check the staged rungs in order, the first fault wins
  always_comb begin
    logic ended;
    check_error  = LADDER_OK;
    check_rung   = '0;
    check_length = RUNG_BITS'(RUNGS);
    ended        = 1'b0;
    if (job_table_ladder_busy) begin
      check_error = LADDER_BUSY;
    end else if (stage_reads_q[0] != RUNG_READS_BITS'(1)) begin
      check_error = LADDER_FIRST;
    end else begin
      for (int k = 1; k < RUNGS; k++) begin
        if (check_error == LADDER_OK) begin
          if (stage_reads_q[k] == '0) begin
            if (!ended) check_length = RUNG_BITS'(k);
            ended = 1'b1;
          end else if (stage_reads_q[k] > RUNG_READS_BITS'(READS_MAX)) begin
            check_error = LADDER_RANGE;
            check_rung  = RUNG_BITS'(k);
          end else if (ended || (stage_reads_q[k] <= stage_reads_q[k-1])) begin
            check_error = LADDER_ORDER;
            check_rung  = RUNG_BITS'(k);
          end
        end
      end
    end
  end

  assign ladder_regs_commit_refused = (check_error != LADDER_OK);
  assign commit_apply               = regs_ladder_commit_valid && (check_error == LADDER_OK);

  // Stage rungs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_reads_q <= '0;
      stage_table_q <= '0;
      stage_threshold_q <= '0;
    end else begin
      if (regs_ladder_stage_rung_valid) begin
        stage_reads_q[regs_ladder_index] <= regs_ladder_data[RUNG_READS_BITS-1:0];
        stage_table_q[regs_ladder_index] <= regs_ladder_data[8+:LLR_TABLE_BITS];
      end
      if (regs_ladder_stage_threshold_valid) begin
        for (int i = 0; i < 4; i++) begin
          if (4 * int'(regs_ladder_index[0]) + i < READS_MAX) begin
            stage_threshold_q[4*regs_ladder_index[0]+i] <= regs_ladder_data[8*i+:RR_THRESH_BITS];
          end
        end
      end
    end
  end

  // Commit the ladder and report the verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_reads_q     <= '0;
      active_table_q     <= '0;
      active_threshold_q <= '0;
      length_q           <= '0;
      error_q            <= LADDER_OK;
      error_rung_q       <= '0;
    end else if (regs_ladder_commit_valid) begin
      error_q      <= check_error;
      error_rung_q <= check_rung;
      if (commit_apply) begin
        active_reads_q     <= stage_reads_q;
        active_table_q     <= stage_table_q;
        active_threshold_q <= stage_threshold_q;
        length_q           <= check_length;
      end
    end
  end

  // Present the ladder
  always_comb begin
    ladder.length = length_q;
    ladder.thresh = active_threshold_q;
    for (int k = 0; k < RUNGS; k++) begin
      ladder.reads[k]     = active_reads_q[k][READ_COUNT_BITS-1:0];
      ladder.llr_table[k] = active_table_q[k];
    end
  end

  assign ladder_regs_stage_reads     = stage_reads_q;
  assign ladder_regs_stage_table     = stage_table_q;
  assign ladder_regs_stage_threshold = stage_threshold_q;
  assign ladder_regs_active_reads    = active_reads_q;
  assign ladder_regs_error           = error_q;
  assign ladder_regs_error_rung      = error_rung_q;

endmodule
