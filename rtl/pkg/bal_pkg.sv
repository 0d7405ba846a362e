// Ballater-LDPC shared definitions

package bal_pkg;

  // Build selection
  typedef enum logic {
    BUILD_SMALL = 1'b0,
    BUILD_LARGE = 1'b1
  } build_e;

  function automatic int unsigned build_cores(build_e build);
    return (build == BUILD_LARGE) ? 2 : 1;
  endfunction

  function automatic int unsigned build_cnps(build_e build);
    return (build == BUILD_LARGE) ? 16 : 4;
  endfunction

  function automatic int unsigned build_nm(build_e build);
    return (build == BUILD_LARGE) ? 16 : 12;
  endfunction

  // Field and message widths
  localparam int unsigned GF_BITS = 6;
  localparam int unsigned GF_SIZE = 64;
  localparam int unsigned LLR_BITS = 6;
  localparam int unsigned LLR_MAX = 63;
  localparam int unsigned SUM_BITS = 7;
  localparam int unsigned BIT_LLR_BITS = 6;
  localparam int unsigned SLOT_EXTRA = 4;

  // Code geometry limits
  localparam int unsigned ROWS = 2;
  localparam int unsigned DC_MIN = 12;
  localparam int unsigned DC_MAX = 24;
  localparam int unsigned DC_BITS = $clog2(DC_MAX + 1);
  localparam int unsigned INFO_COLS_MAX = DC_MAX - 2;
  localparam int unsigned Z_BITS = 8;
  localparam int unsigned Z_MAX = 128;
  localparam int unsigned SHIFT_BITS = 7;
  localparam int unsigned N_MAX = 1536;
  localparam int unsigned SYM_IDX_BITS = 11;
  localparam int unsigned BANK_DEPTH_SYMBOLS = 64;
  localparam int unsigned ITER_BITS = 6;

  // Tables held in registers
  localparam int unsigned CODE_SLOTS = 16;
  localparam int unsigned CODE_SLOT_BITS = 4;
  localparam int unsigned LLR_TABLES = 32;
  localparam int unsigned LLR_TABLE_BITS = 5;
  localparam int unsigned REGIONS = 8;
  localparam int unsigned REGION_BITS = 3;
  localparam int unsigned READS_MAX = 7;
  localparam int unsigned READ_COUNT_BITS = 3;

  // Job count and tag width
  localparam int unsigned JOBS = 64;
  localparam int unsigned JOB_BITS = 6;
  localparam int unsigned TAG_BITS = 16;

  // AXI4 master
  localparam int unsigned AXI_ADDR_BITS = 64;
  localparam int unsigned AXI_DATA_BITS = 256;
  localparam int unsigned AXI_STRB_BITS = AXI_DATA_BITS / 8;
  localparam int unsigned AXI_ID_BITS = 4;
  localparam int unsigned AXI_BEAT_BYTES = 32;
  localparam int unsigned AXI_BURST_BEATS_MAX = 16;
  localparam int unsigned AXI_OUTSTANDING = 16;

  // AXI4-Lite slave
  localparam int unsigned AXIL_ADDR_BITS = 16;
  localparam int unsigned AXIL_DATA_BITS = 32;

  // Re-read port
  localparam int unsigned RR_ID_BITS = 16;
  localparam int unsigned RR_DIE_BITS = 8;
  localparam int unsigned RR_BLOCK_BITS = 16;
  localparam int unsigned RR_PAGE_BITS = 16;
  localparam int unsigned RR_THRESH_BITS = 8;

  // DMA clients
  localparam int unsigned DMA_BYTES_BITS = 16;
  localparam int unsigned DMA_RD_FETCH = 0;
  localparam int unsigned DMA_RD_ENCODER = 1;
  localparam int unsigned DMA_RD_CORE0 = 2;
  localparam int unsigned DMA_WR_COMPLETION = 0;
  localparam int unsigned DMA_WR_ENCODER = 1;
  localparam int unsigned DMA_WR_CORE0 = 2;

  function automatic int unsigned build_dma_clients(build_e build);
    return 2 + build_cores(build);
  endfunction

  // Message couple
  typedef struct packed {
    logic [LLR_BITS-1:0] llr;
    logic [GF_BITS-1:0]  sym;
  } couple_t;

  // ECN stream position
  typedef struct packed {
    logic                valid;
    logic [LLR_BITS-1:0] llr;
    logic [GF_BITS-1:0]  sym;
  } ecn_couple_t;

  // Job outcome
  typedef enum logic [1:0] {
    STATUS_OK            = 2'd0,
    STATUS_UNCORRECTABLE = 2'd1,
    STATUS_AXI_ERROR     = 2'd2,
    STATUS_ABORTED       = 2'd3
  } status_e;

  // Descriptor opcodes
  typedef enum logic [2:0] {
    OP_ENCODE      = 3'd1,
    OP_DECODE_HARD = 3'd2,
    OP_DECODE_SOFT = 3'd3,
    OP_RECOVER     = 3'd4
  } opcode_e;

  // Code slot contents
  typedef struct packed {
    logic                                               valid;
    logic [Z_BITS-1:0]                                  z;
    logic [DC_BITS-1:0]                                 dc;
    logic [SYM_IDX_BITS-1:0]                            shortening;
    logic [ITER_BITS-1:0]                               iter_limit;
    logic [LLR_BITS-1:0]                                vnp_offset;
    logic [LLR_TABLE_BITS-1:0]                          hard_table;
    logic [ROWS-1:0][INFO_COLS_MAX-1:0][SHIFT_BITS-1:0] shift;
    logic [ROWS-1:0][DC_MAX-1:0][GF_BITS-1:0]           coef;
  } code_slot_t;

  // One LLR table maps a region index to a signed bit LLR
  typedef logic [REGIONS-1:0][BIT_LLR_BITS-1:0] llr_table_t;

  // Decode job handed to a core, retry_follows set for a ladder rung below the last
  typedef struct packed {
    logic [JOB_BITS-1:0]                     job;
    logic [CODE_SLOT_BITS-1:0]               code_slot;
    logic [READ_COUNT_BITS-1:0]              read_count;
    logic [LLR_TABLE_BITS-1:0]               llr_table;
    logic                                    retry_follows;
    logic [AXI_ADDR_BITS-1:0]                dst;
    logic [READS_MAX-1:0][AXI_ADDR_BITS-1:0] src;
  } core_job_t;

  // Encode job
  typedef struct packed {
    logic [JOB_BITS-1:0]       job;
    logic [CODE_SLOT_BITS-1:0] code_slot;
    logic [AXI_ADDR_BITS-1:0]  src;
    logic [AXI_ADDR_BITS-1:0]  dst;
  } enc_job_t;

  // Job result
  typedef struct packed {
    logic [JOB_BITS-1:0]     job;
    status_e                 status;
    logic                    invalid;
    logic [ITER_BITS-1:0]    iterations;
    logic [SYM_IDX_BITS-1:0] corrected_symbols;
    logic [13:0]             zero_to_one;
    logic [13:0]             one_to_zero;
  } job_result_t;

  // DMA client request
  typedef struct packed {
    logic [AXI_ADDR_BITS-1:0]  addr;
    logic [DMA_BYTES_BITS-1:0] bytes;
  } dma_req_t;

  // GF(64) multiply, primitive polynomial x^6 + x + 1
  function automatic logic [GF_BITS-1:0] gf_mul(logic [GF_BITS-1:0] a, logic [GF_BITS-1:0] b);
    logic [2*GF_BITS-2:0] product;
    product = '0;
    for (int i = 0; i < GF_BITS; i++) begin
      if (b[i]) product ^= (2 * GF_BITS - 1)'(a) << i;
    end
    for (int i = 2 * GF_BITS - 2; i >= GF_BITS; i--) begin
      if (product[i]) product ^= (2 * GF_BITS - 1)'(7'b1000011) << (i - GF_BITS);
    end
    return product[GF_BITS-1:0];
  endfunction

  // GF(64) inverse as a^62, zero maps to zero
  function automatic logic [GF_BITS-1:0] gf_inv(logic [GF_BITS-1:0] a);
    logic [GF_BITS-1:0] square;
    logic [GF_BITS-1:0] result;
    square = a;
    result = 6'd1;
    for (int i = 1; i < GF_BITS; i++) begin
      square = gf_mul(square, square);
      result = gf_mul(result, square);
    end
    return result;
  endfunction

endpackage
