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
  logic                                                    regs_ctrl_enable;
  logic                                                    regs_ctrl_halt;
  logic                                                    dma_regs_idle;
  logic        [          RINGS-1:0][   AXI_ADDR_BITS-1:0] regs_fetch_sq_base;
  logic        [          RINGS-1:0][  RING_SIZE_BITS-1:0] regs_fetch_sq_size;
  logic        [          RINGS-1:0][ RING_INDEX_BITS-1:0] regs_fetch_sq_tail;
  logic        [          RINGS-1:0][RING_WEIGHT_BITS-1:0] regs_fetch_sq_weight;
  logic        [          RINGS-1:0]                       regs_fetch_sq_reset;
  logic        [          RINGS-1:0]                       regs_fetch_sq_restart;
  logic        [          RINGS-1:0][ RING_INDEX_BITS-1:0] fetch_regs_sq_head;
  logic        [          RINGS-1:0]                       fetch_regs_sq_stopped;
  logic        [          RINGS-1:0]                       fetch_regs_sq_busy;
  logic                                                    fetch_regs_error;
  logic        [  AXI_ADDR_BITS-1:0]                       regs_cpl_base;
  logic        [ RING_SIZE_BITS-1:0]                       regs_cpl_size;
  logic        [RING_INDEX_BITS-1:0]                       regs_cpl_head;
  logic                                                    regs_cpl_reset;
  logic                                                    regs_cpl_retry;
  logic        [RING_INDEX_BITS-1:0]                       cpl_regs_tail;
  logic                                                    cpl_regs_stalled;
  logic                                                    cpl_regs_holding;
  logic                                                    cpl_regs_error;
  logic                                                    cpl_stats_commit_valid;
  cpl_record_t                                             cpl_stats_commit_record;
  logic                                                    regs_stats_clear;
  logic                                                    regs_stats_rd_valid;
  stat_sel_t                                               regs_stats_rd_sel;
  logic                                                    stats_regs_rd_valid;
  logic        [ AXIL_DATA_BITS-1:0]                       stats_regs_rd_data;
  logic                                                    regs_job_table_abort_valid;
  logic                                                    job_table_regs_abort_ready;
  logic        [       TAG_BITS-1:0]                       regs_job_table_abort_tag;
  logic                                                    regs_job_table_hold;
  logic        [ JOB_COUNT_BITS-1:0]                       job_table_regs_jobs;
  logic                                                    regs_code_wr_valid;
  logic        [ CODE_SLOT_BITS-1:0]                       regs_code_wr_slot;
  code_slot_t                                              regs_code_wr_data;
  logic                                                    code_regs_wr_refused;
  logic        [     CODE_SLOTS-1:0]                       code_slot_valid;
  logic        [     CODE_SLOTS-1:0][  LLR_TABLE_BITS-1:0] code_slot_hard_table;
  logic        [     CODE_SLOTS-1:0]                       job_table_slot_busy;
  logic        [          CORES-1:0][  LLR_TABLE_BITS-1:0] core_regs_table_sel;
  llr_table_t  [          CORES-1:0]                       regs_core_table;
  logic        [          CORES-1:0]                       core_stats_busy;
  logic        [  RR_EPOCH_BITS-1:0]                       regs_recovery_epoch;
  logic                                                    regs_recovery_epoch_write;
  logic        [RR_TIMEOUT_BITS-1:0]                       regs_recovery_timeout;
  logic                                                    recovery_stats_stale;
  logic                                                    recovery_regs_req_offered;
  logic        [     LLR_TABLES-1:0]                       job_table_regs_llr_busy;
  logic                                                    job_table_regs_recover_busy;
  ladder_t                                                 regs_ladder;

  // Job table to recovery sequencer
  logic                                                    recovery_job_table_entry_available;
  logic        [  RR_ENTRY_BITS-1:0]                       recovery_job_table_entry;
  logic                                                    job_table_recovery_take_valid;
  logic        [       JOB_BITS-1:0]                       job_table_recovery_take_job;
  logic                                                    job_table_recovery_start_valid;
  logic        [  RR_ENTRY_BITS-1:0]                       job_table_recovery_start_entry;
  logic        [    RR_DIE_BITS-1:0]                       job_table_recovery_start_die;
  logic        [  RR_BLOCK_BITS-1:0]                       job_table_recovery_start_block;
  logic        [   RR_PAGE_BITS-1:0]                       job_table_recovery_start_page;
  logic                                                    recovery_job_table_ready_valid;
  logic                                                    job_table_recovery_ready_ready;
  logic        [       JOB_BITS-1:0]                       recovery_job_table_ready_job;
  logic                                                    job_table_recovery_src_valid;
  logic        [  RR_ENTRY_BITS-1:0]                       job_table_recovery_src_entry;
  logic        [      READS_MAX-1:0][   AXI_ADDR_BITS-1:0] recovery_job_table_src;
  logic                                                    job_table_recovery_next_valid;
  logic        [  RR_ENTRY_BITS-1:0]                       job_table_recovery_next_entry;
  logic        [     RR_ENTRIES-1:0]                       job_table_recovery_end;
  logic                                                    recovery_job_table_fail_valid;
  logic                                                    job_table_recovery_fail_ready;
  logic        [  RR_ENTRY_BITS-1:0]                       recovery_job_table_fail_entry;
  logic        [       JOB_BITS-1:0]                       recovery_job_table_fail_job;
  logic                                                    recovery_job_table_fail_timeout;
  logic        [     RR_ENTRIES-1:0]                       recovery_job_table_failed;
  logic                                                    recovery_rr_req_valid;
  logic                                                    recovery_rr_rsp_ready;
  logic                                                    recovery_rr_release_valid;

  // Fetch to job table, job table to writer
  logic                                                    fetch_job_table_desc_valid;
  logic                                                    job_table_fetch_desc_ready;
  desc_t                                                   fetch_job_table_desc;
  logic                                                    fetch_job_table_desc_invalid;
  logic        [ JOB_COUNT_BITS-1:0]                       job_table_fetch_free;
  logic                                                    job_table_cpl_valid;
  logic                                                    cpl_job_table_ready;
  cpl_record_t                                             job_table_cpl_record;

  // Unit handshakes
  logic        [          CORES-1:0]                       scheduler_core_job_valid;
  logic        [          CORES-1:0]                       scheduler_core_job_ready;
  core_job_t   [          CORES-1:0]                       scheduler_core_job;
  logic        [          CORES-1:0]                       scheduler_core_abort_valid;
  logic        [          CORES-1:0][        JOB_BITS-1:0] scheduler_core_abort_job;
  logic        [          CORES-1:0]                       core_scheduler_result_valid;
  logic        [          CORES-1:0]                       core_scheduler_result_ready;
  job_result_t [          CORES-1:0]                       core_scheduler_result;
  logic        [          CORES-1:0]                       core_stats_result_valid;
  logic                                                    scheduler_enc_job_valid;
  logic                                                    scheduler_enc_job_ready;
  enc_job_t                                                scheduler_enc_job;
  logic                                                    scheduler_enc_abort_valid;
  logic        [       JOB_BITS-1:0]                       scheduler_enc_abort_job;
  logic                                                    enc_scheduler_result_valid;
  logic                                                    enc_scheduler_result_ready;
  job_result_t                                             enc_scheduler_result;
  logic        [        READERS-1:0]                       unit_code_rd_valid;
  logic        [        READERS-1:0][  CODE_SLOT_BITS-1:0] unit_code_rd_slot;
  code_slot_t  [        READERS-1:0]                       code_unit_rd_data;

  // DMA clients
  logic        [        CLIENTS-1:0]                       client_dma_rd_req_valid;
  logic        [        CLIENTS-1:0]                       dma_client_rd_req_ready;
  dma_req_t    [        CLIENTS-1:0]                       client_dma_rd_req;
  logic        [        CLIENTS-1:0]                       dma_client_rd_valid;
  logic        [        CLIENTS-1:0]                       client_dma_rd_ready;
  logic        [        CLIENTS-1:0][   AXI_DATA_BITS-1:0] dma_client_rd_data;
  logic        [        CLIENTS-1:0]                       dma_client_rd_last;
  logic        [        CLIENTS-1:0]                       dma_client_rd_error;
  logic        [        CLIENTS-1:0]                       client_dma_wr_req_valid;
  logic        [        CLIENTS-1:0]                       dma_client_wr_req_ready;
  dma_req_t    [        CLIENTS-1:0]                       client_dma_wr_req;
  logic        [        CLIENTS-1:0]                       client_dma_wr_valid;
  logic        [        CLIENTS-1:0]                       dma_client_wr_ready;
  logic        [        CLIENTS-1:0][   AXI_DATA_BITS-1:0] client_dma_wr_data;
  logic        [        CLIENTS-1:0]                       client_dma_wr_last;
  logic        [        CLIENTS-1:0]                       dma_client_wr_done;
  logic        [        CLIENTS-1:0]                       dma_client_wr_error;

  // AXI master before port gates
  logic                                                    dma_axi_awvalid;
  logic                                                    dma_axi_wvalid;
  logic                                                    dma_axi_bready;
  logic                                                    dma_axi_arvalid;
  logic                                                    dma_axi_rready;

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

  assign m_axi_awvalid = dma_axi_awvalid && live_q;
  assign m_axi_wvalid  = dma_axi_wvalid && live_q;
  assign m_axi_bready  = dma_axi_bready && live_q;
  assign m_axi_arvalid = dma_axi_arvalid && live_q;
  assign m_axi_rready  = dma_axi_rready && live_q;

  // Keep the re-read port closed in reset and the cycle after
  assign rr_req_valid  = recovery_rr_req_valid && live_q;
  assign rr_rsp_ready  = recovery_rr_rsp_ready && live_q;
  assign rr_rel_valid  = recovery_rr_release_valid && live_q;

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
      .regs_ctrl_enable           (regs_ctrl_enable),
      .regs_ctrl_halt             (regs_ctrl_halt),
      .dma_regs_idle              (dma_regs_idle),
      .regs_fetch_sq_base         (regs_fetch_sq_base),
      .regs_fetch_sq_size         (regs_fetch_sq_size),
      .regs_fetch_sq_tail         (regs_fetch_sq_tail),
      .regs_fetch_sq_weight       (regs_fetch_sq_weight),
      .regs_fetch_sq_reset        (regs_fetch_sq_reset),
      .regs_fetch_sq_restart      (regs_fetch_sq_restart),
      .fetch_regs_sq_head         (fetch_regs_sq_head),
      .fetch_regs_sq_stopped      (fetch_regs_sq_stopped),
      .fetch_regs_sq_busy         (fetch_regs_sq_busy),
      .fetch_regs_error           (fetch_regs_error),
      .regs_cpl_base              (regs_cpl_base),
      .regs_cpl_size              (regs_cpl_size),
      .regs_cpl_head              (regs_cpl_head),
      .regs_cpl_reset             (regs_cpl_reset),
      .regs_cpl_retry             (regs_cpl_retry),
      .cpl_regs_tail              (cpl_regs_tail),
      .cpl_regs_stalled           (cpl_regs_stalled),
      .cpl_regs_holding           (cpl_regs_holding),
      .cpl_regs_error             (cpl_regs_error),
      .regs_job_table_abort_valid (regs_job_table_abort_valid),
      .job_table_regs_abort_ready (job_table_regs_abort_ready),
      .regs_job_table_abort_tag   (regs_job_table_abort_tag),
      .regs_job_table_hold        (regs_job_table_hold),
      .job_table_regs_jobs        (job_table_regs_jobs),
      .regs_code_wr_valid         (regs_code_wr_valid),
      .regs_code_wr_slot          (regs_code_wr_slot),
      .regs_code_wr_data          (regs_code_wr_data),
      .code_regs_wr_refused       (code_regs_wr_refused),
      .code_regs_slot_valid       (code_slot_valid),
      .job_table_regs_slot_busy   (job_table_slot_busy),
      .core_regs_table_sel        (core_regs_table_sel),
      .regs_core_table            (regs_core_table),
      .regs_recovery_epoch        (regs_recovery_epoch),
      .regs_recovery_epoch_write  (regs_recovery_epoch_write),
      .regs_recovery_timeout      (regs_recovery_timeout),
      .recovery_regs_req_offered  (recovery_regs_req_offered),
      .job_table_regs_llr_busy    (job_table_regs_llr_busy),
      .job_table_regs_recover_busy(job_table_regs_recover_busy),
      .regs_ladder                (regs_ladder),
      .regs_stats_clear           (regs_stats_clear),
      .regs_stats_rd_valid        (regs_stats_rd_valid),
      .regs_stats_rd_sel          (regs_stats_rd_sel),
      .stats_regs_rd_valid        (stats_regs_rd_valid),
      .stats_regs_rd_data         (stats_regs_rd_data)
  );

  // Count result handshakes
  assign core_stats_result_valid = core_scheduler_result_valid & core_scheduler_result_ready;

  bal_stats #(
      .BUILD(BUILD)
  ) u_stats (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .regs_stats_clear       (regs_stats_clear),
      .regs_stats_rd_valid    (regs_stats_rd_valid),
      .regs_stats_rd_sel      (regs_stats_rd_sel),
      .stats_regs_rd_valid    (stats_regs_rd_valid),
      .stats_regs_rd_data     (stats_regs_rd_data),
      .cpl_stats_commit_valid (cpl_stats_commit_valid),
      .cpl_stats_commit_record(cpl_stats_commit_record),
      .core_stats_result      (core_scheduler_result),
      .core_stats_result_valid(core_stats_result_valid),
      .core_stats_busy        (core_stats_busy),
      .recovery_stats_stale   (recovery_stats_stale)
  );

  bal_code_table #(
      .READERS(READERS)
  ) u_code_table (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .regs_code_wr_valid      (regs_code_wr_valid),
      .regs_code_wr_slot       (regs_code_wr_slot),
      .regs_code_wr_data       (regs_code_wr_data),
      .code_regs_wr_refused    (code_regs_wr_refused),
      .job_table_code_slot_busy(job_table_slot_busy),
      .code_slot_valid         (code_slot_valid),
      .code_slot_hard_table    (code_slot_hard_table),
      .rd_valid                (unit_code_rd_valid),
      .rd_slot                 (unit_code_rd_slot),
      .rd_data                 (code_unit_rd_data)
  );

  bal_ring_fetch u_ring_fetch (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .regs_ctrl_enable            (regs_ctrl_enable),
      .regs_ctrl_halt              (regs_ctrl_halt),
      .regs_fetch_sq_base          (regs_fetch_sq_base),
      .regs_fetch_sq_size          (regs_fetch_sq_size),
      .regs_fetch_sq_tail          (regs_fetch_sq_tail),
      .regs_fetch_sq_weight        (regs_fetch_sq_weight),
      .regs_fetch_sq_reset         (regs_fetch_sq_reset),
      .regs_fetch_sq_restart       (regs_fetch_sq_restart),
      .fetch_regs_sq_head          (fetch_regs_sq_head),
      .fetch_regs_sq_stopped       (fetch_regs_sq_stopped),
      .fetch_regs_sq_busy          (fetch_regs_sq_busy),
      .fetch_regs_error            (fetch_regs_error),
      .code_slot_valid             (code_slot_valid),
      .ladder_length               (regs_ladder.length),
      .job_table_fetch_free        (job_table_fetch_free),
      .fetch_dma_rd_req_valid      (client_dma_rd_req_valid[DMA_RD_FETCH]),
      .fetch_dma_rd_req_ready      (dma_client_rd_req_ready[DMA_RD_FETCH]),
      .fetch_dma_rd_req            (client_dma_rd_req[DMA_RD_FETCH]),
      .dma_fetch_rd_valid          (dma_client_rd_valid[DMA_RD_FETCH]),
      .dma_fetch_rd_ready          (client_dma_rd_ready[DMA_RD_FETCH]),
      .dma_fetch_rd_data           (dma_client_rd_data[DMA_RD_FETCH]),
      .dma_fetch_rd_last           (dma_client_rd_last[DMA_RD_FETCH]),
      .dma_fetch_rd_error          (dma_client_rd_error[DMA_RD_FETCH]),
      .fetch_job_table_desc_valid  (fetch_job_table_desc_valid),
      .job_table_fetch_desc_ready  (job_table_fetch_desc_ready),
      .fetch_job_table_desc        (fetch_job_table_desc),
      .fetch_job_table_desc_invalid(fetch_job_table_desc_invalid)
  );

  bal_job_table #(
      .BUILD(BUILD)
  ) u_job_table (
      .clk                               (clk),
      .rst_n                             (rst_n_sync),
      .fetch_job_table_desc_valid        (fetch_job_table_desc_valid),
      .job_table_fetch_desc_ready        (job_table_fetch_desc_ready),
      .fetch_job_table_desc              (fetch_job_table_desc),
      .fetch_job_table_desc_invalid      (fetch_job_table_desc_invalid),
      .job_table_fetch_free              (job_table_fetch_free),
      .regs_job_table_hold               (regs_job_table_hold),
      .regs_job_table_abort_valid        (regs_job_table_abort_valid),
      .job_table_regs_abort_ready        (job_table_regs_abort_ready),
      .regs_job_table_abort_tag          (regs_job_table_abort_tag),
      .job_table_regs_jobs               (job_table_regs_jobs),
      .job_table_slot_busy               (job_table_slot_busy),
      .code_slot_hard_table              (code_slot_hard_table),
      .scheduler_core_job_valid          (scheduler_core_job_valid),
      .scheduler_core_job_ready          (scheduler_core_job_ready),
      .scheduler_core_job                (scheduler_core_job),
      .scheduler_core_abort_valid        (scheduler_core_abort_valid),
      .scheduler_core_abort_job          (scheduler_core_abort_job),
      .core_scheduler_result_valid       (core_scheduler_result_valid),
      .core_scheduler_result_ready       (core_scheduler_result_ready),
      .core_scheduler_result             (core_scheduler_result),
      .scheduler_enc_job_valid           (scheduler_enc_job_valid),
      .scheduler_enc_job_ready           (scheduler_enc_job_ready),
      .scheduler_enc_job                 (scheduler_enc_job),
      .scheduler_enc_abort_valid         (scheduler_enc_abort_valid),
      .scheduler_enc_abort_job           (scheduler_enc_abort_job),
      .enc_scheduler_result_valid        (enc_scheduler_result_valid),
      .enc_scheduler_result_ready        (enc_scheduler_result_ready),
      .enc_scheduler_result              (enc_scheduler_result),
      .job_table_cpl_valid               (job_table_cpl_valid),
      .cpl_job_table_ready               (cpl_job_table_ready),
      .job_table_cpl_record              (job_table_cpl_record),
      .regs_ladder                       (regs_ladder),
      .job_table_regs_llr_busy           (job_table_regs_llr_busy),
      .job_table_regs_recover_busy       (job_table_regs_recover_busy),
      .recovery_job_table_entry_available(recovery_job_table_entry_available),
      .recovery_job_table_entry          (recovery_job_table_entry),
      .job_table_recovery_take_valid     (job_table_recovery_take_valid),
      .job_table_recovery_take_job       (job_table_recovery_take_job),
      .job_table_recovery_start_valid    (job_table_recovery_start_valid),
      .job_table_recovery_start_entry    (job_table_recovery_start_entry),
      .job_table_recovery_start_die      (job_table_recovery_start_die),
      .job_table_recovery_start_block    (job_table_recovery_start_block),
      .job_table_recovery_start_page     (job_table_recovery_start_page),
      .recovery_job_table_ready_valid    (recovery_job_table_ready_valid),
      .job_table_recovery_ready_ready    (job_table_recovery_ready_ready),
      .recovery_job_table_ready_job      (recovery_job_table_ready_job),
      .job_table_recovery_src_valid      (job_table_recovery_src_valid),
      .job_table_recovery_src_entry      (job_table_recovery_src_entry),
      .recovery_job_table_src            (recovery_job_table_src),
      .job_table_recovery_next_valid     (job_table_recovery_next_valid),
      .job_table_recovery_next_entry     (job_table_recovery_next_entry),
      .job_table_recovery_end            (job_table_recovery_end),
      .recovery_job_table_fail_valid     (recovery_job_table_fail_valid),
      .job_table_recovery_fail_ready     (job_table_recovery_fail_ready),
      .recovery_job_table_fail_entry     (recovery_job_table_fail_entry),
      .recovery_job_table_fail_job       (recovery_job_table_fail_job),
      .recovery_job_table_fail_timeout   (recovery_job_table_fail_timeout),
      .recovery_job_table_failed         (recovery_job_table_failed)
  );

  bal_recovery u_recovery (
      .clk                               (clk),
      .rst_n                             (rst_n_sync),
      .regs_recovery_halt                (regs_ctrl_halt),
      .regs_recovery_epoch               (regs_recovery_epoch),
      .regs_recovery_epoch_write         (regs_recovery_epoch_write),
      .regs_recovery_timeout             (regs_recovery_timeout),
      .regs_ladder                       (regs_ladder),
      .recovery_stats_stale              (recovery_stats_stale),
      .recovery_regs_req_offered         (recovery_regs_req_offered),
      .recovery_job_table_entry_available(recovery_job_table_entry_available),
      .recovery_job_table_entry          (recovery_job_table_entry),
      .job_table_recovery_take_valid     (job_table_recovery_take_valid),
      .job_table_recovery_take_job       (job_table_recovery_take_job),
      .job_table_recovery_start_valid    (job_table_recovery_start_valid),
      .job_table_recovery_start_entry    (job_table_recovery_start_entry),
      .job_table_recovery_start_die      (job_table_recovery_start_die),
      .job_table_recovery_start_block    (job_table_recovery_start_block),
      .job_table_recovery_start_page     (job_table_recovery_start_page),
      .recovery_job_table_ready_valid    (recovery_job_table_ready_valid),
      .job_table_recovery_ready_ready    (job_table_recovery_ready_ready),
      .recovery_job_table_ready_job      (recovery_job_table_ready_job),
      .job_table_recovery_src_valid      (job_table_recovery_src_valid),
      .job_table_recovery_src_entry      (job_table_recovery_src_entry),
      .recovery_job_table_src            (recovery_job_table_src),
      .job_table_recovery_next_valid     (job_table_recovery_next_valid),
      .job_table_recovery_next_entry     (job_table_recovery_next_entry),
      .job_table_recovery_end            (job_table_recovery_end),
      .recovery_job_table_fail_valid     (recovery_job_table_fail_valid),
      .job_table_recovery_fail_ready     (job_table_recovery_fail_ready),
      .recovery_job_table_fail_entry     (recovery_job_table_fail_entry),
      .recovery_job_table_fail_job       (recovery_job_table_fail_job),
      .recovery_job_table_fail_timeout   (recovery_job_table_fail_timeout),
      .recovery_job_table_failed         (recovery_job_table_failed),
      .rr_req_valid                      (recovery_rr_req_valid),
      .rr_req_ready                      (rr_req_ready && live_q),
      .rr_req_id                         (rr_req_id),
      .rr_req_die                        (rr_req_die),
      .rr_req_block                      (rr_req_block),
      .rr_req_page                       (rr_req_page),
      .rr_req_threshold                  (rr_req_thresh),
      .rr_rsp_valid                      (rr_rsp_valid && live_q),
      .rr_rsp_ready                      (recovery_rr_rsp_ready),
      .rr_rsp_id                         (rr_rsp_id),
      .rr_rsp_error                      (rr_rsp_error),
      .rr_rsp_addr                       (rr_rsp_addr),
      .rr_release_valid                  (recovery_rr_release_valid),
      .rr_release_ready                  (rr_rel_ready && live_q),
      .rr_release_addr                   (rr_rel_addr)
  );

  bal_cpl_writer u_cpl_writer (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .job_table_cpl_valid   (job_table_cpl_valid),
      .cpl_job_table_ready   (cpl_job_table_ready),
      .job_table_cpl_record  (job_table_cpl_record),
      .regs_cpl_base         (regs_cpl_base),
      .regs_cpl_size         (regs_cpl_size),
      .regs_cpl_head         (regs_cpl_head),
      .regs_cpl_reset        (regs_cpl_reset),
      .regs_cpl_retry        (regs_cpl_retry),
      .cpl_regs_tail         (cpl_regs_tail),
      .cpl_regs_stalled      (cpl_regs_stalled),
      .cpl_regs_holding      (cpl_regs_holding),
      .cpl_regs_error        (cpl_regs_error),
      .cpl_regs_commit_valid (cpl_stats_commit_valid),
      .cpl_regs_commit_record(cpl_stats_commit_record),
      .cpl_dma_wr_req_valid  (client_dma_wr_req_valid[DMA_WR_COMPLETION]),
      .cpl_dma_wr_req_ready  (dma_client_wr_req_ready[DMA_WR_COMPLETION]),
      .cpl_dma_wr_req        (client_dma_wr_req[DMA_WR_COMPLETION]),
      .cpl_dma_wr_valid      (client_dma_wr_valid[DMA_WR_COMPLETION]),
      .cpl_dma_wr_ready      (dma_client_wr_ready[DMA_WR_COMPLETION]),
      .cpl_dma_wr_data       (client_dma_wr_data[DMA_WR_COMPLETION]),
      .cpl_dma_wr_last       (client_dma_wr_last[DMA_WR_COMPLETION]),
      .dma_cpl_wr_done       (dma_client_wr_done[DMA_WR_COMPLETION]),
      .dma_cpl_wr_error      (dma_client_wr_error[DMA_WR_COMPLETION])
  );

  bal_encoder #(
      .BUILD(BUILD)
  ) u_encoder (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .scheduler_enc_job_valid   (scheduler_enc_job_valid),
      .scheduler_enc_job_ready   (scheduler_enc_job_ready),
      .scheduler_enc_job         (scheduler_enc_job),
      .scheduler_enc_abort_valid (scheduler_enc_abort_valid),
      .scheduler_enc_abort_job   (scheduler_enc_abort_job),
      .enc_scheduler_result_valid(enc_scheduler_result_valid),
      .enc_scheduler_result_ready(enc_scheduler_result_ready),
      .enc_scheduler_result      (enc_scheduler_result),
      .enc_code_rd_valid         (unit_code_rd_valid[READER_ENCODER]),
      .enc_code_rd_slot          (unit_code_rd_slot[READER_ENCODER]),
      .code_enc_rd_data          (code_unit_rd_data[READER_ENCODER]),
      .enc_dma_rd_req_valid      (client_dma_rd_req_valid[DMA_RD_ENCODER]),
      .enc_dma_rd_req_ready      (dma_client_rd_req_ready[DMA_RD_ENCODER]),
      .enc_dma_rd_req            (client_dma_rd_req[DMA_RD_ENCODER]),
      .dma_enc_rd_valid          (dma_client_rd_valid[DMA_RD_ENCODER]),
      .dma_enc_rd_ready          (client_dma_rd_ready[DMA_RD_ENCODER]),
      .dma_enc_rd_data           (dma_client_rd_data[DMA_RD_ENCODER]),
      .dma_enc_rd_last           (dma_client_rd_last[DMA_RD_ENCODER]),
      .dma_enc_rd_error          (dma_client_rd_error[DMA_RD_ENCODER]),
      .enc_dma_wr_req_valid      (client_dma_wr_req_valid[DMA_WR_ENCODER]),
      .enc_dma_wr_req_ready      (dma_client_wr_req_ready[DMA_WR_ENCODER]),
      .enc_dma_wr_req            (client_dma_wr_req[DMA_WR_ENCODER]),
      .enc_dma_wr_valid          (client_dma_wr_valid[DMA_WR_ENCODER]),
      .enc_dma_wr_ready          (dma_client_wr_ready[DMA_WR_ENCODER]),
      .enc_dma_wr_data           (client_dma_wr_data[DMA_WR_ENCODER]),
      .enc_dma_wr_last           (client_dma_wr_last[DMA_WR_ENCODER]),
      .dma_enc_wr_done           (dma_client_wr_done[DMA_WR_ENCODER]),
      .dma_enc_wr_error          (dma_client_wr_error[DMA_WR_ENCODER])
  );

  // Decoder cores
  for (genvar c = 0; c < CORES; c++) begin : g_core
    // bal_stats builds the iteration histograms from the result records, so the
    // per-frame iteration port is left for the testbenches to watch
    // verilator lint_off UNUSEDSIGNAL
    logic                 core_stats_iter_valid;
    logic [ITER_BITS-1:0] core_stats_iterations;
    // verilator lint_on UNUSEDSIGNAL

    bal_core #(
        .BUILD  (BUILD),
        .CORE_ID(c)
    ) u_core (
        .clk                        (clk),
        .rst_n                      (rst_n_sync),
        .scheduler_core_job_valid   (scheduler_core_job_valid[c]),
        .scheduler_core_job_ready   (scheduler_core_job_ready[c]),
        .scheduler_core_job         (scheduler_core_job[c]),
        .scheduler_core_abort_valid (scheduler_core_abort_valid[c]),
        .scheduler_core_abort_job   (scheduler_core_abort_job[c]),
        .core_scheduler_result_valid(core_scheduler_result_valid[c]),
        .core_scheduler_result_ready(core_scheduler_result_ready[c]),
        .core_scheduler_result      (core_scheduler_result[c]),
        .core_code_rd_valid         (unit_code_rd_valid[c]),
        .core_code_rd_slot          (unit_code_rd_slot[c]),
        .code_core_rd_data          (code_unit_rd_data[c]),
        .core_regs_table_sel        (core_regs_table_sel[c]),
        .regs_core_table            (regs_core_table[c]),
        .core_dma_rd_req_valid      (client_dma_rd_req_valid[DMA_RD_CORE0+c]),
        .core_dma_rd_req_ready      (dma_client_rd_req_ready[DMA_RD_CORE0+c]),
        .core_dma_rd_req            (client_dma_rd_req[DMA_RD_CORE0+c]),
        .dma_core_rd_valid          (dma_client_rd_valid[DMA_RD_CORE0+c]),
        .dma_core_rd_ready          (client_dma_rd_ready[DMA_RD_CORE0+c]),
        .dma_core_rd_data           (dma_client_rd_data[DMA_RD_CORE0+c]),
        .dma_core_rd_last           (dma_client_rd_last[DMA_RD_CORE0+c]),
        .dma_core_rd_error          (dma_client_rd_error[DMA_RD_CORE0+c]),
        .core_dma_wr_req_valid      (client_dma_wr_req_valid[DMA_WR_CORE0+c]),
        .core_dma_wr_req_ready      (dma_client_wr_req_ready[DMA_WR_CORE0+c]),
        .core_dma_wr_req            (client_dma_wr_req[DMA_WR_CORE0+c]),
        .core_dma_wr_valid          (client_dma_wr_valid[DMA_WR_CORE0+c]),
        .core_dma_wr_ready          (dma_client_wr_ready[DMA_WR_CORE0+c]),
        .core_dma_wr_data           (client_dma_wr_data[DMA_WR_CORE0+c]),
        .core_dma_wr_last           (client_dma_wr_last[DMA_WR_CORE0+c]),
        .dma_core_wr_done           (dma_client_wr_done[DMA_WR_CORE0+c]),
        .dma_core_wr_error          (dma_client_wr_error[DMA_WR_CORE0+c]),
        .core_stats_busy            (core_stats_busy[c]),
        .core_stats_iter_valid      (core_stats_iter_valid),
        .core_stats_iterations      (core_stats_iterations)
    );
  end

  bal_dma #(
      .CLIENTS(CLIENTS)
  ) u_dma (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .halt         (regs_ctrl_halt),
      .idle         (dma_regs_idle),
      .rd_req_valid (client_dma_rd_req_valid),
      .rd_req_ready (dma_client_rd_req_ready),
      .rd_req       (client_dma_rd_req),
      .rd_valid     (dma_client_rd_valid),
      .rd_ready     (client_dma_rd_ready),
      .rd_data      (dma_client_rd_data),
      .rd_last      (dma_client_rd_last),
      .rd_error     (dma_client_rd_error),
      .wr_req_valid (client_dma_wr_req_valid),
      .wr_req_ready (dma_client_wr_req_ready),
      .wr_req       (client_dma_wr_req),
      .wr_valid     (client_dma_wr_valid),
      .wr_ready     (dma_client_wr_ready),
      .wr_data      (client_dma_wr_data),
      .wr_last      (client_dma_wr_last),
      .wr_done      (dma_client_wr_done),
      .wr_error     (dma_client_wr_error),
      .m_axi_awvalid(dma_axi_awvalid),
      .m_axi_awready(m_axi_awready && live_q),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (dma_axi_wvalid),
      .m_axi_wready (m_axi_wready && live_q),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid && live_q),
      .m_axi_bready (dma_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(dma_axi_arvalid),
      .m_axi_arready(m_axi_arready && live_q),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid && live_q),
      .m_axi_rready (dma_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

endmodule
