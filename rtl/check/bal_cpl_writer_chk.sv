// Completion writer checker

module bal_cpl_writer_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              job_table_cpl_valid,
    input logic                              cpl_job_table_ready,
    input cpl_record_t                       job_table_cpl_record,
    input logic        [  AXI_ADDR_BITS-1:0] regs_cpl_base,
    input logic        [ RING_SIZE_BITS-1:0] regs_cpl_size,
    input logic        [RING_INDEX_BITS-1:0] regs_cpl_head,
    input logic                              regs_cpl_reset,
    input logic        [RING_INDEX_BITS-1:0] cpl_regs_tail,
    input logic                              cpl_regs_holding,
    input logic                              cpl_regs_commit_valid,
    input cpl_record_t                       cpl_regs_commit_record,
    input logic                              cpl_dma_wr_req_valid,
    input logic                              cpl_dma_wr_req_ready,
    input dma_req_t                          cpl_dma_wr_req,
    input logic                              cpl_dma_wr_valid,
    input logic                              cpl_dma_wr_ready,
    input logic        [  AXI_DATA_BITS-1:0] cpl_dma_wr_data,
    input logic                              cpl_dma_wr_last,
    input logic                              dma_cpl_wr_done,
    input logic                              dma_cpl_wr_error
);

  localparam int unsigned PTR_BITS = $clog2(CPL_BATCH);
  localparam int unsigned COUNT_BITS = PTR_BITS + 1;

  cpl_record_t [CPL_BATCH-1:0] shadow_q;
  logic [PTR_BITS-1:0] shadow_first_q;
  logic [COUNT_BITS-1:0] shadow_count_q;
  logic [COUNT_BITS-1:0] batch_q;
  logic [COUNT_BITS-1:0] beat_q;
  logic [COUNT_BITS-1:0] owed_q;
  logic writing_q;
  logic phase_q;
  logic take;
  logic request_fire;
  logic beat_fire;
  logic ring_reset;
  logic [RING_INDEX_BITS-1:0] mask;
  logic [COUNT_BITS-1:0] request_records;
  logic [COUNT_BITS:0] low_record;
  logic [COUNT_BITS:0] high_record;
  logic [AXI_DATA_BITS-1:0] beat_expected;

  assign take = job_table_cpl_valid && cpl_job_table_ready;
  assign request_fire = cpl_dma_wr_req_valid && cpl_dma_wr_req_ready;
  assign beat_fire = cpl_dma_wr_valid && cpl_dma_wr_ready;
  assign mask = ring_mask(regs_cpl_size);
  assign request_records = COUNT_BITS'(cpl_dma_wr_req.bytes >> CPL_BYTE_BITS);

  // Name a ring reset that applies
  assign ring_reset = regs_cpl_reset && !cpl_regs_holding && (regs_cpl_head == cpl_regs_tail);

  // Keep the records taken and not yet committed, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_first_q <= '0;
      shadow_count_q <= '0;
    end else begin
      if (take)
        shadow_q[PTR_BITS'(shadow_first_q+PTR_BITS'(shadow_count_q))] <= job_table_cpl_record;
      if (cpl_regs_commit_valid) shadow_first_q <= shadow_first_q + 1'b1;
      shadow_count_q <= shadow_count_q + COUNT_BITS'(take) - COUNT_BITS'(cpl_regs_commit_valid);
    end
  end

  // Follow each burst from its request to its last commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_q   <= '0;
      beat_q    <= '0;
      owed_q    <= '0;
      writing_q <= 1'b0;
    end else begin
      if (request_fire) begin
        batch_q   <= request_records;
        beat_q    <= '0;
        writing_q <= 1'b1;
      end
      if (beat_fire) beat_q <= beat_q + 1'b1;
      if (dma_cpl_wr_done && writing_q) begin
        writing_q <= 1'b0;
        if (!dma_cpl_wr_error) owed_q <= batch_q;
      end
      if (cpl_regs_commit_valid) owed_q <= owed_q - 1'b1;
    end
  end

  // Expect phase 1 on the first pass and a flip at each wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b1;
    end else if (ring_reset) begin
      phase_q <= 1'b1;
    end else if (cpl_regs_commit_valid && (((cpl_regs_tail + 1'b1) & mask) == '0)) begin
      phase_q <= !phase_q;
    end
  end

  // Expect the next two records of the burst on each beat
  always_comb begin
    low_record = {beat_q, 1'b0};
    high_record = {beat_q, 1'b1};
    beat_expected = '0;
    beat_expected[CPL_RECORD_BITS-1:0] =
        cpl_image(shadow_q[PTR_BITS'(shadow_first_q+PTR_BITS'(low_record))], phase_q);
    if (high_record < (COUNT_BITS + 1)'(batch_q)) begin
      beat_expected[2*CPL_RECORD_BITS-1:CPL_RECORD_BITS] =
          cpl_image(shadow_q[PTR_BITS'(shadow_first_q+PTR_BITS'(high_record))], phase_q);
    end
  end

  // No record taken while CQ_SIZE is 0 or in a CQ_SIZE write's effect cycle
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (regs_cpl_size != '0) && !regs_cpl_reset);

  // No record held while CQ_SIZE is 0
  assert property (@(posedge clk) disable iff (!rst_n) cpl_regs_holding |-> regs_cpl_size != '0);

  // Held records are exactly those taken and not committed
  assert property (@(posedge clk) disable iff (!rst_n) cpl_regs_holding == (shadow_count_q != '0));
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q <= COUNT_BITS'(CPL_BATCH));

  // CQ_HEAD and CQ_TAIL cleared at one edge
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_reset |=> (cpl_regs_tail == '0) && (regs_cpl_head == '0));

  // CQ_TAIL moves only past a committed record or on a ring reset
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_regs_commit_valid |=> cpl_regs_tail == (($past(
      cpl_regs_tail
  ) + 1'b1) & $past(
      mask
  )));
  assert property (@(posedge clk) disable iff (!rst_n)
    !cpl_regs_commit_valid && !ring_reset |=> $stable(
      cpl_regs_tail
  ));
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_regs_tail & ~mask) == '0);

  // One burst at a time, from CQ_TAIL and within the ring's end
  assert property (@(posedge clk) disable iff (!rst_n) cpl_dma_wr_req_valid |-> owed_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    request_fire |-> (cpl_dma_wr_req.addr == regs_cpl_base + AXI_ADDR_BITS'({cpl_regs_tail, CPL_BYTE_BITS'(0)})) &&
                     (cpl_dma_wr_req.bytes[CPL_BYTE_BITS-1:0] == '0) && (request_records != '0) &&
                     (request_records <= shadow_count_q) &&
                     ({1'b0, cpl_regs_tail} + (RING_INDEX_BITS + 1)'(request_records) <= {1'b0, mask} + 1'b1));

  // Each beat carries the burst's next records, and the last beat is marked
  assert property (@(posedge clk) disable iff (!rst_n) cpl_dma_wr_valid |-> writing_q);
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> cpl_dma_wr_data == beat_expected);
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire |-> cpl_dma_wr_last == (low_record + (COUNT_BITS + 1)'(2) >= (COUNT_BITS + 1)'(batch_q)));

  // A record is committed once, in order, after its burst's OKAY
  // A response pulse with no burst in flight is not checked here, because the
  // host testbench forces an error pulse ahead of the DMA model's own, which
  // then comes with no burst in flight.
  assert property (@(posedge clk) disable iff (!rst_n) cpl_regs_commit_valid |-> owed_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_regs_commit_valid |-> cpl_regs_commit_record == shadow_q[shadow_first_q]);

endmodule

bind bal_cpl_writer bal_cpl_writer_chk u_bal_cpl_writer_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .job_table_cpl_valid   (job_table_cpl_valid),
    .cpl_job_table_ready   (cpl_job_table_ready),
    .job_table_cpl_record  (job_table_cpl_record),
    .regs_cpl_base         (regs_cpl_base),
    .regs_cpl_size         (regs_cpl_size),
    .regs_cpl_head         (regs_cpl_head),
    .regs_cpl_reset        (regs_cpl_reset),
    .cpl_regs_tail         (cpl_regs_tail),
    .cpl_regs_holding      (cpl_regs_holding),
    .cpl_regs_commit_valid (cpl_regs_commit_valid),
    .cpl_regs_commit_record(cpl_regs_commit_record),
    .cpl_dma_wr_req_valid  (cpl_dma_wr_req_valid),
    .cpl_dma_wr_req_ready  (cpl_dma_wr_req_ready),
    .cpl_dma_wr_req        (cpl_dma_wr_req),
    .cpl_dma_wr_valid      (cpl_dma_wr_valid),
    .cpl_dma_wr_ready      (cpl_dma_wr_ready),
    .cpl_dma_wr_data       (cpl_dma_wr_data),
    .cpl_dma_wr_last       (cpl_dma_wr_last),
    .dma_cpl_wr_done       (dma_cpl_wr_done),
    .dma_cpl_wr_error      (dma_cpl_wr_error)
);
