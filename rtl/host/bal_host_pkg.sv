// Host interface definitions

package bal_host_pkg;

  import bal_pkg::*;

  // Ring sizes and layouts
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
  localparam int unsigned RUNGS = 7;
  localparam int unsigned RUNG_READS_BITS = 4;
  localparam int unsigned OPCODE_BITS = $bits(opcode_e);
  localparam int unsigned BIT_COUNT_BITS = 14;

  // Job table entry states
  typedef enum logic [1:0] {
    JOB_FREE,
    JOB_QUEUED,
    JOB_RUNNING,
    JOB_ABORTED
  } job_state_e;

  // Re-read port
  localparam int unsigned RR_ENTRIES = 32;
  localparam int unsigned RR_ENTRY_BITS = 5;
  localparam int unsigned RR_GENS = 16;
  localparam int unsigned RR_GEN_BITS = 4;
  localparam int unsigned RR_EPOCH_BITS = 4;
  localparam int unsigned RR_READ_BITS = 3;
  localparam int unsigned RR_TIMEOUT_BITS = 32;
  localparam int unsigned RR_TIMEOUT_QUEUE = 64;
  localparam int unsigned RR_RELEASE_QUEUE = 16;

  // Statistics counter sizes
  localparam int unsigned STAT_BITS = 32;
  localparam int unsigned STAT_WIDE_BITS = 48;
  localparam int unsigned STAT_CORES = 2;
  localparam int unsigned STAT_BINS = 64;
  localparam int unsigned STAT_BIN_BITS = 6;
  localparam int unsigned STAT_WIDE = 2 + STAT_CORES;

  // Statistics register groups
  typedef enum logic [2:0] {
    STAT_GROUP_STATUS,
    STAT_GROUP_ZERO_TO_ONE,
    STAT_GROUP_ONE_TO_ZERO,
    STAT_GROUP_CORE_BUSY,
    STAT_GROUP_HISTOGRAM,
    STAT_GROUP_RR_STALE
  } stat_group_e;

  // Statistics register select
  typedef struct packed {
    stat_group_e              group;
    logic                     core;
    logic                     high;
    logic [STAT_BIN_BITS-1:0] index;
  } stat_sel_t;

  // Ladder commit refusal causes
  typedef enum logic [2:0] {
    LADDER_OK    = 3'd0,
    LADDER_FIRST = 3'd1,
    LADDER_ORDER = 3'd2,
    LADDER_RANGE = 3'd3,
    LADDER_BUSY  = 3'd4
  } ladder_error_e;

  // Active recovery ladder
  typedef struct packed {
    logic [RUNG_BITS-1:0]                     length;
    logic [RUNGS-1:0][READ_COUNT_BITS-1:0]    reads;
    logic [RUNGS-1:0][LLR_TABLE_BITS-1:0]     llr_table;
    logic [READS_MAX-1:0][RR_THRESH_BITS-1:0] thresh;
  } ladder_t;

  // Re-read id fields
  typedef struct packed {
    logic [RR_EPOCH_BITS-1:0] epoch;
    logic [RR_ENTRY_BITS-1:0] entry;
    logic [RR_READ_BITS-1:0]  read;
    logic [RR_GEN_BITS-1:0]   gen;
  } rr_id_t;

  // Re-read entry states
  typedef enum logic [2:0] {
    ENTRY_FREE,
    ENTRY_START,
    ENTRY_ISSUE,
    ENTRY_READY,
    ENTRY_DECODE,
    ENTRY_FAIL,
    ENTRY_END
  } entry_state_e;

  // Code slot staging fields
  localparam int unsigned STAGE_WORD_BITS = 3;

  typedef enum logic [1:0] {
    STAGE_GEOMETRY,
    STAGE_DECODE,
    STAGE_SHIFT,
    STAGE_COEF
  } stage_field_e;

  // Fetched descriptor fields
  typedef struct packed {
    logic [OPCODE_BITS-1:0]     opcode;
    logic [CODE_SLOT_BITS-1:0]  code_slot;
    logic [RUNG_READS_BITS-1:0] reads;
    logic [TAG_BITS-1:0]        tag;
    logic [LLR_TABLE_BITS-1:0]  llr_table;
    logic [RUNG_BITS-1:0]       ladder;
    logic [RR_DIE_BITS-1:0]     die;
    logic [RR_BLOCK_BITS-1:0]   block;
    logic [RR_PAGE_BITS-1:0]    page;
    logic [STRIDE_BITS-1:0]     stride;
    logic [AXI_ADDR_BITS-1:0]   src;
    logic [AXI_ADDR_BITS-1:0]   dst;
    logic [RING_BITS-1:0]       ring;
  } desc_t;

  // Job payload until dispatch
  typedef struct packed {
    logic [CODE_SLOT_BITS-1:0]  code_slot;
    logic [READ_COUNT_BITS-1:0] read_count;
    logic [LLR_TABLE_BITS-1:0]  llr_table;
    logic [STRIDE_BITS-1:0]     stride;
    logic [AXI_ADDR_BITS-1:0]   src;
    logic [AXI_ADDR_BITS-1:0]   dst;
  } job_payload_t;

  // Completion record fields
  typedef struct packed {
    logic [TAG_BITS-1:0]       tag;
    status_e                   status;
    logic                      invalid;
    logic                      rr_error;
    logic                      rr_timeout;
    logic [ITER_BITS-1:0]      iterations;
    logic [RUNG_BITS-1:0]      rung;
    logic [SYM_IDX_BITS-1:0]   corrected;
    logic [BIT_COUNT_BITS-1:0] zero_to_one;
    logic [BIT_COUNT_BITS-1:0] one_to_zero;
    logic [RING_BITS-1:0]      ring;
  } cpl_record_t;

  // Completion record image
  function automatic logic [CPL_RECORD_BITS-1:0] cpl_image(cpl_record_t record, logic phase);
    logic [CPL_RECORD_BITS-1:0] image;
    image = '0;
    image[15:0] = record.tag;
    image[17:16] = record.status;
    image[18] = record.invalid;
    image[19] = record.rr_error;
    image[20] = record.rr_timeout;
    image[31] = phase;
    image[37:32] = record.iterations;
    image[42:40] = record.rung;
    image[58:48] = record.corrected;
    image[77:64] = record.zero_to_one;
    image[93:80] = record.one_to_zero;
    image[97:96] = record.ring;
    return image;
  endfunction

  // Ring index mask
  function automatic logic [RING_INDEX_BITS-1:0] ring_mask(logic [RING_SIZE_BITS-1:0] size_log2);
    return RING_INDEX_BITS'((32'd1 << size_log2) - 32'd1);
  endfunction

endpackage
