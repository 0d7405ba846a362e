// Completion record writer

module bal_cpl_writer
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              job_table_cpl_valid,
    output logic                              cpl_job_table_ready,
    input  cpl_record_t                       job_table_cpl_record,
    input  logic        [  AXI_ADDR_BITS-1:0] regs_cpl_base,
    input  logic        [ RING_SIZE_BITS-1:0] regs_cpl_size,
    input  logic        [RING_INDEX_BITS-1:0] regs_cpl_head,
    input  logic                              regs_cpl_reset,
    input  logic                              regs_cpl_retry,
    output logic        [RING_INDEX_BITS-1:0] cpl_regs_tail,
    output logic                              cpl_regs_stalled,
    output logic                              cpl_regs_holding,
    output logic                              cpl_regs_error,
    output logic                              cpl_regs_commit_valid,
    output cpl_record_t                       cpl_regs_commit_record,
    output logic                              cpl_dma_wr_req_valid,
    input  logic                              cpl_dma_wr_req_ready,
    output dma_req_t                          cpl_dma_wr_req,
    output logic                              cpl_dma_wr_valid,
    input  logic                              cpl_dma_wr_ready,
    output logic        [  AXI_DATA_BITS-1:0] cpl_dma_wr_data,
    output logic                              cpl_dma_wr_last,
    input  logic                              dma_cpl_wr_done,
    input  logic                              dma_cpl_wr_error
);

  localparam int unsigned PTR_BITS = $clog2(CPL_BATCH);
  localparam int unsigned COUNT_BITS = PTR_BITS + 1;
  localparam logic [COUNT_BITS-1:0] BATCH_MAX = COUNT_BITS'(CPL_BATCH);

  typedef enum logic [2:0] {
    WRITE_IDLE,
    WRITE_SIZE,
    WRITE_REQ,
    WRITE_DATA,
    WRITE_WAIT,
    WRITE_COMMIT,
    WRITE_STALL
  } write_state_e;

  // Clip to one batch
  function automatic logic [COUNT_BITS-1:0] clip(logic [RING_INDEX_BITS:0] value);
    return (value >= (RING_INDEX_BITS + 1)'(CPL_BATCH)) ? BATCH_MAX : COUNT_BITS'(value);
  endfunction

  // Smaller of two counts
  function automatic logic [COUNT_BITS-1:0] min2(logic [COUNT_BITS-1:0] a,
                                                 logic [COUNT_BITS-1:0] b);
    return (a < b) ? a : b;
  endfunction

  write_state_e                       state_q;
  cpl_record_t  [      CPL_BATCH-1:0] buf_q;
  logic         [       PTR_BITS-1:0] first_q;
  logic         [     COUNT_BITS-1:0] count_q;
  logic         [     COUNT_BITS-1:0] batch_q;
  logic         [     COUNT_BITS-1:0] left_q;
  logic         [       PTR_BITS-1:0] beat_q;
  logic         [RING_INDEX_BITS-1:0] tail_q;
  logic                               phase_q;
  logic         [RING_INDEX_BITS-1:0] space;
  logic         [     COUNT_BITS-1:0] batch_size;
  logic         [RING_INDEX_BITS-1:0] mask;
  logic         [  AXI_ADDR_BITS-1:0] addr_q;
  logic                               take;
  logic                               commit;
  logic                               holding;
  logic                               ring_reset;
  logic         [RING_INDEX_BITS-1:0] tail_next;
  logic         [       PTR_BITS-1:0] low_index;
  logic         [       PTR_BITS-1:0] high_index;
  logic                               high_used;
  logic                               beat_fire;

  assign mask                = ring_mask(regs_cpl_size);

  // Take records with room and a ring to write
  // Records wait in the job table while CQ_SIZE is 0 and in the effect cycle of
  // a CQ_SIZE write, so no record is held that a new size of 0 would strand.
  assign cpl_job_table_ready = (count_q != BATCH_MAX) && (regs_cpl_size != '0) && !regs_cpl_reset;
  assign take                = job_table_cpl_valid && cpl_job_table_ready;
  assign commit              = (state_q == WRITE_COMMIT);

  always_ff @(posedge clk) begin
    if (take) buf_q[PTR_BITS'(first_q+PTR_BITS'(count_q))] <= job_table_cpl_record;
  end

  // Size the batch by the free entries and the distance to the ring end
  assign space      = (regs_cpl_head - tail_q - 1'b1) & mask;
  assign batch_size = min2(min2(count_q, clip({1'b0, space})), clip({1'b0, mask - tail_q} + 1'b1));

  always_ff @(posedge clk) begin
    if (state_q == WRITE_SIZE) begin
      batch_q <= batch_size;
      addr_q  <= regs_cpl_base + AXI_ADDR_BITS'({tail_q, CPL_BYTE_BITS'(0)});
    end
  end

  // Write request and data
  assign cpl_dma_wr_req_valid = (state_q == WRITE_REQ);
  assign cpl_dma_wr_req.addr = addr_q;
  assign cpl_dma_wr_req.bytes = DMA_BYTES_BITS'({batch_q, CPL_BYTE_BITS'(0)});

  assign low_index = PTR_BITS'(first_q + {beat_q[PTR_BITS-2:0], 1'b0});
  assign high_index = PTR_BITS'(low_index + 1'b1);
  assign high_used = ({1'b0, beat_q, 1'b1} < {1'b0, batch_q});
  assign cpl_dma_wr_valid = (state_q == WRITE_DATA);
  assign cpl_dma_wr_data = {
    high_used ? cpl_image(buf_q[high_index], phase_q) : CPL_RECORD_BITS'(0),
    cpl_image(buf_q[low_index], phase_q)
  };
  assign cpl_dma_wr_last = ({1'b0, beat_q, 1'b0} + (COUNT_BITS + 1)'(2) >= {1'b0, batch_q});
  assign beat_fire = cpl_dma_wr_valid && cpl_dma_wr_ready;

  // Sequence batches
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WRITE_IDLE;
      beat_q  <= '0;
      left_q  <= '0;
    end else begin
      unique case (state_q)
        WRITE_IDLE: begin
          if (count_q != '0) state_q <= WRITE_SIZE;
        end
        WRITE_SIZE: state_q <= (batch_size == '0) ? WRITE_IDLE : WRITE_REQ;
        WRITE_REQ: begin
          if (cpl_dma_wr_req_ready) begin
            state_q <= WRITE_DATA;
            beat_q  <= '0;
          end
        end
        WRITE_DATA: begin
          if (beat_fire) begin
            beat_q <= beat_q + 1'b1;
            if (cpl_dma_wr_last) state_q <= WRITE_WAIT;
          end
        end
        WRITE_WAIT: begin
          if (dma_cpl_wr_done) begin
            if (dma_cpl_wr_error) begin
              state_q <= WRITE_STALL;
            end else begin
              state_q <= WRITE_COMMIT;
              left_q  <= batch_q;
            end
          end
        end
        WRITE_COMMIT: begin
          left_q <= left_q - 1'b1;
          if (left_q == COUNT_BITS'(1)) state_q <= WRITE_IDLE;
        end
        WRITE_STALL: if (regs_cpl_retry) state_q <= WRITE_REQ;
        default: state_q <= WRITE_IDLE;
      endcase
    end
  end

  // Retire written records
  assign tail_next = (tail_q + 1'b1) & mask;

  // Reset the ring only when idle and empty, as the register block checks
  assign holding = (count_q != '0) || (state_q != WRITE_IDLE);
  assign ring_reset = regs_cpl_reset && !holding && (regs_cpl_head == tail_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      count_q <= '0;
      tail_q  <= '0;
      phase_q <= 1'b1;
    end else begin
      count_q <= count_q + COUNT_BITS'(take) - COUNT_BITS'(commit);
      if (commit) begin
        first_q <= first_q + 1'b1;
        tail_q  <= tail_next;
        if (tail_next == '0) phase_q <= !phase_q;
      end else if (ring_reset) begin
        tail_q  <= '0;
        phase_q <= 1'b1;
      end
    end
  end

  assign cpl_regs_tail          = tail_q;
  assign cpl_regs_stalled       = (state_q == WRITE_STALL);
  assign cpl_regs_holding       = holding;
  assign cpl_regs_error         = (state_q == WRITE_WAIT) && dma_cpl_wr_done && dma_cpl_wr_error;
  assign cpl_regs_commit_valid  = commit;
  assign cpl_regs_commit_record = buf_q[first_q];

endmodule
