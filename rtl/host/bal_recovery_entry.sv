// Recovery waiting entry

module bal_recovery_entry
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter int unsigned NUMBER_BITS = 7
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic         [          RUNGS-1:0][READ_COUNT_BITS-1:0] ladder_reads,
    input  logic                                                    epoch_write,
    input  logic                                                    take,
    input  logic         [       JOB_BITS-1:0]                      take_job,
    input  logic                                                    start,
    input  logic         [    RR_DIE_BITS-1:0]                      start_die,
    input  logic         [  RR_BLOCK_BITS-1:0]                      start_block,
    input  logic         [   RR_PAGE_BITS-1:0]                      start_page,
    input  logic                                                    issue,
    input  logic                                                    number_write,
    input  logic         [   RR_READ_BITS-1:0]                      number_read,
    input  logic         [    NUMBER_BITS-1:0]                      number,
    input  logic         [    RR_GEN_BITS-1:0]                      response_generation,
    input  logic         [   RR_READ_BITS-1:0]                      response_read,
    input  logic                                                    response_error,
    input  logic                                                    response_take,
    input  logic                                                    zombie_clear,
    output logic                                                    response_match,
    output logic                                                    zombie_match,
    input  logic         [    RR_GEN_BITS-1:0]                      timeout_next_generation,
    input  logic         [   RR_READ_BITS-1:0]                      timeout_next_read,
    input  logic         [    NUMBER_BITS-1:0]                      timeout_next_number,
    input  logic                                                    timeout,
    output logic                                                    timeout_match,
    input  logic                                                    failing,
    input  logic                                                    ready_take,
    input  logic                                                    next,
    input  logic                                                    fail_take,
    input  logic                                                    job_end,
    input  logic                                                    release_done,
    output logic                                                    available,
    output logic                                                    issue_due,
    output logic                                                    ready,
    output logic                                                    failed,
    output logic                                                    ended,
    output logic         [       JOB_BITS-1:0]                      job,
    output logic         [    RR_GEN_BITS-1:0]                      generation,
    output logic         [READ_COUNT_BITS-1:0]                      next_read,
    output logic         [    RR_DIE_BITS-1:0]                      die,
    output logic         [  RR_BLOCK_BITS-1:0]                      block,
    output logic         [   RR_PAGE_BITS-1:0]                      page,
    output logic         [      READS_MAX-1:0]                      held,
    output logic                                                    fail_timeout,
    output entry_state_e                                            state,
    output logic         [      RUNG_BITS-1:0]                      rung,
    output logic         [      READS_MAX-1:0]                      outstanding,
    output logic         [        RR_GENS-1:0][      READS_MAX-1:0] zombie
);

  entry_state_e                                        state_q;
  logic         [       JOB_BITS-1:0]                  job_q;
  logic         [    RR_GEN_BITS-1:0]                  generation_q;
  logic         [      RUNG_BITS-1:0]                  rung_q;
  logic         [READ_COUNT_BITS-1:0]                  next_read_q;
  logic         [READ_COUNT_BITS-1:0]                  target_q;
  logic         [      READS_MAX-1:0]                  outstanding_q;
  logic         [      READS_MAX-1:0]                  held_q;
  logic                                                fail_timeout_q;
  logic         [    RR_DIE_BITS-1:0]                  die_q;
  logic         [  RR_BLOCK_BITS-1:0]                  block_q;
  logic         [   RR_PAGE_BITS-1:0]                  page_q;
  logic         [        RR_GENS-1:0][  READS_MAX-1:0] zombie_q;
  logic         [      READS_MAX-1:0][NUMBER_BITS-1:0] timeout_last_q;
  logic         [    RR_GEN_BITS-1:0]                  timeout_generation_q;
  logic         [   RR_READ_BITS-1:0]                  timeout_read_q;
  logic         [    NUMBER_BITS-1:0]                  timeout_number_q;
  logic                                                retire;
  logic         [      READS_MAX-1:0]                  retire_ids;

  // Classify the entry
  assign available = (state_q == ENTRY_FREE) && (zombie_q[generation_q+1'b1] == '0);
  assign issue_due = (state_q == ENTRY_ISSUE) && (next_read_q != target_q);
  assign ready = (state_q == ENTRY_READY);
  assign failed = (state_q == ENTRY_FAIL);
  assign ended = (state_q == ENTRY_END);

  // Match the registered response and the timeout queue head
  assign response_match = (state_q == ENTRY_ISSUE) && (generation_q == response_generation) &&
                          outstanding_q[response_read];
  assign zombie_match = zombie_q[response_generation][response_read];
  assign timeout_match = (state_q == ENTRY_ISSUE) && (generation_q == timeout_generation_q) &&
                         outstanding_q[timeout_read_q] && (timeout_last_q[timeout_read_q] == timeout_number_q);

  // Copy the timeout queue head
  // Every entry keeps its own copy, so no head field drives all 32 entries on
  // the path from the queue head to the timeout.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_generation_q <= '0;
      timeout_read_q       <= '0;
      timeout_number_q     <= '0;
    end else begin
      timeout_generation_q <= timeout_next_generation;
      timeout_read_q       <= timeout_next_read;
      timeout_number_q     <= timeout_next_number;
    end
  end

  // Remember the queue number of the last request of each read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timeout_last_q <= '0;
    else if (number_write) timeout_last_q[number_read] <= number;
  end

  // Stop waiting at an error, a timeout or the end of the job, counting a read issued in the same cycle
  // and leaving out the read answered in it
  always_comb begin
    retire     = failing || (job_end && (state_q != ENTRY_FREE) && (state_q != ENTRY_END));
    retire_ids = outstanding_q;
    if (issue) retire_ids[next_read_q] = 1'b1;
    if (response_take) retire_ids[response_read] = 1'b0;
  end

  // Step the entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ENTRY_FREE;
      generation_q   <= '0;
      rung_q         <= '0;
      next_read_q    <= '0;
      target_q       <= '0;
      outstanding_q  <= '0;
      held_q         <= '0;
      fail_timeout_q <= '0;
      zombie_q       <= '0;
    end else begin
      // Take the entry with a fresh generation
      if (take) begin
        state_q        <= ENTRY_START;
        generation_q   <= generation_q + 1'b1;
        rung_q         <= '0;
        next_read_q    <= '0;
        target_q       <= ladder_reads[0];
        held_q         <= '0;
        fail_timeout_q <= 1'b0;
      end

      if (start && state_q == ENTRY_START) state_q <= ENTRY_ISSUE;

      // Issue a read
      if (issue) begin
        next_read_q                <= next_read_q + 1'b1;
        outstanding_q[next_read_q] <= 1'b1;
      end

      // Every read arrived
      if ((state_q == ENTRY_ISSUE) && (next_read_q == target_q) && (outstanding_q == '0)) begin
        state_q <= ENTRY_READY;
      end

      // Take responses, retire ids
      if (response_take) begin
        outstanding_q[response_read] <= 1'b0;
        if (response_error) begin
          state_q        <= ENTRY_FAIL;
          fail_timeout_q <= 1'b0;
        end else begin
          held_q[response_read] <= 1'b1;
        end
      end

      if (timeout) begin
        state_q        <= ENTRY_FAIL;
        fail_timeout_q <= 1'b1;
      end

      if (ready_take) state_q <= ENTRY_DECODE;

      if (next && state_q == ENTRY_DECODE) begin
        state_q  <= ENTRY_ISSUE;
        rung_q   <= rung_q + 1'b1;
        target_q <= ladder_reads[rung_q+1'b1];
      end

      if (fail_take) state_q <= ENTRY_END;

      if (job_end && (state_q != ENTRY_FREE) && (state_q != ENTRY_END)) state_q <= ENTRY_END;

      // Reserve abandoned ids
      if (retire) begin
        zombie_q[generation_q] <= zombie_q[generation_q] | retire_ids;
        outstanding_q          <= '0;
      end

      if (zombie_clear) zombie_q[response_generation][response_read] <= 1'b0;

      if (release_done) begin
        state_q <= ENTRY_FREE;
        held_q  <= '0;
      end

      // A new epoch leaves no id that can be answered
      if (epoch_write) zombie_q <= '0;
    end
  end

  // Store the fields of a started job
  always_ff @(posedge clk) begin
    if (take) job_q <= take_job;
    if (start) begin
      die_q   <= start_die;
      block_q <= start_block;
      page_q  <= start_page;
    end
  end

  assign job          = job_q;
  assign generation   = generation_q;
  assign next_read    = next_read_q;
  assign die          = die_q;
  assign block        = block_q;
  assign page         = page_q;
  assign held         = held_q;
  assign fail_timeout = fail_timeout_q;
  assign state        = state_q;
  assign rung         = rung_q;
  assign outstanding  = outstanding_q;
  assign zombie       = zombie_q;

endmodule
