// Loader read fetch and soft-read combiner

module bal_loader_fetch
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter int unsigned WORDS = 36,
    localparam int unsigned WORD_BITS = $clog2(WORDS)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              fetch_start,
    input  logic     [READ_COUNT_BITS-1:0]                    fetch_reads,
    input  logic     [      READS_MAX-1:0][AXI_ADDR_BITS-1:0] fetch_src,
    input  logic     [ DMA_BYTES_BITS-1:0]                    fetch_bytes,
    input  logic                                              fetch_single_beat,
    input  logic                                              fetch_abort,
    output logic                                              fetch_done,
    output logic                                              fetch_error,
    output logic                                              core_dma_rd_req_valid,
    input  logic                                              core_dma_rd_req_ready,
    output dma_req_t                                          core_dma_rd_req,
    input  logic                                              dma_core_rd_valid,
    output logic                                              dma_core_rd_ready,
    input  logic     [  AXI_DATA_BITS-1:0]                    dma_core_rd_data,
    input  logic                                              dma_core_rd_last,
    input  logic                                              dma_core_rd_error,
    output logic                                              count_rd_enable,
    output logic     [      WORD_BITS-1:0]                    count_rd_addr,
    input  logic     [  AXI_DATA_BITS-1:0][  REGION_BITS-1:0] count_rd_data,
    output logic                                              count_wr_enable,
    output logic     [      WORD_BITS-1:0]                    count_wr_addr,
    output logic     [  AXI_DATA_BITS-1:0][  REGION_BITS-1:0] count_wr_data
);

  // Request and completion state
  logic                       active_q;
  logic                       stop_q;
  logic                       error_q;
  logic [READ_COUNT_BITS-1:0] issued_q;
  logic [READ_COUNT_BITS-1:0] completed_q;
  logic                       req_waiting_q;
  logic                       req_fire;
  logic                       beat_fire;
  logic [      WORD_BITS-1:0] beat_index_q;
  logic                       all_issued;
  logic                       finished;

  // Combiner pipeline
  logic                       merge_valid_q;
  logic                       merge_first_q;
  logic                       merge_keep_q;
  logic [      WORD_BITS-1:0] merge_addr_q;
  logic [  AXI_DATA_BITS-1:0] merge_bits_q;

  assign all_issued = (issued_q == fetch_reads);

  // Keep a request up until it is taken, then stop on abort or error
  assign core_dma_rd_req_valid = active_q && !all_issued && (!stop_q || req_waiting_q);
  assign core_dma_rd_req.addr = fetch_src[issued_q];
  assign core_dma_rd_req.bytes = fetch_bytes;
  assign req_fire = core_dma_rd_req_valid && core_dma_rd_req_ready;

  // One-beat frames wait a cycle so a read never meets its own write.
  assign dma_core_rd_ready = active_q && !(fetch_single_beat && merge_valid_q);
  assign beat_fire = dma_core_rd_valid && dma_core_rd_ready;

  assign finished = active_q && (completed_q == issued_q) && (all_issued || (stop_q && !req_waiting_q))
                    && !merge_valid_q && !beat_fire && !req_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      stop_q        <= 1'b0;
      error_q       <= 1'b0;
      issued_q      <= '0;
      completed_q   <= '0;
      req_waiting_q <= 1'b0;
      beat_index_q  <= '0;
    end else if (fetch_start) begin
      active_q      <= 1'b1;
      stop_q        <= fetch_abort;
      error_q       <= 1'b0;
      issued_q      <= '0;
      completed_q   <= '0;
      req_waiting_q <= 1'b0;
      beat_index_q  <= '0;
    end else if (active_q) begin
      req_waiting_q <= core_dma_rd_req_valid && !core_dma_rd_req_ready;
      if (req_fire) issued_q <= issued_q + 1'b1;
      if (fetch_abort) stop_q <= 1'b1;
      if (beat_fire) begin
        beat_index_q <= dma_core_rd_last ? '0 : beat_index_q + 1'b1;
        if (dma_core_rd_last) completed_q <= completed_q + 1'b1;
        if (dma_core_rd_last && dma_core_rd_error) begin
          error_q <= 1'b1;
          stop_q  <= 1'b1;
        end
      end
      if (finished) active_q <= 1'b0;
    end
  end

  assign fetch_done = finished;
  assign fetch_error = error_q;

  // Read this beat's counts
  assign count_rd_enable = beat_fire && (completed_q != '0);
  assign count_rd_addr = beat_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_valid_q <= 1'b0;
    else merge_valid_q <= beat_fire;
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      merge_first_q <= (completed_q == '0);
      merge_keep_q  <= !stop_q && (beat_index_q < WORD_BITS'(WORDS));
      merge_addr_q  <= beat_index_q;
      merge_bits_q  <= dma_core_rd_data;
    end
  end

  // Add this read's bits
  always_comb begin
    for (int j = 0; j < AXI_DATA_BITS; j++) begin
      count_wr_data[j] = (merge_first_q ? '0 : count_rd_data[j]) + REGION_BITS'(merge_bits_q[j]);
    end
  end

  assign count_wr_enable = merge_valid_q && merge_keep_q;
  assign count_wr_addr   = merge_addr_q;

endmodule
