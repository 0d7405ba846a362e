// Job table record checker

module bal_job_record_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_check_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic result_fire,
    input logic [JOB_BITS-1:0] result_job,
    input logic emit_fire,
    input logic [JOB_BITS-1:0] emit_job_q,
    input cpl_record_t record,
    input logic regs_job_table_hold,
    input logic job_table_cpl_valid,
    input logic [TAG_BITS-1:0] job_table_cpl_tag,
    input logic [RING_BITS-1:0] job_table_cpl_ring,
    input logic job_table_cpl_invalid,
    input cpl_record_t job_table_cpl_record,
    input logic record_written,
    input logic [JOBS-1:0] invalid_q,
    input logic [JOBS-1:0][TAG_BITS-1:0] tag_q,
    input logic [JOBS-1:0][RING_BITS-1:0] ring_q,
    input logic record_channel_busy,
    input logic record_fire,
    output logic record_room
);

  localparam int unsigned RECORD_SLACK = 16;

  // Records owed to firmware, from the terminal status to the completion writer
  logic [    JOBS-1:0]                 pending_q;
  logic [    JOBS-1:0][  TAG_BITS-1:0] pending_tag_q;
  logic [    JOBS-1:0][ RING_BITS-1:0] pending_ring_q;
  logic [    JOBS-1:0]                 pending_invalid_q;
  logic [    JOBS-1:0][BOUND_BITS-1:0] pending_wait_q;
  logic [    JOBS-1:0]                 pending_match;
  logic [    JOBS-1:0]                 pending_match_exact;
  logic [    JOBS-1:0]                 pending_retire;
  logic [    JOBS-1:0]                 pending_free;
  logic [    JOBS-1:0]                 pending_insert;
  logic                                release_fire;
  logic [JOB_BITS-1:0]                 release_job;
  logic                                release_match;
  logic                                release_bypass;

  assign release_fire = result_fire || emit_fire;
  assign release_job = result_fire ? result_job : emit_job_q;
  assign release_match = release_fire && tag_q[release_job] == job_table_cpl_tag && ring_q[release_job] == job_table_cpl_ring &&
                         (!invalid_q[release_job] || job_table_cpl_invalid);

  // Match the record handed on against the owed records, an exact match first
  always_comb begin
    for (int p = 0; p < JOBS; p++) begin
      pending_match[p] = pending_q[p] && pending_tag_q[p] == job_table_cpl_tag && pending_ring_q[p] == job_table_cpl_ring &&
                         (!pending_invalid_q[p] || job_table_cpl_invalid);
      pending_match_exact[p] = pending_match[p] && (pending_invalid_q[p] == job_table_cpl_invalid);
    end
    pending_retire = '0;
    if (record_fire) begin
      if (pending_match_exact != '0)
        pending_retire = pending_match_exact & (~pending_match_exact + 1'b1);
      else pending_retire = pending_match & (~pending_match + 1'b1);
    end
    release_bypass = record_fire && pending_match == '0 && release_match;
    pending_free   = ~pending_q;
    pending_insert = '0;
    if (release_fire && !release_bypass) pending_insert = pending_free & (~pending_free + 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      pending_wait_q <= '0;
    end else begin
      for (int p = 0; p < JOBS; p++) begin
        if (pending_q[p] && !record_channel_busy && !regs_job_table_hold && pending_wait_q[p] != '1) begin
          pending_wait_q[p] <= pending_wait_q[p] + 1'b1;
        end
        if (pending_retire[p]) pending_q[p] <= 1'b0;
        if (pending_insert[p]) begin
          pending_q[p]         <= 1'b1;
          pending_tag_q[p]     <= tag_q[release_job];
          pending_ring_q[p]    <= ring_q[release_job];
          pending_invalid_q[p] <= invalid_q[release_job];
          pending_wait_q[p]    <= '0;
        end
      end
    end
  end

  // A record reaches the completion writer within a few idle cycles of the record channel
  for (genvar p = 0; p < JOBS; p++) begin : g_record
    assert property (@(posedge clk) disable iff (!rst_n)
      pending_q[p] |-> pending_wait_q[p] <= BOUND_BITS'(RECORD_SLACK));
  end

  // One job per record
  assert property (@(posedge clk) disable iff (!rst_n)
    record_fire && !job_table_cpl_invalid |-> pending_match != '0 || release_match);
  assert property (@(posedge clk) disable iff (!rst_n) !(release_fire && pending_q == '1));

  // Records leave unchanged and ordered
  localparam int unsigned RECORD_PTR_BITS = $clog2(CPL_QUEUE_DEPTH);
  localparam int unsigned RECORD_COUNT_BITS = $clog2(CPL_QUEUE_DEPTH + 1);

  cpl_record_t [  CPL_QUEUE_DEPTH-1:0] shadow_record_q;
  logic        [  RECORD_PTR_BITS-1:0] shadow_head_q;
  logic        [  RECORD_PTR_BITS-1:0] shadow_tail_q;
  logic        [RECORD_COUNT_BITS-1:0] shadow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head_q  <= '0;
      shadow_tail_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (record_written) begin
        shadow_record_q[shadow_tail_q] <= record;
        shadow_tail_q                  <= shadow_tail_q + 1'b1;
      end
      if (record_fire) shadow_head_q <= shadow_head_q + 1'b1;
      shadow_count_q <= shadow_count_q + RECORD_COUNT_BITS'(record_written) - RECORD_COUNT_BITS'(record_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) job_table_cpl_valid == (shadow_count_q != '0));
  assert property (@(posedge clk) disable iff (!rst_n) record_fire |-> job_table_cpl_record == shadow_record_q[shadow_head_q]);

  // Report room in the record queue
  assign record_room = shadow_count_q != RECORD_COUNT_BITS'(CPL_QUEUE_DEPTH);

endmodule
