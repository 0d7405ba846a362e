// Decoder core

module bal_core
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e      BUILD   = BUILD_LARGE,
    parameter int unsigned CORE_ID = 0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             scheduler_core_job_valid,
    output logic                             scheduler_core_job_ready,
    input  core_job_t                        scheduler_core_job,
    input  logic                             scheduler_core_abort_valid,
    input  logic        [      JOB_BITS-1:0] scheduler_core_abort_job,
    output logic                             core_scheduler_result_valid,
    input  logic                             core_scheduler_result_ready,
    output job_result_t                      core_scheduler_result,
    output logic                             core_code_rd_valid,
    output logic        [CODE_SLOT_BITS-1:0] core_code_rd_slot,
    input  code_slot_t                       code_core_rd_data,
    output logic        [LLR_TABLE_BITS-1:0] core_regs_table_sel,
    input  llr_table_t                       regs_core_table,
    output logic                             core_dma_rd_req_valid,
    input  logic                             core_dma_rd_req_ready,
    output dma_req_t                         core_dma_rd_req,
    input  logic                             dma_core_rd_valid,
    output logic                             dma_core_rd_ready,
    input  logic        [ AXI_DATA_BITS-1:0] dma_core_rd_data,
    input  logic                             dma_core_rd_last,
    input  logic                             dma_core_rd_error,
    output logic                             core_dma_wr_req_valid,
    input  logic                             core_dma_wr_req_ready,
    output dma_req_t                         core_dma_wr_req,
    output logic                             core_dma_wr_valid,
    input  logic                             core_dma_wr_ready,
    output logic        [ AXI_DATA_BITS-1:0] core_dma_wr_data,
    output logic                             core_dma_wr_last,
    input  logic                             dma_core_wr_done,
    input  logic                             dma_core_wr_error,
    output logic                             core_stats_busy,
    output logic                             core_stats_iter_valid,
    output logic        [     ITER_BITS-1:0] core_stats_iterations
);

  localparam int unsigned P = build_cnps(BUILD);
  localparam int unsigned NM = build_nm(BUILD);
  localparam int unsigned G = BANK_DEPTH_SYMBOLS / P;
  localparam int unsigned ROW_BITS = build_row_bits(BUILD);
  localparam int unsigned INTRINSIC_ADDR_BITS = build_intrinsic_addr_bits(BUILD);
  localparam int unsigned C2V_ADDR_BITS = $clog2(FRAMES * G * NM);

  // Load and output side
  logic ctrl_load_valid;
  logic ctrl_load_ready;
  load_cmd_t ctrl_load;
  logic ctrl_load_abort;
  logic load_ctrl_done_valid;
  logic load_ctrl_done_ready;
  load_done_t load_ctrl_done;
  logic load_intrinsic_wr_valid;
  logic [INTRINSIC_BUF_BITS-1:0] load_intrinsic_wr_buf;
  logic [BANKS-1:0] load_intrinsic_wr_bank_en;
  logic [BANKS-1:0][INTRINSIC_ADDR_BITS-1:0] load_intrinsic_wr_addr;
  couple_t [BANKS-1:0][P-1:0] load_intrinsic_wr_data;
  logic load_channel_hd_wr_valid;
  logic [DEC_BUF_BITS-1:0] load_channel_hd_wr_buf;
  logic [BANK_BITS-1:0] load_channel_hd_wr_bank;
  logic [ROW_BITS-1:0] load_channel_hd_wr_row;
  logic [P-1:0][GF_BITS-1:0] load_channel_hd_wr_data;
  logic ctrl_out_valid;
  logic ctrl_out_ready;
  out_cmd_t ctrl_out;
  logic out_ctrl_done_valid;
  logic out_ctrl_done_ready;
  out_done_t out_ctrl_done;
  logic out_dec_rd_valid;
  logic [DEC_BUF_BITS-1:0] out_dec_rd_buf;
  logic [BANK_BITS-1:0] out_dec_rd_bank;
  logic [ROW_BITS-1:0] out_dec_rd_row;
  logic [P-1:0][GF_BITS-1:0] dec_out_rd_data;
  logic out_channel_hd_rd_valid;
  logic [DEC_BUF_BITS-1:0] out_channel_hd_rd_buf;
  logic [BANK_BITS-1:0] out_channel_hd_rd_bank;
  logic [ROW_BITS-1:0] out_channel_hd_rd_row;
  logic [P-1:0][GF_BITS-1:0] channel_hd_out_rd_data;

  // Slot issue
  logic ctrl_addr_req_valid;
  slot_req_t ctrl_addr_req;
  logic addr_slot_valid;
  slot_t addr_slot;
  slot_col_t [DC_MAX-1:0] addr_slot_col;
  logic [DC_MAX-1:0][P-1:0] addr_slot_known_zero;
  logic [DC_MAX-1:0][GF_BITS-1:0] addr_slot_coef;

  // Slot context ring
  logic [SLOT_TAG_BITS-1:0] read_ring_tag;
  slot_t ring_read_slot;
  slot_col_t [DC_MAX-1:0] ring_read_col;
  logic [DC_MAX-1:0][P-1:0] ring_read_known_zero;
  logic [SLOT_TAG_BITS-1:0] decide_ring_tag;
  slot_t ring_decide_slot;
  slot_col_t [DC_MAX-1:0] ring_decide_col;
  logic [SLOT_TAG_BITS-1:0] align_ring_tag;
  slot_t ring_align_slot;
  slot_col_t [DC_MAX-1:0] ring_align_col;
  logic [DC_MAX-1:0][P-1:0] ring_align_known_zero;
  logic [DC_MAX-1:0][GF_BITS-1:0] ring_align_coef;
  logic [SLOT_TAG_BITS-1:0] write_ring_tag;
  slot_t ring_write_slot;
  slot_col_t [DC_MAX-1:0] ring_write_col;

  // Slot read nets
  // Busy is watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic read_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic engine_intrinsic_rd_valid;
  logic [INTRINSIC_BUF_BITS-1:0] engine_intrinsic_rd_buf;
  logic [BANKS-1:0] engine_intrinsic_rd_bank_en;
  logic [BANKS-1:0][INTRINSIC_ADDR_BITS-1:0] engine_intrinsic_rd_addr;
  couple_t [BANKS-1:0][P-1:0] intrinsic_engine_rd_data;
  logic engine_c2v_rd_row;
  logic [BANKS-1:0] engine_c2v_rd_bank_en;
  logic [BANKS-1:0][C2V_ADDR_BITS-1:0] engine_c2v_rd_addr;
  couple_t [BANKS-1:0][P-1:0] c2v_engine_rd_data;

  // Variable node lanes
  logic [DC_MAX-1:0] read_vnp_start;
  couple_t [DC_MAX-1:0][P-1:0] read_vnp_intrinsic;
  couple_t [DC_MAX-1:0][P-1:0] read_vnp_c2v;
  logic read_vnp_no_message;
  logic [DC_MAX-1:0][P-1:0] read_vnp_known_zero;
  logic [LLR_BITS-1:0] read_vnp_offset;
  // Every lane of a column starts together, so lane 0 stands for the column.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DC_MAX-1:0][P-1:0] vnp_out_start;
  /* verilator lint_on UNUSEDSIGNAL */
  couple_t [DC_MAX-1:0][P-1:0] vnp_out_couple;
  logic [DC_MAX-1:0][P-1:0][GF_BITS-1:0] vnp_out_decision;
  logic [DC_MAX-1:0] vnp_column_start;

  // Decision nets
  logic decide_ctrl_valid;
  logic decide_ctrl_frame;
  logic decide_ctrl_changed;
  logic [DEC_BUF_BITS-1:0] engine_dec_rd_buf;
  logic [BANKS-1:0] engine_dec_rd_bank_en;
  logic [BANKS-1:0][ROW_BITS-1:0] engine_dec_rd_row;
  logic [BANKS-1:0][P*GF_BITS-1:0] dec_engine_rd_data;
  logic [DEC_BUF_BITS-1:0] engine_dec_wr_buf;
  logic [BANKS-1:0] engine_dec_wr_bank_en;
  logic [BANKS-1:0][ROW_BITS-1:0] engine_dec_wr_row;
  logic [BANKS-1:0][P*GF_BITS-1:0] engine_dec_wr_data;

  // Check nodes
  logic align_cnp_start;
  logic [DC_MAX-1:0][GF_BITS-1:0] align_cnp_coef;
  logic [P-1:0][DC_MAX-1:0] align_cnp_certain_zero;
  couple_t [P-1:0][DC_MAX-1:0] align_cnp_couple;
  // Every check node runs in step, so check node 0 marks the slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [P-1:0] cnp_out_start;
  /* verilator lint_on UNUSEDSIGNAL */
  couple_t [P-1:0][DC_MAX-1:0] cnp_out_couple;
  logic [P-1:0][GF_BITS-1:0] cnp_out_parity;

  // Write-back nets
  logic engine_c2v_wr_row;
  logic [BANKS-1:0] engine_c2v_wr_bank_en;
  logic [BANKS-1:0][C2V_ADDR_BITS-1:0] engine_c2v_wr_addr;
  couple_t [BANKS-1:0][P-1:0] engine_c2v_wr_data;
  logic write_ctrl_done;
  logic write_ctrl_release;
  logic write_ctrl_release_frame;
  logic write_ctrl_parity_valid;
  logic write_ctrl_parity_frame;
  logic write_ctrl_parity_bad;

  // Iteration control
  bal_iter_ctrl #(
      .BUILD(BUILD)
  ) u_iter_ctrl (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .scheduler_core_job_valid   (scheduler_core_job_valid),
      .scheduler_core_job_ready   (scheduler_core_job_ready),
      .scheduler_core_job         (scheduler_core_job),
      .scheduler_core_abort_valid (scheduler_core_abort_valid),
      .scheduler_core_abort_job   (scheduler_core_abort_job),
      .core_scheduler_result_valid(core_scheduler_result_valid),
      .core_scheduler_result_ready(core_scheduler_result_ready),
      .core_scheduler_result      (core_scheduler_result),
      .core_code_rd_valid         (core_code_rd_valid),
      .core_code_rd_slot          (core_code_rd_slot),
      .code_core_rd_data          (code_core_rd_data),
      .ctrl_load_valid            (ctrl_load_valid),
      .ctrl_load_ready            (ctrl_load_ready),
      .ctrl_load                  (ctrl_load),
      .ctrl_load_abort            (ctrl_load_abort),
      .load_ctrl_done_valid       (load_ctrl_done_valid),
      .load_ctrl_done_ready       (load_ctrl_done_ready),
      .load_ctrl_done             (load_ctrl_done),
      .ctrl_out_valid             (ctrl_out_valid),
      .ctrl_out_ready             (ctrl_out_ready),
      .ctrl_out                   (ctrl_out),
      .out_ctrl_done_valid        (out_ctrl_done_valid),
      .out_ctrl_done_ready        (out_ctrl_done_ready),
      .out_ctrl_done              (out_ctrl_done),
      .ctrl_addr_req_valid        (ctrl_addr_req_valid),
      .ctrl_addr_req              (ctrl_addr_req),
      .addr_slot_valid            (addr_slot_valid),
      .addr_slot_phases_m1        (addr_slot.phases_m1),
      .decide_ctrl_valid          (decide_ctrl_valid),
      .decide_ctrl_frame          (decide_ctrl_frame),
      .decide_ctrl_changed        (decide_ctrl_changed),
      .write_ctrl_parity_valid    (write_ctrl_parity_valid),
      .write_ctrl_parity_frame    (write_ctrl_parity_frame),
      .write_ctrl_parity_bad      (write_ctrl_parity_bad),
      .write_ctrl_done            (write_ctrl_done),
      .write_ctrl_release         (write_ctrl_release),
      .write_ctrl_release_frame   (write_ctrl_release_frame),
      .core_stats_busy            (core_stats_busy),
      .core_stats_iter_valid      (core_stats_iter_valid),
      .core_stats_iterations      (core_stats_iterations)
  );

  // Slot addresses and context
  bal_addr_gen #(
      .BUILD(BUILD)
  ) u_addr_gen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_addr_req_valid (ctrl_addr_req_valid),
      .ctrl_addr_req       (ctrl_addr_req),
      .addr_slot_valid     (addr_slot_valid),
      .addr_slot           (addr_slot),
      .addr_slot_col       (addr_slot_col),
      .addr_slot_known_zero(addr_slot_known_zero),
      .addr_slot_coef      (addr_slot_coef)
  );

  bal_slot_ring #(
      .BUILD(BUILD)
  ) u_ring (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .addr_ring_valid       (addr_slot_valid),
      .addr_ring_slot        (addr_slot),
      .addr_ring_column      (addr_slot_col),
      .addr_ring_known_zero  (addr_slot_known_zero),
      .addr_ring_coefficient (addr_slot_coef),
      .read_ring_tag         (read_ring_tag),
      .ring_read_slot        (ring_read_slot),
      .ring_read_column      (ring_read_col),
      .ring_read_known_zero  (ring_read_known_zero),
      .decide_ring_tag       (decide_ring_tag),
      .ring_decide_slot      (ring_decide_slot),
      .ring_decide_column    (ring_decide_col),
      .align_ring_tag        (align_ring_tag),
      .ring_align_slot       (ring_align_slot),
      .ring_align_column     (ring_align_col),
      .ring_align_known_zero (ring_align_known_zero),
      .ring_align_coefficient(ring_align_coef),
      .write_ring_tag        (write_ring_tag),
      .ring_write_slot       (ring_write_slot),
      .ring_write_column     (ring_write_col)
  );

  // Intrinsic and message reads
  bal_slot_read #(
      .BUILD(BUILD)
  ) u_read (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .addr_read_start            (addr_slot_valid),
      .read_busy                  (read_busy),
      .read_ring_tag              (read_ring_tag),
      .ring_read_slot             (ring_read_slot),
      .ring_read_col              (ring_read_col),
      .ring_read_known_zero       (ring_read_known_zero),
      .engine_intrinsic_rd_valid  (engine_intrinsic_rd_valid),
      .engine_intrinsic_rd_buf    (engine_intrinsic_rd_buf),
      .engine_intrinsic_rd_bank_en(engine_intrinsic_rd_bank_en),
      .engine_intrinsic_rd_addr   (engine_intrinsic_rd_addr),
      .intrinsic_engine_rd_data   (intrinsic_engine_rd_data),
      .engine_c2v_rd_row          (engine_c2v_rd_row),
      .engine_c2v_rd_bank_en      (engine_c2v_rd_bank_en),
      .engine_c2v_rd_addr         (engine_c2v_rd_addr),
      .c2v_engine_rd_data         (c2v_engine_rd_data),
      .read_vnp_start             (read_vnp_start),
      .read_vnp_intrinsic         (read_vnp_intrinsic),
      .read_vnp_c2v               (read_vnp_c2v),
      .read_vnp_no_message        (read_vnp_no_message),
      .read_vnp_known_zero        (read_vnp_known_zero),
      .read_vnp_offset            (read_vnp_offset)
  );

  bal_intr_mem #(
      .BUILD(BUILD)
  ) u_intrinsic_mem (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .engine_intrinsic_rd_valid  (engine_intrinsic_rd_valid),
      .engine_intrinsic_rd_buf    (engine_intrinsic_rd_buf),
      .engine_intrinsic_rd_bank_en(engine_intrinsic_rd_bank_en),
      .engine_intrinsic_rd_addr   (engine_intrinsic_rd_addr),
      .intrinsic_engine_rd_data   (intrinsic_engine_rd_data),
      .load_intrinsic_wr_valid    (load_intrinsic_wr_valid),
      .load_intrinsic_wr_buf      (load_intrinsic_wr_buf),
      .load_intrinsic_wr_bank_en  (load_intrinsic_wr_bank_en),
      .load_intrinsic_wr_addr     (load_intrinsic_wr_addr),
      .load_intrinsic_wr_data     (load_intrinsic_wr_data)
  );

  bal_c2v_mem #(
      .BUILD(BUILD)
  ) u_c2v_mem (
      .clk                  (clk),
      .engine_c2v_rd_row    (engine_c2v_rd_row),
      .engine_c2v_rd_bank_en(engine_c2v_rd_bank_en),
      .engine_c2v_rd_addr   (engine_c2v_rd_addr),
      .c2v_engine_rd_data   (c2v_engine_rd_data),
      .engine_c2v_wr_row    (engine_c2v_wr_row),
      .engine_c2v_wr_bank_en(engine_c2v_wr_bank_en),
      .engine_c2v_wr_addr   (engine_c2v_wr_addr),
      .engine_c2v_wr_data   (engine_c2v_wr_data)
  );

  // Variable node lanes, one group per column
  // Each build has its own fixed-size wrappers, which the simulation build
  // compiles once as hierarchical blocks instead of once per instance.
  for (genvar c = 0; c < DC_MAX; c++) begin : g_column
    if (BUILD == BUILD_LARGE) begin : g_large
      bal_vnp_column_large u_vnp_column (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_start     (read_vnp_start[c]),
          .in_intrinsic (read_vnp_intrinsic[c]),
          .in_c2v       (read_vnp_c2v[c]),
          .in_no_message(read_vnp_no_message),
          .in_known_zero(read_vnp_known_zero[c]),
          .in_offset    (read_vnp_offset),
          .out_start    (vnp_out_start[c]),
          .out_couple   (vnp_out_couple[c]),
          .out_decision (vnp_out_decision[c])
      );
    end else begin : g_small
      bal_vnp_column_small u_vnp_column (
          .clk          (clk),
          .rst_n        (rst_n),
          .in_start     (read_vnp_start[c]),
          .in_intrinsic (read_vnp_intrinsic[c]),
          .in_c2v       (read_vnp_c2v[c]),
          .in_no_message(read_vnp_no_message),
          .in_known_zero(read_vnp_known_zero[c]),
          .in_offset    (read_vnp_offset),
          .out_start    (vnp_out_start[c]),
          .out_couple   (vnp_out_couple[c]),
          .out_decision (vnp_out_decision[c])
      );
    end

    assign vnp_column_start[c] = vnp_out_start[c][0];
  end

  // Decide the symbols
  bal_slot_decide #(
      .BUILD(BUILD)
  ) u_decide (
      .clk                  (clk),
      .rst_n                (rst_n),
      .vnp_decide_start     (vnp_column_start),
      .vnp_decide_decision  (vnp_out_decision),
      .decide_ring_tag      (decide_ring_tag),
      .ring_decide_slot     (ring_decide_slot),
      .ring_decide_col      (ring_decide_col),
      .engine_dec_rd_buf    (engine_dec_rd_buf),
      .engine_dec_rd_bank_en(engine_dec_rd_bank_en),
      .engine_dec_rd_row    (engine_dec_rd_row),
      .dec_engine_rd_data   (dec_engine_rd_data),
      .engine_dec_wr_buf    (engine_dec_wr_buf),
      .engine_dec_wr_bank_en(engine_dec_wr_bank_en),
      .engine_dec_wr_row    (engine_dec_wr_row),
      .engine_dec_wr_data   (engine_dec_wr_data),
      .decide_ctrl_valid    (decide_ctrl_valid),
      .decide_ctrl_frame    (decide_ctrl_frame),
      .decide_ctrl_changed  (decide_ctrl_changed)
  );

  bal_dec_mem #(
      .BUILD(BUILD)
  ) u_dec_mem (
      .clk                  (clk),
      .engine_dec_rd_buf    (engine_dec_rd_buf),
      .engine_dec_rd_bank_en(engine_dec_rd_bank_en),
      .engine_dec_rd_row    (engine_dec_rd_row),
      .dec_engine_rd_data   (dec_engine_rd_data),
      .engine_dec_wr_buf    (engine_dec_wr_buf),
      .engine_dec_wr_bank_en(engine_dec_wr_bank_en),
      .engine_dec_wr_row    (engine_dec_wr_row),
      .engine_dec_wr_data   (engine_dec_wr_data),
      .out_dec_rd_valid     (out_dec_rd_valid),
      .out_dec_rd_buf       (out_dec_rd_buf),
      .out_dec_rd_bank      (out_dec_rd_bank),
      .out_dec_rd_row       (out_dec_rd_row),
      .dec_out_rd_data      (dec_out_rd_data)
  );

  // Alignment into check order
  bal_slot_align #(
      .BUILD(BUILD)
  ) u_align (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .vnp_align_start       (vnp_column_start[0]),
      .vnp_align_couple      (vnp_out_couple),
      .align_ring_tag        (align_ring_tag),
      .ring_align_slot       (ring_align_slot),
      .ring_align_col        (ring_align_col),
      .ring_align_known_zero (ring_align_known_zero),
      .ring_align_coef       (ring_align_coef),
      .align_cnp_start       (align_cnp_start),
      .align_cnp_coef        (align_cnp_coef),
      .align_cnp_certain_zero(align_cnp_certain_zero),
      .align_cnp_couple      (align_cnp_couple)
  );

  // Check nodes
  for (genvar i = 0; i < P; i++) begin : g_cnp
    if (BUILD == BUILD_LARGE) begin : g_large
      bal_cnp_large u_cnp (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_start       (align_cnp_start),
          .in_coef        (align_cnp_coef),
          .in_certain_zero(align_cnp_certain_zero[i]),
          .in_couple      (align_cnp_couple[i]),
          .out_start      (cnp_out_start[i]),
          .out_couple     (cnp_out_couple[i]),
          .out_parity     (cnp_out_parity[i])
      );
    end else begin : g_small
      bal_cnp_small u_cnp (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_start       (align_cnp_start),
          .in_coef        (align_cnp_coef),
          .in_certain_zero(align_cnp_certain_zero[i]),
          .in_couple      (align_cnp_couple[i]),
          .out_start      (cnp_out_start[i]),
          .out_couple     (cnp_out_couple[i]),
          .out_parity     (cnp_out_parity[i])
      );
    end
  end

  // Write back the messages
  bal_slot_write #(
      .BUILD(BUILD)
  ) u_write (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cnp_write_start         (cnp_out_start[0]),
      .cnp_write_couple        (cnp_out_couple),
      .cnp_write_parity        (cnp_out_parity),
      .write_ring_tag          (write_ring_tag),
      .ring_write_slot         (ring_write_slot),
      .ring_write_col          (ring_write_col),
      .engine_c2v_wr_row       (engine_c2v_wr_row),
      .engine_c2v_wr_bank_en   (engine_c2v_wr_bank_en),
      .engine_c2v_wr_addr      (engine_c2v_wr_addr),
      .engine_c2v_wr_data      (engine_c2v_wr_data),
      .write_ctrl_done         (write_ctrl_done),
      .write_ctrl_release      (write_ctrl_release),
      .write_ctrl_release_frame(write_ctrl_release_frame),
      .write_ctrl_parity_valid (write_ctrl_parity_valid),
      .write_ctrl_parity_frame (write_ctrl_parity_frame),
      .write_ctrl_parity_bad   (write_ctrl_parity_bad)
  );

  // Load the frames
  bal_loader #(
      .BUILD(BUILD)
  ) u_loader (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_load_valid          (ctrl_load_valid),
      .ctrl_load_ready          (ctrl_load_ready),
      .ctrl_load                (ctrl_load),
      .ctrl_load_abort          (ctrl_load_abort),
      .load_ctrl_done_valid     (load_ctrl_done_valid),
      .load_ctrl_done_ready     (load_ctrl_done_ready),
      .load_ctrl_done           (load_ctrl_done),
      .core_regs_table_sel      (core_regs_table_sel),
      .regs_core_table          (regs_core_table),
      .core_dma_rd_req_valid    (core_dma_rd_req_valid),
      .core_dma_rd_req_ready    (core_dma_rd_req_ready),
      .core_dma_rd_req          (core_dma_rd_req),
      .dma_core_rd_valid        (dma_core_rd_valid),
      .dma_core_rd_ready        (dma_core_rd_ready),
      .dma_core_rd_data         (dma_core_rd_data),
      .dma_core_rd_last         (dma_core_rd_last),
      .dma_core_rd_error        (dma_core_rd_error),
      .load_intrinsic_wr_valid  (load_intrinsic_wr_valid),
      .load_intrinsic_wr_buf    (load_intrinsic_wr_buf),
      .load_intrinsic_wr_bank_en(load_intrinsic_wr_bank_en),
      .load_intrinsic_wr_addr   (load_intrinsic_wr_addr),
      .load_intrinsic_wr_data   (load_intrinsic_wr_data),
      .load_channel_hd_wr_valid (load_channel_hd_wr_valid),
      .load_channel_hd_wr_buf   (load_channel_hd_wr_buf),
      .load_channel_hd_wr_bank  (load_channel_hd_wr_bank),
      .load_channel_hd_wr_row   (load_channel_hd_wr_row),
      .load_channel_hd_wr_data  (load_channel_hd_wr_data)
  );

  bal_chd_mem #(
      .BUILD(BUILD)
  ) u_channel_hd_mem (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .load_channel_hd_wr_valid(load_channel_hd_wr_valid),
      .load_channel_hd_wr_buf  (load_channel_hd_wr_buf),
      .load_channel_hd_wr_bank (load_channel_hd_wr_bank),
      .load_channel_hd_wr_row  (load_channel_hd_wr_row),
      .load_channel_hd_wr_data (load_channel_hd_wr_data),
      .out_channel_hd_rd_valid (out_channel_hd_rd_valid),
      .out_channel_hd_rd_buf   (out_channel_hd_rd_buf),
      .out_channel_hd_rd_bank  (out_channel_hd_rd_bank),
      .out_channel_hd_rd_row   (out_channel_hd_rd_row),
      .channel_hd_out_rd_data  (channel_hd_out_rd_data)
  );

  // Output writer
  bal_output #(
      .BUILD(BUILD)
  ) u_output (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_out_valid         (ctrl_out_valid),
      .ctrl_out_ready         (ctrl_out_ready),
      .ctrl_out               (ctrl_out),
      .out_ctrl_done_valid    (out_ctrl_done_valid),
      .out_ctrl_done_ready    (out_ctrl_done_ready),
      .out_ctrl_done          (out_ctrl_done),
      .out_dec_rd_valid       (out_dec_rd_valid),
      .out_dec_rd_buf         (out_dec_rd_buf),
      .out_dec_rd_bank        (out_dec_rd_bank),
      .out_dec_rd_row         (out_dec_rd_row),
      .dec_out_rd_data        (dec_out_rd_data),
      .out_channel_hd_rd_valid(out_channel_hd_rd_valid),
      .out_channel_hd_rd_buf  (out_channel_hd_rd_buf),
      .out_channel_hd_rd_bank (out_channel_hd_rd_bank),
      .out_channel_hd_rd_row  (out_channel_hd_rd_row),
      .channel_hd_out_rd_data (channel_hd_out_rd_data),
      .core_dma_wr_req_valid  (core_dma_wr_req_valid),
      .core_dma_wr_req_ready  (core_dma_wr_req_ready),
      .core_dma_wr_req        (core_dma_wr_req),
      .core_dma_wr_valid      (core_dma_wr_valid),
      .core_dma_wr_ready      (core_dma_wr_ready),
      .core_dma_wr_data       (core_dma_wr_data),
      .core_dma_wr_last       (core_dma_wr_last),
      .dma_core_wr_done       (dma_core_wr_done),
      .dma_core_wr_error      (dma_core_wr_error)
  );

endmodule
