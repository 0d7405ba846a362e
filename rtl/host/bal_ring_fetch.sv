// Submission ring fetcher

module bal_ring_fetch
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                regs_ctrl_enable,
    input  logic                                                regs_ctrl_halt,
    input  logic     [         RINGS-1:0][   AXI_ADDR_BITS-1:0] regs_fetch_sq_base,
    input  logic     [         RINGS-1:0][  RING_SIZE_BITS-1:0] regs_fetch_sq_size,
    input  logic     [         RINGS-1:0][ RING_INDEX_BITS-1:0] regs_fetch_sq_tail,
    input  logic     [         RINGS-1:0][RING_WEIGHT_BITS-1:0] regs_fetch_sq_weight,
    input  logic     [         RINGS-1:0]                       regs_fetch_sq_reset,
    input  logic     [         RINGS-1:0]                       regs_fetch_sq_restart,
    output logic     [         RINGS-1:0][ RING_INDEX_BITS-1:0] fetch_regs_sq_head,
    output logic     [         RINGS-1:0]                       fetch_regs_sq_stopped,
    output logic     [         RINGS-1:0]                       fetch_regs_sq_busy,
    output logic                                                fetch_regs_error,
    input  logic     [    CODE_SLOTS-1:0]                       code_slot_valid,
    input  logic     [     RUNG_BITS-1:0]                       ladder_length,
    input  logic     [JOB_COUNT_BITS-1:0]                       job_table_fetch_free,
    output logic                                                fetch_dma_rd_req_valid,
    input  logic                                                fetch_dma_rd_req_ready,
    output dma_req_t                                            fetch_dma_rd_req,
    input  logic                                                dma_fetch_rd_valid,
    output logic                                                dma_fetch_rd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // The descriptor's reserved fields are not read
    input  logic     [ AXI_DATA_BITS-1:0]                       dma_fetch_rd_data,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                dma_fetch_rd_last,
    input  logic                                                dma_fetch_rd_error,
    output logic                                                fetch_job_table_desc_valid,
    input  logic                                                job_table_fetch_desc_ready,
    output desc_t                                               fetch_job_table_desc,
    output logic                                                fetch_job_table_desc_invalid
);

  localparam int unsigned PAGE_DESCS_BITS = PAGE_BYTE_BITS - DESC_BYTE_BITS;
  localparam int unsigned PAGE_DESCS = 2 ** PAGE_DESCS_BITS;
  localparam int unsigned BEAT_BITS = FETCH_COUNT_BITS + 1;
  localparam int unsigned BUF_INDEX_BITS = FETCH_COUNT_BITS - 1;
  localparam logic [FETCH_COUNT_BITS-1:0] BURST_MAX = FETCH_COUNT_BITS'(FETCH_BURST_DESCS);

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_SIZE,
    FETCH_ADDR,
    FETCH_REQ,
    FETCH_DATA,
    FETCH_DRAIN
  } fetch_state_e;

  // Clip to one burst
  function automatic logic [FETCH_COUNT_BITS-1:0] clip(logic [RING_INDEX_BITS:0] value);
    return (value >= (RING_INDEX_BITS + 1)'(FETCH_BURST_DESCS)) ? BURST_MAX : FETCH_COUNT_BITS'(value);
  endfunction

  // Smaller of two counts
  function automatic logic [FETCH_COUNT_BITS-1:0] min2(logic [FETCH_COUNT_BITS-1:0] a,
                                                       logic [FETCH_COUNT_BITS-1:0] b);
    return (a < b) ? a : b;
  endfunction

  fetch_state_e                                              state_q;
  logic         [            RINGS-1:0][RING_INDEX_BITS-1:0] head_q;
  logic         [            RINGS-1:0]                      stopped_q;
  logic         [            RINGS-1:0][RING_INDEX_BITS-1:0] pending_q;
  logic         [        RING_BITS-1:0]                      ring_q;
  logic         [ RING_WEIGHT_BITS-1:0]                      quota_q;
  logic         [            RINGS-1:0]                      eligible;
  logic                                                      stay;
  logic         [        RING_BITS-1:0]                      next_ring;
  logic                                                      next_found;
  logic                                                      start;
  logic                                                      weight_zero;

  logic         [  RING_INDEX_BITS-1:0]                      head;
  logic         [  RING_INDEX_BITS-1:0]                      mask;
  logic         [  PAGE_DESCS_BITS-1:0]                      page_index;
  logic         [ FETCH_COUNT_BITS-1:0]                      pending_clip_q;
  logic         [ FETCH_COUNT_BITS-1:0]                      quota_clip_q;
  logic         [ FETCH_COUNT_BITS-1:0]                      end_clip_q;
  logic         [ FETCH_COUNT_BITS-1:0]                      page_clip_q;
  logic         [ FETCH_COUNT_BITS-1:0]                      free_clip_q;
  logic         [ FETCH_COUNT_BITS-1:0]                      count_q;
  logic         [    AXI_ADDR_BITS-1:0]                      addr_q;
  logic         [ FETCH_COUNT_BITS-1:0]                      burst_size;

  logic         [        BEAT_BITS-1:0]                      beat_q;
  logic                                                      beat_fire;
  desc_t        [FETCH_BURST_DESCS-1:0]                      buf_q;
  logic         [   BUF_INDEX_BITS-1:0]                      drain_q;
  desc_t                                                     parsed;
  desc_t                                                     current;
  logic                                                      desc_fire;
  logic                                                      burst_ok;
  logic                                                      burst_failed;

  // Count outstanding descriptors per ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        pending_q[r] <= (regs_fetch_sq_tail[r] - head_q[r]) & ring_mask(regs_fetch_sq_size[r]);
      end
    end
  end

  // Pick the next ring
  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      eligible[r] = (regs_fetch_sq_size[r] != '0) && !stopped_q[r] && (regs_fetch_sq_weight[r] != '0) &&
                    (pending_q[r] != '0);
    end
    stay       = eligible[ring_q] && (quota_q != '0);
    next_ring  = ring_q;
    next_found = 1'b0;
    for (int step = RINGS; step >= 1; step--) begin
      if (eligible[RING_BITS'(ring_q+RING_BITS'(step))]) begin
        next_ring  = RING_BITS'(ring_q + RING_BITS'(step));
        next_found = 1'b1;
      end
    end
    start = (state_q == FETCH_IDLE) && regs_ctrl_enable && !regs_ctrl_halt && (job_table_fetch_free != '0) &&
            (stay || next_found);
    weight_zero = (regs_fetch_sq_weight[ring_q] == '0);
  end

  // Clip the burst of the chosen ring
  assign head = head_q[ring_q];
  assign mask = ring_mask(regs_fetch_sq_size[ring_q]);
  assign page_index = regs_fetch_sq_base[ring_q][PAGE_BYTE_BITS-1:DESC_BYTE_BITS] + head[PAGE_DESCS_BITS-1:0];

  always_ff @(posedge clk) begin
    if (state_q == FETCH_SIZE) begin
      pending_clip_q <= clip({1'b0, pending_q[ring_q]});
      quota_clip_q <= clip((RING_INDEX_BITS + 1)'(quota_q));
      end_clip_q <= clip({1'b0, mask - head} + 1'b1);
      page_clip_q <= clip(
          (RING_INDEX_BITS + 1)'((PAGE_DESCS_BITS + 1)'(PAGE_DESCS) - {1'b0, page_index})
      );
      free_clip_q <= clip((RING_INDEX_BITS + 1)'(job_table_fetch_free));
    end
    if (state_q == FETCH_ADDR) begin
      count_q <= burst_size;
      addr_q  <= regs_fetch_sq_base[ring_q] + AXI_ADDR_BITS'({head, DESC_BYTE_BITS'(0)});
    end
  end

  assign burst_size = min2(
      min2(min2(pending_clip_q, quota_clip_q), min2(end_clip_q, page_clip_q)), free_clip_q
  );

  // Request the descriptors
  assign fetch_dma_rd_req_valid = (state_q == FETCH_REQ);
  assign fetch_dma_rd_req.addr = addr_q;
  assign fetch_dma_rd_req.bytes = DMA_BYTES_BITS'({count_q, DESC_BYTE_BITS'(0)});

  // Parse descriptor beats, every field in the first of two
  assign dma_fetch_rd_ready = (state_q == FETCH_DATA);
  assign beat_fire = dma_fetch_rd_valid && dma_fetch_rd_ready;
  assign burst_ok = beat_fire && dma_fetch_rd_last && !dma_fetch_rd_error;
  assign burst_failed = beat_fire && dma_fetch_rd_last && dma_fetch_rd_error;

  always_comb begin
    parsed           = '0;
    parsed.opcode    = dma_fetch_rd_data[2:0];
    parsed.code_slot = dma_fetch_rd_data[11:8];
    parsed.reads     = dma_fetch_rd_data[15:12];
    parsed.tag       = dma_fetch_rd_data[31:16];
    parsed.llr_table = dma_fetch_rd_data[36:32];
    parsed.ladder    = dma_fetch_rd_data[42:40];
    parsed.die       = dma_fetch_rd_data[55:48];
    parsed.block     = dma_fetch_rd_data[79:64];
    parsed.page      = dma_fetch_rd_data[95:80];
    parsed.stride    = dma_fetch_rd_data[127:96];
    parsed.src       = dma_fetch_rd_data[191:128];
    parsed.dst       = dma_fetch_rd_data[255:192];
    parsed.ring      = ring_q;
  end

  always_ff @(posedge clk) begin
    if (beat_fire && !beat_q[0]) buf_q[beat_q[BEAT_BITS-1:1]] <= parsed;
  end

  // Hand over descriptors
  assign current = buf_q[drain_q];
  assign fetch_job_table_desc_valid = (state_q == FETCH_DRAIN);
  assign fetch_job_table_desc = current;
  assign fetch_job_table_desc_invalid = !(current.opcode inside {OP_ENCODE, OP_DECODE_HARD, OP_DECODE_SOFT, OP_RECOVER}) ||
                                 !code_slot_valid[current.code_slot] ||
                                 ((current.opcode == OP_DECODE_SOFT) &&
                                  ((current.reads == '0) || (current.reads > 4'(READS_MAX)))) ||
                                 ((current.opcode == OP_RECOVER) && (current.ladder >= ladder_length));
  assign desc_fire = fetch_job_table_desc_valid && job_table_fetch_desc_ready;

  // Sequence bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FETCH_IDLE;
      ring_q  <= '0;
      quota_q <= '0;
      beat_q  <= '0;
      drain_q <= '0;
    end else begin
      unique case (state_q)
        FETCH_IDLE: begin
          // End the visit of a ring that is empty, stopped or of weight 0
          // Its count would otherwise carry over to the ring's next descriptors.
          if (!eligible[ring_q]) quota_q <= '0;
          if (start) begin
            state_q <= FETCH_SIZE;
            if (!stay) begin
              ring_q  <= next_ring;
              quota_q <= regs_fetch_sq_weight[next_ring];
            end
          end
        end
        FETCH_SIZE: state_q <= FETCH_ADDR;
        FETCH_ADDR: state_q <= (burst_size == '0) ? FETCH_IDLE : FETCH_REQ;
        FETCH_REQ: begin
          if (fetch_dma_rd_req_ready) begin
            state_q <= FETCH_DATA;
            beat_q  <= '0;
          end
        end
        FETCH_DATA: begin
          if (beat_fire) beat_q <= beat_q + 1'b1;
          if (burst_ok) begin
            state_q <= FETCH_DRAIN;
            quota_q <= (quota_q > RING_WEIGHT_BITS'(count_q)) ? quota_q - RING_WEIGHT_BITS'(count_q) : '0;
            drain_q <= '0;
          end else if (burst_failed) begin
            state_q <= FETCH_IDLE;
          end
        end
        FETCH_DRAIN: begin
          if (desc_fire) begin
            drain_q <= drain_q + 1'b1;
            if ({1'b0, drain_q} == count_q - 1'b1) state_q <= FETCH_IDLE;
          end
        end
        default: state_q <= FETCH_IDLE;
      endcase

      // End the visit on weight 0 outside the idle state
      // A weight of 0 that is rewritten before the fetch ends is never seen in the idle state, and
      // the visit would then go on with its old count. The fetch already started still completes.
      if ((state_q != FETCH_IDLE) && weight_zero) quota_q <= '0;
    end
  end

  // Advance ring heads and stop flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q    <= '0;
      stopped_q <= '0;
    end else begin
      for (int r = 0; r < RINGS; r++) begin
        if (regs_fetch_sq_reset[r]) begin
          head_q[r] <= '0;
        end else if (burst_ok && ring_q == RING_BITS'(r)) begin
          head_q[r] <= (head_q[r] + RING_INDEX_BITS'(count_q)) & ring_mask(regs_fetch_sq_size[r]);
        end
        if (burst_failed && ring_q == RING_BITS'(r)) stopped_q[r] <= 1'b1;
        else if (regs_fetch_sq_restart[r]) stopped_q[r] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RINGS; r++) begin
      fetch_regs_sq_busy[r] = (ring_q == RING_BITS'(r)) &&
                              (state_q inside {FETCH_SIZE, FETCH_ADDR, FETCH_REQ, FETCH_DATA});
    end
  end

  assign fetch_regs_sq_head    = head_q;
  assign fetch_regs_sq_stopped = stopped_q;
  assign fetch_regs_error      = burst_failed;

endmodule
