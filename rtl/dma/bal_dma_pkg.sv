// DMA internal types

package bal_dma_pkg;

  import bal_pkg::*;

  // Beat and burst geometry
  localparam int unsigned BYTE_OFFSET_BITS = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_BITS = AXI_ADDR_BITS - BYTE_OFFSET_BITS;
  localparam int unsigned CLIENT_BEAT_BITS = DMA_BYTES_BITS - BYTE_OFFSET_BITS;
  localparam int unsigned BEAT_INDEX_BITS = CLIENT_BEAT_BITS + 1;
  localparam int unsigned BURST_LEN_BITS = $clog2(AXI_BURST_BEATS_MAX);
  localparam int unsigned BURST_COUNT_BITS = BEAT_INDEX_BITS - BURST_LEN_BITS + 1;
  localparam int unsigned OUTSTANDING_BITS = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned PENDING_BITS = 6;

  // One AXI burst
  typedef struct packed {
    logic [BEAT_ADDR_BITS-1:0] beat_addr;
    logic [BURST_LEN_BITS-1:0] len;
  } dma_burst_t;

  // Request decoded into beats
  typedef struct packed {
    logic [BEAT_ADDR_BITS-1:0]   beat_addr;
    logic [BYTE_OFFSET_BITS-1:0] offset;
    logic [BYTE_OFFSET_BITS-1:0] tail;
    logic [BYTE_OFFSET_BITS-1:0] end_byte;
    logic [CLIENT_BEAT_BITS-1:0] client_last;
    logic [BEAT_INDEX_BITS-1:0]  last_beat;
  } dma_span_t;

  // Read realignment plan
  typedef struct packed {
    logic [BYTE_OFFSET_BITS-1:0] offset;
    logic [BYTE_OFFSET_BITS-1:0] tail;
    logic [BEAT_INDEX_BITS-1:0]  last_beat;
    logic                        flush;
  } dma_rd_plan_t;

  // Queued write burst
  typedef struct packed {
    logic [AXI_ID_BITS-1:0]    client;
    logic [BURST_LEN_BITS-1:0] len;
  } dma_wr_order_t;

  // Decode a request into beats
  function automatic dma_span_t dma_span(dma_req_t req);
    dma_span_t                      span;
    logic      [DMA_BYTES_BITS-1:0] bytes_m1;
    logic      [BYTE_OFFSET_BITS:0] end_sum;
    bytes_m1 = req.bytes - 1'b1;
    end_sum = {1'b0, req.addr[BYTE_OFFSET_BITS-1:0]} + {1'b0, bytes_m1[BYTE_OFFSET_BITS-1:0]};
    span.beat_addr = req.addr[AXI_ADDR_BITS-1:BYTE_OFFSET_BITS];
    span.offset = req.addr[BYTE_OFFSET_BITS-1:0];
    span.tail = bytes_m1[BYTE_OFFSET_BITS-1:0];
    span.end_byte = end_sum[BYTE_OFFSET_BITS-1:0];
    span.client_last = bytes_m1[DMA_BYTES_BITS-1:BYTE_OFFSET_BITS];
    span.last_beat = {1'b0, span.client_last} + BEAT_INDEX_BITS'(end_sum[BYTE_OFFSET_BITS]);
    return span;
  endfunction

endpackage
