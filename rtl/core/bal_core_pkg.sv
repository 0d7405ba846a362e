// Decoder core shared definitions

package bal_core_pkg;

  import bal_pkg::*;

  // Memory organisation
  localparam int unsigned BANKS = 24;
  localparam int unsigned BANK_BITS = 5;
  localparam int unsigned INTRINSIC_BUFS = 3;
  localparam int unsigned INTRINSIC_BUF_BITS = 2;
  localparam int unsigned DEC_BUFS = 4;
  localparam int unsigned DEC_BUF_BITS = 2;
  localparam int unsigned SYMS_PER_CYCLE = 8;
  localparam int unsigned LLR_GEN_LATENCY = 10;

  // Group counts of one column and of one frame, sized for the smallest P
  localparam int unsigned GROUPS_PER_COLUMN_BITS = $clog2(Z_MAX / build_cnps(BUILD_SMALL) + 1);
  localparam int unsigned GROUPS_PER_FRAME_BITS = $clog2(N_MAX / build_cnps(BUILD_SMALL) + 1);

  // Groups of P symbols held by one bank in one frame
  function automatic int unsigned build_groups_per_bank(build_e build);
    return BANK_DEPTH_SYMBOLS / build_cnps(build);
  endfunction

  function automatic int unsigned build_row_bits(build_e build);
    return $clog2(build_groups_per_bank(build));
  endfunction

  // Intrinsic words per bank
  function automatic int unsigned build_intrinsic_depth(build_e build);
    return build_groups_per_bank(build) * build_nm(build);
  endfunction

  function automatic int unsigned build_intrinsic_addr_bits(build_e build);
    return $clog2(build_intrinsic_depth(build));
  endfunction

  // Groups of one frame, at most N_MAX / P
  function automatic int unsigned build_groups(build_e build);
    return N_MAX / build_cnps(build);
  endfunction

  // Load command from the engine
  typedef struct packed {
    core_job_t                     job;
    code_slot_t                    code;
    logic                          hard;
    logic [INTRINSIC_BUF_BITS-1:0] intrinsic_buf;
    logic [DEC_BUF_BITS-1:0]       dec_buf;
  } load_cmd_t;

  // Load answer
  typedef struct packed {
    logic [JOB_BITS-1:0]           job;
    logic [INTRINSIC_BUF_BITS-1:0] intrinsic_buf;
    logic [DEC_BUF_BITS-1:0]       dec_buf;
    logic                          error;
    logic                          aborted;
  } load_done_t;

  // Output command from the engine
  typedef struct packed {
    core_job_t               job;
    code_slot_t              code;
    logic [DEC_BUF_BITS-1:0] dec_buf;
    status_e                 status;
    logic [ITER_BITS-1:0]    iterations;
  } out_cmd_t;

  // Output answer
  typedef struct packed {
    job_result_t             result;
    logic [DEC_BUF_BITS-1:0] dec_buf;
    logic                    error;
  } out_done_t;

endpackage
