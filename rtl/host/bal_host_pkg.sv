// Host interface definitions

package bal_host_pkg;

  import bal_pkg::*;

  // Rings
  localparam int unsigned RINGS = 4;
  localparam int unsigned RING_BITS = 2;
  localparam int unsigned RING_INDEX_BITS = 16;
  localparam int unsigned RING_SIZE_BITS = 5;
  localparam int unsigned RING_SIZE_MAX = 16;
  localparam int unsigned RING_WEIGHT_BITS = 8;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_BYTE_BITS = 6;
  localparam int unsigned FETCH_BURST_DESCS = 8;
  localparam int unsigned FETCH_COUNT_BITS = 4;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned CPL_BYTE_BITS = 4;
  localparam int unsigned CPL_RECORD_BITS = 128;
  localparam int unsigned CPL_BATCH = 8;
  localparam int unsigned CPL_QUEUE_DEPTH = 8;
  localparam int unsigned PAGE_BYTE_BITS = 12;

  // Job table
  localparam int unsigned JOB_COUNT_BITS = JOB_BITS + 1;
  localparam int unsigned SLOT_COUNT_BITS = JOB_BITS + 1;
  localparam int unsigned STRIDE_BITS = 32;
  localparam int unsigned RUNG_BITS = 3;

  // Fields of the code slot staging registers
  typedef enum logic [1:0] {
    STAGE_GEOMETRY,
    STAGE_DECODE,
    STAGE_SHIFT,
    STAGE_COEF
  } stage_field_e;

  // Descriptor fields needed after the fetch
  typedef struct packed {
    logic [2:0]                opcode;
    logic [CODE_SLOT_BITS-1:0] code_slot;
    logic [3:0]                reads;
    logic [TAG_BITS-1:0]       tag;
    logic [LLR_TABLE_BITS-1:0] llr_table;
    logic [STRIDE_BITS-1:0]    stride;
    logic [AXI_ADDR_BITS-1:0]  src;
    logic [AXI_ADDR_BITS-1:0]  dst;
    logic [RING_BITS-1:0]      ring;
  } desc_t;

  // Job payload kept in the job RAM until dispatch
  typedef struct packed {
    logic [CODE_SLOT_BITS-1:0]  code_slot;
    logic [READ_COUNT_BITS-1:0] read_count;
    logic [LLR_TABLE_BITS-1:0]  llr_table;
    logic [STRIDE_BITS-1:0]     stride;
    logic [AXI_ADDR_BITS-1:0]   src;
    logic [AXI_ADDR_BITS-1:0]   dst;
  } job_payload_t;

  // Completion record before it is placed in memory
  typedef struct packed {
    logic [TAG_BITS-1:0]     tag;
    status_e                 status;
    logic                    invalid;
    logic [ITER_BITS-1:0]    iterations;
    logic [RUNG_BITS-1:0]    rung;
    logic [SYM_IDX_BITS-1:0] corrected;
    logic [13:0]             zero_to_one;
    logic [13:0]             one_to_zero;
    logic [RING_BITS-1:0]    ring;
  } cpl_rec_t;

  // Memory image of a completion record
  function automatic logic [CPL_RECORD_BITS-1:0] cpl_image(cpl_rec_t rec, logic phase);
    logic [CPL_RECORD_BITS-1:0] image;
    image = '0;
    image[15:0] = rec.tag;
    image[17:16] = rec.status;
    image[18] = rec.invalid;
    image[31] = phase;
    image[37:32] = rec.iterations;
    image[42:40] = rec.rung;
    image[58:48] = rec.corrected;
    image[77:64] = rec.zero_to_one;
    image[93:80] = rec.one_to_zero;
    image[97:96] = rec.ring;
    return image;
  endfunction

  // Ring index mask for a log2 size
  function automatic logic [RING_INDEX_BITS-1:0] ring_mask(logic [RING_SIZE_BITS-1:0] size_log2);
    return RING_INDEX_BITS'((32'd1 << size_log2) - 32'd1);
  endfunction

endpackage
