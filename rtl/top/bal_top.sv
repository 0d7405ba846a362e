// Ballater-LDPC top level

module bal_top
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic [               2:0] s_axil_awprot,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    output logic [               1:0] s_axil_bresp,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic [               2:0] s_axil_arprot,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [   AXI_ID_BITS-1:0] m_axi_awid,
    output logic [ AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    output logic [ AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [ AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    input  logic [   AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    output logic [   AXI_ID_BITS-1:0] m_axi_arid,
    output logic [ AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    input  logic [   AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [ AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    output logic                      rr_req_valid,
    input  logic                      rr_req_ready,
    output logic [    RR_ID_BITS-1:0] rr_req_id,
    output logic [   RR_DIE_BITS-1:0] rr_req_die,
    output logic [ RR_BLOCK_BITS-1:0] rr_req_block,
    output logic [  RR_PAGE_BITS-1:0] rr_req_page,
    output logic [RR_THRESH_BITS-1:0] rr_req_thresh,
    input  logic                      rr_rsp_valid,
    output logic                      rr_rsp_ready,
    input  logic [    RR_ID_BITS-1:0] rr_rsp_id,
    input  logic                      rr_rsp_error,
    input  logic [ AXI_ADDR_BITS-1:0] rr_rsp_addr,
    output logic                      rr_rel_valid,
    input  logic                      rr_rel_ready,
    output logic [ AXI_ADDR_BITS-1:0] rr_rel_addr,
    output logic                      irq
);

  localparam int unsigned CORES = build_cores(BUILD);
  localparam int unsigned CLIENTS = build_dma_clients(BUILD);
  localparam int unsigned READERS = CORES + 1;
  localparam int unsigned READER_ENCODER = CORES;

  logic                                                    rst_n_sync;
  logic                                                    live_q;

  // Register block
  logic                                                    ctrl_enable;
  logic                                                    ctrl_halt;
  logic                                                    dma_idle;
  logic        [          RINGS-1:0][   AXI_ADDR_BITS-1:0] sq_base;
  logic        [          RINGS-1:0][  RING_SIZE_BITS-1:0] sq_size;
  logic        [          RINGS-1:0][ RING_INDEX_BITS-1:0] sq_tail;
  logic        [          RINGS-1:0][RING_WEIGHT_BITS-1:0] sq_weight;
  logic        [          RINGS-1:0]                       sq_reset;
  logic        [          RINGS-1:0]                       sq_restart;
  logic        [          RINGS-1:0][ RING_INDEX_BITS-1:0] sq_head;
  logic        [          RINGS-1:0]                       sq_stopped;
  logic        [          RINGS-1:0]                       sq_busy;
  logic                                                    fetch_error;
  logic        [  AXI_ADDR_BITS-1:0]                       cq_base;
  logic        [ RING_SIZE_BITS-1:0]                       cq_size;
  logic        [RING_INDEX_BITS-1:0]                       cq_head;
  logic                                                    cq_reset;
  logic                                                    cq_retry;
  logic        [RING_INDEX_BITS-1:0]                       cq_tail;
  logic                                                    cq_stalled;
  logic                                                    cq_holding;
  logic                                                    cq_error;
  logic                                                    commit_valid;
  cpl_record_t                                             commit_record;
  logic                                                    stats_clear;
  logic                                                    stats_rd_request;
  stat_sel_t                                               stats_rd_sel;
  logic                                                    stats_rd_valid;
  logic        [ AXIL_DATA_BITS-1:0]                       stats_rd_data;
  logic                                                    abort_valid;
  logic                                                    abort_ready;
  logic        [       TAG_BITS-1:0]                       abort_tag;
  logic                                                    table_hold;
  logic        [ JOB_COUNT_BITS-1:0]                       jobs;
  logic                                                    code_wr_valid;
  logic        [ CODE_SLOT_BITS-1:0]                       code_wr_slot;
  code_slot_t                                              code_wr_data;
  logic                                                    code_wr_refused;
  logic        [     CODE_SLOTS-1:0]                       slot_valid;
  logic        [     CODE_SLOTS-1:0][  LLR_TABLE_BITS-1:0] slot_hard_table;
  logic        [     CODE_SLOTS-1:0]                       slot_busy;
  logic        [          CORES-1:0][  LLR_TABLE_BITS-1:0] table_sel;
  llr_table_t  [          CORES-1:0]                       table_data;
  logic        [          CORES-1:0]                       core_busy;
  logic        [  RR_EPOCH_BITS-1:0]                       rr_epoch;
  logic                                                    rr_epoch_write;
  logic        [RR_TIMEOUT_BITS-1:0]                       rr_timeout;
  logic                                                    rr_stale;
  logic                                                    rr_offered;
  logic        [     LLR_TABLES-1:0]                       llr_busy;
  logic                                                    recover_busy;
  ladder_t                                                 ladder;

  // Job table to recovery sequencer
  logic                                                    recovery_entry_available;
  logic        [  RR_ENTRY_BITS-1:0]                       recovery_entry;
  logic                                                    recovery_take_valid;
  logic        [       JOB_BITS-1:0]                       recovery_take_job;
  logic                                                    recovery_start_valid;
  logic        [  RR_ENTRY_BITS-1:0]                       recovery_start_entry;
  logic        [    RR_DIE_BITS-1:0]                       recovery_start_die;
  logic        [  RR_BLOCK_BITS-1:0]                       recovery_start_block;
  logic        [   RR_PAGE_BITS-1:0]                       recovery_start_page;
  logic                                                    recovery_ready_valid;
  logic                                                    recovery_ready_ready;
  logic        [       JOB_BITS-1:0]                       recovery_ready_job;
  logic                                                    recovery_src_valid;
  logic        [  RR_ENTRY_BITS-1:0]                       recovery_src_entry;
  logic        [      READS_MAX-1:0][   AXI_ADDR_BITS-1:0] recovery_src;
  logic                                                    recovery_next_valid;
  logic        [  RR_ENTRY_BITS-1:0]                       recovery_next_entry;
  logic        [     RR_ENTRIES-1:0]                       recovery_end;
  logic                                                    recovery_fail_valid;
  logic                                                    recovery_fail_ready;
  logic        [  RR_ENTRY_BITS-1:0]                       recovery_fail_entry;
  logic        [       JOB_BITS-1:0]                       recovery_fail_job;
  logic                                                    recovery_fail_timeout;
  logic        [     RR_ENTRIES-1:0]                       recovery_failed;
  logic                                                    recovery_req_valid;
  logic                                                    recovery_rsp_ready;
  logic                                                    recovery_release_valid;

  // Fetch to job table, job table to writer
  logic                                                    desc_valid;
  logic                                                    desc_ready;
  desc_t                                                   desc;
  logic                                                    desc_invalid;
  logic        [ JOB_COUNT_BITS-1:0]                       free_entries;
  logic                                                    record_valid;
  logic                                                    record_ready;
  cpl_record_t                                             record;

  // Units
  logic        [          CORES-1:0]                       core_job_valid;
  logic        [          CORES-1:0]                       core_job_ready;
  core_job_t   [          CORES-1:0]                       core_job;
  logic        [          CORES-1:0]                       core_abort_valid;
  logic        [          CORES-1:0][        JOB_BITS-1:0] core_abort_job;
  logic        [          CORES-1:0]                       core_result_valid;
  logic        [          CORES-1:0]                       core_result_ready;
  job_result_t [          CORES-1:0]                       core_result;
  logic        [          CORES-1:0]                       core_result_fire;
  logic                                                    enc_job_valid;
  logic                                                    enc_job_ready;
  enc_job_t                                                enc_job;
  logic                                                    enc_abort_valid;
  logic        [       JOB_BITS-1:0]                       enc_abort_job;
  logic                                                    enc_result_valid;
  logic                                                    enc_result_ready;
  job_result_t                                             enc_result;
  logic        [        READERS-1:0]                       code_rd_valid;
  logic        [        READERS-1:0][  CODE_SLOT_BITS-1:0] code_rd_slot;
  code_slot_t  [        READERS-1:0]                       code_rd_data;

  // DMA clients
  logic        [        CLIENTS-1:0]                       rd_req_valid;
  logic        [        CLIENTS-1:0]                       rd_req_ready;
  dma_req_t    [        CLIENTS-1:0]                       rd_req;
  logic        [        CLIENTS-1:0]                       rd_valid;
  logic        [        CLIENTS-1:0]                       rd_ready;
  logic        [        CLIENTS-1:0][   AXI_DATA_BITS-1:0] rd_data;
  logic        [        CLIENTS-1:0]                       rd_last;
  logic        [        CLIENTS-1:0]                       rd_error;
  logic        [        CLIENTS-1:0]                       wr_req_valid;
  logic        [        CLIENTS-1:0]                       wr_req_ready;
  dma_req_t    [        CLIENTS-1:0]                       wr_req;
  logic        [        CLIENTS-1:0]                       wr_valid;
  logic        [        CLIENTS-1:0]                       wr_ready;
  logic        [        CLIENTS-1:0][   AXI_DATA_BITS-1:0] wr_data;
  logic        [        CLIENTS-1:0]                       wr_last;
  logic        [        CLIENTS-1:0]                       wr_done;
  logic        [        CLIENTS-1:0]                       wr_error;

  // AXI master before port gates
  logic                                                    dma_awvalid;
  logic                                                    dma_wvalid;
  logic                                                    dma_bready;
  logic                                                    dma_arvalid;
  logic                                                    dma_rready;

  // Reset release
  bal_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Keep the AXI master closed in reset and the cycle after
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign m_axi_awvalid = dma_awvalid && live_q;
  assign m_axi_wvalid  = dma_wvalid && live_q;
  assign m_axi_bready  = dma_bready && live_q;
  assign m_axi_arvalid = dma_arvalid && live_q;
  assign m_axi_rready  = dma_rready && live_q;

  // Keep the re-read port closed in reset and the cycle after
  assign rr_req_valid  = recovery_req_valid && live_q;
  assign rr_rsp_ready  = recovery_rsp_ready && live_q;
  assign rr_rel_valid  = recovery_release_valid && live_q;

  bal_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awprot              (s_axil_awprot),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arprot              (s_axil_arprot),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .irq                        (irq),
      .regs_ctrl_enable           (ctrl_enable),
      .regs_ctrl_halt             (ctrl_halt),
      .dma_regs_idle              (dma_idle),
      .regs_fetch_sq_base         (sq_base),
      .regs_fetch_sq_size         (sq_size),
      .regs_fetch_sq_tail         (sq_tail),
      .regs_fetch_sq_weight       (sq_weight),
      .regs_fetch_sq_reset        (sq_reset),
      .regs_fetch_sq_restart      (sq_restart),
      .fetch_regs_sq_head         (sq_head),
      .fetch_regs_sq_stopped      (sq_stopped),
      .fetch_regs_sq_busy         (sq_busy),
      .fetch_regs_error           (fetch_error),
      .regs_cpl_base              (cq_base),
      .regs_cpl_size              (cq_size),
      .regs_cpl_head              (cq_head),
      .regs_cpl_reset             (cq_reset),
      .regs_cpl_retry             (cq_retry),
      .cpl_regs_tail              (cq_tail),
      .cpl_regs_stalled           (cq_stalled),
      .cpl_regs_holding           (cq_holding),
      .cpl_regs_error             (cq_error),
      .regs_job_table_abort_valid (abort_valid),
      .job_table_regs_abort_ready (abort_ready),
      .regs_job_table_abort_tag   (abort_tag),
      .regs_job_table_hold        (table_hold),
      .job_table_regs_jobs        (jobs),
      .regs_code_wr_valid         (code_wr_valid),
      .regs_code_wr_slot          (code_wr_slot),
      .regs_code_wr_data          (code_wr_data),
      .code_regs_wr_refused       (code_wr_refused),
      .code_regs_slot_valid       (slot_valid),
      .job_table_regs_slot_busy   (slot_busy),
      .core_regs_table_sel        (table_sel),
      .regs_core_table            (table_data),
      .regs_recovery_epoch        (rr_epoch),
      .regs_recovery_epoch_write  (rr_epoch_write),
      .regs_recovery_timeout      (rr_timeout),
      .recovery_regs_req_offered  (rr_offered),
      .job_table_regs_llr_busy    (llr_busy),
      .job_table_regs_recover_busy(recover_busy),
      .regs_ladder                (ladder),
      .regs_stats_clear           (stats_clear),
      .regs_stats_rd_valid        (stats_rd_request),
      .regs_stats_rd_sel          (stats_rd_sel),
      .stats_regs_rd_valid        (stats_rd_valid),
      .stats_regs_rd_data         (stats_rd_data)
  );

  // Statistics
  assign core_result_fire = core_result_valid & core_result_ready;

  bal_stats #(
      .BUILD(BUILD)
  ) u_stats (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .regs_stats_clear       (stats_clear),
      .regs_stats_rd_valid    (stats_rd_request),
      .regs_stats_rd_sel      (stats_rd_sel),
      .stats_regs_rd_valid    (stats_rd_valid),
      .stats_regs_rd_data     (stats_rd_data),
      .cpl_stats_commit_valid (commit_valid),
      .cpl_stats_commit_record(commit_record),
      .core_stats_result      (core_result),
      .core_stats_result_valid(core_result_fire),
      .core_stats_busy        (core_busy),
      .recovery_stats_stale   (rr_stale)
  );

  bal_code_table #(
      .READERS(READERS)
  ) u_code_table (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .regs_code_wr_valid      (code_wr_valid),
      .regs_code_wr_slot       (code_wr_slot),
      .regs_code_wr_data       (code_wr_data),
      .code_regs_wr_refused    (code_wr_refused),
      .job_table_code_slot_busy(slot_busy),
      .code_slot_valid         (slot_valid),
      .code_slot_hard_table    (slot_hard_table),
      .rd_valid                (code_rd_valid),
      .rd_slot                 (code_rd_slot),
      .rd_data                 (code_rd_data)
  );

  bal_ring_fetch u_ring_fetch (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .regs_ctrl_enable            (ctrl_enable),
      .regs_ctrl_halt              (ctrl_halt),
      .regs_fetch_sq_base          (sq_base),
      .regs_fetch_sq_size          (sq_size),
      .regs_fetch_sq_tail          (sq_tail),
      .regs_fetch_sq_weight        (sq_weight),
      .regs_fetch_sq_reset         (sq_reset),
      .regs_fetch_sq_restart       (sq_restart),
      .fetch_regs_sq_head          (sq_head),
      .fetch_regs_sq_stopped       (sq_stopped),
      .fetch_regs_sq_busy          (sq_busy),
      .fetch_regs_error            (fetch_error),
      .code_slot_valid             (slot_valid),
      .ladder_length               (ladder.length),
      .job_table_fetch_free        (free_entries),
      .fetch_dma_rd_req_valid      (rd_req_valid[DMA_RD_FETCH]),
      .fetch_dma_rd_req_ready      (rd_req_ready[DMA_RD_FETCH]),
      .fetch_dma_rd_req            (rd_req[DMA_RD_FETCH]),
      .dma_fetch_rd_valid          (rd_valid[DMA_RD_FETCH]),
      .dma_fetch_rd_ready          (rd_ready[DMA_RD_FETCH]),
      .dma_fetch_rd_data           (rd_data[DMA_RD_FETCH]),
      .dma_fetch_rd_last           (rd_last[DMA_RD_FETCH]),
      .dma_fetch_rd_error          (rd_error[DMA_RD_FETCH]),
      .fetch_job_table_desc_valid  (desc_valid),
      .job_table_fetch_desc_ready  (desc_ready),
      .fetch_job_table_desc        (desc),
      .fetch_job_table_desc_invalid(desc_invalid)
  );

  bal_job_table #(
      .BUILD(BUILD)
  ) u_job_table (
      .clk                               (clk),
      .rst_n                             (rst_n_sync),
      .fetch_job_table_desc_valid        (desc_valid),
      .job_table_fetch_desc_ready        (desc_ready),
      .fetch_job_table_desc              (desc),
      .fetch_job_table_desc_invalid      (desc_invalid),
      .job_table_fetch_free              (free_entries),
      .regs_job_table_hold               (table_hold),
      .regs_job_table_abort_valid        (abort_valid),
      .job_table_regs_abort_ready        (abort_ready),
      .regs_job_table_abort_tag          (abort_tag),
      .job_table_regs_jobs               (jobs),
      .job_table_slot_busy               (slot_busy),
      .code_slot_hard_table              (slot_hard_table),
      .scheduler_core_job_valid          (core_job_valid),
      .scheduler_core_job_ready          (core_job_ready),
      .scheduler_core_job                (core_job),
      .scheduler_core_abort_valid        (core_abort_valid),
      .scheduler_core_abort_job          (core_abort_job),
      .core_scheduler_result_valid       (core_result_valid),
      .core_scheduler_result_ready       (core_result_ready),
      .core_scheduler_result             (core_result),
      .scheduler_enc_job_valid           (enc_job_valid),
      .scheduler_enc_job_ready           (enc_job_ready),
      .scheduler_enc_job                 (enc_job),
      .scheduler_enc_abort_valid         (enc_abort_valid),
      .scheduler_enc_abort_job           (enc_abort_job),
      .enc_scheduler_result_valid        (enc_result_valid),
      .enc_scheduler_result_ready        (enc_result_ready),
      .enc_scheduler_result              (enc_result),
      .job_table_cpl_valid               (record_valid),
      .cpl_job_table_ready               (record_ready),
      .job_table_cpl_record              (record),
      .regs_ladder                       (ladder),
      .job_table_regs_llr_busy           (llr_busy),
      .job_table_regs_recover_busy       (recover_busy),
      .recovery_job_table_entry_available(recovery_entry_available),
      .recovery_job_table_entry          (recovery_entry),
      .job_table_recovery_take_valid     (recovery_take_valid),
      .job_table_recovery_take_job       (recovery_take_job),
      .job_table_recovery_start_valid    (recovery_start_valid),
      .job_table_recovery_start_entry    (recovery_start_entry),
      .job_table_recovery_start_die      (recovery_start_die),
      .job_table_recovery_start_block    (recovery_start_block),
      .job_table_recovery_start_page     (recovery_start_page),
      .recovery_job_table_ready_valid    (recovery_ready_valid),
      .job_table_recovery_ready_ready    (recovery_ready_ready),
      .recovery_job_table_ready_job      (recovery_ready_job),
      .job_table_recovery_src_valid      (recovery_src_valid),
      .job_table_recovery_src_entry      (recovery_src_entry),
      .recovery_job_table_src            (recovery_src),
      .job_table_recovery_next_valid     (recovery_next_valid),
      .job_table_recovery_next_entry     (recovery_next_entry),
      .job_table_recovery_end            (recovery_end),
      .recovery_job_table_fail_valid     (recovery_fail_valid),
      .job_table_recovery_fail_ready     (recovery_fail_ready),
      .recovery_job_table_fail_entry     (recovery_fail_entry),
      .recovery_job_table_fail_job       (recovery_fail_job),
      .recovery_job_table_fail_timeout   (recovery_fail_timeout),
      .recovery_job_table_failed         (recovery_failed)
  );

  bal_recovery u_recovery (
      .clk                               (clk),
      .rst_n                             (rst_n_sync),
      .regs_recovery_halt                (ctrl_halt),
      .regs_recovery_epoch               (rr_epoch),
      .regs_recovery_epoch_write         (rr_epoch_write),
      .regs_recovery_timeout             (rr_timeout),
      .regs_ladder                       (ladder),
      .recovery_stats_stale              (rr_stale),
      .recovery_regs_req_offered         (rr_offered),
      .recovery_job_table_entry_available(recovery_entry_available),
      .recovery_job_table_entry          (recovery_entry),
      .job_table_recovery_take_valid     (recovery_take_valid),
      .job_table_recovery_take_job       (recovery_take_job),
      .job_table_recovery_start_valid    (recovery_start_valid),
      .job_table_recovery_start_entry    (recovery_start_entry),
      .job_table_recovery_start_die      (recovery_start_die),
      .job_table_recovery_start_block    (recovery_start_block),
      .job_table_recovery_start_page     (recovery_start_page),
      .recovery_job_table_ready_valid    (recovery_ready_valid),
      .job_table_recovery_ready_ready    (recovery_ready_ready),
      .recovery_job_table_ready_job      (recovery_ready_job),
      .job_table_recovery_src_valid      (recovery_src_valid),
      .job_table_recovery_src_entry      (recovery_src_entry),
      .recovery_job_table_src            (recovery_src),
      .job_table_recovery_next_valid     (recovery_next_valid),
      .job_table_recovery_next_entry     (recovery_next_entry),
      .job_table_recovery_end            (recovery_end),
      .recovery_job_table_fail_valid     (recovery_fail_valid),
      .job_table_recovery_fail_ready     (recovery_fail_ready),
      .recovery_job_table_fail_entry     (recovery_fail_entry),
      .recovery_job_table_fail_job       (recovery_fail_job),
      .recovery_job_table_fail_timeout   (recovery_fail_timeout),
      .recovery_job_table_failed         (recovery_failed),
      .rr_req_valid                      (recovery_req_valid),
      .rr_req_ready                      (rr_req_ready && live_q),
      .rr_req_id                         (rr_req_id),
      .rr_req_die                        (rr_req_die),
      .rr_req_block                      (rr_req_block),
      .rr_req_page                       (rr_req_page),
      .rr_req_threshold                  (rr_req_thresh),
      .rr_rsp_valid                      (rr_rsp_valid && live_q),
      .rr_rsp_ready                      (recovery_rsp_ready),
      .rr_rsp_id                         (rr_rsp_id),
      .rr_rsp_error                      (rr_rsp_error),
      .rr_rsp_addr                       (rr_rsp_addr),
      .rr_release_valid                  (recovery_release_valid),
      .rr_release_ready                  (rr_rel_ready && live_q),
      .rr_release_addr                   (rr_rel_addr)
  );

  bal_cpl_writer u_cpl_writer (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .job_table_cpl_valid   (record_valid),
      .cpl_job_table_ready   (record_ready),
      .job_table_cpl_record  (record),
      .regs_cpl_base         (cq_base),
      .regs_cpl_size         (cq_size),
      .regs_cpl_head         (cq_head),
      .regs_cpl_reset        (cq_reset),
      .regs_cpl_retry        (cq_retry),
      .cpl_regs_tail         (cq_tail),
      .cpl_regs_stalled      (cq_stalled),
      .cpl_regs_holding      (cq_holding),
      .cpl_regs_error        (cq_error),
      .cpl_regs_commit_valid (commit_valid),
      .cpl_regs_commit_record(commit_record),
      .cpl_dma_wr_req_valid  (wr_req_valid[DMA_WR_COMPLETION]),
      .cpl_dma_wr_req_ready  (wr_req_ready[DMA_WR_COMPLETION]),
      .cpl_dma_wr_req        (wr_req[DMA_WR_COMPLETION]),
      .cpl_dma_wr_valid      (wr_valid[DMA_WR_COMPLETION]),
      .cpl_dma_wr_ready      (wr_ready[DMA_WR_COMPLETION]),
      .cpl_dma_wr_data       (wr_data[DMA_WR_COMPLETION]),
      .cpl_dma_wr_last       (wr_last[DMA_WR_COMPLETION]),
      .dma_cpl_wr_done       (wr_done[DMA_WR_COMPLETION]),
      .dma_cpl_wr_error      (wr_error[DMA_WR_COMPLETION])
  );

  bal_encoder #(
      .BUILD(BUILD)
  ) u_encoder (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .scheduler_enc_job_valid   (enc_job_valid),
      .scheduler_enc_job_ready   (enc_job_ready),
      .scheduler_enc_job         (enc_job),
      .scheduler_enc_abort_valid (enc_abort_valid),
      .scheduler_enc_abort_job   (enc_abort_job),
      .enc_scheduler_result_valid(enc_result_valid),
      .enc_scheduler_result_ready(enc_result_ready),
      .enc_scheduler_result      (enc_result),
      .enc_code_rd_valid         (code_rd_valid[READER_ENCODER]),
      .enc_code_rd_slot          (code_rd_slot[READER_ENCODER]),
      .code_enc_rd_data          (code_rd_data[READER_ENCODER]),
      .enc_dma_rd_req_valid      (rd_req_valid[DMA_RD_ENCODER]),
      .enc_dma_rd_req_ready      (rd_req_ready[DMA_RD_ENCODER]),
      .enc_dma_rd_req            (rd_req[DMA_RD_ENCODER]),
      .dma_enc_rd_valid          (rd_valid[DMA_RD_ENCODER]),
      .dma_enc_rd_ready          (rd_ready[DMA_RD_ENCODER]),
      .dma_enc_rd_data           (rd_data[DMA_RD_ENCODER]),
      .dma_enc_rd_last           (rd_last[DMA_RD_ENCODER]),
      .dma_enc_rd_error          (rd_error[DMA_RD_ENCODER]),
      .enc_dma_wr_req_valid      (wr_req_valid[DMA_WR_ENCODER]),
      .enc_dma_wr_req_ready      (wr_req_ready[DMA_WR_ENCODER]),
      .enc_dma_wr_req            (wr_req[DMA_WR_ENCODER]),
      .enc_dma_wr_valid          (wr_valid[DMA_WR_ENCODER]),
      .enc_dma_wr_ready          (wr_ready[DMA_WR_ENCODER]),
      .enc_dma_wr_data           (wr_data[DMA_WR_ENCODER]),
      .enc_dma_wr_last           (wr_last[DMA_WR_ENCODER]),
      .dma_enc_wr_done           (wr_done[DMA_WR_ENCODER]),
      .dma_enc_wr_error          (wr_error[DMA_WR_ENCODER])
  );

  // Decoder cores
  for (genvar c = 0; c < CORES; c++) begin : g_core
    // bal_stats builds the iteration histograms from the result records, so the
    // per-frame iteration port is left for the testbenches to watch
    // verilator lint_off UNUSEDSIGNAL
    logic                 iter_valid;
    logic [ITER_BITS-1:0] iterations;
    // verilator lint_on UNUSEDSIGNAL

    bal_core #(
        .BUILD  (BUILD),
        .CORE_ID(c)
    ) u_core (
        .clk                        (clk),
        .rst_n                      (rst_n_sync),
        .scheduler_core_job_valid   (core_job_valid[c]),
        .scheduler_core_job_ready   (core_job_ready[c]),
        .scheduler_core_job         (core_job[c]),
        .scheduler_core_abort_valid (core_abort_valid[c]),
        .scheduler_core_abort_job   (core_abort_job[c]),
        .core_scheduler_result_valid(core_result_valid[c]),
        .core_scheduler_result_ready(core_result_ready[c]),
        .core_scheduler_result      (core_result[c]),
        .core_code_rd_valid         (code_rd_valid[c]),
        .core_code_rd_slot          (code_rd_slot[c]),
        .code_core_rd_data          (code_rd_data[c]),
        .core_regs_table_sel        (table_sel[c]),
        .regs_core_table            (table_data[c]),
        .core_dma_rd_req_valid      (rd_req_valid[DMA_RD_CORE0+c]),
        .core_dma_rd_req_ready      (rd_req_ready[DMA_RD_CORE0+c]),
        .core_dma_rd_req            (rd_req[DMA_RD_CORE0+c]),
        .dma_core_rd_valid          (rd_valid[DMA_RD_CORE0+c]),
        .dma_core_rd_ready          (rd_ready[DMA_RD_CORE0+c]),
        .dma_core_rd_data           (rd_data[DMA_RD_CORE0+c]),
        .dma_core_rd_last           (rd_last[DMA_RD_CORE0+c]),
        .dma_core_rd_error          (rd_error[DMA_RD_CORE0+c]),
        .core_dma_wr_req_valid      (wr_req_valid[DMA_WR_CORE0+c]),
        .core_dma_wr_req_ready      (wr_req_ready[DMA_WR_CORE0+c]),
        .core_dma_wr_req            (wr_req[DMA_WR_CORE0+c]),
        .core_dma_wr_valid          (wr_valid[DMA_WR_CORE0+c]),
        .core_dma_wr_ready          (wr_ready[DMA_WR_CORE0+c]),
        .core_dma_wr_data           (wr_data[DMA_WR_CORE0+c]),
        .core_dma_wr_last           (wr_last[DMA_WR_CORE0+c]),
        .dma_core_wr_done           (wr_done[DMA_WR_CORE0+c]),
        .dma_core_wr_error          (wr_error[DMA_WR_CORE0+c]),
        .core_stats_busy            (core_busy[c]),
        .core_stats_iter_valid      (iter_valid),
        .core_stats_iterations      (iterations)
    );
  end

  bal_dma #(
      .CLIENTS(CLIENTS)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .halt         (ctrl_halt),
      .idle         (dma_idle),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_last      (rd_last),
      .rd_error     (rd_error),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_done      (wr_done),
      .wr_error     (wr_error),
      .m_axi_awvalid(dma_awvalid),
      .m_axi_awready(m_axi_awready && live_q),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (dma_wvalid),
      .m_axi_wready (m_axi_wready && live_q),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid && live_q),
      .m_axi_bready (dma_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(dma_arvalid),
      .m_axi_arready(m_axi_arready && live_q),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid && live_q),
      .m_axi_rready (dma_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

endmodule
