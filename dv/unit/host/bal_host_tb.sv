// Host interface unit testbench

module bal_host_tb
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
);

  localparam int unsigned CORES = build_cores(BUILD);
  localparam int unsigned UNITS = CORES + 1;
  localparam int unsigned ENCODER = CORES;
  localparam int unsigned UNIT_CAPACITY = 4;
  localparam int unsigned OUTPUT_LEAD = 3;
  localparam int unsigned DESCS = 4096;
  localparam longint unsigned SQ_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned SQ_STRIDE = 64'h0000_0000_0010_0000;
  localparam longint unsigned CQ_BASE = 64'h0000_0002_0000_0000;
  localparam longint unsigned SRC_BASE = 64'h0000_0003_0000_0000;
  localparam longint unsigned DST_BASE = 64'h0000_0004_0000_0000;
  localparam longint unsigned JOB_SPAN = 64'h1000;
  // Bound the drain and idle waits at over four times the longest of an unmutated run (14,215 cycles,
  // large build, seed 7), so a hung mutant ends early
  localparam int unsigned TIMEOUT = 60000;

  // Register offsets, written out here from the interface specification
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] BUILD_REG = 16'h0004;
  localparam logic [15:0] CTRL = 16'h0008;
  localparam logic [15:0] STATUS = 16'h000C;
  localparam logic [15:0] ERR_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] IRQ_STATUS = 16'h0018;
  localparam logic [15:0] COAL_COUNT = 16'h001C;
  localparam logic [15:0] COAL_TIME = 16'h0020;
  localparam logic [15:0] ABORT = 16'h0024;
  localparam logic [15:0] RR_EPOCH = 16'h0028;
  localparam logic [15:0] RR_TIMEOUT = 16'h002C;
  localparam logic [15:0] RR_STALE = 16'h0030;
  localparam logic [15:0] LLR_BUSY = 16'h0034;
  localparam logic [15:0] LADDER_COMMIT = 16'h0428;
  localparam logic [15:0] LADDER_STATUS = 16'h042C;
  localparam longint unsigned BUF_BASE = 64'h0000_0005_0000_0000;
  localparam longint unsigned STALE_BASE = 64'h0000_0006_0000_0000;
  localparam logic [15:0] CQ_BASE_LO = 16'h0200;
  localparam logic [15:0] CQ_BASE_HI = 16'h0204;
  localparam logic [15:0] CQ_SIZE = 16'h0208;
  localparam logic [15:0] CQ_HEAD = 16'h020C;
  localparam logic [15:0] CQ_TAIL = 16'h0210;
  localparam logic [15:0] CQ_ERROR = 16'h0214;
  localparam logic [15:0] STAT_OK = 16'h0300;
  localparam logic [15:0] STAT_ZERO_TO_ONE_LO = 16'h0310;
  localparam logic [15:0] STAT_ONE_TO_ZERO_LO = 16'h0318;
  localparam logic [15:0] STAT_CORE_BUSY_LO = 16'h0320;
  localparam logic [15:0] STAT_CLEAR = 16'h0330;
  localparam logic [15:0] STAT_HIST = 16'h3000;
  localparam logic [15:0] STG_GEOMETRY = 16'h1000;
  localparam logic [15:0] STG_DECODE = 16'h1004;
  localparam logic [15:0] SLOT_COMMIT = 16'h1100;
  localparam logic [15:0] SLOT_VALID = 16'h1104;
  localparam logic [15:0] SLOT_BUSY = 16'h1108;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  function automatic logic [15:0] sq_reg(int ring, int offset);
    return 16'(16'h0100 + 16'h20 * ring + offset);
  endfunction

  function automatic logic [15:0] staged_shift(int row, int word);
    return 16'(16'h1040 + 16'h20 * row + 4 * word);
  endfunction

  function automatic logic [15:0] staged_coef(int row, int word);
    return 16'(16'h1080 + 16'h20 * row + 4 * word);
  endfunction

  function automatic logic [15:0] ladder_stage_rung(int rung);
    return 16'(16'h0400 + 4 * rung);
  endfunction

  function automatic logic [15:0] ladder_stage_thresh(int word);
    return 16'(16'h0420 + 4 * word);
  endfunction

  function automatic logic [15:0] ladder_rung(int rung);
    return 16'(16'h0440 + 4 * rung);
  endfunction

  function automatic logic [15:0] ladder_thresh(int word);
    return 16'(16'h0460 + 4 * word);
  endfunction

  function automatic logic [15:0] llr_reg(int table_index, int word);
    return 16'(16'h2000 + 8 * table_index + 4 * word);
  endfunction

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Report a failed check
  task automatic fail(string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
  endtask

  task automatic expect_eq(string what, longint got, longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endtask

  // DUT signals
  logic                                                    s_axil_awvalid;
  logic                                                    s_axil_awready;
  logic        [ AXIL_ADDR_BITS-1:0]                       s_axil_awaddr;
  logic                                                    s_axil_wvalid;
  logic                                                    s_axil_wready;
  logic        [ AXIL_DATA_BITS-1:0]                       s_axil_wdata;
  logic        [                3:0]                       s_axil_wstrb;
  logic                                                    s_axil_bvalid;
  logic                                                    s_axil_bready;
  logic        [                1:0]                       s_axil_bresp;
  logic                                                    s_axil_arvalid;
  logic                                                    s_axil_arready;
  logic        [ AXIL_ADDR_BITS-1:0]                       s_axil_araddr;
  logic                                                    s_axil_rvalid;
  logic                                                    s_axil_rready;
  logic        [ AXIL_DATA_BITS-1:0]                       s_axil_rdata;
  logic        [                1:0]                       s_axil_rresp;
  logic                                                    irq;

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
  logic        [     AXIL_DATA_BITS-1:0]                   stats_rd_data;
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
  logic        [          UNITS-1:0]                       code_rd_valid;
  logic        [          UNITS-1:0][  CODE_SLOT_BITS-1:0] code_rd_slot;
  code_slot_t  [          UNITS-1:0]                       code_rd_data;

  logic                                                    desc_valid;
  logic                                                    desc_ready;
  desc_t                                                   desc;
  logic                                                    desc_invalid;
  logic        [ JOB_COUNT_BITS-1:0]                       free_entries;
  logic                                                    record_valid;
  logic                                                    record_ready;
  cpl_record_t                                             record;

  logic                                                    fetch_req_valid;
  logic                                                    fetch_req_ready;
  dma_req_t                                                fetch_req;
  logic                                                    fetch_rd_valid;
  logic                                                    fetch_rd_ready;
  logic        [  AXI_DATA_BITS-1:0]                       fetch_rd_data;
  logic                                                    fetch_rd_last;
  logic                                                    fetch_rd_error;
  logic                                                    cpl_req_valid;
  logic                                                    cpl_req_ready;
  dma_req_t                                                cpl_req;
  logic                                                    cpl_wr_valid;
  logic                                                    cpl_wr_ready;
  logic        [  AXI_DATA_BITS-1:0]                       cpl_wr_data;
  logic                                                    cpl_wr_last;
  logic                                                    cpl_wr_done;
  logic                                                    cpl_wr_error;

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

  // Recovery sequencer and its re-read port
  logic        [  RR_EPOCH_BITS-1:0]                       rr_epoch;
  logic                                                    rr_epoch_write;
  logic        [RR_TIMEOUT_BITS-1:0]                       rr_timeout;
  logic                                                    rr_stale;
  logic                                                    rr_offered;
  logic        [     LLR_TABLES-1:0]                       llr_busy;
  logic                                                    recover_busy;
  ladder_t                                                 ladder;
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
  logic                                                    rr_req_valid;
  logic                                                    rr_req_ready;
  logic        [     RR_ID_BITS-1:0]                       rr_req_id;
  logic        [    RR_DIE_BITS-1:0]                       rr_req_die;
  logic        [  RR_BLOCK_BITS-1:0]                       rr_req_block;
  logic        [   RR_PAGE_BITS-1:0]                       rr_req_page;
  logic        [ RR_THRESH_BITS-1:0]                       rr_req_thresh;
  logic                                                    rr_rsp_valid;
  logic                                                    rr_rsp_ready;
  logic        [     RR_ID_BITS-1:0]                       rr_rsp_id;
  logic                                                    rr_rsp_error;
  logic        [  AXI_ADDR_BITS-1:0]                       rr_rsp_addr;
  logic                                                    rr_rel_valid;
  logic                                                    rr_rel_ready;
  logic        [  AXI_ADDR_BITS-1:0]                       rr_rel_addr;

  // Unit model signals, encoder last
  logic        [          UNITS-1:0]                       unit_job_valid;
  logic        [          UNITS-1:0]                       unit_job_ready;
  logic        [          UNITS-1:0][        JOB_BITS-1:0] unit_job_index;
  logic        [          UNITS-1:0][   AXI_ADDR_BITS-1:0] unit_job_dst;
  logic        [          UNITS-1:0]                       unit_abort_valid;
  logic        [          UNITS-1:0][        JOB_BITS-1:0] unit_abort_job;
  logic        [          UNITS-1:0]                       unit_result_valid;
  logic        [          UNITS-1:0]                       unit_result_ready;
  job_result_t [          UNITS-1:0]                       unit_result;

  bal_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .s_axil_awvalid              (s_axil_awvalid),
      .s_axil_awready              (s_axil_awready),
      .s_axil_awaddr               (s_axil_awaddr),
      .s_axil_awprot               (3'b000),
      .s_axil_wvalid               (s_axil_wvalid),
      .s_axil_wready               (s_axil_wready),
      .s_axil_wdata                (s_axil_wdata),
      .s_axil_wstrb                (s_axil_wstrb),
      .s_axil_bvalid               (s_axil_bvalid),
      .s_axil_bready               (s_axil_bready),
      .s_axil_bresp                (s_axil_bresp),
      .s_axil_arvalid              (s_axil_arvalid),
      .s_axil_arready              (s_axil_arready),
      .s_axil_araddr               (s_axil_araddr),
      .s_axil_arprot               (3'b000),
      .s_axil_rvalid               (s_axil_rvalid),
      .s_axil_rready               (s_axil_rready),
      .s_axil_rdata                (s_axil_rdata),
      .s_axil_rresp                (s_axil_rresp),
      .irq                         (irq),
      .regs_ctrl_enable            (ctrl_enable),
      .regs_ctrl_halt              (ctrl_halt),
      .dma_regs_idle               (dma_idle),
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
      .regs_cpl_base               (cq_base),
      .regs_cpl_size               (cq_size),
      .regs_cpl_head               (cq_head),
      .regs_cpl_reset              (cq_reset),
      .regs_cpl_retry              (cq_retry),
      .cpl_regs_tail               (cq_tail),
      .cpl_regs_stalled            (cq_stalled),
      .cpl_regs_holding            (cq_holding),
      .cpl_regs_error              (cq_error),
      .regs_job_table_abort_valid  (abort_valid),
      .job_table_regs_abort_ready  (abort_ready),
      .regs_job_table_abort_tag    (abort_tag),
      .regs_job_table_hold         (table_hold),
      .job_table_regs_jobs         (jobs),
      .regs_code_wr_valid          (code_wr_valid),
      .regs_code_wr_slot           (code_wr_slot),
      .regs_code_wr_data           (code_wr_data),
      .code_regs_wr_refused        (code_wr_refused),
      .code_regs_slot_valid        (slot_valid),
      .job_table_regs_slot_busy    (slot_busy),
      .core_regs_table_sel         (table_sel),
      .regs_core_table             (table_data),
      .regs_recovery_epoch         (rr_epoch),
      .regs_recovery_epoch_write   (rr_epoch_write),
      .regs_recovery_timeout       (rr_timeout),
      .recovery_regs_req_offered   (rr_offered),
      .job_table_regs_llr_busy     (llr_busy),
      .job_table_regs_recover_busy (recover_busy),
      .regs_ladder                 (ladder),
      .regs_stats_clear            (stats_clear),
      .regs_stats_rd_valid         (stats_rd_request),
      .regs_stats_rd_sel           (stats_rd_sel),
      .stats_regs_rd_valid         (stats_rd_valid),
      .stats_regs_rd_data          (stats_rd_data)
  );

  // Statistics
  assign core_result_fire = core_result_valid & core_result_ready;

  bal_stats #(
      .BUILD(BUILD)
  ) u_stats (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_stats_clear        (stats_clear),
      .regs_stats_rd_valid     (stats_rd_request),
      .regs_stats_rd_sel       (stats_rd_sel),
      .stats_regs_rd_valid     (stats_rd_valid),
      .stats_regs_rd_data      (stats_rd_data),
      .cpl_stats_commit_valid  (commit_valid),
      .cpl_stats_commit_record (commit_record),
      .core_stats_result       (core_result),
      .core_stats_result_valid (core_result_fire),
      .core_stats_busy         (core_busy),
      .recovery_stats_stale    (rr_stale)
  );

  bal_code_table #(
      .READERS(UNITS)
  ) u_code_table (
      .clk                     (clk),
      .rst_n                   (rst_n),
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
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_ctrl_enable             (ctrl_enable),
      .regs_ctrl_halt               (ctrl_halt),
      .regs_fetch_sq_base           (sq_base),
      .regs_fetch_sq_size           (sq_size),
      .regs_fetch_sq_tail           (sq_tail),
      .regs_fetch_sq_weight         (sq_weight),
      .regs_fetch_sq_reset          (sq_reset),
      .regs_fetch_sq_restart        (sq_restart),
      .fetch_regs_sq_head           (sq_head),
      .fetch_regs_sq_stopped        (sq_stopped),
      .fetch_regs_sq_busy           (sq_busy),
      .fetch_regs_error             (fetch_error),
      .code_slot_valid              (slot_valid),
      .ladder_length                (ladder.length),
      .job_table_fetch_free         (free_entries),
      .fetch_dma_rd_req_valid       (fetch_req_valid),
      .fetch_dma_rd_req_ready       (fetch_req_ready),
      .fetch_dma_rd_req             (fetch_req),
      .dma_fetch_rd_valid           (fetch_rd_valid),
      .dma_fetch_rd_ready           (fetch_rd_ready),
      .dma_fetch_rd_data            (fetch_rd_data),
      .dma_fetch_rd_last            (fetch_rd_last),
      .dma_fetch_rd_error           (fetch_rd_error),
      .fetch_job_table_desc_valid   (desc_valid),
      .job_table_fetch_desc_ready   (desc_ready),
      .fetch_job_table_desc         (desc),
      .fetch_job_table_desc_invalid (desc_invalid)
  );

  bal_job_table #(
      .BUILD(BUILD)
  ) u_job_table (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .fetch_job_table_desc_valid         (desc_valid),
      .job_table_fetch_desc_ready         (desc_ready),
      .fetch_job_table_desc               (desc),
      .fetch_job_table_desc_invalid       (desc_invalid),
      .job_table_fetch_free               (free_entries),
      .regs_job_table_hold                (table_hold),
      .regs_job_table_abort_valid         (abort_valid),
      .job_table_regs_abort_ready         (abort_ready),
      .regs_job_table_abort_tag           (abort_tag),
      .job_table_regs_jobs                (jobs),
      .job_table_slot_busy                (slot_busy),
      .code_slot_hard_table               (slot_hard_table),
      .scheduler_core_job_valid           (core_job_valid),
      .scheduler_core_job_ready           (core_job_ready),
      .scheduler_core_job                 (core_job),
      .scheduler_core_abort_valid         (core_abort_valid),
      .scheduler_core_abort_job           (core_abort_job),
      .core_scheduler_result_valid        (core_result_valid),
      .core_scheduler_result_ready        (core_result_ready),
      .core_scheduler_result              (core_result),
      .scheduler_enc_job_valid            (enc_job_valid),
      .scheduler_enc_job_ready            (enc_job_ready),
      .scheduler_enc_job                  (enc_job),
      .scheduler_enc_abort_valid          (enc_abort_valid),
      .scheduler_enc_abort_job            (enc_abort_job),
      .enc_scheduler_result_valid         (enc_result_valid),
      .enc_scheduler_result_ready         (enc_result_ready),
      .enc_scheduler_result               (enc_result),
      .job_table_cpl_valid                (record_valid),
      .cpl_job_table_ready                (record_ready),
      .job_table_cpl_record               (record),
      .regs_ladder                        (ladder),
      .job_table_regs_llr_busy            (llr_busy),
      .job_table_regs_recover_busy        (recover_busy),
      .recovery_job_table_entry_available (recovery_entry_available),
      .recovery_job_table_entry           (recovery_entry),
      .job_table_recovery_take_valid      (recovery_take_valid),
      .job_table_recovery_take_job        (recovery_take_job),
      .job_table_recovery_start_valid     (recovery_start_valid),
      .job_table_recovery_start_entry     (recovery_start_entry),
      .job_table_recovery_start_die       (recovery_start_die),
      .job_table_recovery_start_block     (recovery_start_block),
      .job_table_recovery_start_page      (recovery_start_page),
      .recovery_job_table_ready_valid     (recovery_ready_valid),
      .job_table_recovery_ready_ready     (recovery_ready_ready),
      .recovery_job_table_ready_job       (recovery_ready_job),
      .job_table_recovery_src_valid       (recovery_src_valid),
      .job_table_recovery_src_entry       (recovery_src_entry),
      .recovery_job_table_src             (recovery_src),
      .job_table_recovery_next_valid      (recovery_next_valid),
      .job_table_recovery_next_entry      (recovery_next_entry),
      .job_table_recovery_end             (recovery_end),
      .recovery_job_table_fail_valid      (recovery_fail_valid),
      .job_table_recovery_fail_ready      (recovery_fail_ready),
      .recovery_job_table_fail_entry      (recovery_fail_entry),
      .recovery_job_table_fail_job        (recovery_fail_job),
      .recovery_job_table_fail_timeout    (recovery_fail_timeout),
      .recovery_job_table_failed          (recovery_failed)
  );

  bal_recovery u_recovery (
      .clk                               (clk),
      .rst_n                             (rst_n),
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
      .rr_req_valid                      (rr_req_valid),
      .rr_req_ready                      (rr_req_ready),
      .rr_req_id                         (rr_req_id),
      .rr_req_die                        (rr_req_die),
      .rr_req_block                      (rr_req_block),
      .rr_req_page                       (rr_req_page),
      .rr_req_threshold                  (rr_req_thresh),
      .rr_rsp_valid                      (rr_rsp_valid),
      .rr_rsp_ready                      (rr_rsp_ready),
      .rr_rsp_id                         (rr_rsp_id),
      .rr_rsp_error                      (rr_rsp_error),
      .rr_rsp_addr                       (rr_rsp_addr),
      .rr_release_valid                  (rr_rel_valid),
      .rr_release_ready                  (rr_rel_ready),
      .rr_release_addr                   (rr_rel_addr)
  );

  bal_cpl_writer u_cpl_writer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_table_cpl_valid    (record_valid),
      .cpl_job_table_ready    (record_ready),
      .job_table_cpl_record   (record),
      .regs_cpl_base          (cq_base),
      .regs_cpl_size          (cq_size),
      .regs_cpl_head          (cq_head),
      .regs_cpl_reset         (cq_reset),
      .regs_cpl_retry         (cq_retry),
      .cpl_regs_tail          (cq_tail),
      .cpl_regs_stalled       (cq_stalled),
      .cpl_regs_holding       (cq_holding),
      .cpl_regs_error         (cq_error),
      .cpl_regs_commit_valid  (commit_valid),
      .cpl_regs_commit_record (commit_record),
      .cpl_dma_wr_req_valid   (cpl_req_valid),
      .cpl_dma_wr_req_ready   (cpl_req_ready),
      .cpl_dma_wr_req         (cpl_req),
      .cpl_dma_wr_valid       (cpl_wr_valid),
      .cpl_dma_wr_ready       (cpl_wr_ready),
      .cpl_dma_wr_data        (cpl_wr_data),
      .cpl_dma_wr_last        (cpl_wr_last),
      .dma_cpl_wr_done        (cpl_wr_done),
      .dma_cpl_wr_error       (cpl_wr_error)
  );

  assign table_sel = '0;
  logic [UNITS-1:0] unit_busy;
  int busy_cycles[CORES];

  assign core_busy = unit_busy[CORES-1:0];

  // Count busy cycles as the statistics should
  always @(posedge clk) begin
    for (int c = 0; c < CORES; c++) if (rst_n && core_busy[c]) busy_cycles[c]++;
  end

  // Statistics expected from the records read and the results handed over
  longint unsigned exp_status[4];
  longint unsigned exp_zero_to_one;
  longint unsigned exp_one_to_zero;
  int unsigned exp_histogram[2][64];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CORES; c++) begin
        if (core_result_valid[c] && core_result_ready[c]) begin
          if (core_result[c].status == STATUS_OK) exp_histogram[c][core_result[c].iterations]++;
          else if (core_result[c].status == STATUS_UNCORRECTABLE) exp_histogram[c][0]++;
        end
      end
    end
  end

  task automatic clear_expected_statistics();
    for (int s = 0; s < 4; s++) exp_status[s] = 0;
    exp_zero_to_one = 0;
    exp_one_to_zero = 0;
    for (int c = 0; c < 2; c++) begin
      busy_cycles[c%CORES] = 0;
      for (int b = 0; b < 64; b++) exp_histogram[c][b] = 0;
    end
  endtask
  assign code_rd_valid = '0;
  assign code_rd_slot  = '0;

  // Unit model wiring
  for (genvar c = 0; c < CORES; c++) begin : g_core_wires
    assign unit_job_valid[c]    = core_job_valid[c];
    assign core_job_ready[c]    = unit_job_ready[c];
    assign unit_job_index[c]    = core_job[c].job;
    assign unit_job_dst[c]      = core_job[c].dst;
    assign unit_abort_valid[c]  = core_abort_valid[c];
    assign unit_abort_job[c]    = core_abort_job[c];
    assign core_result_valid[c] = unit_result_valid[c];
    assign unit_result_ready[c] = core_result_ready[c];
    assign core_result[c]       = unit_result[c];
  end
  assign unit_job_valid[ENCODER]    = enc_job_valid;
  assign enc_job_ready              = unit_job_ready[ENCODER];
  assign unit_job_index[ENCODER]    = enc_job.job;
  assign unit_job_dst[ENCODER]      = enc_job.dst;
  assign unit_abort_valid[ENCODER]  = enc_abort_valid;
  assign unit_abort_job[ENCODER]    = enc_abort_job;
  assign enc_result_valid           = unit_result_valid[ENCODER];
  assign unit_result_ready[ENCODER] = enc_result_ready;
  assign enc_result                 = unit_result[ENCODER];

  // Memory and error windows
  logic [7:0] mem[longint unsigned];
  longint unsigned fetch_error_lo = 0;
  longint unsigned fetch_error_hi = 0;
  longint unsigned cpl_error_lo = 0;
  longint unsigned cpl_error_hi = 0;
  bit dma_busy_fetch = 0;
  bit dma_busy_cpl = 0;
  int fetch_burst_ring[$];
  int fetch_burst_count[$];

  assign dma_idle = !dma_busy_fetch && !dma_busy_cpl;

  // Exact timing for the ordering tests: the fetch model takes a request only in the cycles given
  // and holds a burst's last beat until its cycle, and the completion model answers in its cycle.
  // A fetch latency above 0 presents a burst's first beat that many cycles after its request, and
  // the completion model can take every request and beat at once
  bit fetch_exact = 1'b0;
  int fetch_accept_at = -1;
  int fetch_accept_from = -1;
  int fetch_last_at = -1;
  bit fetch_last_held = 1'b0;
  bit fetch_fail_next = 1'b0;
  bit cpl_exact = 1'b0;
  bit cpl_ready_all = 1'b0;
  int fetch_latency = 0;
  int cpl_done_at = -1;
  bit cpl_done_held = 1'b0;
  bit cpl_fail_next = 1'b0;

  function automatic logic [7:0] mem_read(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] mem_read32(longint unsigned addr);
    return {mem_read(addr + 3), mem_read(addr + 2), mem_read(addr + 1), mem_read(addr)};
  endfunction

  task automatic mem_write32(longint unsigned addr, logic [31:0] value);
    for (int b = 0; b < 4; b++) mem[addr+b] = value[8*b+:8];
  endtask

  function automatic bit overlaps(longint unsigned addr, int bytes, longint unsigned lo,
                                  longint unsigned hi);
    return (lo < hi) && (addr < hi) && (addr + longint'(bytes) > lo);
  endfunction

  // Inputs are driven just after the rising edge and handshakes sampled at the falling edge
  task automatic drive_phase();
    @(posedge clk);
    #0.1;
  endtask

  // Descriptor fetch client, one request at a time
  initial begin : fetch_model
    dma_req_t request;
    int phase;
    int delay;
    int beat;
    int beats;
    bit failed;
    bit taken;
    taken           = 1'b0;
    fetch_req_ready = 1'b0;
    fetch_rd_valid  = 1'b0;
    fetch_rd_data   = '0;
    fetch_rd_last   = 1'b0;
    fetch_rd_error  = 1'b0;
    phase           = 0;
    forever begin
      drive_phase();
      if (!rst_n) phase = 0;
      if (taken || !rst_n) begin
        fetch_rd_valid = 1'b0;
        fetch_rd_last  = 1'b0;
        fetch_rd_error = 1'b0;
        taken          = 1'b0;
      end
      fetch_req_ready = rst_n && (phase == 0) &&
                        (fetch_exact ? (cycle == fetch_accept_at || (fetch_accept_from >= 0 && cycle >= fetch_accept_from)) :
                         ($urandom % 3 != 0));
      if (phase == 1) begin
        if (delay == 0) phase = 2;
        else delay--;
      end
      if (phase == 2 && !fetch_rd_valid &&
          (fetch_exact ? (beat < beats - 1 || (fetch_last_at >= 0 && cycle >= fetch_last_at)) : ($urandom % 4 != 0))) begin
        for (int b = 0; b < 32; b++) fetch_rd_data[8*b+:8] = mem_read(request.addr + 32 * beat + b);
        fetch_rd_valid = 1'b1;
        fetch_rd_last  = (beat == beats - 1);
        fetch_rd_error = (beat == beats - 1) && failed;
      end
      dma_busy_fetch = (phase != 0);
      fetch_last_held = fetch_exact && phase == 2 && !fetch_rd_valid && beat == beats - 1;
      @(negedge clk);
      if (phase == 0 && fetch_req_valid && fetch_req_ready) begin
        request = fetch_req;
        phase = 1;
        delay = (fetch_latency > 0) ? fetch_latency - 1 : $urandom_range(1, 20);
        beat = 0;
        beats = (int'(request.bytes) + 31) / 32;
        failed = overlaps(request.addr, int'(request.bytes), fetch_error_lo, fetch_error_hi) || fetch_fail_next;
        fetch_fail_next = 1'b0;
        dma_busy_fetch = 1'b1;
        fetch_burst_ring.push_back(int'((request.addr - SQ_BASE) / SQ_STRIDE));
        fetch_burst_count.push_back(int'(request.bytes) / DESC_BYTES);
        checks++;
        if (request.bytes == 0 || request.bytes % DESC_BYTES != 0 || request.bytes > 512 ||
            (32'(request.addr[11:0]) + 32'(request.bytes) > 4096) || request.addr[5:0] != 0) begin
          fail($sformatf("bad fetch request addr 0x%0h bytes %0d", request.addr, request.bytes));
        end
      end else if (phase == 2 && fetch_rd_valid && fetch_rd_ready) begin
        taken = 1'b1;
        beat++;
        if (beat == beats) phase = 0;
      end
    end
  end

  // Completion write client, one request at a time
  initial begin : cpl_model
    dma_req_t request;
    int phase;
    int delay;
    int beats;
    logic [AXI_DATA_BITS-1:0] data[$];
    cpl_req_ready = 1'b0;
    cpl_wr_ready  = 1'b0;
    cpl_wr_done   = 1'b0;
    cpl_wr_error  = 1'b0;
    phase         = 0;
    forever begin
      drive_phase();
      if (!rst_n) phase = 0;
      cpl_wr_done   = 1'b0;
      cpl_wr_error  = 1'b0;
      cpl_req_ready = rst_n && (phase == 0) && (cpl_ready_all || $urandom % 3 != 0);
      cpl_wr_ready  = (phase == 1) && (cpl_ready_all || $urandom % 4 != 0);
      if (phase == 2) begin
        if (cpl_exact ? !(cpl_done_at >= 0 && cycle >= cpl_done_at) : (delay != 0)) begin
          if (!cpl_exact) delay--;
        end else begin
          if (!overlaps(request.addr, int'(request.bytes), cpl_error_lo, cpl_error_hi) && !cpl_fail_next) begin
            for (int b = 0; b < int'(request.bytes); b++)
            mem[request.addr+b] = data[b/32][8*(b%32)+:8];
          end else begin
            cpl_wr_error  = 1'b1;
            cpl_fail_next = 1'b0;
          end
          cpl_wr_done = 1'b1;
          phase       = 0;
        end
      end
      dma_busy_cpl = (phase != 0) || cpl_wr_done;
      cpl_done_held = cpl_exact && phase == 2;
      @(negedge clk);
      if (phase == 0 && cpl_req_valid && cpl_req_ready) begin
        request = cpl_req;
        phase   = 1;
        beats   = (int'(request.bytes) + 31) / 32;
        data.delete();
        dma_busy_cpl = 1'b1;
        checks++;
        if (request.bytes == 0 || request.bytes % CPL_BYTES != 0 || request.addr[3:0] != 0) begin
          fail($sformatf("bad completion request addr 0x%0h bytes %0d", request.addr, request.bytes
               ));
        end
      end else if (phase == 1 && cpl_wr_valid && cpl_wr_ready) begin
        data.push_back(cpl_wr_data);
        expect_eq("completion beat last", cpl_wr_last, data.size() == beats);
        if (data.size() == beats) begin
          phase = 2;
          delay = $urandom_range(1, 20);
        end
      end
    end
  end

  // Descriptor database, indexed by the job number hidden in DST
  typedef struct {
    bit              used;
    int              ring;
    logic [2:0]      opcode;
    int              slot;
    int              reads;
    int              llr_table;
    logic [15:0]     tag;
    logic [31:0]     stride;
    longint unsigned src;
    bit              invalid;
    status_e         planned;
    bit              planned_invalid;
    bit              dispatched;
    bit              unit_aborted;
    bit              abort_requested;
    bit              recorded;
    bit              recorded_aborted;
    int              ok_rung;
    int              error_read;
    int              late_read;
    int              slow_read;
    int              attempts;
  } desc_info_t;

  // Firmware copy of the active ladder
  int fw_ladder_length = 0;
  int fw_ladder_reads[RUNGS];
  int fw_ladder_table[RUNGS];
  logic [7:0] fw_thresh[READS_MAX];
  logic [3:0] fw_epoch = '0;

  desc_info_t db[DESCS];
  int next_id = 0;
  bit units_enabled = 1'b1;
  bit [JOBS-1:0] job_held = '0;
  bit [CODE_SLOTS-1:0] fw_slot_valid = '0;
  logic [CODE_SLOTS-1:0][4:0] fw_hard_table;

  function automatic longint unsigned job_dst(int id);
    return DST_BASE + JOB_SPAN * longint'(id);
  endfunction

  function automatic longint unsigned buffer_addr(int id, int read);
    return BUF_BASE + JOB_SPAN * longint'(id) + 64'h100 * longint'(read);
  endfunction

  function automatic int dst_id(longint unsigned dst);
    return int'((dst - DST_BASE) / JOB_SPAN);
  endfunction

  // Expected result counters of a decode, a hash of the job number
  function automatic job_result_t planned_result(int id, logic [JOB_BITS-1:0] job);
    job_result_t result;
    result                   = '0;
    result.job               = job;
    result.status            = db[id].planned;
    if (db[id].opcode == OP_RECOVER) begin
      result.status = (db[id].attempts - 1 >= db[id].ok_rung) ? STATUS_OK : STATUS_UNCORRECTABLE;
    end
    result.invalid           = db[id].planned_invalid;
    result.iterations        = 6'(1 + id % 20);
    result.corrected_symbols = 11'(id * 7 % 1500);
    result.zero_to_one       = 14'(id * 13 % 9000);
    result.one_to_zero       = 14'(id * 29 % 9000);
    return result;
  endfunction

  // Check a dispatched job against its descriptor
  task automatic check_dispatch(int unit, logic [JOB_BITS-1:0] job, longint unsigned dst);
    int id;
    id = dst_id(dst);
    checks++;
    if (id < 0 || id >= DESCS || !db[id].used) begin
      fail($sformatf("unit %0d got a job for unknown dst 0x%0h", unit, dst));
      return;
    end
    if (db[id].dispatched && db[id].opcode != OP_RECOVER) fail($sformatf("descriptor %0d dispatched twice", id));
    if (db[id].invalid) fail($sformatf("invalid descriptor %0d dispatched", id));
    if (job_held[job]) fail($sformatf("job index %0d handed out while held", job));
    if ((unit == ENCODER) != (db[id].opcode == OP_ENCODE))
      fail($sformatf("descriptor %0d sent to unit %0d", id, unit));
    db[id].dispatched = 1'b1;
    job_held[job]     = 1'b1;
    if (unit == ENCODER) begin
      expect_eq("encoder slot", enc_job.code_slot, db[id].slot);
      expect_eq("encoder src", enc_job.src, db[id].src);
    end else if (db[id].opcode == OP_RECOVER) begin
      int rung;
      rung = db[id].attempts;
      db[id].attempts++;
      if (rung > db[id].reads) fail($sformatf("RECOVER %0d attempted beyond its last rung", id));
      rung = (rung < RUNGS) ? rung : RUNGS - 1;
      expect_eq("recover slot", core_job[unit].code_slot, db[id].slot);
      expect_eq("recover reads", core_job[unit].read_count, fw_ladder_reads[rung]);
      expect_eq("recover table", core_job[unit].llr_table,
                (rung == 0) ? fw_hard_table[db[id].slot] : fw_ladder_table[rung]);
      expect_eq("recover retry flag", core_job[unit].retry_follows, rung != db[id].reads);
      for (int r = 0; r < fw_ladder_reads[rung]; r++) begin
        expect_eq($sformatf("recover src %0d", r), core_job[unit].src[r], buffer_addr(id, r));
      end
    end else begin
      expect_eq("core slot", core_job[unit].code_slot, db[id].slot);
      expect_eq("core retry flag", core_job[unit].retry_follows, 0);
      expect_eq("core reads", core_job[unit].read_count,
                (db[id].opcode == OP_DECODE_SOFT) ? db[id].reads : 1);
      expect_eq("core table", core_job[unit].llr_table,
                (db[id].opcode == OP_DECODE_SOFT) ? db[id].llr_table : fw_hard_table[db[id].slot]);
      for (int r = 0; r < ((db[id].opcode == OP_DECODE_SOFT) ? db[id].reads : 1); r++) begin
        expect_eq($sformatf("core src %0d", r), core_job[unit].src[r],
                  db[id].src + longint'(r) * db[id].stride);
      end
    end
  endtask

  // Jobs taken by each unit
  int dispatch_count[UNITS];

  // A unit armed to refuse keeps the next job offered to it untaken until the test lets it go
  bit [UNITS-1:0] unit_refuse_armed = '0;
  bit [UNITS-1:0] unit_refusing = '0;

  // A unit presents no result of a descriptor before its cycle here, so a test can place the result
  int result_hold_until[DESCS];

  // Decode cores and the encoder, each holding up to four jobs
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    initial begin : unit_model
      logic [JOB_BITS-1:0] held_job[$];
      longint unsigned held_dst[$];
      int held_finish[$];
      bit held_aborted[$];
      bit presenting;
      int pick;
      unit_job_ready[u]    = 1'b0;
      unit_result_valid[u] = 1'b0;
      unit_result[u]       = '0;
      unit_busy[u]         = 1'b0;
      presenting           = 1'b0;
      forever begin
        drive_phase();
        if (!rst_n) begin
          held_job.delete();
          held_dst.delete();
          held_finish.delete();
          held_aborted.delete();
          presenting = 1'b0;
          unit_refusing[u] = 1'b0;
        end
        unit_job_ready[u] = rst_n && units_enabled && !unit_refusing[u] && (held_job.size() < UNIT_CAPACITY) &&
                            ($urandom % 4 != 0);
        if (!presenting) begin
          pick = -1;
          for (int i = held_job.size() - 1; i >= 0; i--)
            if (held_finish[i] <= cycle && cycle >= result_hold_until[dst_id(held_dst[i])]) pick = i;
          if (pick > 0) begin
            held_job.push_front(held_job[pick]);
            held_job.delete(pick + 1);
            held_dst.push_front(held_dst[pick]);
            held_dst.delete(pick + 1);
            held_finish.push_front(held_finish[pick]);
            held_finish.delete(pick + 1);
            held_aborted.push_front(held_aborted[pick]);
            held_aborted.delete(pick + 1);
          end
          if (pick >= 0) begin
            presenting = 1'b1;
            unit_result[u] = planned_result(dst_id(held_dst[0]), held_job[0]);
            if (held_aborted[0]) begin
              unit_result[u].status  = STATUS_ABORTED;
              unit_result[u].invalid = 1'b0;
            end
          end
        end
        unit_result_valid[u] = presenting;
        unit_busy[u] = (held_job.size() != 0);
        @(negedge clk);
        if (rst_n) begin
          if (unit_abort_valid[u]) begin
            for (int i = 0; i < held_job.size(); i++) begin
              if (held_job[i] == unit_abort_job[u] && !(presenting && i == 0) &&
                  cycle + int'(OUTPUT_LEAD) < held_finish[i]) begin
                held_aborted[i] = 1'b1;
                held_finish[i] = cycle + 4;
                db[dst_id(held_dst[i])].unit_aborted = 1'b1;
              end
            end
          end
          if (presenting && unit_result_ready[u]) begin
            job_held[held_job[0]] = 1'b0;
            held_job.pop_front();
            held_dst.pop_front();
            held_finish.pop_front();
            held_aborted.pop_front();
            presenting = 1'b0;
          end
          if (unit_refuse_armed[u] && unit_job_valid[u] && !unit_job_ready[u]) begin
            unit_refuse_armed[u] = 1'b0;
            unit_refusing[u]     = 1'b1;
          end
          if (unit_job_valid[u] && unit_job_ready[u]) begin
            dispatch_count[u]++;
            check_dispatch(u, unit_job_index[u], unit_job_dst[u]);
            held_job.push_back(unit_job_index[u]);
            held_dst.push_back(unit_job_dst[u]);
            held_finish.push_back(cycle + $urandom_range(10, 120));
            held_aborted.push_back(1'b0);
          end
        end
      end
    end
  end

  // Count the coincidences the recovery tests aim at
  int abort_issue_hits = 0;
  int error_pair_hits = 0;
  bit error_taken = 1'b0;
  rr_id_t error_id;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_recovery.req_load && u_recovery.job_table_recovery_end[u_recovery.issue_pick]) abort_issue_hits++;
      if (error_taken && u_recovery.rsp_valid_q && u_recovery.rsp_id_q.entry == error_id.entry &&
          u_recovery.rsp_id_q.gen == error_id.gen) begin
        error_pair_hits++;
      end
      error_taken = u_recovery.rsp_take && u_recovery.rsp_error_q;
      error_id    = u_recovery.rsp_id_q;
    end
  end

  // Time from a ladder's last answer to its attempt joining the dispatch queue, which the ladder
  // bound of the interface specification gives the sequencer's share S of a rung
  localparam int unsigned SEQUENCER_SHARE = 32;
  int entry_of_job[JOBS];
  int answer_cycle[RR_ENTRIES];
  bit join_watch = 1'b0;
  int join_count = 0;
  int join_latency_max = 0;
  int join_latency_run_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (recovery_take_valid) entry_of_job[recovery_take_job] = int'(recovery_entry);
      if (rr_rsp_valid && rr_rsp_ready && !rr_rsp_error) answer_cycle[rr_rsp_id[11:7]] = cycle;
      if (recovery_ready_valid && recovery_ready_ready) begin
        int latency;
        latency = cycle - answer_cycle[entry_of_job[recovery_ready_job]];
        if (latency > join_latency_run_max) join_latency_run_max = latency;
        if (join_watch) begin
          join_count++;
          if (latency > join_latency_max) join_latency_max = latency;
        end
      end
    end
  end

  // Flash sequencer: late and out-of-order answers, errors, late answers past the timeout
  typedef struct {
    logic [15:0]     id;
    int              due;
    bit              error;
    longint unsigned addr;
  } flash_answer_t;

  flash_answer_t flash_queue[$];
  bit flash_held[longint unsigned];
  bit flash_stale_inject = 1'b0;
  int flash_requests = 0;
  int flash_stale_expected = 0;
  int flash_stale_possible = 0;
  int flash_late_cycles = 0;
  int flash_slow_cycles = 0;
  bit flash_error_pair = 1'b0;
  bit flash_refuse = 1'b0;
  bit flash_exact = 1'b0;
  bit flash_release_block = 1'b0;
  bit flash_release_open = 1'b0;
  bit flash_hold_all = 1'b0;
  int flash_accept_cycle = -1;
  logic [15:0] flash_req_id[int];
  int flash_req_cycle[int];
  int flash_rsp_cycle[longint unsigned];

  // Abort aim: the flash model holds one offered request of a ladder with the aimed tag that has
  // another read of its rung to come, and lets it go a set number of cycles after that ladder ends
  bit aim_armed = 1'b0;
  bit aim_held = 1'b0;
  int aim_skip = 0;
  int aim_delay = 0;
  int aim_countdown = -1;
  int aim_entry = 0;
  int aim_hold_cycles = 0;
  logic [15:0] aim_tag = '0;

  // Rung that first needs a read
  function automatic int rung_of_read(int read);
    for (int k = 0; k < RUNGS; k++) if (fw_ladder_reads[k] > read) return k;
    return RUNGS;
  endfunction

  // The offered request belongs to a ladder with the aimed tag and its rung has a later read
  function automatic bit aim_fits(logic [15:0] id_field, int desc);
    int read;
    read = int'(id_field[6:4]);
    return desc < next_id && db[desc].opcode == OP_RECOVER && db[desc].tag == aim_tag &&
           !db[desc].abort_requested && read + 1 < READS_MAX && rung_of_read(read) == rung_of_read(read + 1) &&
           rung_of_read(read + 1) <= db[desc].reads;
  endfunction

  initial begin : flash_model
    flash_answer_t answer;
    int id;
    int read;
    int pick;
    bit answer_taken;
    answer_taken = 1'b0;
    rr_req_ready = 1'b0;
    rr_rsp_valid = 1'b0;
    rr_rsp_id    = '0;
    rr_rsp_error = 1'b0;
    rr_rsp_addr  = '0;
    rr_rel_ready = 1'b0;
    forever begin
      drive_phase();
      if (!rst_n) begin
        flash_queue.delete();
        flash_held.delete();
        rr_rsp_valid = 1'b0;
      end
      if (answer_taken) rr_rsp_valid = 1'b0;
      answer_taken = 1'b0;
      rr_req_ready = rst_n && (flash_refuse ? (cycle == flash_accept_cycle) : ($urandom % 4 != 0));
      // Draw the random ready also while it is held open, so the draws of later tests do not move
      rr_rel_ready = rst_n && !flash_release_block && (($urandom % 3 != 0) || flash_release_open);

      // Hold the aimed request until its ladder has ended and the delay has run out
      if (!rst_n) begin
        aim_held = 1'b0;
      end else if (aim_held) begin
        aim_hold_cycles++;
        if (aim_countdown < 0 && recovery_end[aim_entry]) aim_countdown = aim_delay;
        if (aim_countdown == 0 || aim_hold_cycles > 400) begin
          rr_req_ready = 1'b1;
          aim_held     = 1'b0;
        end else begin
          rr_req_ready = 1'b0;
          if (aim_countdown > 0) aim_countdown--;
        end
      end else if (aim_armed && aim_skip == 0 && rr_req_valid && aim_fits(rr_req_id, int'(rr_req_block))) begin
        rr_req_ready    = 1'b0;
        aim_armed       = 1'b0;
        aim_held        = 1'b1;
        aim_entry       = int'(rr_req_id[11:7]);
        aim_countdown   = -1;
        aim_hold_cycles = 0;
      end
      if (!rr_rsp_valid) begin
        pick = -1;
        foreach (flash_queue[i]) begin
          if (pick < 0 && flash_queue[i].due <= cycle && (flash_error_pair || flash_exact || $urandom % 2 == 0)) pick = i;
        end
        if (pick >= 0) begin
          rr_rsp_valid = 1'b1;
          rr_rsp_id    = flash_queue[pick].id;
          rr_rsp_error = flash_queue[pick].error;
          rr_rsp_addr  = flash_queue[pick].addr;
          flash_queue.delete(pick);
        end
      end
      @(negedge clk);
      if (rst_n) begin
        if (rr_req_valid && rr_req_ready) begin
          id   = int'(rr_req_block);
          read = int'(rr_req_id[6:4]);
          if (aim_armed && aim_skip > 0 && aim_fits(rr_req_id, id)) aim_skip--;
          flash_requests++;
          checks++;
          if (id >= next_id || db[id].opcode != OP_RECOVER) begin
            fail($sformatf("re-read for unknown descriptor %0d", id));
          end else begin
            expect_eq("re-read die", rr_req_die, 8'h77);
            expect_eq("re-read page", rr_req_page, 16'(id) ^ 16'h5A5A);
            expect_eq("re-read threshold", rr_req_thresh, fw_thresh[read]);
            expect_eq("re-read epoch", rr_req_id[15:12], fw_epoch);
            flash_req_id[id] = rr_req_id;
            flash_req_cycle[id] = cycle;
            answer.id    = rr_req_id;
            answer.error = (db[id].error_read == read);
            answer.addr  = answer.error ? 64'hDEAD_0000 : buffer_addr(id, read);
            answer.due   = cycle + (flash_hold_all ? 1000000 : (db[id].late_read == read) ? flash_late_cycles :
                                    (db[id].slow_read == read) ? flash_slow_cycles : $urandom_range(1, 60));
            // Answer the error read and the next read in consecutive cycles
            if (flash_error_pair && db[id].error_read == read) begin
              answer.due = cycle + 1000000;
            end else if (flash_error_pair && db[id].error_read >= 0 && db[id].error_read + 1 == read) begin
              foreach (flash_queue[i]) begin
                if ((flash_queue[i].id & 16'hFF8F) == (rr_req_id & 16'hFF8F) &&
                    int'(flash_queue[i].id[6:4]) == db[id].error_read) begin
                  flash_queue[i].due = cycle + 2;
                end
              end
              answer.due = cycle + 3;
            end
            if (db[id].late_read == read) flash_stale_expected++;
            else if (db[id].late_read >= 0 || db[id].error_read >= 0 || db[id].abort_requested) flash_stale_possible++;
            flash_queue.push_back(answer);
            if (flash_stale_inject && $urandom % 4 == 0) begin
              answer.id[15:12] = rr_req_id[15:12] ^ 4'h1;
              answer.error     = 1'b0;
              answer.addr      = STALE_BASE + 64'h40 * longint'(flash_stale_expected);
              answer.due       = cycle + $urandom_range(1, 60);
              flash_stale_expected++;
              flash_queue.push_back(answer);
            end
          end
        end
        if (rr_rsp_valid && rr_rsp_ready) begin
          answer_taken = 1'b1;
          if (!rr_rsp_error) begin
            if (flash_held.exists(rr_rsp_addr)) fail($sformatf("buffer 0x%0h handed out twice", rr_rsp_addr));
            flash_held[rr_rsp_addr] = 1'b1;
            flash_rsp_cycle[rr_rsp_addr] = cycle;
          end
        end
        if (rr_rel_valid && rr_rel_ready) begin
          checks++;
          if (!flash_held.exists(rr_rel_addr)) fail($sformatf("release of buffer 0x%0h not held", rr_rel_addr));
          else flash_held.delete(rr_rel_addr);
        end
      end
    end
  end

  // Answers taken and buffers released, and rr_rsp_ready low with fewer than 16 answers taken
  int rsp_taken_count = 0;
  int rel_count = 0;
  bit rsp_low_watch = 1'b0;
  int rsp_watch_taken = 0;
  int rsp_low_early = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (rsp_low_watch && rr_rsp_valid && !rr_rsp_ready && rsp_watch_taken < 14) rsp_low_early++;
      if (rr_rsp_valid && rr_rsp_ready) begin
        rsp_taken_count++;
        rsp_watch_taken++;
      end
      if (rr_rel_valid && rr_rel_ready) rel_count++;
    end
  end

  // AXI4-Lite master
  task automatic axil_write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp,
                            input logic [3:0] strb = 4'hF);
    drive_phase();
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    do @(negedge clk); while (!(s_axil_awready && s_axil_wready));
    drive_phase();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    repeat ($urandom % 3) drive_phase();
    s_axil_bready = 1'b1;
    do @(negedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    drive_phase();
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    drive_phase();
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    do @(negedge clk); while (!s_axil_arready);
    drive_phase();
    s_axil_arvalid = 1'b0;
    repeat ($urandom % 3) drive_phase();
    s_axil_rready = 1'b1;
    do @(negedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    drive_phase();
    s_axil_rready = 1'b0;
  endtask

  // Response handshakes seen on the AXI4-Lite slave
  int axil_b_count = 0;
  int axil_r_count = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (s_axil_bvalid && s_axil_bready) axil_b_count++;
      if (s_axil_rvalid && s_axil_rready) axil_r_count++;
    end
  end

  // A write and a read offered together, with the cycles seen for each
  typedef struct {
    int         write_handshake;
    int         write_response;
    logic [1:0] bresp;
    int         read_handshake;
    int         read_response;
    logic [31:0] rdata;
    logic [1:0] rresp;
  } axil_pair_t;

  // Offer a write from the drive phase of cycle write_start and a read from that of read_start,
  // each on its own channels. Each response is taken response_delay cycles after its handshake,
  // so a read can stay in progress across the whole write or the other way round
  task automatic axil_pair(logic [15:0] write_addr, logic [31:0] write_data, logic [3:0] write_strb,
                           int write_start, int write_delay, logic [15:0] read_addr, int read_start,
                           int read_delay, output axil_pair_t result);
    int write_handshake;
    int write_response;
    int read_handshake;
    int read_response;
    logic [1:0] bresp;
    logic [1:0] rresp;
    logic [31:0] rdata;
    write_handshake = -1;
    write_response  = -1;
    read_handshake  = -1;
    read_response   = -1;
    bresp           = SLVERR;
    rresp           = SLVERR;
    rdata           = '0;
    fork
      begin : write_side
        do drive_phase(); while (cycle < write_start);
        s_axil_awvalid = 1'b1;
        s_axil_awaddr  = write_addr;
        s_axil_wvalid  = 1'b1;
        s_axil_wdata   = write_data;
        s_axil_wstrb   = write_strb;
        for (int step = 0; step < 300 && write_response < 0; step++) begin
          @(negedge clk);
          if (write_handshake < 0 && s_axil_awready && s_axil_wready) write_handshake = cycle;
          else if (write_handshake >= 0 && s_axil_bvalid && s_axil_bready) begin
            write_response = cycle;
            bresp          = s_axil_bresp;
          end
          drive_phase();
          if (write_handshake >= 0) begin
            s_axil_awvalid = 1'b0;
            s_axil_wvalid  = 1'b0;
            s_axil_bready  = (cycle > write_handshake + write_delay);
          end
        end
        s_axil_bready = 1'b0;
      end
      begin : read_side
        do drive_phase(); while (cycle < read_start);
        s_axil_arvalid = 1'b1;
        s_axil_araddr  = read_addr;
        for (int step = 0; step < 300 && read_response < 0; step++) begin
          @(negedge clk);
          if (read_handshake < 0 && s_axil_arready) read_handshake = cycle;
          else if (read_handshake >= 0 && s_axil_rvalid && s_axil_rready) begin
            read_response = cycle;
            rdata         = s_axil_rdata;
            rresp         = s_axil_rresp;
          end
          drive_phase();
          if (read_handshake >= 0) begin
            s_axil_arvalid = 1'b0;
            s_axil_rready  = (cycle > read_handshake + read_delay);
          end
        end
        s_axil_rready = 1'b0;
      end
    join
    result = '{write_handshake, write_response, bresp, read_handshake, read_response, rdata, rresp};
    checks++;
    if (write_response < 0 || read_response < 0)
      fail($sformatf("write of 0x%0h and read of 0x%0h offered together: write answered %0d, read answered %0d",
                     write_addr, read_addr, write_response >= 0, read_response >= 0));
  endtask

  // Offer writes back to back while their responses are held back, then take the responses in
  // order. The slave may take one write at a time, so the responses are let go once all writes are
  // taken or none has been taken for hold cycles. Returns the writes taken before the first response
  task automatic axil_write_queue(logic [15:0] addrs[$], logic [31:0] values[$], logic [3:0] strobes[$], int hold,
                                  output logic [1:0] resps[$], output int taken_early);
    int taken;
    int last_taken;
    bit released;
    taken       = 0;
    last_taken  = cycle;
    released    = 1'b0;
    taken_early = 0;
    resps.delete();
    fork
      begin : address_side
        drive_phase();
        while (taken < addrs.size()) begin
          s_axil_awvalid = 1'b1;
          s_axil_awaddr  = addrs[taken];
          s_axil_wvalid  = 1'b1;
          s_axil_wdata   = values[taken];
          s_axil_wstrb   = strobes[taken];
          @(negedge clk);
          if (s_axil_awready && s_axil_wready) begin
            taken++;
            last_taken = cycle;
          end
          drive_phase();
        end
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
      end
      begin : response_side
        drive_phase();
        for (int step = 0; step < 2000 && resps.size() < addrs.size(); step++) begin
          @(negedge clk);
          if (s_axil_bvalid && s_axil_bready) resps.push_back(s_axil_bresp);
          if (!released && (taken == addrs.size() || cycle - last_taken >= hold)) begin
            released    = 1'b1;
            taken_early = taken;
          end
          drive_phase();
          s_axil_bready = released;
        end
        s_axil_bready = 1'b0;
      end
    join
    checks++;
    if (resps.size() != addrs.size())
      fail($sformatf("%0d writes offered back to back, %0d responses", addrs.size(), resps.size()));
  endtask

  task automatic write_ok(logic [15:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    expect_eq($sformatf("write response at 0x%0h", addr), resp, OKAY);
  endtask

  task automatic write_refused(logic [15:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    expect_eq($sformatf("refusal at 0x%0h", addr), resp, SLVERR);
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] want, logic [1:0] want_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    expect_eq($sformatf("read response at 0x%0h", addr), resp, want_resp);
    expect_eq($sformatf("read data at 0x%0h", addr), data, want);
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    expect_eq($sformatf("read response at 0x%0h", addr), resp, OKAY);
  endtask

  // Firmware view of the rings
  int fw_sq_size[RINGS];
  int fw_sq_tail[RINGS];
  int fw_cq_size;
  int fw_cq_head;
  bit fw_cq_phase;
  int outstanding = 0;

  task automatic setup_sq(int ring, int size_log2, int weight);
    write_ok(sq_reg(ring, 'h00), 32'(SQ_BASE + SQ_STRIDE * longint'(ring) + 64'hE00));
    write_ok(sq_reg(ring, 'h04), 32'((SQ_BASE + SQ_STRIDE * longint'(ring)) >> 32));
    write_ok(sq_reg(ring, 'h08), 32'(size_log2));
    write_ok(sq_reg(ring, 'h14), 32'(weight));
    fw_sq_size[ring] = 1 << size_log2;
    fw_sq_tail[ring] = 0;
  endtask

  task automatic setup_cq(int size_log2);
    for (int i = 0; i < (1 << size_log2) * CPL_BYTES; i++) mem[CQ_BASE+i] = 8'h00;
    write_ok(CQ_BASE_LO, 32'(CQ_BASE));
    write_ok(CQ_BASE_HI, 32'(CQ_BASE >> 32));
    write_ok(CQ_SIZE, 32'(size_log2));
    fw_cq_size  = 1 << size_log2;
    fw_cq_head  = 0;
    fw_cq_phase = 1'b1;
  endtask

  // Stage and commit a valid code
  task automatic load_slot(int slot, int dc, int z, int hard_table);
    write_ok(STG_GEOMETRY, 32'(z) | (32'(dc) << 8) | (32'(z / 2) << 16));
    write_ok(STG_DECODE, 32'd20 | (32'd3 << 8) | (32'(hard_table) << 16));
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < 6; w++) begin
        write_ok(staged_shift(r, w), {
                 8'((4 * w + 3 + r) % z),
                 8'((4 * w + 2 + r) % z),
                 8'((4 * w + 1 + r) % z),
                 8'((4 * w + r) % z)
                 });
        write_ok(staged_coef(r, w), {
                 8'(1 + (4 * w + 3 + r) % 63),
                 8'(1 + (4 * w + 2 + r) % 63),
                 8'(1 + (4 * w + 1 + r) % 63),
                 8'(1 + (4 * w + r) % 63)
                 });
      end
    end
    write_ok(SLOT_COMMIT, 32'(slot));
    fw_slot_valid[slot] = 1'b1;
    fw_hard_table[slot] = 5'(hard_table);
  endtask

  // Place one descriptor in a ring without ringing the doorbell
  task automatic place(int ring, logic [2:0] opcode, int slot, int reads, logic [15:0] tag,
                       status_e planned, bit planned_invalid = 1'b0, int ok_rung = 0,
                       int error_read = -1, int late_read = -1);
    int id;
    longint unsigned addr;
    logic [31:0] head;
    id = next_id++;
    db[id] = '{
        used: 1'b1,
        ring: ring,
        opcode: opcode,
        slot: slot,
        reads: reads,
        llr_table: (id * 5) % 32,
        tag: tag,
        stride: 32'h0000_0400 + 32'(id),
        src: SRC_BASE + JOB_SPAN * longint'(id),
        invalid: 1'b0,
        planned: planned,
        planned_invalid: planned_invalid,
        dispatched: 1'b0,
        unit_aborted: 1'b0,
        abort_requested: 1'b0,
        recorded: 1'b0,
        recorded_aborted: 1'b0,
        ok_rung: ok_rung,
        error_read: error_read,
        late_read: late_read,
        slow_read: -1,
        attempts: 0
    };
    db[id].invalid = !(opcode inside {OP_ENCODE, OP_DECODE_HARD, OP_DECODE_SOFT, OP_RECOVER}) ||
                     !fw_slot_valid[slot] || ((opcode == OP_DECODE_SOFT) && (reads < 1 || reads > 7)) ||
                     ((opcode == OP_RECOVER) && (reads >= fw_ladder_length));
    forever begin
      read_reg(sq_reg(ring, 'h0C), head);
      if (((fw_sq_tail[ring] + 1) % fw_sq_size[ring]) != int'(head)) break;
      doorbell(ring);
      drain_some();
    end
    addr = SQ_BASE + SQ_STRIDE * longint'(ring) + 64'hE00 + 64 * longint'(fw_sq_tail[ring]);
    for (int b = 0; b < 64; b++) mem[addr+b] = 8'($urandom);
    mem_write32(
        addr,
        32'(opcode) | (32'(slot) << 8) | (32'(reads) << 12) | (32'(tag) << 16) | 32'h0000_00F8);
    mem_write32(addr + 4, 32'(db[id].llr_table) | (32'((opcode == OP_RECOVER) ? reads : 5) << 8) | (32'h77 << 16));
    mem_write32(addr + 8, 32'(id) | (32'(16'(id) ^ 16'h5A5A) << 16));
    mem_write32(addr + 12, db[id].stride);
    mem_write32(addr + 16, 32'(db[id].src));
    mem_write32(addr + 20, 32'(db[id].src >> 32));
    mem_write32(addr + 24, 32'(job_dst(id)));
    mem_write32(addr + 28, 32'(job_dst(id) >> 32));
    fw_sq_tail[ring] = (fw_sq_tail[ring] + 1) % fw_sq_size[ring];
    outstanding++;
  endtask

  task automatic doorbell(int ring);
    write_ok(sq_reg(ring, 'h10), 32'(fw_sq_tail[ring]));
  endtask

  task automatic submit(int ring, logic [2:0] opcode, int slot, int reads, logic [15:0] tag,
                        status_e planned);
    place(ring, opcode, slot, reads, tag, planned);
    doorbell(ring);
  endtask

  // Expected RECOVER record from the ladder, the plan and the flash faults
  function automatic bit recover_record_ok(int id, logic [31:0] w0, logic [31:0] w1, logic [31:0] w2);
    job_result_t want;
    int last;
    int final_rung;
    int fault_rung;
    bit fault_timeout;
    last = db[id].reads;
    final_rung = (db[id].ok_rung < last) ? db[id].ok_rung : last;
    fault_rung = RUNGS;
    fault_timeout = 1'b0;
    if (db[id].error_read >= 0 && db[id].error_read != db[id].late_read) begin
      fault_rung = rung_of_read(db[id].error_read);
    end
    if (db[id].late_read >= 0 && rung_of_read(db[id].late_read) < fault_rung) begin
      fault_rung = rung_of_read(db[id].late_read);
      fault_timeout = 1'b1;
    end
    if (db[id].abort_requested) begin
      if (w0[17:16] == STATUS_ABORTED) return !w0[20] && !w0[19] && !w0[18] && (w1 & ~32'h700) == 0 && w2 == 0;
    end
    if (fault_rung <= final_rung) begin
      return w0[17:16] == STATUS_UNCORRECTABLE && !w0[18] && (w0[19] == !fault_timeout) &&
             (w0[20] == fault_timeout) && w1 == (32'(fault_rung) << 8) && w2 == 0;
    end
    want = planned_result(id, '0);
    return w0[17:16] == ((db[id].ok_rung <= last) ? STATUS_OK : STATUS_UNCORRECTABLE) && w0[20:18] == 0 &&
           w1 == ((32'(want.corrected_symbols) << 16) | (32'(final_rung) << 8) | 32'(want.iterations)) &&
           w2 == ((32'(want.one_to_zero) << 16) | 32'(want.zero_to_one));
  endfunction

  // Match a record against the descriptors that carry its tag
  task automatic check_record(logic [31:0] w0, logic [31:0] w1, logic [31:0] w2, logic [31:0] w3);
    int found;
    logic [15:0] tag;
    status_e status;
    bit invalid;
    bit aborted;
    job_result_t want;
    tag     = w0[15:0];
    status  = status_e'(w0[17:16]);
    exp_status[w0[17:16]]++;
    exp_zero_to_one += longint'(w2[13:0]);
    exp_one_to_zero += longint'(w2[29:16]);
    invalid = w0[18];
    found   = -1;
    checks++;
    for (int id = 0; id < next_id && found < 0; id++) begin
      // A RECOVER result may belong to a job whose ABORTED record was matched to it
      if (db[id].used && (!db[id].recorded ||
          (db[id].recorded_aborted && db[id].opcode == OP_RECOVER && status != STATUS_ABORTED)) &&
          db[id].tag == tag && db[id].ring == int'(w3[1:0])) begin
        if (db[id].invalid) begin
          if (status == STATUS_ABORTED && invalid && w1 == 0 && w2 == 0) found = id;
        end else begin
          aborted = db[id].unit_aborted || (db[id].abort_requested && !db[id].dispatched);
          want    = planned_result(id, '0);
          if (db[id].opcode == OP_RECOVER) begin
            if (recover_record_ok(id, w0, w1, w2)) found = id;
          end else if (aborted) begin
            if (status == STATUS_ABORTED && !invalid && w1 == 0 && w2 == 0) found = id;
          end else if (status == want.status && invalid == (want.invalid && want.status == STATUS_ABORTED)) begin
            if (db[id].opcode != OP_ENCODE && (status inside {STATUS_OK, STATUS_UNCORRECTABLE})) begin
              if (w1 == ((32'(want.corrected_symbols) << 16) | 32'(want.iterations)) &&
                  w2 == ((32'(want.one_to_zero) << 16) | 32'(want.zero_to_one))) begin
                found = id;
              end
            end else if (w1 == 0 && w2 == 0) begin
              found = id;
            end
          end
        end
      end
    end
    // Move the ABORTED record to another aborted job with the same tag and ring
    if (found >= 0 && db[found].recorded) begin
      int other;
      other = -1;
      for (int id = 0; id < next_id && other < 0; id++) begin
        if (db[id].used && !db[id].recorded && db[id].abort_requested && db[id].opcode == OP_RECOVER &&
            db[id].tag == tag && db[id].ring == int'(w3[1:0]))
          other = id;
      end
      if (other < 0) begin
        found = -1;
      end else begin
        db[other].recorded = 1'b1;
        db[other].recorded_aborted = 1'b1;
        db[found].recorded = 1'b0;
        db[found].recorded_aborted = 1'b0;
      end
    end
    if (found < 0) begin
      fail($sformatf("unexpected record %08h %08h %08h %08h", w3, w2, w1, w0));
    end else begin
      db[found].recorded = 1'b1;
      db[found].recorded_aborted = (status == STATUS_ABORTED);
      outstanding--;
    end
    if ((w0 & 32'h7FE0_0000) != 0 || (w1 & 32'hF800_F8C0) != 0 || (w2 & 32'hC000_C000) != 0 ||
        (w3 & 32'hFFFF_FFFC) != 0) begin
      fail($sformatf("reserved record bits set %08h %08h %08h %08h", w3, w2, w1, w0));
    end
  endtask

  // Check every new record in the completion ring without handing entries back
  task automatic read_new_records(output int taken);
    longint unsigned addr;
    logic [31:0] w0;
    taken = 0;
    forever begin
      addr = CQ_BASE + CPL_BYTES * longint'(fw_cq_head);
      w0   = mem_read32(addr);
      if (w0[31] != fw_cq_phase) break;
      check_record(w0, mem_read32(addr + 4), mem_read32(addr + 8), mem_read32(addr + 12));
      fw_cq_head = (fw_cq_head + 1) % fw_cq_size;
      if (fw_cq_head == 0) fw_cq_phase = !fw_cq_phase;
      taken++;
    end
  endtask

  // Consume every new record in the completion ring
  task automatic drain_some();
    int taken;
    read_new_records(taken);
    if (taken != 0) write_ok(CQ_HEAD, 32'(fw_cq_head));
    else wait_cycles(4);
  endtask

  task automatic drain_all(string what);
    int start;
    start = cycle;
    while (outstanding != 0 && cycle - start < TIMEOUT) drain_some();
    expect_eq({what, ": records outstanding"}, outstanding, 0);
    $display("%s: all records in after %0d cycles", what, cycle - start);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) drive_phase();
  endtask

  // Drain records until STATUS shows a free re-read entry
  task automatic wait_entry_free();
    logic [31:0] status;
    status = 32'h0020_0000;
    while (status[22:16] > RR_ENTRIES - 1) begin
      read_reg(STATUS, status);
      drain_some();
    end
  endtask

  // Apply the documented reset sequence
  task automatic reset_subsystem();
    logic [31:0] status;
    int start;
    start = cycle;
    if (rst_n) begin
      write_ok(CTRL, 32'h2);
      status = 0;
      while (!status[0] && cycle - start < TIMEOUT) read_reg(STATUS, status);
      expect_eq("idle before reset", status[0], 1);
    end
    drive_phase();
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    for (int i = 0; i < DESCS; i++) db[i].used = 1'b0;
    next_id       = 0;
    outstanding   = 0;
    fw_slot_valid = '0;
    job_held      = '0;
    fw_ladder_length = 0;
    fw_epoch      = '0;
    clear_expected_statistics();
  endtask

  // Test: reset values, identification and decoding
  task automatic test_registers();
    logic [1:0] resp;
    $display("test registers: reset values and address decoding");
    read_expect(ID, 32'hBA1D_0100);
    read_expect(BUILD_REG, (BUILD == BUILD_LARGE) ? 32'h0110_1002 : 32'h000C_0401);
    read_expect(CTRL, 0);
    read_expect(STATUS, 0);
    read_expect(COAL_COUNT, 1);
    read_expect(sq_reg(2, 'h14), 1);
    read_expect(SLOT_VALID, 0);
    read_expect(16'h0038, 0, SLVERR);
    read_expect(16'h0474, 0, SLVERR);
    read_expect(16'h0002, 0, SLVERR);
    read_expect(16'h1058, 0, SLVERR);
    read_expect(16'h2100, 0, SLVERR);
    read_expect(16'h0180, 0, SLVERR);
    write_refused(16'h0038, 32'h1);
    write_refused(16'h4000, 32'h1);
    axil_write(COAL_TIME, 32'h1234, resp, 4'h3);
    expect_eq("partial strobe refused", resp, SLVERR);
    read_expect(COAL_TIME, 0);
    write_ok(COAL_TIME, 32'hDEAD_BEEF);
    read_expect(COAL_TIME, 32'hDEAD_BEEF);
    write_ok(COAL_TIME, 0);
    write_ok(RR_EPOCH, 32'hFFFF_FFF5);
    read_expect(RR_EPOCH, 32'h5);
    write_ok(RR_TIMEOUT, 32'h0001_0000);
    read_expect(RR_TIMEOUT, 32'h0001_0000);

    // The current epoch and timeouts from 2^31 are refused
    write_refused(RR_EPOCH, 32'h0000_0015);
    read_expect(RR_EPOCH, 32'h5);
    write_refused(RR_TIMEOUT, 32'h8000_0000);
    write_refused(RR_TIMEOUT, 32'hFFFF_FFFF);
    read_expect(RR_TIMEOUT, 32'h0001_0000);
    write_ok(RR_TIMEOUT, 32'h7FFF_FFFF);
    read_expect(RR_TIMEOUT, 32'h7FFF_FFFF);
    write_ok(RR_TIMEOUT, 32'h0001_0000);
    write_ok(ID, 32'h0);
    read_expect(ID, 32'hBA1D_0100);
    write_ok(ABORT, 32'h0000_7777);
    read_expect(ABORT, 0);
    read_expect(SLOT_COMMIT, 0);
    read_expect(STAT_CLEAR, 0);
    write_ok(sq_reg(1, 'h00), 32'h1234_5678);
    read_expect(sq_reg(1, 'h00), 32'h1234_5640);
    write_ok(CQ_BASE_LO, 32'h1234_5678);
    read_expect(CQ_BASE_LO, 32'h1234_5670);
    write_refused(sq_reg(0, 'h10), 32'h0);
    write_refused(sq_reg(0, 'h08), 32'd17);
    write_ok(sq_reg(0, 'h08), 32'd2);
    write_refused(sq_reg(0, 'h10), 32'd4);
    write_ok(sq_reg(0, 'h10), 32'd3);
    write_refused(sq_reg(0, 'h08), 32'd3);
    write_refused(sq_reg(0, 'h00), 32'h0);
    write_refused(CQ_HEAD, 32'h1);
    write_ok(CQ_HEAD, 32'h0);
    for (int t = 0; t < LLR_TABLES; t += 7) begin
      logic [7:0] low;
      low = 8'(8'h1F + t);
      write_ok(llr_reg(t, 0), {8'hC0, 8'h3F, 8'h20, low});
      write_ok(llr_reg(t, 1), 32'hFF_E0_01_00);
      read_expect(llr_reg(t, 0), {8'h00, 8'hFF, 8'hE0, {{2{low[5]}}, low[5:0]}});
      read_expect(llr_reg(t, 1), 32'hFF_E0_01_00);
    end
  endtask

  // Test: code slot commit checks
  task automatic test_slots();
    $display("test slots: staging, commit checks and clear");
    write_ok(STG_GEOMETRY, 32'(64) | (32'(24) << 8) | (32'(100) << 16));
    write_ok(STG_DECODE, 32'd20 | (32'd3 << 8) | (32'd9 << 16));
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < 6; w++) begin
        write_ok(staged_shift(r, w), 32'h0302_0100 + 32'(w));
        write_ok(staged_coef(r, w), 32'h0102_0304);
      end
    end
    read_expect(staged_shift(1, 5), 32'h0000_0105);
    read_expect(STG_GEOMETRY, 32'h0064_1840);
    write_ok(SLOT_COMMIT, 32'd5);
    read_expect(SLOT_VALID, 32'h0000_0020);
    write_ok(STG_GEOMETRY, 32'(72) | (32'(24) << 8));
    write_refused(SLOT_COMMIT, 32'd6);
    write_ok(STG_GEOMETRY, 32'(128) | (32'(24) << 8));
    write_refused(SLOT_COMMIT, 32'd6);
    write_ok(STG_GEOMETRY, 32'(128) | (32'(12) << 8));
    write_ok(SLOT_COMMIT, 32'd6);
    write_ok(STG_GEOMETRY, 32'(128) | (32'(12) << 8) | (32'(1280) << 16));
    write_refused(SLOT_COMMIT, 32'd7);
    write_ok(STG_GEOMETRY, 32'(16) | (32'(12) << 8));
    write_ok(staged_shift(0, 2), 32'h0302_0110);
    write_refused(SLOT_COMMIT, 32'd7);
    write_ok(STG_GEOMETRY, 32'(32) | (32'(12) << 8));
    write_ok(SLOT_COMMIT, 32'd8);
    write_ok(SLOT_COMMIT, 32'h0000_0108);
    write_ok(staged_shift(0, 2), 32'h0302_0102);
    write_ok(STG_GEOMETRY, 32'(64) | (32'(11) << 8));
    write_refused(SLOT_COMMIT, 32'd7);
    write_ok(STG_GEOMETRY, 32'(64) | (32'(20) << 8));
    write_ok(staged_coef(1, 4), 32'h0000_0001);
    write_refused(SLOT_COMMIT, 32'd7);
    write_ok(STG_GEOMETRY, 32'(64) | (32'(17) << 8));
    write_ok(SLOT_COMMIT, 32'd7);
    write_ok(STG_DECODE, 32'd0);
    write_refused(SLOT_COMMIT, 32'd8);
    read_expect(SLOT_VALID, 32'h0000_00E0);
    write_ok(SLOT_COMMIT, 32'h0000_0106);
    read_expect(SLOT_VALID, 32'h0000_00A0);
    write_ok(SLOT_COMMIT, 32'h0000_0105);
    write_ok(SLOT_COMMIT, 32'h0000_0107);
    read_expect(SLOT_VALID, 32'h0000_0000);
  endtask

  // Test: a mix of jobs across the four rings
  task automatic test_traffic(int count);
    int ring;
    int pick;
    logic [2:0] opcode;
    status_e planned;
    $display("test traffic: %0d mixed jobs over four rings", count);
    for (int i = 0; i < count; i++) begin
      ring = $urandom % RINGS;
      pick = $urandom % 20;
      opcode = (pick < 5) ? OP_ENCODE : (pick < 11) ? OP_DECODE_HARD : (pick < 18) ? OP_DECODE_SOFT :
               (pick == 18) ? OP_RECOVER : 3'($urandom_range(5, 7));
      planned = (opcode == OP_ENCODE) ? ((pick == 0) ? STATUS_AXI_ERROR : STATUS_OK) :
                status_e'($urandom % 3);
      place(ring, opcode, ($urandom % 8 == 0) ? 9 : $urandom % 4,
            ($urandom % 10 == 0) ? 0 : $urandom_range(1, 7), 16'(i), planned,
            (opcode == OP_ENCODE) && (pick == 1));
      if (pick == 1) db[next_id-1].planned = STATUS_ABORTED;
      if ($urandom % 3 == 0) doorbell(ring);
      if ($urandom % 5 == 0) drain_some();
    end
    for (int r = 0; r < RINGS; r++) doorbell(r);
    drain_all("traffic");
  endtask

  // Test: weighted round-robin with every ring loaded
  task automatic test_weights();
    localparam int PER_RING = 12;
    int visits[$];
    int counts[$];
    int remaining[RINGS];
    bit all_loaded;
    int total;
    $display("test weights: burst sizes follow the ring weights");
    write_ok(CTRL, 32'h0);
    for (int r = 0; r < RINGS; r++) write_ok(sq_reg(r, 'h14), 32'(r + 1));
    for (int r = 0; r < RINGS; r++) begin
      for (int i = 0; i < PER_RING; i++)
      place(r, OP_DECODE_HARD, 0, 1, 16'(16'h4000 + 100 * r + i), STATUS_OK);
      doorbell(r);
    end
    fetch_burst_ring.delete();
    fetch_burst_count.delete();
    write_ok(CTRL, 32'h1);
    drain_all("weights");

    // Merge consecutive bursts of one ring into visits
    for (int i = 0; i < fetch_burst_ring.size(); i++) begin
      if (visits.size() != 0 && visits[$] == fetch_burst_ring[i]) begin
        counts[$] = counts[$] + fetch_burst_count[i];
      end else begin
        visits.push_back(fetch_burst_ring[i]);
        counts.push_back(fetch_burst_count[i]);
      end
    end

    // Check visits while every ring still had descriptors, skipping the first
    for (int r = 0; r < RINGS; r++) remaining[r] = PER_RING;
    total = 0;
    for (int v = 0; v < visits.size(); v++) begin
      all_loaded = 1'b1;
      for (int r = 0; r < RINGS; r++) if (remaining[r] == 0) all_loaded = 1'b0;
      if (v > 0 && all_loaded) begin
        expect_eq($sformatf("visit %0d count", v), counts[v],
                  (remaining[visits[v]] < visits[v] + 1) ? remaining[visits[v]] : visits[v] + 1);
        expect_eq($sformatf("visit %0d ring", v), visits[v], (visits[v-1] + 1) % RINGS);
      end
      remaining[visits[v]] -= counts[v];
      total += counts[v];
    end
    expect_eq("descriptors fetched", total, RINGS * PER_RING);
    for (int r = 0; r < RINGS; r++) write_ok(sq_reg(r, 'h14), 32'd1);
  endtask

  // Test: slot rewrites are refused while a job uses the slot
  task automatic test_slot_busy();
    logic [31:0] busy;
    $display("test slot busy: rewrite refused while in use");
    units_enabled = 1'b0;
    submit(0, OP_DECODE_SOFT, 2, 3, 16'h2222, STATUS_OK);
    busy = 0;
    while (!busy[2]) read_reg(SLOT_BUSY, busy);
    write_refused(SLOT_COMMIT, 32'd2);
    write_refused(SLOT_COMMIT, 32'h0000_0102);
    read_expect(SLOT_VALID, 32'(fw_slot_valid));
    write_ok(SLOT_COMMIT, 32'd12);
    fw_slot_valid[12] = 1'b1;
    fw_hard_table[12] = fw_hard_table[3];
    units_enabled = 1'b1;
    drain_all("slot busy");
    read_expect(SLOT_BUSY, 0);
    load_slot(2, 24, 64, 11);
  endtask

  // Test: abort by tag for queued and running jobs
  task automatic test_abort();
    int first;
    int queued_aborts;
    int running_aborts;
    $display("test abort: queued and running jobs");
    units_enabled = 1'b0;
    first = next_id;
    for (int i = 0; i < 6; i++) place(i % RINGS, OP_DECODE_HARD, 1, 1, 16'hA0A0, STATUS_OK);
    place(0, OP_ENCODE, 1, 1, 16'hA0A0, STATUS_OK);
    place(1, OP_DECODE_HARD, 1, 1, 16'hB0B0, STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(400);
    for (int id = first; id < next_id; id++)
      if (db[id].tag == 16'hA0A0) db[id].abort_requested = 1'b1;
    write_ok(ABORT, 32'h0000_A0A0);
    wait_cycles(50);
    units_enabled = 1'b1;
    drain_all("abort queued");
    for (int id = first; id < next_id; id++)
      expect_eq("aborted queued job dispatched", db[id].dispatched, db[id].tag == 16'hB0B0);
    first = next_id;
    for (int i = 0; i < 24; i++)
      place(i % RINGS, (i % 3 == 0) ? OP_ENCODE : OP_DECODE_SOFT, 1, 2, 16'(16'hC000 + i % 3),
            STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    for (int k = 0; k < 6; k++) begin
      wait_cycles($urandom_range(10, 60));
      for (int id = first; id < next_id; id++)
      if (db[id].tag == 16'(16'hC000 + k % 3)) db[id].abort_requested = 1'b1;
      write_ok(ABORT, 32'(16'hC000 + k % 3));
    end
    drain_all("abort running");
    queued_aborts  = 0;
    running_aborts = 0;
    for (int id = first; id < next_id; id++) begin
      if (db[id].unit_aborted) running_aborts++;
      else if (db[id].abort_requested && !db[id].dispatched) queued_aborts++;
    end
    $display("abort running: %0d aborted in a unit, %0d aborted while queued", running_aborts,
             queued_aborts);
    checks++;
    if (running_aborts == 0) fail("no abort reached a running job");
  endtask

  // Test: descriptor fetch error stops one ring until restart
  task automatic test_fetch_error();
    logic [31:0] value;
    longint unsigned addr;
    $display("test fetch error: ring stops and restarts");
    write_ok(ERR_STATUS, 32'h3);
    write_ok(IRQ_ENABLE, 32'h2);
    addr = SQ_BASE + SQ_STRIDE * 2 + 64'hE00 + 64 * longint'(fw_sq_tail[2]);
    fetch_error_lo = addr;
    fetch_error_hi = addr + 64;
    submit(2, OP_DECODE_HARD, 0, 1, 16'hE001, STATUS_OK);
    submit(1, OP_DECODE_HARD, 0, 1, 16'hE002, STATUS_OK);
    value = 0;
    while (!value[0]) read_reg(sq_reg(2, 'h18), value);
    read_expect(ERR_STATUS, 32'h1);
    wait_cycles(4);
    expect_eq("error interrupt", irq, 1);
    read_reg(STATUS, value);
    expect_eq("stopped rings in status", value[7:4], 4'b0100);
    while (outstanding > 1) drain_some();
    fetch_error_hi = 0;
    write_ok(ERR_STATUS, 32'h1);
    write_ok(sq_reg(2, 'h18), 32'h1);
    read_expect(sq_reg(2, 'h18), 32'h0);
    drain_all("fetch error");
    wait_cycles(4);
    expect_eq("interrupt cleared", irq, 0);
    write_ok(IRQ_ENABLE, 32'h0);
  endtask

  // Test: completion write error holds the record until retry
  task automatic test_cpl_error();
    logic [31:0] value;
    $display("test completion error: writer stalls and retries");
    cpl_error_lo = CQ_BASE + CPL_BYTES * longint'(fw_cq_head);
    cpl_error_hi = cpl_error_lo + CPL_BYTES;
    submit(3, OP_DECODE_HARD, 0, 1, 16'hCE01, STATUS_UNCORRECTABLE);
    submit(3, OP_ENCODE, 0, 1, 16'hCE02, STATUS_OK);
    value = 0;
    while (!value[0]) read_reg(CQ_ERROR, value);
    read_expect(ERR_STATUS, 32'h2);
    wait_cycles(200);
    expect_eq("no record while stalled", mem_read32(cpl_error_lo) >> 31, !fw_cq_phase);
    cpl_error_hi = 0;
    write_ok(CQ_ERROR, 32'h1);
    drain_all("completion error");
    write_ok(ERR_STATUS, 32'h2);
    read_expect(ERR_STATUS, 32'h0);
  endtask

  // Test: interrupt coalescing by count and by time
  task automatic test_coalescing();
    logic [31:0] value;
    int start;
    $display("test coalescing: count and time thresholds");
    write_ok(IRQ_ENABLE, 32'h1);
    write_ok(COAL_COUNT, 32'd3);
    write_ok(COAL_TIME, 32'd0);
    submit(0, OP_DECODE_HARD, 0, 1, 16'h0C01, STATUS_OK);
    submit(0, OP_DECODE_HARD, 0, 1, 16'h0C02, STATUS_OK);
    value = 0;
    while (value[15:0] != 32'(fw_cq_head + 2) % fw_cq_size) read_reg(CQ_TAIL, value);
    wait_cycles(10);
    expect_eq("no interrupt below count", irq, 0);
    submit(0, OP_DECODE_HARD, 0, 1, 16'h0C03, STATUS_OK);
    start = cycle;
    while (!irq && cycle - start < 2000) wait_cycles(1);
    expect_eq("interrupt at count", irq, 1);
    drain_all("coalescing count");
    wait_cycles(6);
    expect_eq("interrupt after drain", irq, 0);
    write_ok(COAL_COUNT, 32'd100);
    write_ok(COAL_TIME, 32'd300);
    submit(0, OP_DECODE_HARD, 0, 1, 16'h0C04, STATUS_OK);
    value = 0;
    while (value[15:0] != 32'(fw_cq_head + 1) % fw_cq_size) read_reg(CQ_TAIL, value);
    start = cycle;
    while (!irq && cycle - start < 1000) wait_cycles(1);
    checks++;
    if (cycle - start < 280 || cycle - start > 310)
      fail($sformatf("time interrupt after %0d cycles", cycle - start));
    read_expect(IRQ_STATUS, 32'h1);
    drain_all("coalescing time");
    write_ok(COAL_COUNT, 32'd1);
    write_ok(COAL_TIME, 32'd0);
    write_ok(IRQ_ENABLE, 32'h0);
  endtask

  // Test: a small completion ring fills and the writer waits
  task automatic test_full_ring();
    $display("test full ring: records wait for space");
    setup_cq(2);
    for (int i = 0; i < 40; i++) begin
      place(i % RINGS, (i % 4 == 0) ? OP_ENCODE : OP_DECODE_HARD, 0, 1, 16'(16'hF000 + i),
            STATUS_OK);
    end
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(2000);
    drain_all("full ring");
  endtask

  // Read a 48-bit statistic as LO then HI
  task automatic read_wide(logic [15:0] addr, output longint unsigned value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(addr, low);
    read_reg(addr + 16'h4, high);
    checks++;
    if (high[31:16] != 0) fail($sformatf("statistic at 0x%04h has HI bits 31:16 set: 0x%08h", addr, high));
    value = {16'h0, high[15:0], low};
  endtask

  // Compare every statistic with the counts kept by the testbench
  task automatic check_statistics(string what, bit no_stale);
    longint unsigned value;
    logic [31:0] word;
    for (int s = 0; s < 4; s++) begin
      read_reg(16'(STAT_OK + 4 * s), word);
      expect_eq($sformatf("%s: record count of status %0d", what, s), word, exp_status[s]);
    end
    read_wide(STAT_ZERO_TO_ONE_LO, value);
    expect_eq($sformatf("%s: zero-to-one sum", what), value, exp_zero_to_one);
    read_wide(STAT_ONE_TO_ZERO_LO, value);
    expect_eq($sformatf("%s: one-to-zero sum", what), value, exp_one_to_zero);
    for (int c = 0; c < 2; c++) begin
      read_wide(16'(STAT_CORE_BUSY_LO + 8 * c), value);
      expect_eq($sformatf("%s: busy cycles of core %0d", what, c), value, (c < CORES) ? busy_cycles[c] : 0);
    end
    for (int c = 0; c < 2; c++) begin
      for (int b = 0; b < 64; b++) begin
        read_reg(16'(STAT_HIST + 'h100 * c + 4 * b), word);
        expect_eq($sformatf("%s: histogram bin %0d of core %0d", what, b, c), word,
                  (c < CORES) ? exp_histogram[c][b] : 0);
      end
    end
    if (no_stale) begin
      read_reg(RR_STALE, word);
      expect_eq($sformatf("%s: stale responses", what), word, 0);
    end
  endtask

  // Test: statistics against the records, results and busy cycles seen
  task automatic test_statistics();
    logic [31:0] word;
    longint unsigned value;
    longint unsigned before_write;
    longint unsigned after_write;
    longint unsigned before_read;
    longint unsigned after_read;
    int total;
    $display("test statistics: records, sums, busy cycles and histograms");

    // Decode the statistics addresses
    read_expect(16'h0334, 0, SLVERR);
    read_expect(16'h3200, 0, SLVERR);
    write_refused(16'h0334, 32'h1);
    write_ok(STAT_OK, 32'h1);
    write_ok(STAT_HIST, 32'h1);
    write_ok(STAT_CLEAR, 32'h0);
    read_expect(STAT_CLEAR, 0);

    // Count a mixed run from a clear
    write_ok(STAT_CLEAR, 32'h1);
    clear_expected_statistics();
    check_statistics("after clear", 1);
    submit(0, OP_ENCODE, 0, 1, 16'h5701, STATUS_OK);
    submit(1, OP_DECODE_HARD, 0, 1, 16'h5702, STATUS_OK);
    submit(2, OP_RECOVER, 0, 1, 16'h5703, STATUS_OK);
    submit(3, OP_DECODE_HARD, 0, 1, 16'h5704, STATUS_UNCORRECTABLE);
    submit(0, OP_DECODE_SOFT, 0, 3, 16'h5705, STATUS_AXI_ERROR);
    test_traffic(120);
    drain_all("statistics");
    wait_cycles(8);
    check_statistics("after traffic", 1);
    total = 0;
    for (int c = 0; c < CORES; c++) for (int b = 0; b < 64; b++) total += exp_histogram[c][b];
    checks++;
    if (total < 20) fail($sformatf("only %0d decode results reached the histograms", total));

    // A clear in mid-traffic leaves only the busy cycles after it
    for (int i = 0; i < 24; i++) place(i % RINGS, OP_DECODE_HARD, 0, 1, 16'(16'h5800 + i), STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(40);

    // Wait for core 0 to count busy cycles, so the clear meets its count
    for (int i = 0; i < 4000; i++) begin
      before_write = busy_cycles[0];
      wait_cycles(1);
      if (busy_cycles[0] != before_write) break;
    end
    before_write = busy_cycles[0];
    write_ok(STAT_CLEAR, 32'h1);
    after_write = busy_cycles[0];
    wait_cycles(10);
    before_read = busy_cycles[0];
    read_reg(STAT_CORE_BUSY_LO, word);
    after_read = busy_cycles[0];
    checks++;
    if (after_write == before_write || after_read == before_read)
      fail("core 0 was idle around the clear, the race was not exercised");
    if (64'(word) + 4 < before_read - after_write || 64'(word) > after_read - before_write)
      fail($sformatf("busy count %0d after a clear outside %0d to %0d", word, before_read - after_write - 4,
                     after_read - before_write));
    drain_all("statistics clear");
    write_ok(STAT_CLEAR, 32'h1);
    clear_expected_statistics();
    check_statistics("after second clear", 1);
  endtask

  // Test: resize rings while fetching is enabled
  task automatic test_resize();
    logic [31:0] head;
    $display("test resize: ring sizes rewritten while enabled");
    for (int r = 0; r < RINGS; r += 2) begin
      head = 32'hFFFF;
      while (int'(head) != fw_sq_tail[r]) read_reg(sq_reg(r, 'h0C), head);
      write_ok(sq_reg(r, 'h08), (r == 0) ? 32'd5 : 32'd1);
      read_expect(sq_reg(r, 'h0C), 0);
      read_expect(sq_reg(r, 'h10), 0);
      fw_sq_size[r] = (r == 0) ? 32 : 2;
      fw_sq_tail[r] = 0;
      for (int i = 0; i < 5; i++)
      submit(r, OP_DECODE_HARD, 0, 1, 16'(16'h7000 + 16 * r + i), STATUS_OK);
    end
    drain_all("resize");
    head = 32'hFFFF;
    while (int'(head) != fw_sq_tail[2]) read_reg(sq_reg(2, 'h0C), head);
    write_ok(sq_reg(2, 'h08), 32'd6);
    fw_sq_size[2] = 64;
    fw_sq_tail[2] = 0;
  endtask

  // Stage one rung and its table
  task automatic stage_rung(int rung, int reads, int table_index);
    write_ok(ladder_stage_rung(rung), 32'(reads) | (32'(table_index) << 8));
  endtask

  // Stage a ladder of cumulative read counts, zero filled
  task automatic stage_ladder(int counts[RUNGS]);
    for (int k = 0; k < RUNGS; k++) stage_rung(k, counts[k], (3 * k + 1) % 32);
  endtask

  // Test: ladder staging, commit checks and readback
  task automatic test_ladder();
    int counts[RUNGS];
    $display("test ladder: staging, commit checks and readback");
    read_expect(LADDER_STATUS, 0);
    counts = '{1, 3, 5, 7, 0, 0, 0};
    stage_ladder(counts);
    write_ok(ladder_stage_thresh(0), 32'h4433_2211);
    write_ok(ladder_stage_thresh(1), 32'hFF77_6655);
    read_expect(ladder_stage_thresh(1), 32'h0077_6655);
    read_expect(ladder_stage_rung(2), 32'h0000_0705);
    read_expect(ladder_rung(2), 0);
    write_ok(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h4);
    read_expect(ladder_rung(3), 32'h0000_0A07);
    read_expect(ladder_thresh(0), 32'h4433_2211);
    read_expect(ladder_thresh(1), 32'h0077_6655);

    // Each refusal names its cause and rung and leaves the active ladder
    write_ok(ladder_stage_rung(0), 32'h2);
    write_refused(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h0000_0104);
    read_expect(ladder_rung(0), 32'h0000_0101);
    counts = '{1, 3, 3, 0, 0, 0, 0};
    stage_ladder(counts);
    write_refused(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h0000_2204);
    counts = '{1, 3, 5, 8, 0, 0, 0};
    stage_ladder(counts);
    write_refused(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h0000_3304);
    counts = '{1, 3, 0, 5, 0, 0, 0};
    stage_ladder(counts);
    write_refused(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h0000_3204);
    counts = '{1, 2, 3, 4, 5, 6, 7};
    stage_ladder(counts);
    write_ok(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h7);
    counts = '{1, 0, 0, 0, 0, 0, 0};
    stage_ladder(counts);
    write_ok(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h1);
  endtask

  // Load the ladder that the RECOVER tests use
  task automatic load_ladder(int counts[RUNGS]);
    stage_ladder(counts);
    write_ok(ladder_stage_thresh(0), 32'h4433_2211);
    write_ok(ladder_stage_thresh(1), 32'h0077_6655);
    write_ok(LADDER_COMMIT, 0);
    fw_ladder_length = 0;
    for (int k = 0; k < RUNGS; k++) begin
      fw_ladder_reads[k] = counts[k];
      fw_ladder_table[k] = (3 * k + 1) % 32;
      if (counts[k] != 0) fw_ladder_length = k + 1;
    end
    for (int r = 0; r < READS_MAX; r++) fw_thresh[r] = 8'(8'h11 * (r + 1));
  endtask

  // Test: RECOVER ladders against the flash model, with table refusal while they run
  task automatic test_recover(int count);
    int counts[RUNGS];
    int first;
    int last;
    int busy_table;
    logic [31:0] value;
    $display("test recover: %0d RECOVER jobs with errors, timeouts and stale answers", count);
    counts = '{1, 3, 5, 7, 0, 0, 0};
    load_ladder(counts);
    fw_epoch = 4'h9;
    write_ok(RR_EPOCH, 32'h9);
    write_ok(RR_TIMEOUT, 32'd3000);
    write_ok(STAT_CLEAR, 32'h1);
    flash_late_cycles = 4000;
    flash_stale_inject = 1'b1;
    flash_stale_expected = 0;
    flash_stale_possible = 0;

    // Tables stay busy while jobs that can use them wait
    units_enabled = 1'b0;
    first = next_id;
    place(0, OP_RECOVER, 0, 2, 16'hE000, STATUS_OK, 1'b0, 7);
    place(1, OP_RECOVER, 0, 1, 16'hE001, STATUS_OK, 1'b0, 0);
    doorbell(0);
    doorbell(1);
    wait_cycles(300);
    read_reg(LLR_BUSY, value);
    busy_table = fw_ladder_table[2];
    expect_eq("hard table busy", value[fw_hard_table[0]], 1);
    expect_eq("rung 2 table busy", value[busy_table], 1);
    expect_eq("rung 3 table free", value[fw_ladder_table[3]], 0);
    write_refused(llr_reg(busy_table, 0), 32'h0);
    write_ok(llr_reg(fw_ladder_table[3], 0), 32'h0);
    write_refused(LADDER_COMMIT, 0);
    read_expect(LADDER_STATUS, 32'h0000_0414);
    write_refused(RR_EPOCH, 32'h3);
    read_expect(RR_EPOCH, 32'h9);
    units_enabled = 1'b1;
    drain_all("recover busy tables");
    read_expect(LLR_BUSY, 0);
    write_ok(llr_reg(busy_table, 0), 32'h0);

    // Random ladders: success rung, error read, late read past the timeout
    for (int i = 0; i < count; i++) begin
      int ok_rung;
      int error_read;
      int late_read;
      last = $urandom_range(0, 3);
      ok_rung = $urandom_range(0, 4);
      error_read = ($urandom % 5 == 0) ? $urandom_range(0, 6) : -1;
      late_read = ($urandom % 6 == 0) ? $urandom_range(0, 6) : -1;
      place(i % RINGS, OP_RECOVER, $urandom_range(0, 3), last, 16'(16'hE100 + i % 16), STATUS_OK, 1'b0,
            ok_rung, error_read, late_read);
      if (i % 5 == 4) for (int r = 0; r < RINGS; r++) doorbell(r);
      if (i % 40 == 39) drain_some();
    end
    for (int r = 0; r < RINGS; r++) doorbell(r);
    drain_all("recover ladders");

    // Let late answers arrive, then every buffer must be back
    wait_cycles(flash_late_cycles + 200);
    expect_eq("flash answers pending", flash_queue.size(), 0);
    expect_eq("buffers not released", flash_held.size(), 0);
    read_reg(RR_STALE, value);
    checks++;
    if (int'(value) < flash_stale_expected || int'(value) > flash_stale_expected + flash_stale_possible)
      fail($sformatf("RR_STALE %0d outside %0d to %0d", value, flash_stale_expected,
                     flash_stale_expected + flash_stale_possible));
    flash_stale_inject = 1'b0;
    $display("recover: %0d re-reads, %0d stale answers", flash_requests, flash_stale_expected);
  endtask

  // Test: an entry taken 17 times behind a slow request keeps its full timeout
  task automatic test_recover_slow_head();
    int counts[RUNGS];
    int slow;
    int start;
    logic [31:0] status;
    $display("test recover slow head: one entry taken 17 times behind a slow answer");
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd9000);
    flash_slow_cycles = 8000;

    // The first job's answer holds the head of the timeout queue
    place(0, OP_RECOVER, 0, 0, 16'hE600, STATUS_OK);
    db[next_id-1].slow_read = 0;
    doorbell(0);
    wait_cycles(100);

    // Seventeen jobs in turn take the next entry, the last one with a slow answer
    start = cycle;
    for (int i = 0; i < 17; i++) begin
      place(1, OP_RECOVER, 0, 0, 16'(16'hE610 + i), STATUS_OK);
      if (i == 16) db[next_id-1].slow_read = 0;
      doorbell(1);
      if (i < 16) begin
        status = 32'h0000_0002;
        while (status[22:16] > 1) read_reg(STATUS, status);
        drain_some();
        wait_cycles(100);
      end
    end
    slow = next_id - 1;
    $display("slow head: last job placed %0d cycles after the first", cycle - start);
    drain_all("slow head");
    checks++;
    if (!db[slow].recorded) fail("the last job of the slow head test has no record");
    flash_slow_cycles = 0;
    write_ok(RR_TIMEOUT, 32'd0);
  endtask

  // Test: a timeout-queue item of an earlier take of one entry, left behind a slow head, must not
  // time out the request of the 17th take, which carries the same entry, read and generation
  task automatic test_recover_alias();
    int counts[RUNGS];
    int head;
    int first_take;
    int last_take;
    int timeout;
    $display("test recover alias: one free entry taken 17 times behind a slow head");
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    timeout = 9000;
    write_ok(RR_TIMEOUT, 32'(timeout));
    flash_slow_cycles = 8000;
    clear_flash_log();

    // Hold 31 of the 32 waiting entries with slow answers, the first one at the queue head
    head = next_id;
    for (int i = 0; i < RR_ENTRIES - 1; i++) begin
      place(2, OP_RECOVER, 0, 0, 16'(16'hE700 + i), STATUS_OK);
      db[next_id-1].slow_read = 0;
    end
    doorbell(2);
    while (!flash_req_id.exists(next_id - 1)) wait_cycles(4);

    // Take the one free entry 17 times, one job at a time, the last one with a slow answer
    first_take = next_id;
    for (int i = 0; i < RR_GENS + 1; i++) begin
      place(0, OP_RECOVER, 0, 0, 16'(16'hE740 + i), STATUS_OK);
      if (i == RR_GENS) db[next_id-1].slow_read = 0;
      doorbell(0);
      if (i < RR_GENS) wait_entry_free();
    end
    last_take = next_id - 1;
    while (!flash_req_id.exists(last_take)) wait_cycles(4);
    $display("recover alias: 17th take accepted %0d cycles after the first, %0d after the head",
             flash_req_cycle[last_take] - flash_req_cycle[first_take],
             flash_req_cycle[last_take] - flash_req_cycle[head]);

    // The aliasing needs the same id for the first and the 17th take, the head still
    // unanswered when the 17th request is accepted, and the first take's deadline before
    // the 17th take's answer
    expect_eq("alias: same entry, read and generation", flash_req_id[last_take], flash_req_id[first_take]);
    drain_all("recover alias");
    checks++;
    if (!flash_rsp_cycle.exists(buffer_addr(head, 0)) ||
        flash_rsp_cycle[buffer_addr(head, 0)] <= flash_req_cycle[last_take])
      fail("alias: the head was answered before the 17th take was requested");
    checks++;
    if (!flash_rsp_cycle.exists(buffer_addr(last_take, 0)) ||
        flash_rsp_cycle[buffer_addr(last_take, 0)] <= flash_req_cycle[first_take] + timeout + 8)
      fail("alias: the 17th take was answered before the first take's deadline");
    for (int id = head; id <= last_take; id++) begin
      checks++;
      if (!db[id].recorded) fail($sformatf("alias: descriptor %0d has no record", id));
    end
    flash_slow_cycles = 0;
    write_ok(RR_TIMEOUT, 32'd0);
  endtask

  // Test: a timed-out id stays reserved, so its entry is not taken again under the same generation
  // until the late answer has arrived and been dropped
  task automatic test_recover_reserved_gen();
    int counts[RUNGS];
    int late;
    int last_take;
    int placed;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    $display("test recover reserved generation: a timed-out id holds back its generation");
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_slow_cycles = 4500;
    flash_late_cycles = 3500;
    clear_flash_log();

    // Hold 31 of the 32 waiting entries with slow answers that never time out
    for (int i = 0; i < RR_ENTRIES - 1; i++) begin
      place(2, OP_RECOVER, 0, 0, 16'(16'hE780 + i), STATUS_OK);
      db[next_id-1].slow_read = 0;
    end
    doorbell(2);
    while (!flash_req_id.exists(next_id - 1)) wait_cycles(4);

    // The free entry's request times out and its answer comes late
    read_reg(RR_STALE, stale_before);
    write_ok(RR_TIMEOUT, 32'd50);
    late = next_id;
    place(0, OP_RECOVER, 0, 0, 16'hE7C0, STATUS_OK, 1'b0, 0, -1, 0);
    doorbell(0);
    while (!flash_req_id.exists(late)) wait_cycles(4);
    write_ok(RR_TIMEOUT, 32'd0);
    while (!db[late].recorded) drain_some();

    // Fifteen takes use the entry's other generations, and the sixteenth must wait for the answer
    for (int i = 0; i < RR_GENS; i++) begin
      place(0, OP_RECOVER, 0, 0, 16'(16'hE7D0 + i), STATUS_OK);
      doorbell(0);
      if (i < RR_GENS - 1) wait_entry_free();
    end
    last_take = next_id - 1;
    placed = cycle;
    while (!flash_req_id.exists(last_take)) wait_cycles(4);
    $display("reserved generation: 16th take placed %0d cycles and requested %0d cycles after the timed-out request",
             placed - flash_req_cycle[late], flash_req_cycle[last_take] - flash_req_cycle[late]);

    // The sixteenth take reuses the id only after the late answer was taken as stale
    expect_eq("reserved generation: same entry, read and generation", flash_req_id[last_take], flash_req_id[late]);
    checks++;
    if (!flash_rsp_cycle.exists(buffer_addr(late, 0)) || flash_rsp_cycle[buffer_addr(late, 0)] <= placed)
      fail("reserved generation: the late answer came before the 16th take was placed");
    else if (flash_req_cycle[last_take] <= flash_rsp_cycle[buffer_addr(late, 0)])
      fail("reserved generation: the reserved id was issued again before its late answer");
    read_reg(RR_STALE, stale_after);
    expect_eq("reserved generation: stale answers", stale_after - stale_before, 1);
    drain_all("recover reserved generation");
    wait_cycles(200);
    expect_eq("buffers not released after the reserved generation test", flash_held.size(), 0);
    flash_slow_cycles = 0;
    flash_late_cycles = 0;
  endtask

  // Test: abort RECOVER jobs waiting on re-reads or queued behind them
  task automatic test_recover_abort();
    int first;
    $display("test recover abort: waiting and queued RECOVER jobs");
    flash_late_cycles = 4000;
    units_enabled = 1'b0;
    first = next_id;
    for (int i = 0; i < 40; i++) begin
      place(i % RINGS, OP_RECOVER, 1, 3, 16'(16'hE200 + i % 2), STATUS_OK, 1'b0, 7, -1,
            (i % 3 == 0) ? 1 : -1);
    end
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(600);
    for (int id = first; id < next_id; id++) if (db[id].tag == 16'hE200) db[id].abort_requested = 1'b1;
    write_ok(ABORT, 32'h0000_E200);
    units_enabled = 1'b1;
    drain_all("recover abort");
    wait_cycles(flash_late_cycles + 200);
    expect_eq("buffers not released after aborts", flash_held.size(), 0);
    expect_eq("flash answers pending after aborts", flash_queue.size(), 0);
  endtask

  // Test: aborts that reach RECOVER jobs while their re-reads are being issued. Each round holds
  // one offered request of an aimed ladder whose rung has another read to come, writes ABORT and
  // lets the request go as the abort ends that ladder, so the next request is loaded in that cycle
  task automatic test_recover_abort_issue();
    int first;
    int start;
    int held;
    int skip;
    int hits_before;
    $display("test recover abort while issuing: aborts during re-read issue");
    flash_late_cycles = 0;
    abort_issue_hits = 0;
    held = 0;
    for (int round = 0; round < 40; round++) begin
      first = next_id;
      for (int i = 0; i < 24; i++) begin
        place(i % RINGS, OP_RECOVER, 2, 3, 16'(16'hE300 + i % 2), STATUS_OK, 1'b0, 7);
      end

      // Pick the request to hold and the release delay after its ladder ends
      aim_tag   = 16'hE300;
      skip      = $urandom_range(0, 3);
      aim_skip  = skip;
      aim_delay = ($urandom % 2 == 0) ? 0 : $urandom_range(1, 2);
      aim_armed = 1'b1;
      for (int r = 0; r < RINGS; r++) doorbell(r);

      // Abort once the request is held, or after a random wait if none came
      start = cycle;
      while (!aim_held && cycle - start < 2000) wait_cycles(1);
      aim_armed = 1'b0;
      if (aim_held) held++;
      else wait_cycles($urandom_range(0, 20));
      hits_before = abort_issue_hits;
      for (int id = first; id < next_id; id++) if (db[id].tag == 16'hE300) db[id].abort_requested = 1'b1;
      write_ok(ABORT, 32'h0000_E300);
      while (outstanding != 0) drain_some();
      wait_cycles(100);
      $display("recover abort while issuing: round %0d, skip %0d, delay %0d, %0d hits", round, skip,
               aim_delay, abort_issue_hits - hits_before);
    end
    drain_all("recover abort while issuing");
    wait_cycles(200);
    expect_eq("buffers not released after aborts during issue", flash_held.size(), 0);
    expect_eq("flash answers pending after aborts during issue", flash_queue.size(), 0);
    $display("recover abort while issuing: %0d of 40 rounds held a request, %0d aborts in the cycle of a request load",
             held, abort_issue_hits);
    checks++;
    if (abort_issue_hits == 0) fail("no abort met a request load");
  endtask

  // Test: an error answer followed at once by another answer of the same ladder, through every id
  task automatic test_recover_error_pair();
    int counts[RUNGS];
    int start;
    int jobs;
    $display("test recover error pair: answer in the cycle after a re-read error");
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    flash_error_pair = 1'b1;
    error_pair_hits = 0;
    jobs = RR_ENTRIES * RR_GENS + RR_GENS;
    for (int i = 0; i < jobs; i++) begin
      place(0, OP_RECOVER, 0, 1, 16'(16'hE400 + i % 16), STATUS_OK, 1'b0, 1, 1);
      doorbell(0);
      start = cycle;
      while (outstanding != 0 && cycle - start < TIMEOUT) drain_some();
    end
    expect_eq("error pair: records outstanding", outstanding, 0);
    flash_error_pair = 1'b0;
    $display("error pair: %0d jobs, %0d answers right after an error", jobs, error_pair_hits);
    checks++;
    if (error_pair_hits < jobs / 2) fail($sformatf("only %0d error pairs met", error_pair_hits));

    // The sequencer must still run ordinary ladders
    for (int i = 0; i < 40; i++) begin
      place(i % RINGS, OP_RECOVER, 0, 1, 16'(16'hE410 + i % 16), STATUS_OK, 1'b0, $urandom_range(0, 2));
    end
    for (int r = 0; r < RINGS; r++) doorbell(r);
    drain_all("recover after error pairs");
    wait_cycles(200);
    expect_eq("buffers not released after error pairs", flash_held.size(), 0);
  endtask

  // Test: ladders whose reads are all answered join the dispatch queue while core 0 holds a job
  // offered to it and not taken
  task automatic test_recover_offer_held();
    int counts[RUNGS];
    int start;
    int core1_before;
    int core1_during;
    $display("test recover offer held: ready attempts while core 0 keeps an offer waiting");
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_late_cycles = 0;

    // Leave one decode job offered to core 0 and not taken
    unit_refuse_armed[0] = 1'b1;
    start = cycle;
    for (int i = 0; !unit_refusing[0] && cycle - start < TIMEOUT; i++) begin
      submit(i % RINGS, OP_DECODE_HARD, 0, 1, 16'(16'hE900 + i), STATUS_OK);
      wait_cycles(40);
    end
    unit_refuse_armed[0] = 1'b0;
    expect_eq("core 0 keeps an offered job", unit_refusing[0], 1);

    // Six ladders become ready behind the offer
    join_count       = 0;
    join_latency_max = 0;
    join_watch       = 1'b1;
    core1_before     = (CORES > 1) ? dispatch_count[1] : 0;
    for (int i = 0; i < 6; i++) begin
      place(1, OP_RECOVER, 0, 1, 16'(16'hE920 + i), STATUS_OK, 1'b0, $urandom_range(0, 2));
    end
    doorbell(1);
    wait_cycles(600);
    join_watch   = 1'b0;
    core1_during = ((CORES > 1) ? dispatch_count[1] : 0) - core1_before;
    $display("offer held: %0d attempts joined, at most %0d cycles after their last answer, core 1 took %0d jobs",
             join_count, join_latency_max, core1_during);
    checks++;
    if (join_count < 6) fail($sformatf("offer held: only %0d of 6 attempts joined the dispatch queue", join_count));
    checks++;
    if (join_latency_max > int'(SEQUENCER_SHARE))
      fail($sformatf("offer held: an attempt joined %0d cycles after its last answer", join_latency_max));
    expect_eq("core 0 still keeps its offer", unit_refusing[0] && core_job_valid[0], 1);
    unit_refusing[0] = 1'b0;
    drain_all("recover offer held");
  endtask

  // Test: an abort that reaches a job whose re-read failed while the completion ring is full
  task automatic test_recover_abort_decided();
    int counts[RUNGS];
    int id;
    int waited;
    $display("test recover abort decided: abort after a re-read error, ring full");
    counts = '{1, 3, 5, 7, 0, 0, 0};
    load_ladder(counts);
    setup_cq(2);
    for (int i = 0; i < 20; i++) place(i % RINGS, OP_ENCODE, 0, 1, 16'(16'hF100 + i), STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(1500);
    id = next_id;
    place(2, OP_RECOVER, 0, 0, 16'hE500, STATUS_OK, 1'b0, 0, 0);
    doorbell(2);
    waited = 0;
    while (!(recovery_fail_valid && !recovery_fail_ready) && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    expect_eq("failed ladder waiting for a record slot", recovery_fail_valid && !recovery_fail_ready, 1);
    write_ok(ABORT, 32'h0000_E500);
    wait_cycles(20);
    expect_eq("failed ladder still waiting after the abort", recovery_fail_valid, 1);
    drain_all("recover abort decided");
    expect_eq("decided job recorded", db[id].recorded, 1);
    setup_cq(5);
  endtask

  // Test: the late answer to a timed-out read arrives while that ladder's failure waits for a
  // record slot, so its entry and generation are still held, and it must be dropped as stale
  task automatic test_recover_late_timeout();
    int counts[RUNGS];
    int id;
    int waited;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    $display("test recover late timeout: late answer while the timed-out ladder waits for a record slot");
    counts = '{1, 3, 5, 7, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd50);
    flash_late_cycles = 400;
    read_reg(RR_STALE, stale_before);

    // Fill a four-entry completion ring with encoder records
    setup_cq(2);
    for (int i = 0; i < 20; i++) place(i % RINGS, OP_ENCODE, 0, 1, 16'(16'hF200 + i), STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(1500);

    // Time out rung 0's read and hold the failure
    id = next_id;
    place(2, OP_RECOVER, 0, 0, 16'hE580, STATUS_OK, 1'b0, 0, -1, 0);
    doorbell(2);
    waited = 0;
    while (!(recovery_fail_valid && !recovery_fail_ready) && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    expect_eq("timed-out ladder waiting for a record slot", recovery_fail_valid && !recovery_fail_ready, 1);

    // Wait for the late answer while the failure is still held
    waited = 0;
    while (!flash_rsp_cycle.exists(buffer_addr(id, 0)) && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    checks++;
    if (!flash_rsp_cycle.exists(buffer_addr(id, 0))) fail("late timeout: the late answer was never taken");
    expect_eq("timed-out ladder still waiting after its late answer", recovery_fail_valid, 1);
    read_reg(RR_STALE, stale_after);
    expect_eq("late timeout: stale answers", stale_after - stale_before, 1);

    // One record with RR_TIMEOUT, and the late buffer released
    drain_all("recover late timeout");
    expect_eq("timed-out job recorded", db[id].recorded, 1);
    wait_cycles(200);
    expect_eq("buffers not released after the late answer", flash_held.size(), 0);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_late_cycles = 0;
    setup_cq(5);
  endtask

  // Test: HALT lets the request already offered go and offers no other one
  task automatic test_recover_halt();
    int counts[RUNGS];
    int first;
    int requests_before;
    int waited;
    logic [31:0] status;
    $display("test recover halt: no new re-read request while HALT is set");
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);

    // Fetch ten ladders while the sequencer refuses their requests
    flash_refuse = 1'b1;
    first = next_id;
    requests_before = flash_requests;
    for (int i = 0; i < 10; i++) place(i % RINGS, OP_RECOVER, 0, 0, 16'(16'hE900 + i), STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    status = '0;
    waited = 0;
    while (!(rr_req_valid && status[22:16] == 10) && waited < 4000) begin
      read_reg(STATUS, status);
      waited++;
    end
    expect_eq("halt: ladders in the job table", status[22:16], 10);
    expect_eq("halt: request offered before HALT", rr_req_valid, 1);

    // Set HALT with the request still offered, so IDLE stays clear
    write_ok(CTRL, 32'h3);
    wait_cycles(20);
    read_reg(STATUS, status);
    expect_eq("halt: IDLE while a request is offered", status[0], 0);

    // Let the offered request go, and no other may follow
    flash_refuse = 1'b0;
    wait_cycles(1000);
    expect_eq("halt: requests accepted while HALT is set", flash_requests - requests_before, 1);
    expect_eq("halt: request offered while HALT is set", rr_req_valid, 0);
    read_reg(STATUS, status);
    expect_eq("halt: IDLE after the offered request went", status[0], 1);

    // Clear HALT and every other ladder requests and ends
    write_ok(CTRL, 32'h1);
    waited = 0;
    while (flash_requests - requests_before < 10 && waited < 4000) begin
      wait_cycles(1);
      waited++;
    end
    expect_eq("halt: requests after HALT is cleared", flash_requests - requests_before, 10);
    drain_all("recover halt");
    for (int id = first; id < next_id; id++) expect_eq("halt: ladder recorded", db[id].recorded, 1);
    wait_cycles(200);
    expect_eq("buffers not released after the halt test", flash_held.size(), 0);
  endtask

  // Forget the requests and answers that the flash model logged
  task automatic clear_flash_log();
    flash_req_id.delete();
    flash_req_cycle.delete();
    flash_rsp_cycle.delete();
  endtask

  // Let the flash model answer a held read in the next cycles
  task automatic answer_now(logic [15:0] id);
    foreach (flash_queue[i]) if (flash_queue[i].id == id) flash_queue[i].due = cycle;
  endtask

  // Test: an id reserved by a timed-out read is free after a subsystem reset, so its entry is taken
  // again under the reserved generation, and the late answer of the old epoch is dropped
  task automatic test_recover_reset_reserved();
    int counts[RUNGS];
    int late;
    int id;
    int start;
    int holders;
    int takes;
    int last_gen;
    int pending;
    int since;
    bit reached;
    bit stuck;
    rr_id_t reserved_id;
    rr_id_t taken_id;
    rr_id_t want_id;
    logic [3:0] new_epoch;
    flash_answer_t stale_answer;
    logic [31:0] value;
    $display("test recover reserved at reset: a reset frees the ids that timed-out reads reserved");
    start = cycle;
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    clear_flash_log();

    // Time out one read and hold its answer until after the reset
    write_ok(RR_TIMEOUT, 32'd50);
    flash_late_cycles = 1000000;
    late = next_id;
    place(0, OP_RECOVER, 0, 0, 16'hEA00, STATUS_OK, 1'b0, 0, -1, 0);
    doorbell(0);
    drain_all("recover reserved at reset, timed-out read");
    expect_eq("reserved at reset: timed-out read requested", flash_req_id.exists(late), 1);
    reserved_id = flash_req_id.exists(late) ? rr_id_t'(flash_req_id[late]) : '0;
    pending = 0;
    foreach (flash_queue[i]) if (flash_queue[i].id == reserved_id) pending++;
    expect_eq("reserved at reset: late answer still held at the reset", pending, 1);

    // Reset by the documented sequence and write an epoch that the late answer does not carry
    reset_subsystem();
    read_expect(RR_STALE, 0);
    new_epoch = (reserved_id.epoch == 4'hA) ? 4'hB : 4'hA;
    load_ladder(counts);
    write_ok(RR_EPOCH, 32'(new_epoch));
    fw_epoch = new_epoch;
    bring_up();
    clear_flash_log();
    flash_late_cycles = 0;
    flash_slow_cycles = 40000;

    // Place ladders one at a time until the reserved entry is taken under the reserved generation.
    // A ladder that takes another entry keeps it with a held answer, so the later ones must take the
    // reserved entry, and each take of that entry is answered at once
    holders  = 0;
    takes    = 0;
    last_gen = -1;
    reached  = 1'b0;
    stuck    = 1'b0;
    for (int job = 0; job < RR_ENTRIES - 1 + RR_GENS && !reached && !stuck; job++) begin
      id = next_id;
      place(0, OP_RECOVER, 0, 0, 16'(16'hEA10 + job), STATUS_OK);
      db[id].slow_read = 0;
      doorbell(0);
      since = cycle;
      while (!flash_req_id.exists(id) && cycle - since < 2000) drain_some();
      if (!flash_req_id.exists(id)) begin
        fail($sformatf("reserved at reset: ladder %0d took no entry after %0d takes of entry %0d",
                       job, takes, reserved_id.entry));
        stuck = 1'b1;
        db[id].abort_requested = 1'b1;
        write_ok(ABORT, 32'(16'hEA10 + job));
      end else begin
        taken_id = rr_id_t'(flash_req_id[id]);
        if (taken_id.entry != reserved_id.entry) begin
          holders++;
        end else begin
          if (last_gen >= 0) expect_eq("reserved at reset: next generation", taken_id.gen, (last_gen + 1) % RR_GENS);
          last_gen = int'(taken_id.gen);
          takes++;
          reached = (taken_id.gen == reserved_id.gen);
          if (reached) begin
            want_id       = reserved_id;
            want_id.epoch = new_epoch;
            expect_eq("reserved at reset: id of the reserved generation", taken_id, want_id);

            // Send the late answer of the old epoch while the new request waits, and it must be dropped.
            // The flash model forgot the request at the reset, so the test sends the answer itself
            stale_answer.id    = reserved_id;
            stale_answer.error = 1'b0;
            stale_answer.addr  = STALE_BASE + 64'h10_0000;
            stale_answer.due   = cycle;
            flash_queue.push_back(stale_answer);
            since = cycle;
            while (!(flash_rsp_cycle.exists(stale_answer.addr) && !flash_held.exists(stale_answer.addr)) &&
                   cycle - since < 1000) begin
              wait_cycles(1);
            end
            expect_eq("reserved at reset: old epoch answer taken", flash_rsp_cycle.exists(stale_answer.addr), 1);
            expect_eq("reserved at reset: old epoch answer released", flash_held.exists(stale_answer.addr), 0);
            wait_cycles(4);
            read_expect(RR_STALE, 1);
            expect_eq("reserved at reset: attempt dispatched before its own answer", db[id].dispatched, 0);
          end
          answer_now(taken_id);
          since = cycle;
          while (!db[id].recorded && cycle - since < TIMEOUT) drain_some();
          expect_eq("reserved at reset: take of the entry recorded", db[id].recorded, 1);
          expect_eq("reserved at reset: take of the entry not aborted", db[id].recorded_aborted, 0);
        end
      end
    end
    checks++;
    if (!reached) fail("reserved at reset: the reserved generation was never taken again");
    $display("reserved at reset: %0d ladders kept other entries, %0d takes of entry %0d up to generation %0d",
             holders, takes, reserved_id.entry, reserved_id.gen);

    // Release the held answers and every buffer must come back
    foreach (flash_queue[i]) flash_queue[i].due = cycle;
    drain_all("recover reserved at reset");
    wait_cycles(200);
    expect_eq("buffers not released after the reset test", flash_held.size(), 0);
    read_reg(RR_STALE, value);
    expect_eq("reserved at reset: stale answers", value, 1);
    flash_slow_cycles = 0;
    $display("reserved at reset: %0d cycles", cycle - start);
  endtask

  // Commit cycle of each tag's record, and the completion writes requested
  int commit_cycle[logic [15:0]];
  int cpl_request_count = 0;

  // Cycles allowed on the record path after a ladder's end: the completion model's latency and
  // one record ahead of it
  localparam int RECORD_MARGIN = 100;

  always @(negedge clk) begin
    if (rst_n) begin
      if (commit_valid) commit_cycle[commit_record.tag] = cycle;
      if (cpl_req_valid && cpl_req_ready) cpl_request_count++;
    end
  end

  // Write the three completion ring registers once each and check every response
  task automatic configure_cq(string rule, int size_log2);
    logic [15:0] addrs[3];
    logic [31:0] values[3];
    logic [1:0] resp;
    addrs  = '{CQ_BASE_LO, CQ_BASE_HI, CQ_SIZE};
    values = '{32'(CQ_BASE), 32'(CQ_BASE >> 32), 32'(size_log2)};
    for (int i = 0; i < (1 << size_log2) * CPL_BYTES; i++) mem[CQ_BASE+i] = 8'h00;
    for (int r = 0; r < 3; r++) begin
      axil_write(addrs[r], values[r], resp);
      expect_eq($sformatf("%s: response to the first write of 0x%0h", rule, addrs[r]), resp, OKAY);
    end
    fw_cq_size  = 1 << size_log2;
    fw_cq_head  = 0;
    fw_cq_phase = 1'b1;
  endtask

  // Test: jobs that finish while CQ_SIZE is 0 are recorded in the ring configured after them
  task automatic test_cpl_ring_late();
    string rule;
    int counts[RUNGS];
    int jobs;
    int size_log2;
    int first;
    int since;
    int requests_before;
    int extra;
    bit finished;
    logic [31:0] value;
    rule = "completion ring set late";
    $display("test %s: jobs finish while CQ_SIZE is 0, then the ring is configured", rule);
    for (int trial = 0; trial < 8; trial++) begin
      jobs      = 2 + trial % 3;
      size_log2 = 1 + (3 * trial) % 4;
      reset_subsystem();
      read_expect(CQ_SIZE, 0);
      setup_sq(0, 5, 1);
      load_slot(0, 24, 64, 7);
      write_ok(CTRL, 32'h1);

      // One ENCODE job, one invalid descriptor, then a random mix
      first = next_id;
      for (int i = 0; i < jobs; i++) begin
        logic [15:0] tag;
        int kind;
        tag  = 16'(16'hC500 + 16 * trial + i);
        kind = (i == 0) ? 0 : (i == 1) ? 1 + trial % 2 : $urandom_range(0, 2);
        case (kind)
          0: place(0, OP_ENCODE, 0, 1, tag, STATUS_OK);
          1: place(0, 3'd0, 0, 1, tag, STATUS_ABORTED, 1'b1);
          default: place(0, OP_ENCODE, 9, 1, tag, STATUS_ABORTED, 1'b1);
        endcase
      end
      requests_before = cpl_request_count;
      doorbell(0);

      // Wait until every descriptor is fetched and every valid job has returned its result
      since    = cycle;
      finished = 1'b0;
      while (!finished && cycle - since < 4000) begin
        wait_cycles(8);
        finished = (job_held == '0);
        for (int id = first; id < next_id; id++) if (!db[id].invalid && !db[id].dispatched) finished = 1'b0;
        if (finished) begin
          read_reg(sq_reg(0, 'h0C), value);
          finished = (int'(value) == fw_sq_tail[0]);
        end
      end
      expect_eq({rule, ": jobs finished"}, finished, 1);
      wait_cycles($urandom_range(100, 300));
      expect_eq({rule, ": completion writes while CQ_SIZE is 0"}, cpl_request_count - requests_before, 0);

      // Configure the ring and collect one record per job
      configure_cq(rule, size_log2);
      since = cycle;
      while (outstanding != 0 && cycle - since < 4000) drain_some();
      expect_eq($sformatf("%s: %0d jobs, ring of %0d, records missing", rule, jobs, fw_cq_size), outstanding, 0);
      wait_cycles(200);
      read_new_records(extra);
      expect_eq({rule, ": records beyond one per job"}, extra, 0);
      read_expect(CQ_TAIL, 32'(fw_cq_head));
      value = 32'hFFFF_FFFF;
      since = cycle;
      while (value[22:16] != 0 && cycle - since < 400) read_reg(STATUS, value);
      expect_eq({rule, ": jobs left in the table"}, value[22:16], 0);
      $display("%s: trial %0d, %0d jobs, ring of %0d entries, %0d records missing", rule, trial, jobs, fw_cq_size,
               outstanding);
    end

    // Reset, which also frees a writer stuck on a record, and return to the running state
    reset_subsystem();
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_EPOCH, 32'hC);
    fw_epoch = 4'hC;
    bring_up();
  endtask

  // Test: a CQ_SIZE write with every record acknowledged leaves irq and IRQ_STATUS.CPL low, for
  // rings of 2 to 16 entries and several CQ_TAIL values
  task automatic test_cpl_resize_irq();
    string rule;
    int ring_log2[12];
    int records[12];
    int new_log2[12];
    int since;
    int start;
    int handshake;
    int response;
    int window_end;
    int seen_handshake;
    int irq_cycles;
    int first_irq;
    int watched;
    int reads;
    int read_addrs;
    int cpl_reads;
    logic [1:0] resp;
    logic [31:0] value;
    rule = "completion ring resize irq";
    $display("test %s: CQ_SIZE written with every record acknowledged", rule);
    ring_log2 = '{2, 3, 4, 1, 2, 4, 3, 1, 0, 0, 0, 0};
    records   = '{3, 3, 3, 3, 6, 20, 8, 4, 0, 0, 0, 0};
    new_log2  = '{1, 4, 2, 3, 4, 1, 2, 2, 0, 0, 0, 0};
    for (int trial = 8; trial < 12; trial++) begin
      ring_log2[trial] = $urandom_range(1, 4);
      records[trial]   = $urandom_range(1, 12);
      new_log2[trial]  = $urandom_range(1, 4);
    end
    write_ok(IRQ_ENABLE, 32'h1);
    write_ok(COAL_COUNT, 32'd1);
    write_ok(COAL_TIME, 32'd0);

    for (int trial = 0; trial < 12; trial++) begin
      setup_cq(ring_log2[trial]);

      // Write the records and acknowledge every one of them
      for (int i = 0; i < records[trial]; i++) submit(i % RINGS, OP_ENCODE, 0, 1, 16'(16'hC600 + 32 * trial + i), STATUS_OK);
      drain_all(rule);
      value = 32'hFFFF_FFFF;
      since = cycle;
      while (int'(value[15:0]) != fw_cq_head && cycle - since < 2000) read_reg(CQ_TAIL, value);
      expect_eq({rule, ": CQ_TAIL before the write"}, value[15:0], records[trial] % fw_cq_size);
      write_ok(CQ_HEAD, 32'(fw_cq_head));
      wait_cycles(8);
      expect_eq({rule, ": irq with every record acknowledged"}, irq, 0);
      read_expect(IRQ_STATUS, 0);

      // Write CQ_SIZE, with irq watched in every cycle and IRQ_STATUS read back to back
      for (int i = 0; i < (1 << new_log2[trial]) * CPL_BYTES; i++) mem[CQ_BASE+i] = 8'h00;
      start          = cycle + 2;
      window_end     = start + 400;
      seen_handshake = -1;
      irq_cycles     = 0;
      first_irq      = -1;
      watched        = 0;
      reads          = 0;
      read_addrs     = 0;
      cpl_reads      = 0;
      fork
        begin : write_side
          timed_write(CQ_SIZE, 32'(new_log2[trial]), start, handshake, response, resp);
        end
        begin : irq_side
          do drive_phase(); while (cycle < start);
          while (cycle <= window_end) begin
            @(negedge clk);
            if (seen_handshake < 0 && s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
              seen_handshake = cycle;
              window_end     = cycle + 1 + 40;
            end
            watched++;
            if (irq) begin
              irq_cycles++;
              if (first_irq < 0) first_irq = cycle;
            end
            drive_phase();
          end
        end
        begin : read_side
          do drive_phase(); while (cycle < start);
          s_axil_arvalid = 1'b1;
          s_axil_araddr  = IRQ_STATUS;
          s_axil_rready  = 1'b1;
          for (int step = 0; step < 1000 && (cycle <= window_end || reads < read_addrs); step++) begin
            @(negedge clk);
            if (s_axil_arvalid && s_axil_arready) read_addrs++;
            if (s_axil_rvalid && s_axil_rready) begin
              reads++;
              if (s_axil_rdata[0]) cpl_reads++;
            end
            drive_phase();
            if (cycle > window_end) s_axil_arvalid = 1'b0;
          end
          s_axil_arvalid = 1'b0;
          s_axil_rready  = 1'b0;
        end
      join
      $display("%s: ring of %0d, CQ_TAIL %0d, CQ_SIZE %0d written: irq high in %0d of %0d cycles, CPL set in %0d of %0d reads",
               rule, fw_cq_size, records[trial] % fw_cq_size, new_log2[trial], irq_cycles, watched, cpl_reads, reads);
      expect_eq({rule, ": write response"}, resp, OKAY);
      expect_eq({rule, ": handshake seen"}, seen_handshake, handshake);
      checks++;
      if (irq_cycles != 0)
        fail($sformatf("%s: irq high in %0d cycles, first %0d cycles after the effect cycle (CQ_TAIL %0d)", rule,
                       irq_cycles, first_irq - handshake - 1, records[trial] % fw_cq_size));
      checks++;
      if (cpl_reads != 0)
        fail($sformatf("%s: IRQ_STATUS.CPL read set in %0d reads (CQ_TAIL %0d)", rule, cpl_reads,
                       records[trial] % fw_cq_size));
      checks++;
      if (reads < 10 || reads != read_addrs) fail($sformatf("%s: %0d IRQ_STATUS reads answered of %0d", rule, reads, read_addrs));
      read_expect(CQ_SIZE, 32'(new_log2[trial]));
      read_expect(CQ_HEAD, 0);
      read_expect(CQ_TAIL, 0);
      fw_cq_size  = 1 << new_log2[trial];
      fw_cq_head  = 0;
      fw_cq_phase = 1'b1;

      // A record in the new ring still raises irq
      submit(trial % RINGS, OP_ENCODE, 0, 1, 16'(16'hC600 + 32 * trial + 31), STATUS_OK);
      since = cycle;
      while (!irq && cycle - since < 2000) wait_cycles(1);
      expect_eq({rule, ": irq for a record in the new ring"}, irq, 1);
      drain_all(rule);
      wait_cycles(6);
      expect_eq({rule, ": irq after the new record was acknowledged"}, irq, 0);
    end
    write_ok(IRQ_ENABLE, 32'h0);
    setup_cq(5);
  endtask

  // Test: RR_TIMEOUT shortened between the acceptance of two reads that are never answered. The
  // second read's timeout waits behind the first, so both ladders end on RR_TIMEOUT after the
  // first read's timeout, and no bound checker may object
  task automatic test_recover_timeout_shortened();
    string rule;
    int counts[RUNGS];
    int long_values[4];
    int short_values[4];
    int leads[4];
    int gaps[4];
    int ids[2];
    int first;
    int second;
    int since;
    int start;
    int handshake;
    int response;
    int first_accept;
    int second_accept;
    int deadline;
    logic [15:0] tags[2];
    logic [1:0] resp;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    rule = "recover timeout shortened";
    $display("test %s: RR_TIMEOUT shortened between two reads that are never answered", rule);
    long_values  = '{400, 300, 600, 500};
    short_values = '{100, 50, 200, 20};
    leads        = '{20, 10, 60, 25};
    gaps         = '{20, 30, 60, 15};
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    flash_late_cycles = 1000000;

    for (int trial = 0; trial < 4; trial++) begin
      write_ok(RR_TIMEOUT, 32'(long_values[trial]));
      clear_flash_log();
      read_reg(RR_STALE, stale_before);

      // Two one-rung ladders whose reads are never answered, the first one requesting at once
      first  = 0;
      second = 1;
      for (int j = 0; j < 2; j++) begin
        ids[j]  = next_id;
        tags[j] = 16'(16'hB400 + 2 * trial + j);
        place(j, OP_RECOVER, 0, 0, tags[j], STATUS_OK, 1'b0, 0, -1, 0);
      end
      doorbell(0);
      since = cycle;
      while (!flash_req_cycle.exists(ids[first]) && cycle - since < 4000) wait_cycles(1);
      expect_eq({rule, ": first request accepted"}, flash_req_cycle.exists(ids[first]), 1);
      first_accept = flash_req_cycle.exists(ids[first]) ? flash_req_cycle[ids[first]] : cycle;

      // Hold the second descriptor's fetch at its last beat, so its job is accepted after the write
      fetch_exact       = 1'b1;
      fetch_accept_from = 0;
      fetch_last_at     = -1;
      hold_fetch(1, rule);
      flash_refuse       = 1'b1;
      flash_accept_cycle = -1;

      // Shorten RR_TIMEOUT, then let the second job in and accept its request gap cycles after the
      // effect cycle, or as soon as it is offered when that comes later
      start = first_accept + leads[trial];
      if (start < cycle + 2) start = cycle + 2;
      timed_write(RR_TIMEOUT, 32'(short_values[trial]), start, handshake, response, resp);
      expect_eq({rule, ": RR_TIMEOUT write response"}, resp, OKAY);
      order_log = 1'b1;
      clear_order_log();
      fetch_last_at = cycle + 1;
      since = cycle;
      while (!(rr_req_valid && int'(rr_req_block) == ids[second]) && cycle - since < 400) wait_cycles(1);
      expect_eq({rule, ": second request offered"}, rr_req_valid && int'(rr_req_block) == ids[second], 1);
      flash_accept_cycle = (cycle + 2 > handshake + 1 + gaps[trial]) ? cycle + 2 : handshake + 1 + gaps[trial];
      since = cycle;
      while (!flash_req_cycle.exists(ids[second]) && cycle - since < 200) wait_cycles(1);
      flash_refuse       = 1'b0;
      flash_accept_cycle = -1;
      fetch_exact        = 1'b0;
      fetch_accept_from  = -1;
      fetch_last_at      = -1;
      order_log          = 1'b0;
      second_accept = flash_req_cycle.exists(ids[second]) ? flash_req_cycle[ids[second]] : -1;
      checks++;
      if (log_accept.size() == 0 || log_accept[0] <= handshake + 1)
        fail($sformatf("%s: second descriptor not accepted after the effect cycle", rule));
      checks++;
      if (second_accept <= handshake + 1) fail($sformatf("%s: second request not accepted after the effect cycle", rule));
      $display("%s: RR_TIMEOUT %0d, read 0 of tag 0x%0h accepted, %0d cycles later written to %0d, tag 0x%0h accepted %0d and its read 0 %0d cycles after the effect cycle",
               rule, long_values[trial], tags[first], handshake - first_accept, short_values[trial], tags[second],
               (log_accept.size() != 0) ? log_accept[0] - handshake - 1 : -1, second_accept - handshake - 1);

      // Both ladders end on RR_TIMEOUT at rung 0, neither before the first read can time out
      since = cycle;
      while (!(db[ids[0]].recorded && db[ids[1]].recorded) && cycle - since < long_values[trial] + 2000) drain_some();
      deadline = first_accept + long_values[trial] + 8;
      if (second_accept + short_values[trial] + 8 > deadline) deadline = second_accept + short_values[trial] + 8;
      deadline += int'(SEQUENCER_SHARE) + RECORD_MARGIN;
      for (int j = 0; j < 2; j++) begin
        int committed;
        expect_eq($sformatf("%s: record of tag 0x%0h", rule, tags[j]), db[ids[j]].recorded, 1);
        committed = commit_cycle.exists(tags[j]) ? commit_cycle[tags[j]] : -1;
        checks++;
        if (committed < first_accept + long_values[trial] || committed > deadline)
          fail($sformatf("%s: record of tag 0x%0h %0d cycles after the first read's acceptance, expected %0d to %0d",
                         rule, tags[j], committed - first_accept, long_values[trial], deadline - first_accept));
      end
      $display("%s: records %0d (first read) and %0d (second read) cycles after the first read's acceptance", rule,
               commit_cycle.exists(tags[first]) ? commit_cycle[tags[first]] - first_accept : -1,
               commit_cycle.exists(tags[second]) ? commit_cycle[tags[second]] - first_accept : -1);

      // The late answers are stale, counted and released at once
      for (int j = 0; j < 2; j++) if (flash_req_id.exists(ids[j])) answer_now(flash_req_id[ids[j]]);
      since = cycle;
      while (!(flash_rsp_cycle.exists(buffer_addr(ids[0], 0)) && flash_rsp_cycle.exists(buffer_addr(ids[1], 0)) &&
               !flash_held.exists(buffer_addr(ids[0], 0)) && !flash_held.exists(buffer_addr(ids[1], 0))) &&
             cycle - since < 1000) begin
        wait_cycles(1);
      end
      for (int j = 0; j < 2; j++) begin
        expect_eq($sformatf("%s: late answer of tag 0x%0h taken", rule, tags[j]),
                  flash_rsp_cycle.exists(buffer_addr(ids[j], 0)), 1);
        expect_eq($sformatf("%s: late answer of tag 0x%0h released", rule, tags[j]),
                  flash_held.exists(buffer_addr(ids[j], 0)), 0);
      end
      wait_cycles(4);
      read_reg(RR_STALE, stale_after);
      expect_eq({rule, ": stale answers"}, stale_after - stale_before, 2);
    end
    write_ok(RR_TIMEOUT, 32'd0);
    flash_late_cycles = 0;
  endtask

  // Take the response of a write whose handshake the test watched
  task automatic write_finish(string rule, logic [1:0] want);
    drive_phase();
    s_axil_bready = 1'b1;
    do @(negedge clk); while (!s_axil_bvalid);
    expect_eq({rule, ": write response"}, s_axil_bresp, want);
    drive_phase();
    s_axil_bready = 1'b0;
  endtask

  // Test: an ERR_STATUS clear keeps a completion write error of its effect cycle and clears an earlier one
  task automatic test_order_err_clear();
    string rule;
    int shift;
    int handshake;
    int error_last;
    int start;
    int hits_kept;
    int hits_cleared;
    bit raised;
    bit injected;
    bit error_before;
    logic [31:0] value;
    rule = "ERR_STATUS clear meets a completion write error";
    $display("test order error clear: %s, error moved around the effect cycle", rule);
    write_ok(ERR_STATUS, 32'h3);
    hits_kept = 0;
    hits_cleared = 0;

    // Keep the model from writing the record, and answer its writes with errors of chosen cycles
    cpl_error_lo = CQ_BASE + CPL_BYTES * longint'(fw_cq_head);
    cpl_error_hi = cpl_error_lo + CPL_BYTES;
    submit(3, OP_DECODE_HARD, 0, 1, 16'hA501, STATUS_OK);
    for (int trial = 0; trial < 6; trial++) begin
      shift = trial - 3;

      // Wait for the last beat of the record, then hold back the model's response
      start = cycle;
      do @(negedge clk); while (!(cpl_wr_valid && cpl_wr_ready && cpl_wr_last) && cycle - start < 4000);
      checks++;
      if (cycle - start >= 4000) begin
        fail($sformatf("%s: no record write to answer in trial %0d", rule, trial));
        break;
      end
      drive_phase();
      force cpl_wr_done = 1'b0;
      force cpl_wr_error = 1'b0;
      wait_cycles(2);

      // Offer the clear in step 3 and the error response in step 3 + shift
      handshake  = -1;
      error_last = -1;
      raised     = 1'b0;
      injected   = 1'b0;
      error_before = cq_error;
      for (int step = 0; step < 16; step++) begin
        drive_phase();
        if (step == 3) begin
          s_axil_awvalid = 1'b1;
          s_axil_awaddr  = ERR_STATUS;
          s_axil_wvalid  = 1'b1;
          s_axil_wdata   = 32'h2;
          s_axil_wstrb   = 4'hF;
          raised         = 1'b1;
        end else if (handshake >= 0) begin
          s_axil_awvalid = 1'b0;
          s_axil_wvalid  = 1'b0;
          s_axil_bready  = 1'b1;
        end
        if (step == 3 + shift) begin
          force cpl_wr_done = 1'b1;
          force cpl_wr_error = 1'b1;
          injected = 1'b1;
        end else begin
          force cpl_wr_done = 1'b0;
          force cpl_wr_error = 1'b0;
        end
        @(negedge clk);
        if (raised && handshake < 0 && s_axil_awready && s_axil_wready) handshake = cycle;
        if (cq_error && !error_before) error_last = cycle;
        error_before = cq_error;
        if (s_axil_bvalid && s_axil_bready) begin
          expect_eq({rule, ": clear response"}, s_axil_bresp, OKAY);
          drive_phase();
          s_axil_bready = 1'b0;
          break;
        end
      end
      checks++;
      if (handshake < 0 || !injected) begin
        fail($sformatf("%s: trial %0d did not finish its write", rule, trial));
        break;
      end
      repeat (8) begin
        drive_phase();
        @(negedge clk);
        if (cq_error && !error_before) error_last = cycle;
        error_before = cq_error;
      end
      checks++;
      if (error_last < 0) begin
        fail($sformatf("%s: trial %0d error never reached the registers", rule, trial));
        break;
      end

      // The bit reads 1 when the error is in the effect cycle or later, and 0 when it is earlier
      read_reg(ERR_STATUS, value);
      $display("order error clear: trial %0d, error %0d cycles after the handshake, CPL reads %0d",
               trial, error_last - handshake, value[1]);
      if (error_last == handshake + 1) hits_kept++;
      if (error_last <= handshake) hits_cleared++;
      expect_eq($sformatf("%s: CPL after a clear with the error %0d cycles after the handshake", rule,
                          error_last - handshake), value[1], error_last > handshake);
      read_expect(CQ_ERROR, 32'h1);

      // Let the model's own response run out before it answers again
      wait_cycles(24);
      release cpl_wr_done;
      release cpl_wr_error;
      if (trial == 5) cpl_error_hi = 0;
      write_ok(CQ_ERROR, 32'h1);
    end
    release cpl_wr_done;
    release cpl_wr_error;
    cpl_error_hi = 0;
    checks++;
    if (hits_kept == 0 || hits_cleared == 0)
      fail($sformatf("%s: effect cycle hit %0d times, earlier cycle %0d times", rule, hits_kept, hits_cleared));
    drain_all("order error clear");
    write_ok(ERR_STATUS, 32'h3);
    read_expect(ERR_STATUS, 32'h0);
  endtask

  // Test: restart and retry writes while nothing is stopped change nothing
  task automatic test_order_idle_restart();
    string rule;
    int first;
    logic [31:0] head;
    logic [31:0] tail;
    logic [31:0] errors_before;
    rule = "SQ_ERROR or CQ_ERROR written while running";
    $display("test order idle restart: %s", rule);
    read_reg(ERR_STATUS, errors_before);

    // Write both with nothing in flight
    read_reg(sq_reg(1, 'h0C), head);
    read_reg(CQ_TAIL, tail);
    for (int r = 0; r < RINGS; r++) write_ok(sq_reg(r, 'h18), 32'h1);
    write_ok(CQ_ERROR, 32'h1);
    wait_cycles(20);
    for (int r = 0; r < RINGS; r++) read_expect(sq_reg(r, 'h18), 32'h0);
    read_expect(CQ_ERROR, 32'h0);
    read_expect(sq_reg(1, 'h0C), head);
    read_expect(CQ_TAIL, tail);
    read_expect(ERR_STATUS, errors_before);
    expect_eq({rule, ": fetch requests while idle"}, fetch_req_valid, 0);
    expect_eq({rule, ": completion requests while idle"}, cpl_req_valid, 0);

    // Write both again and again while rings fetch and records are written
    first = next_id;
    for (int i = 0; i < 24; i++) place(i % RINGS, OP_DECODE_HARD, 0, 1, 16'(16'hA520 + i), STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    for (int i = 0; i < 24; i++) begin
      logic [1:0] resp;
      axil_write((i % 2 == 0) ? sq_reg(i / 2 % RINGS, 'h18) : CQ_ERROR, 32'h1, resp);
      expect_eq({rule, ": write response"}, resp, OKAY);
      if (i % 6 == 5) drain_some();
    end
    drain_all("order idle restart");
    for (int id = first; id < next_id; id++) expect_eq({rule, ": job recorded once"}, db[id].recorded, 1);
    wait_cycles(40);
    read_reg(CQ_TAIL, tail);
    expect_eq({rule, ": CQ_TAIL after the records"}, tail, fw_cq_head);
    expect_eq({rule, ": nothing left in the completion ring"}, mem_read32(CQ_BASE + CPL_BYTES *
              longint'(fw_cq_head)) >> 31, !fw_cq_phase);
    for (int r = 0; r < RINGS; r++) read_expect(sq_reg(r, 'h0C), 32'(fw_sq_tail[r]));
    read_expect(ERR_STATUS, errors_before);
  endtask

  // Test: an RR_TIMEOUT write applies to requests accepted after its effect cycle
  task automatic test_order_timeout_write();
    string rule;
    int counts[RUNGS];
    int id;
    int handshake;
    int waited;
    int old_value;
    int new_value;
    int offset;
    bit times_out;
    rule = "RR_TIMEOUT write meets a re-read request";
    $display("test order timeout write: %s", rule);
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    flash_late_cycles = 300;
    flash_slow_cycles = 300;

    // Switch between 0 and 50 with the request accepted in the effect cycle or in the cycle after it
    for (int trial = 0; trial < 4; trial++) begin
      old_value = (trial < 2) ? 0 : 50;
      new_value = 50 - old_value;
      offset    = 1 + trial % 2;
      times_out = ((offset == 1) ? old_value : new_value) != 0;
      write_ok(RR_TIMEOUT, 32'(old_value));

      // Hold the one request of a RECOVER job offered
      flash_refuse = 1'b1;
      id = next_id;
      if (times_out) place(0, OP_RECOVER, 0, 0, 16'(16'hA540 + trial), STATUS_OK, 1'b0, 0, -1, 0);
      else place(0, OP_RECOVER, 0, 0, 16'(16'hA540 + trial), STATUS_OK);
      if (!times_out) db[id].slow_read = 0;
      doorbell(0);
      waited = 0;
      while (!rr_req_valid && waited < 4000) begin
        wait_cycles(1);
        waited++;
      end
      expect_eq({rule, ": request offered"}, rr_req_valid, 1);
      expect_eq({rule, ": request of the job"}, rr_req_block, 16'(id));
      wait_cycles(3);

      // Accept the request offset cycles after the write's handshake
      drive_phase();
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = RR_TIMEOUT;
      s_axil_wvalid  = 1'b1;
      s_axil_wdata   = 32'(new_value);
      s_axil_wstrb   = 4'hF;
      do @(negedge clk); while (!(s_axil_awready && s_axil_wready));
      handshake = cycle;
      flash_accept_cycle = handshake + offset;
      for (int step = 1; step <= 3; step++) begin
        drive_phase();
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
        @(negedge clk);
        if (step == offset) begin
          expect_eq($sformatf("%s: request accepted %0d cycles after the handshake", rule, offset),
                    rr_req_valid && rr_req_ready, 1);
        end else if (step < offset) begin
          expect_eq($sformatf("%s: request held %0d cycles after the handshake", rule, step), rr_req_valid, 1);
        end
        if (step == 2) expect_eq({rule, ": response offered after the effect cycle"}, s_axil_bvalid, 1);
      end
      write_finish(rule, OKAY);
      flash_accept_cycle = -1;
      flash_refuse = 1'b0;
      expect_eq({rule, ": acceptance cycle seen by the flash model"}, flash_req_cycle.exists(id) ?
                flash_req_cycle[id] - handshake : -1, offset);
      read_expect(RR_TIMEOUT, 32'(new_value));
      $display("order timeout write: RR_TIMEOUT %0d to %0d, request accepted %0d cycles after the handshake, %s",
               old_value, new_value, offset, times_out ? "must time out" : "must not time out");

      // A timed-out read completes UNCORRECTABLE with RR_TIMEOUT, and the other is answered and decoded
      drain_all("order timeout write");
      expect_eq($sformatf("%s: record of the request accepted %0d cycles after the handshake (%0d to %0d)",
                          rule, offset, old_value, new_value), db[id].recorded, 1);
    end
    wait_cycles(400);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_late_cycles = 0;
    flash_slow_cycles = 0;
  endtask

  // Test: CQ_HEAD written past CQ_TAIL is used as written
  task automatic test_order_head_past_tail();
    string rule;
    int tail;
    int head;
    int first;
    longint unsigned addr;
    logic [31:0] value;
    rule = "CQ_HEAD written past CQ_TAIL";
    $display("test order head past tail: %s", rule);
    setup_cq(3);
    for (int i = 0; i < 3; i++) submit(i % RINGS, OP_DECODE_HARD, 0, 1, 16'(16'hA560 + i), STATUS_OK);
    drain_all("order head past tail, first records");
    wait_cycles(8);
    read_reg(CQ_TAIL, value);
    tail = int'(value[15:0]);
    expect_eq({rule, ": CQ_TAIL before the write"}, tail, fw_cq_head);

    // Move CQ_HEAD three past CQ_TAIL, so P counts the five entries between
    head = (tail + 3) % fw_cq_size;
    write_ok(CQ_HEAD, 32'(head));
    read_expect(CQ_HEAD, 32'(head));
    wait_cycles(6);
    read_reg(IRQ_STATUS, value);
    expect_eq({rule, ": IRQ_STATUS.CPL with P = 5 and no new record"}, value[0], 1);

    // Only the two entries before the new head are free, then the ring is full
    first = next_id;
    for (int i = 0; i < 3; i++) submit(i % RINGS, OP_DECODE_HARD, 0, 1, 16'(16'hA568 + i), STATUS_OK);
    value = 32'(tail);
    for (int waited = 0; waited < 3000 && value[15:0] != 16'((tail + 2) % fw_cq_size); waited += 10) begin
      wait_cycles(10);
      read_reg(CQ_TAIL, value);
    end
    wait_cycles(300);
    read_reg(CQ_TAIL, value);
    expect_eq({rule, ": CQ_TAIL stops two before the new head"}, value[15:0], (tail + 2) % fw_cq_size);
    addr = CQ_BASE + CPL_BYTES * longint'((tail + 2) % fw_cq_size);
    expect_eq({rule, ": entry before the new head left alone"}, mem_read32(addr) >> 31, !fw_cq_phase);
    expect_eq({rule, ": entry at the new head left alone"},
              mem_read32(CQ_BASE + CPL_BYTES * longint'(head)) >> 31, !fw_cq_phase);

    // Hand the two records back and the third follows
    drain_all("order head past tail");
    for (int id = first; id < next_id; id++) expect_eq({rule, ": job recorded"}, db[id].recorded, 1);
    setup_cq(5);
  endtask

  // Port events of the ordering tests, sampled at the falling edge
  bit order_log = 1'b0;
  int log_accept[$];
  int log_offer[$];
  int log_fetch_offer[$];
  int log_fetch_req[$];
  int log_fetch_last[$];
  int log_fetch_error[$];
  int log_cpl_done[$];
  int log_cpl_error[$];
  int log_fail[$];
  int log_rr_req[int];
  int log_rr_rsp[int];
  int log_rr_rel[longint unsigned];
  bit fetch_offer_seen = 1'b0;
  bit fetch_error_seen = 1'b0;
  bit cpl_error_seen = 1'b0;
  bit fail_seen = 1'b0;
  int log_tail[$];
  bit log_fail_timeout[$];
  logic [RING_INDEX_BITS-1:0] tail_seen = '0;

  // Cut between taken and stale answers found by the timeout answer test, in cycles after the
  // timed-out read's acceptance
  int timeout_answer_cut = -1;

  always @(negedge clk) begin
    if (rst_n && order_log) begin
      if (cq_tail != tail_seen) log_tail.push_back(cycle);
      if (recovery_fail_valid && !fail_seen) log_fail_timeout.push_back(recovery_fail_timeout);
      if (desc_valid && desc_ready) log_accept.push_back(cycle);
      if (desc_valid && !desc_ready) log_offer.push_back(cycle);
      if (fetch_req_valid && !fetch_offer_seen) log_fetch_offer.push_back(cycle);
      if (fetch_req_valid && fetch_req_ready) log_fetch_req.push_back(cycle);
      if (fetch_rd_valid && fetch_rd_ready && fetch_rd_last) log_fetch_last.push_back(cycle);
      if (fetch_error && !fetch_error_seen) log_fetch_error.push_back(cycle);
      if (cpl_wr_done) log_cpl_done.push_back(cycle);
      if (cq_error && !cpl_error_seen) log_cpl_error.push_back(cycle);
      if (recovery_fail_valid && !fail_seen) log_fail.push_back(cycle);
      if (rr_req_valid && rr_req_ready) log_rr_req[int'(rr_req_id)] = cycle;
      if (rr_rsp_valid && rr_rsp_ready) log_rr_rsp[int'(rr_rsp_id)] = cycle;
      if (rr_rel_valid && rr_rel_ready) log_rr_rel[rr_rel_addr] = cycle;
    end
    fetch_offer_seen = fetch_req_valid && !fetch_req_ready;
    fetch_error_seen = fetch_error;
    cpl_error_seen   = cq_error;
    fail_seen        = recovery_fail_valid;
    tail_seen        = cq_tail;
  end

  // Forget the logged port events
  task automatic clear_order_log();
    log_accept.delete();
    log_offer.delete();
    log_fetch_offer.delete();
    log_fetch_req.delete();
    log_fetch_last.delete();
    log_fetch_error.delete();
    log_cpl_done.delete();
    log_cpl_error.delete();
    log_fail.delete();
    log_fail_timeout.delete();
    log_tail.delete();
    log_rr_req.delete();
    log_rr_rsp.delete();
    log_rr_rel.delete();
  endtask

  function automatic bit logged(int events[$], int at);
    foreach (events[i]) if (events[i] == at) return 1'b1;
    return 1'b0;
  endfunction

  // Offer a register write from the drive phase of cycle start and take its response in the cycle
  // it is offered. The handshake is returned as seen, so the caller checks the cycle it aimed at
  task automatic timed_write(logic [15:0] addr, logic [31:0] data, int start, output int handshake,
                             output int response, output logic [1:0] resp);
    do drive_phase(); while (cycle < start);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_bready  = 1'b1;
    handshake      = -1;
    response       = -1;
    resp           = SLVERR;
    for (int step = 0; step < 200 && response < 0; step++) begin
      @(negedge clk);
      if (handshake < 0 && s_axil_awready && s_axil_wready) handshake = cycle;
      if (handshake >= 0 && s_axil_bvalid) begin
        response = cycle;
        resp     = s_axil_bresp;
      end
      drive_phase();
      if (handshake >= 0) begin
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
      end
    end
    s_axil_bready = 1'b0;
    checks++;
    if (response < 0) fail($sformatf("timed write at 0x%0h got no response", addr));
  endtask

  // Ring the doorbell and wait until the fetch model holds the burst's last beat
  task automatic hold_fetch(int ring, string rule);
    int since;
    fetch_last_at = -1;
    doorbell(ring);
    since = cycle;
    while (!fetch_last_held && cycle - since < 2000) wait_cycles(1);
    checks++;
    if (!fetch_last_held) fail($sformatf("%s: no fetch burst held at its last beat", rule));
  endtask

  // Measure the cycles from the held last beat of the descriptor just placed on ring 0 to its
  // acceptance into the job table
  task automatic measure_accept(string rule, output int latency);
    int since;
    hold_fetch(0, rule);
    clear_order_log();
    fetch_last_at = cycle + 2;
    since = cycle;
    while (log_accept.size() == 0 && cycle - since < 400) wait_cycles(1);
    latency = 0;
    checks++;
    if (log_accept.size() == 0 || log_fetch_last.size() == 0) fail($sformatf("%s: no acceptance to measure", rule));
    else latency = log_accept[0] - log_fetch_last[0];
    fetch_last_at = -1;
    $display("%s: descriptor accepted %0d cycles after its last beat", rule, latency);
  endtask

  // Fetch the descriptor just placed on ring 0 and let its last beat go so that it is accepted lead
  // cycles after the handshake of a register write. The write starts in the cycle aimed at for its
  // handshake, and the cycles are returned as seen
  task automatic write_at_accept(string rule, logic [15:0] addr, logic [31:0] data, int latency, int lead,
                                 output int handshake, output int response, output logic [1:0] resp,
                                 output int accepted);
    int release_at;
    int since;
    hold_fetch(0, rule);
    clear_order_log();
    release_at    = cycle + 4;
    fetch_last_at = release_at;
    timed_write(addr, data, release_at + latency - lead, handshake, response, resp);
    since = cycle;
    while (log_accept.size() == 0 && cycle - since < 400) wait_cycles(1);
    fetch_last_at = -1;
    accepted = (log_accept.size() != 0) ? log_accept[0] : -1;
    checks++;
    if (accepted < 0) fail($sformatf("%s: descriptor never accepted", rule));
  endtask

  // Let the units take jobs until one descriptor has its record
  task automatic run_until_recorded(int id);
    int since;
    units_enabled = 1'b1;
    since = cycle;
    while (!db[id].recorded && cycle - since < TIMEOUT) drain_some();
  endtask

  // Test: a descriptor accepted in the cycle of an ABORT write for its tag, and one cycle before
  // and after. Jobs wait for dispatch, so an abort that reaches them ends them at once
  task automatic test_order_abort_accept();
    string rule;
    int id;
    int latency;
    int lead;
    int handshake;
    int response;
    int accepted;
    int hits_before;
    int hits_same;
    int hits_effect;
    bit aborted;
    logic [15:0] tag;
    logic [1:0] resp;
    rule = "ABORT write meets a descriptor acceptance";
    $display("test order abort accept: %s", rule);
    hits_before = 0;
    hits_same = 0;
    hits_effect = 0;
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;
    units_enabled = 1'b0;

    // Measure the path from the last beat to the job table
    id = next_id;
    place(0, OP_DECODE_HARD, 0, 1, 16'hA580, STATUS_OK);
    measure_accept(rule, latency);
    run_until_recorded(id);
    units_enabled = 1'b0;

    // Move the acceptance from two cycles before the handshake to two after it
    for (int trial = 0; trial < 5; trial++) begin
      lead = trial - 2;
      tag  = 16'(16'hA581 + trial);
      id   = next_id;
      place(0, OP_DECODE_HARD, 0, 1, tag, STATUS_OK);
      write_at_accept(rule, ABORT, 32'(tag), latency, lead, handshake, response, resp, accepted);
      expect_eq({rule, ": write response"}, resp, OKAY);
      if (accepted < 0) break;

      // Accepted up to the handshake, the job is aborted, and otherwise it waits for the response
      aborted = accepted <= handshake;
      db[id].abort_requested = aborted;
      if (accepted == handshake - 1) hits_before++;
      if (accepted == handshake) hits_same++;
      if (logged(log_offer, handshake + 1)) hits_effect++;
      if (!aborted) begin
        checks++;
        if (accepted < response)
          fail($sformatf("%s: descriptor accepted %0d cycles after the handshake, before the response %0d cycles after it",
                         rule, accepted - handshake, response - handshake));
      end
      $display("order abort accept: descriptor accepted %0d cycles after the handshake, response after %0d, %s",
               accepted - handshake, response - handshake, aborted ? "must be aborted" : "must run");
      run_until_recorded(id);
      units_enabled = 1'b0;
      expect_eq($sformatf("%s: record of the descriptor accepted %0d cycles after the handshake", rule,
                          accepted - handshake), db[id].recorded, 1);
      expect_eq($sformatf("%s: ABORTED for the descriptor accepted %0d cycles after the handshake", rule,
                          accepted - handshake), db[id].recorded_aborted, aborted);
      expect_eq($sformatf("%s: dispatch of the descriptor accepted %0d cycles after the handshake", rule,
                          accepted - handshake), db[id].dispatched, !aborted);
    end
    checks++;
    if (hits_before == 0 || hits_same == 0 || hits_effect == 0)
      fail($sformatf("%s: accepted the cycle before %0d times, in the cycle %0d times, offered in the effect cycle %0d times",
                     rule, hits_before, hits_same, hits_effect));
    units_enabled = 1'b1;
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    drain_all("order abort accept");
  endtask

  // Test: LADDER_COMMIT and RR_EPOCH writes in the cycle of a RECOVER acceptance, and one cycle
  // before and after. The new ladder has three reads at rung 1 where the old one has two, and the
  // flash model holds every request until the bench knows the epoch they must carry
  task automatic test_order_recover_accept();
    string rule;
    int old_counts[RUNGS];
    int new_counts[RUNGS];
    int id;
    int latency;
    int lead;
    int handshake;
    int response;
    int accepted;
    int hits_before[2];
    int hits_same[2];
    int hits_effect[2];
    bit epoch_write;
    bit in_table;
    logic [3:0] old_epoch;
    logic [3:0] new_epoch;
    logic [15:0] tag;
    logic [1:0] resp;
    $display("test order recover accept: LADDER_COMMIT and RR_EPOCH writes meet a RECOVER acceptance");
    old_counts = '{1, 2, 0, 0, 0, 0, 0};
    new_counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(old_counts);
    write_ok(RR_TIMEOUT, 32'd0);
    for (int w = 0; w < 2; w++) begin
      hits_before[w] = 0;
      hits_same[w]   = 0;
      hits_effect[w] = 0;
    end
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;
    units_enabled = 1'b0;

    // Measure the path from the last beat to the job table
    id = next_id;
    place(0, OP_RECOVER, 0, 1, 16'hA590, STATUS_OK, 1'b0, 1);
    measure_accept("RECOVER acceptance", latency);
    run_until_recorded(id);
    units_enabled = 1'b0;

    for (int trial = 0; trial < 10; trial++) begin
      epoch_write = trial >= 5;
      lead = trial % 5 - 2;
      rule = epoch_write ? "RR_EPOCH write meets a RECOVER acceptance" :
             "LADDER_COMMIT write meets a RECOVER acceptance";
      tag = 16'(16'hA591 + trial);

      // Commit the old ladder and stage the new one
      load_ladder(old_counts);
      stage_ladder(new_counts);
      old_epoch = fw_epoch;
      new_epoch = fw_epoch + 4'h1;

      // Write as the RECOVER descriptor is accepted, with its requests held
      flash_refuse = 1'b1;
      id = next_id;
      place(0, OP_RECOVER, 0, 1, tag, STATUS_OK, 1'b0, 1);
      write_at_accept(rule, epoch_write ? RR_EPOCH : LADDER_COMMIT, epoch_write ? 32'(new_epoch) : 32'h0,
                      latency, lead, handshake, response, resp, accepted);
      if (accepted < 0) break;
      in_table = accepted <= handshake;
      if (accepted == handshake - 1) hits_before[epoch_write]++;
      if (accepted == handshake) hits_same[epoch_write]++;
      if (logged(log_offer, handshake + 1)) hits_effect[epoch_write]++;
      $display("order recover accept: %s, RECOVER accepted %0d cycles after the handshake, %s", rule,
               accepted - handshake, in_table ? "must be refused" : "must be taken");

      // A job accepted before the effect cycle refuses the write, and a later one sees its value
      checks++;
      if (!in_table && accepted == handshake + 1) fail($sformatf("%s: RECOVER accepted in the effect cycle", rule));
      expect_eq($sformatf("%s: response with the RECOVER accepted %0d cycles after the handshake", rule,
                          accepted - handshake), resp, in_table ? SLVERR : OKAY);
      if (epoch_write) begin
        read_expect(RR_EPOCH, 32'(in_table ? old_epoch : new_epoch));
        if (!in_table) fw_epoch = new_epoch;
      end else begin
        read_expect(LADDER_STATUS, in_table ? 32'h0000_0412 : 32'h0000_0012);
        read_expect(ladder_rung(1), 32'(in_table ? old_counts[1] : new_counts[1]) | 32'h0000_0400);
        if (!in_table) for (int k = 0; k < RUNGS; k++) fw_ladder_reads[k] = new_counts[k];
      end

      // The job runs its ladder with the rung 1 reads and the epoch it must have seen
      flash_refuse = 1'b0;
      run_until_recorded(id);
      units_enabled = 1'b0;
      expect_eq($sformatf("%s: record of the RECOVER accepted %0d cycles after the handshake", rule,
                          accepted - handshake), db[id].recorded, 1);
      expect_eq($sformatf("%s: attempts of the RECOVER accepted %0d cycles after the handshake", rule,
                          accepted - handshake), db[id].attempts, 2);
    end
    for (int w = 0; w < 2; w++) begin
      checks++;
      if (hits_before[w] == 0 || hits_same[w] == 0 || hits_effect[w] == 0)
        fail($sformatf("%s write meets a RECOVER acceptance: accepted the cycle before %0d times, in the cycle %0d times, offered in the effect cycle %0d times",
                       (w != 0) ? "RR_EPOCH" : "LADDER_COMMIT", hits_before[w], hits_same[w], hits_effect[w]));
    end
    flash_refuse = 1'b0;
    units_enabled = 1'b1;
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    drain_all("order recover accept");
    wait_cycles(200);
    expect_eq("buffers not released after the RECOVER acceptance test", flash_held.size(), 0);
  endtask

  // Test: a re-read timeout and another read's answer of the same job in one cycle. Read 1 of
  // rung 1 times out and read 2 is answered from four cycles before RR_TIMEOUT to eleven after it,
  // one trial per cycle, measured from read 1's acceptance
  task automatic test_order_timeout_answer();
    localparam int TRIALS = 16;
    string rule;
    int counts[RUNGS];
    int timeout;
    int id;
    int since;
    int first_accept;
    int offsets[TRIALS];
    int fails[TRIALS];
    bit taken[TRIALS];
    int meeting;
    int baseline;
    logic [15:0] read_id;
    logic [15:0] answer_id;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    rule = "re-read timeout meets another read's answer";
    $display("test order timeout answer: %s", rule);
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    timeout = 100;
    write_ok(RR_TIMEOUT, 32'(timeout));
    flash_late_cycles = 300;
    flash_slow_cycles = 1000000;
    flash_exact = 1'b1;
    order_log = 1'b1;
    clear_flash_log();

    for (int trial = 0; trial < TRIALS; trial++) begin
      offsets[trial] = -1;
      fails[trial] = -1;
      taken[trial] = 1'b0;

      // Rung 0 fails, read 1 of rung 1 comes late and read 2 waits for its cycle
      clear_order_log();
      read_reg(RR_STALE, stale_before);
      id = next_id;
      place(0, OP_RECOVER, 0, 1, 16'(16'hA5A0 + trial), STATUS_OK, 1'b0, 1, -1, 1);
      db[id].slow_read = 2;
      doorbell(0);
      since = cycle;
      while (!(flash_req_id.exists(id) && flash_req_id[id][6:4] == 3'd2) && cycle - since < 4000) wait_cycles(1);
      checks++;
      if (!flash_req_id.exists(id) || flash_req_id[id][6:4] != 3'd2) begin
        fail($sformatf("%s: rung 1 of trial %0d requested no read 2", rule, trial));
        break;
      end
      answer_id = flash_req_id[id];
      read_id = answer_id;
      read_id[6:4] = 3'd1;
      wait_cycles(1);
      first_accept = log_rr_req.exists(int'(read_id)) ? log_rr_req[int'(read_id)] : -1;
      checks++;
      if (first_accept < 0) begin
        fail($sformatf("%s: read 1 of trial %0d not seen", rule, trial));
        break;
      end
      foreach (flash_queue[i]) if (flash_queue[i].id == answer_id) flash_queue[i].due = first_accept + timeout + trial - 4;

      // Wait for the record and for read 1's late answer
      run_until_recorded(id);
      while (cycle < first_accept + flash_late_cycles + 20) wait_cycles(1);
      read_reg(RR_STALE, stale_after);
      expect_eq($sformatf("%s: record of trial %0d", rule, trial), db[id].recorded, 1);
      if (log_rr_rsp.exists(int'(answer_id))) offsets[trial] = log_rr_rsp[int'(answer_id)] - first_accept;
      foreach (log_fail[i]) if (fails[trial] < 0 && log_fail[i] > first_accept) fails[trial] = log_fail[i] - first_accept;
      taken[trial] = (stale_after - stale_before) == 1;
      checks++;
      if (stale_after - stale_before < 1 || stale_after - stale_before > 2)
        fail($sformatf("%s: %0d stale answers in trial %0d, expected 1 or 2", rule, stale_after - stale_before, trial));
      $display("order timeout answer: read 2 answered %0d cycles after read 1's acceptance, %s, failure offered after %0d",
               offsets[trial], taken[trial] ? "taken" : "stale", fails[trial]);

      // An answer before RR_TIMEOUT is taken, and one after RR_TIMEOUT + 8 is stale
      checks++;
      if (offsets[trial] != timeout + trial - 4) fail($sformatf("%s: read 2 answered after %0d cycles, aimed at %0d",
                                                               rule, offsets[trial], timeout + trial - 4));
      if (offsets[trial] < timeout) expect_eq($sformatf("%s: answer %0d cycles after read 1 taken", rule, offsets[trial]),
                                              taken[trial], 1);
      if (offsets[trial] > timeout + 8) expect_eq($sformatf("%s: answer %0d cycles after read 1 taken", rule,
                                                            offsets[trial]), taken[trial], 0);

      // A taken answer's buffer is released with the job's other buffers
      if (taken[trial]) begin
        checks++;
        if (!log_rr_rel.exists(buffer_addr(id, 2)) || log_rr_rel[buffer_addr(id, 2)] < first_accept + fails[trial])
          fail($sformatf("%s: taken answer %0d cycles after read 1 released before the failure", rule, offsets[trial]));
      end
    end

    // The last taken answer met the timeout, so the timeout applies later than in the other trials
    meeting = -1;
    for (int trial = 0; trial < TRIALS; trial++) begin
      checks++;
      if (trial > 0 && taken[trial] && !taken[trial-1])
        fail($sformatf("%s: answer %0d cycles after read 1 taken after a stale one", rule, offsets[trial]));
      if (taken[trial]) meeting = trial;
    end
    baseline = (meeting > 0) ? fails[0] : -1;
    for (int trial = 0; trial < TRIALS; trial++) begin
      if (trial != meeting && fails[trial] != baseline) baseline = -1;
    end
    checks++;
    if (meeting < 0 || meeting == TRIALS - 1 || baseline < 0) begin
      fail($sformatf("%s: no single cut between taken and stale answers with a steady failure time", rule));
    end else begin
      $display("order timeout answer: last answer taken %0d cycles after read 1, failure after %0d against %0d",
               offsets[meeting], fails[meeting], baseline);
      timeout_answer_cut = offsets[meeting];
      checks++;
      if (fails[meeting] <= baseline)
        fail($sformatf("%s: answer %0d cycles after read 1 taken, and the timeout applied as without it (%0d cycles)",
                       rule, offsets[meeting], fails[meeting]));
    end
    drain_all("order timeout answer");
    wait_cycles(200);
    expect_eq("buffers not released after the timeout answer test", flash_held.size(), 0);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_exact = 1'b0;
    flash_late_cycles = 0;
    flash_slow_cycles = 0;
    order_log = 1'b0;
  endtask

  // Test: ENABLE cleared as fetch bursts are offered to the DMA or in flight. Ring 0 is emptied by
  // a size write before each trial, so it holds three bursts of eight at the same places. The first
  // burst's last beat is let go so that the second is offered from the cycle before the write's
  // handshake to two cycles after the effect cycle, or so that the first is still in flight after
  // the effect cycle. The fetcher's own start of a burst is not seen at its ports, so a burst
  // offered after the effect cycle is allowed once, and only when no burst was in flight in the
  // effect cycle
  task automatic test_order_enable_burst();
    localparam int TRIALS = 7;
    string rule;
    int first;
    int start;
    int handshake;
    int response;
    int late;
    int first_count;
    int fetched;
    int hits_inflight;
    int hits_before;
    int hits_same;
    int hits_effect;
    int hits_late;
    int latency;
    bit in_flight;
    logic [31:0] head_before;
    logic [1:0] resp;
    rule = "ENABLE cleared meets a fetch burst";
    $display("test order enable burst: %s", rule);
    hits_inflight = 0;
    hits_before = 0;
    hits_same = 0;
    hits_effect = 0;
    hits_late = 0;
    write_ok(sq_reg(0, 'h14), 32'd8);
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;

    latency = 0;
    for (int trial = 0; trial < TRIALS; trial++) begin
      // Hold the first burst at its last beat
      write_ok(sq_reg(0, 'h08), 32'd6);
      fw_sq_tail[0] = 0;
      first = next_id;
      for (int i = 0; i < 24; i++) place(0, OP_DECODE_HARD, 0, 1, 16'(16'hA5C0 + i), STATUS_OK);
      read_reg(sq_reg(0, 'h0C), head_before);
      write_ok(CTRL, 32'h1);
      hold_fetch(0, rule);
      first_count = fetch_burst_count[$];
      clear_order_log();
      fetch_burst_count.delete();
      fetch_burst_ring.delete();

      // Measure the cycles to the next offer in the first trial, then aim the offer at one or two
      // cycles before the effect cycle, at it and at the two after it, and keep the first burst in
      // flight past it
      start = cycle + 40;
      fetch_last_at = (trial == 0) ? start - 30 : (trial == TRIALS - 1) ? start + 3 : start + trial - 3 - latency;
      timed_write(CTRL, 32'h0, start, handshake, response, resp);
      expect_eq({rule, ": write response"}, resp, OKAY);
      wait_cycles(200);

      if (trial == 0 && log_fetch_offer.size() != 0 && log_fetch_last.size() != 0)
        latency = log_fetch_offer[0] - log_fetch_last[0];

      // A burst in flight in the effect cycle is the last, otherwise one more may be offered
      in_flight = log_fetch_last.size() != 0 && log_fetch_last[0] > handshake + 1;
      late = 0;
      fetched = first_count;
      foreach (log_fetch_offer[i]) begin
        if (log_fetch_offer[i] > handshake + 1) late++;
        if (i < fetch_burst_count.size()) fetched += fetch_burst_count[i];
        if (log_fetch_offer[i] == handshake - 1) hits_before++;
        if (log_fetch_offer[i] == handshake) hits_same++;
        if (log_fetch_offer[i] == handshake + 1) hits_effect++;
        if (i < log_fetch_last.size() - 1 && log_fetch_offer[i] <= handshake + 1 && log_fetch_last[i+1] > handshake + 1) in_flight = 1'b1;
      end
      if (in_flight) hits_inflight++;
      if (late != 0) hits_late++;
      $display("order enable burst: first burst's last beat %0d cycles after the handshake, next bursts offered %s, %0d descriptors",
               (log_fetch_last.size() != 0) ? log_fetch_last[0] - handshake : -1,
               (log_fetch_offer.size() == 0) ? "none" : $sformatf("first %0d cycles after the handshake, %0d in all",
               log_fetch_offer[0] - handshake, log_fetch_offer.size()), fetched);
      checks++;
      if (late > (in_flight ? 0 : 1))
        fail($sformatf("%s: %0d bursts offered after the effect cycle, %s", rule, late,
                       in_flight ? "with a burst in flight in it" : "at most one allowed"));

      // Every burst offered runs to its end and hands its descriptors over
      expect_eq({rule, ": bursts taken"}, log_fetch_req.size(), log_fetch_offer.size());
      expect_eq({rule, ": bursts ended"}, log_fetch_last.size(), log_fetch_offer.size() + 1);
      expect_eq({rule, ": descriptors accepted"}, log_accept.size(), fetched);
      read_expect(sq_reg(0, 'h0C), 32'((int'(head_before) + fetched) % fw_sq_size[0]));

      // Set ENABLE again and every descriptor runs once
      write_ok(CTRL, 32'h1);
      drain_all("order enable burst");
      for (int id = first; id < next_id; id++) expect_eq({rule, ": job recorded once"}, db[id].recorded, 1);
    end
    $display("order enable burst: %0d trials with a burst in flight in the effect cycle, next burst offered the cycle before %0d times, in the handshake cycle %0d times, in the effect cycle %0d times, later %0d times",
             hits_inflight, hits_before, hits_same, hits_effect, hits_late);
    checks++;
    if (hits_inflight == 0 || hits_before == 0 || hits_same == 0 || hits_effect == 0)
      fail({rule, ": the burst in flight or the offer before, in or at the effect cycle was not reached"});
    write_ok(sq_reg(0, 'h14), 32'd1);
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    fetch_last_at = -1;
  endtask

  // Fetch the descriptor just placed on ring 2 with an error response on its last beat, and hold
  // that beat
  task automatic hold_failing_fetch(string rule);
    fetch_fail_next = 1'b1;
    hold_fetch(2, rule);
    fetch_fail_next = 1'b0;
  endtask

  // Test: ERR_STATUS.FETCH cleared, SQ_ERROR written and CQ_ERROR written around a new error of
  // their cause. Errors are placed by their report to the registers (fetch_regs_error and
  // cpl_regs_error), from the cycle before the handshake to the cycle after the effect cycle
  task automatic test_order_error_cycles();
    string rule;
    int id;
    int latency;
    int start;
    int handshake;
    int response;
    int error;
    int since;
    int hits[3][4];
    bit kept;
    logic [31:0] value;
    logic [31:0] head_before;
    logic [31:0] tail_before;
    logic [1:0] resp;
    $display("test order error cycles: ERR_STATUS, SQ_ERROR and CQ_ERROR writes around a new error");
    for (int w = 0; w < 3; w++) for (int d = 0; d < 4; d++) hits[w][d] = 0;
    write_ok(ERR_STATUS, 32'h3);
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;

    // Measure the path from a failing last beat to the error report
    rule = "descriptor fetch error";
    id = next_id;
    place(2, OP_DECODE_HARD, 0, 1, 16'hA600, STATUS_OK);
    hold_failing_fetch(rule);
    clear_order_log();
    fetch_last_at = cycle + 2;
    wait_cycles(40);
    latency = 0;
    checks++;
    if (log_fetch_error.size() == 0 || log_fetch_last.size() == 0) fail({rule, ": no error report to measure"});
    else latency = log_fetch_error[0] - log_fetch_last[0];
    $display("order error cycles: fetch error reported %0d cycles after its last beat", latency);
    write_ok(ERR_STATUS, 32'h1);
    write_ok(sq_reg(2, 'h18), 32'h1);
    run_until_recorded(id);

    // Clear FETCH with the error from the cycle before the handshake to the cycle after the effect cycle
    rule = "ERR_STATUS clear meets a descriptor fetch error";
    for (int trial = 0; trial < 4; trial++) begin
      id = next_id;
      place(2, OP_DECODE_HARD, 0, 1, 16'(16'hA601 + trial), STATUS_OK);
      hold_failing_fetch(rule);
      clear_order_log();
      start = cycle + 6;
      fetch_last_at = start + trial - 1 - latency;
      timed_write(ERR_STATUS, 32'h1, start, handshake, response, resp);
      wait_cycles(8);
      expect_eq({rule, ": write response"}, resp, OKAY);
      error = (log_fetch_error.size() != 0) ? log_fetch_error[0] : -1;
      checks++;
      if (error < 0) begin
        fail($sformatf("%s: trial %0d error never reported", rule, trial));
        break;
      end
      if (error - handshake >= -1 && error - handshake <= 2) hits[0][error-handshake+1]++;

      // The bit reads 1 when the error is in the effect cycle or later, and 0 when it is earlier
      kept = error > handshake;
      read_reg(ERR_STATUS, value);
      $display("order error cycles: fetch error %0d cycles after the ERR_STATUS handshake, FETCH reads %0d",
               error - handshake, value[0]);
      expect_eq($sformatf("%s: FETCH with the error %0d cycles after the handshake", rule, error - handshake),
                value[0], kept);
      read_reg(IRQ_STATUS, value);
      expect_eq($sformatf("%s: IRQ_STATUS.ERR with the error %0d cycles after the handshake", rule,
                          error - handshake), value[1], kept);
      read_expect(sq_reg(2, 'h18), 32'h1);
      write_ok(ERR_STATUS, 32'h1);
      write_ok(sq_reg(2, 'h18), 32'h1);
      run_until_recorded(id);
    end

    // Restart a running ring with the error from the cycle before the handshake to the cycle after
    // the effect cycle
    rule = "SQ_ERROR write meets a descriptor fetch error";
    for (int trial = 0; trial < 4; trial++) begin
      id = next_id;
      place(2, OP_DECODE_HARD, 0, 1, 16'(16'hA610 + trial), STATUS_OK);
      hold_failing_fetch(rule);
      read_reg(sq_reg(2, 'h0C), head_before);
      clear_order_log();
      start = cycle + 6;
      fetch_last_at = start + trial - 1 - latency;
      timed_write(sq_reg(2, 'h18), 32'h1, start, handshake, response, resp);
      wait_cycles(80);
      expect_eq({rule, ": write response"}, resp, OKAY);
      error = (log_fetch_error.size() != 0) ? log_fetch_error[0] : -1;
      checks++;
      if (error < 0) begin
        fail($sformatf("%s: trial %0d error never reported", rule, trial));
        break;
      end
      if (error - handshake >= -1 && error - handshake <= 2) hits[1][error-handshake+1]++;

      // An error up to the effect cycle is restarted, and a later one leaves the ring stopped
      kept = error > handshake + 1;
      read_reg(sq_reg(2, 'h18), value);
      $display("order error cycles: fetch error %0d cycles after the SQ_ERROR handshake, STOPPED reads %0d",
               error - handshake, value[0]);
      expect_eq($sformatf("%s: STOPPED with the error %0d cycles after the handshake", rule, error - handshake),
                value[0], kept);
      expect_eq($sformatf("%s: descriptors accepted with the error %0d cycles after the handshake", rule,
                          error - handshake), log_accept.size(), !kept);
      read_expect(sq_reg(2, 'h0C), kept ? head_before : 32'(fw_sq_tail[2]));
      read_expect(ERR_STATUS, 32'h1);
      if (kept) write_ok(sq_reg(2, 'h18), 32'h1);
      write_ok(ERR_STATUS, 32'h1);
      run_until_recorded(id);
    end

    // Measure the path from a failing completion write to the error report
    rule = "completion write error";
    cpl_exact = 1'b1;
    cpl_done_at = -1;
    id = next_id;
    submit(3, OP_DECODE_HARD, 0, 1, 16'hA620, STATUS_OK);
    since = cycle;
    while (!cpl_done_held && cycle - since < 4000) wait_cycles(1);
    clear_order_log();
    cpl_fail_next = 1'b1;
    cpl_done_at = cycle + 2;
    wait_cycles(40);
    latency = 0;
    checks++;
    if (log_cpl_error.size() == 0 || log_cpl_done.size() == 0) fail({rule, ": no error report to measure"});
    else latency = log_cpl_error[0] - log_cpl_done[0];
    $display("order error cycles: completion write error reported %0d cycles after its response", latency);
    write_ok(CQ_ERROR, 32'h1);
    run_until_recorded(id);

    // Retry with the writer running and the error from the cycle before the handshake to the cycle
    // after the effect cycle
    rule = "CQ_ERROR write meets a completion write error";
    for (int trial = 0; trial < 4; trial++) begin
      cpl_done_at = -1;
      id = next_id;
      submit(3, OP_DECODE_HARD, 0, 1, 16'(16'hA621 + trial), STATUS_OK);
      since = cycle;
      while (!cpl_done_held && cycle - since < 4000) wait_cycles(1);
      checks++;
      if (!cpl_done_held) begin
        fail($sformatf("%s: trial %0d record write never held", rule, trial));
        break;
      end
      read_reg(CQ_TAIL, tail_before);
      clear_order_log();
      cpl_fail_next = 1'b1;
      start = cycle + 6;
      cpl_done_at = start + trial - 1 - latency;
      timed_write(CQ_ERROR, 32'h1, start, handshake, response, resp);
      wait_cycles(60);
      expect_eq({rule, ": write response"}, resp, OKAY);
      error = (log_cpl_error.size() != 0) ? log_cpl_error[0] : -1;
      checks++;
      if (error < 0) begin
        fail($sformatf("%s: trial %0d error never reported", rule, trial));
        break;
      end
      if (error - handshake >= -1 && error - handshake <= 2) hits[2][error-handshake+1]++;

      // An error up to the effect cycle is retried at the same entry, and a later one stalls the writer
      kept = error > handshake + 1;
      read_reg(CQ_ERROR, value);
      $display("order error cycles: completion write error %0d cycles after the CQ_ERROR handshake, STALLED reads %0d",
               error - handshake, value[0]);
      expect_eq($sformatf("%s: STALLED with the error %0d cycles after the handshake", rule, error - handshake),
                value[0], kept);
      read_expect(CQ_TAIL, kept ? tail_before : 32'((int'(tail_before) + 1) % fw_cq_size));
      read_expect(ERR_STATUS, 32'h2);
      if (kept) write_ok(CQ_ERROR, 32'h1);
      write_ok(ERR_STATUS, 32'h2);
      run_until_recorded(id);
      expect_eq($sformatf("%s: record with the error %0d cycles after the handshake", rule, error - handshake),
                db[id].recorded, 1);
    end

    // Every write must have met its error in the cycle before, in and after its effect cycle
    for (int w = 0; w < 3; w++) begin
      checks++;
      if (hits[w][1] == 0 || hits[w][2] == 0 || hits[w][3] == 0)
        fail($sformatf("order error cycles: %s met the error %0d, %0d and %0d times in the handshake cycle, the effect cycle and the cycle after",
                       (w == 0) ? "ERR_STATUS" : (w == 1) ? "SQ_ERROR" : "CQ_ERROR", hits[w][1], hits[w][2], hits[w][3]));
    end
    cpl_exact = 1'b0;
    cpl_done_at = -1;
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    fetch_last_at = -1;
    drain_all("order error cycles");
    write_ok(ERR_STATUS, 32'h3);
    read_expect(ERR_STATUS, 32'h0);
  endtask

  // Test: a re-read error answer and a timeout of another read of the same job in one cycle. The
  // timeout answer test found the last cycle in which a good answer is still taken, which is the
  // cycle the timeout applies in. Read 2's error answer is placed from two cycles before that cut
  // to two after it
  task automatic test_order_error_timeout();
    localparam int TRIALS = 5;
    string rule;
    int counts[RUNGS];
    int timeout;
    int id;
    int since;
    int first_accept;
    int offset;
    int aimed;
    int hits_cut;
    int hits_after;
    bit error_wins;
    logic [15:0] read_id;
    logic [15:0] answer_id;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    rule = "re-read error meets a timeout of the same job";
    $display("test order error timeout: %s", rule);
    checks++;
    if (timeout_answer_cut < 0) begin
      fail({rule, ": the timeout answer test found no cut to aim at"});
      return;
    end
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    timeout = 100;
    write_ok(RR_TIMEOUT, 32'(timeout));
    flash_late_cycles = 300;
    flash_slow_cycles = 1000000;
    flash_exact = 1'b1;
    order_log = 1'b1;
    clear_flash_log();
    hits_cut = 0;
    hits_after = 0;

    for (int trial = 0; trial < TRIALS; trial++) begin
      aimed = timeout_answer_cut + trial - 2;

      // Rung 0 fails, read 1 of rung 1 comes late and read 2 has an error answer held for its cycle
      clear_order_log();
      read_reg(RR_STALE, stale_before);
      id = next_id;
      place(0, OP_RECOVER, 0, 1, 16'(16'hA640 + trial), STATUS_OK, 1'b0, 1, 2, 1);
      db[id].slow_read = 2;
      doorbell(0);
      since = cycle;
      while (!(flash_req_id.exists(id) && flash_req_id[id][6:4] == 3'd2) && cycle - since < 4000) wait_cycles(1);
      checks++;
      if (!flash_req_id.exists(id) || flash_req_id[id][6:4] != 3'd2) begin
        fail($sformatf("%s: rung 1 of trial %0d requested no read 2", rule, trial));
        break;
      end
      answer_id = flash_req_id[id];
      read_id = answer_id;
      read_id[6:4] = 3'd1;
      wait_cycles(1);
      first_accept = log_rr_req.exists(int'(read_id)) ? log_rr_req[int'(read_id)] : -1;
      checks++;
      if (first_accept < 0) begin
        fail($sformatf("%s: read 1 of trial %0d not seen", rule, trial));
        break;
      end
      foreach (flash_queue[i]) if (flash_queue[i].id == answer_id) flash_queue[i].due = first_accept + aimed;

      // Wait for the failure offer and judge the trial by the answer's cycle as seen
      since = cycle;
      while (log_fail_timeout.size() == 0 && cycle - since < 1000) wait_cycles(1);
      offset = log_rr_rsp.exists(int'(answer_id)) ? log_rr_rsp[int'(answer_id)] - first_accept : -1;
      error_wins = offset >= 0 && offset <= timeout_answer_cut;
      if (offset == timeout_answer_cut) hits_cut++;
      if (offset == timeout_answer_cut + 1) hits_after++;
      if (!error_wins) db[id].error_read = -1;
      checks++;
      if (log_fail_timeout.size() == 0) begin
        fail($sformatf("%s: trial %0d offered no failure", rule, trial));
      end else begin
        $display("order error timeout: error answered %0d cycles after read 1's acceptance, cut at %0d, failure with RR_%s",
                 offset, timeout_answer_cut, string'(log_fail_timeout[0] ? "TIMEOUT" : "ERROR"));
        expect_eq($sformatf("%s: timeout flag of the failure with the error %0d cycles after read 1", rule, offset),
                  log_fail_timeout[0], !error_wins);
      end

      // The record names the winner, and a losing error answer is stale like read 1's late answer
      run_until_recorded(id);
      while (cycle < first_accept + flash_late_cycles + 20) wait_cycles(1);
      read_reg(RR_STALE, stale_after);
      expect_eq($sformatf("%s: record with the error %0d cycles after read 1", rule, offset), db[id].recorded, 1);
      expect_eq($sformatf("%s: stale answers with the error %0d cycles after read 1", rule, offset),
                stale_after - stale_before, error_wins ? 1 : 2);
    end
    checks++;
    if (hits_cut == 0 || hits_after == 0)
      fail($sformatf("%s: error answered at the cut %0d times and one cycle after it %0d times", rule, hits_cut,
                     hits_after));
    drain_all("order error timeout");
    wait_cycles(200);
    expect_eq("buffers not released after the error timeout test", flash_held.size(), 0);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_exact = 1'b0;
    flash_late_cycles = 0;
    flash_slow_cycles = 0;
    order_log = 1'b0;
  endtask

  // Hold the write response of the record now being written
  task automatic hold_record(string rule);
    int since;
    cpl_done_at = -1;
    since = cycle;
    while (!cpl_done_held && cycle - since < 4000) wait_cycles(1);
    checks++;
    if (!cpl_done_held) fail($sformatf("%s: no record write held", rule));
  endtask

  // Measure the cycles from a record's write response to the move of CQ_TAIL
  task automatic measure_tail(string rule, logic [15:0] tag, output int latency);
    int id;
    id = next_id;
    submit(3, OP_DECODE_HARD, 0, 1, tag, STATUS_OK);
    hold_record(rule);
    clear_order_log();
    cpl_done_at = cycle + 2;
    wait_cycles(20);
    latency = 0;
    checks++;
    if (log_tail.size() == 0 || log_cpl_done.size() == 0) fail({rule, ": no CQ_TAIL move to measure"});
    else latency = log_tail[0] - log_cpl_done[0];
    $display("%s: CQ_TAIL moves %0d cycles after the record's write response", rule, latency);
    run_until_recorded(id);
  endtask

  // Offer a register read from the drive phase of cycle start and take its data in the cycle it
  // is offered
  task automatic timed_read(logic [15:0] addr, int start, output int handshake, output logic [31:0] data);
    do drive_phase(); while (cycle < start);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    s_axil_rready  = 1'b1;
    handshake      = -1;
    data           = '0;
    for (int step = 0; step < 200; step++) begin
      @(negedge clk);
      if (handshake < 0 && s_axil_arready) handshake = cycle;
      if (handshake >= 0 && s_axil_rvalid) begin
        data = s_axil_rdata;
        expect_eq($sformatf("timed read response at 0x%0h", addr), s_axil_rresp, OKAY);
        drive_phase();
        break;
      end
      drive_phase();
      if (handshake >= 0) s_axil_arvalid = 1'b0;
    end
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    checks++;
    if (handshake < 0) fail($sformatf("timed read at 0x%0h got no data", addr));
  endtask

  // Test: CQ_HEAD written to acknowledge every record read while the next record lands. The
  // record's CQ_TAIL move is made from the cycle before the handshake to two cycles after the
  // effect cycle. After every trial the new record must hold IRQ_STATUS.CPL, and when the move is
  // made before the effect cycle, P never reaches 0 and irq must stay high
  task automatic test_order_head_landing();
    localparam int TRIALS = 5;
    string rule;
    int latency;
    int id;
    int start;
    int handshake;
    int response;
    int moved;
    int since;
    int taken;
    int hits[TRIALS];
    bit irq_fell;
    logic [31:0] value;
    logic [1:0] resp;
    rule = "CQ_HEAD write meets a record landing";
    $display("test order head landing: %s", rule);
    for (int t = 0; t < TRIALS; t++) hits[t] = 0;
    write_ok(COAL_COUNT, 32'd1);
    write_ok(COAL_TIME, 32'd0);
    write_ok(IRQ_ENABLE, 32'h1);
    cpl_exact = 1'b1;
    order_log = 1'b1;
    measure_tail(rule, 16'hA660, latency);
    drain_all("order head landing, first record");

    for (int trial = 0; trial < TRIALS; trial++) begin
      // Leave one record unacknowledged and hold the next one's write response
      id = next_id;
      submit(3, OP_DECODE_HARD, 0, 1, 16'(16'hA661 + 2 * trial), STATUS_OK);
      since = cycle;
      while (!db[id].recorded && cycle - since < 4000) begin
        read_new_records(taken);
        wait_cycles(4);
      end
      expect_eq($sformatf("%s: record before trial %0d", rule, trial), db[id].recorded, 1);
      wait_cycles(8);
      expect_eq($sformatf("%s: irq with one record before trial %0d", rule, trial), irq, 1);
      id = next_id;
      submit(3, OP_DECODE_HARD, 0, 1, 16'(16'hA662 + 2 * trial), STATUS_OK);
      hold_record(rule);
      clear_order_log();

      // Write CQ_HEAD up to the record read. CQ_TAIL shows a move in the cycle after it is made,
      // so aim one cycle later
      start = cycle + 6;
      cpl_done_at = start + trial - 1 + 1 - latency;
      irq_fell = 1'b0;
      fork
        timed_write(CQ_HEAD, 32'(fw_cq_head), start, handshake, response, resp);
        begin
          do begin
            @(negedge clk);
            if (!irq) irq_fell = 1'b1;
          end while (cycle < start + TRIALS + 8);
        end
      join
      expect_eq({rule, ": write response"}, resp, OKAY);
      moved = (log_tail.size() != 0) ? log_tail[0] - 1 : -1;
      checks++;
      if (moved < 0) begin
        fail($sformatf("%s: trial %0d record never landed", rule, trial));
        break;
      end
      if (moved - handshake >= -1 && moved - handshake < TRIALS - 1) hits[moved-handshake+1]++;
      wait_cycles(8);
      read_reg(IRQ_STATUS, value);
      $display("order head landing: CQ_TAIL moved %0d cycles after the CQ_HEAD handshake, irq %s, CPL reads %0d",
               moved - handshake, string'(irq_fell ? "fell" : "stayed high"), value[0]);

      // The new record is announced, and with the move before the effect cycle irq never falls
      expect_eq($sformatf("%s: IRQ_STATUS.CPL with CQ_TAIL moved %0d cycles after the handshake", rule,
                          moved - handshake), value[0], 1);
      expect_eq($sformatf("%s: irq with CQ_TAIL moved %0d cycles after the handshake", rule, moved - handshake),
                irq, 1);
      if (moved <= handshake)
        expect_eq($sformatf("%s: irq fell with CQ_TAIL moved %0d cycles after the handshake", rule,
                            moved - handshake), irq_fell, 0);
      run_until_recorded(id);
      wait_cycles(8);
      expect_eq($sformatf("%s: irq after trial %0d is acknowledged", rule, trial), irq, 0);
    end
    checks++;
    if (hits[1] == 0 || hits[2] == 0 || hits[3] == 0)
      fail($sformatf("%s: CQ_TAIL moved in the handshake cycle %0d times, the effect cycle %0d times, one after %0d times",
                     rule, hits[1], hits[2], hits[3]));
    cpl_exact = 1'b0;
    cpl_done_at = -1;
    order_log = 1'b0;
    write_ok(IRQ_ENABLE, 32'h0);
  endtask

  // Test: STAT_CLEAR written as a record moves CQ_TAIL. The move is placed from the handshake
  // cycle to two cycles after the effect cycle. A move made in the effect cycle or later is
  // counted after the clear, and an earlier one is cleared
  task automatic test_order_stat_clear();
    localparam int TRIALS = 4;
    string rule;
    int latency;
    int id;
    int start;
    int handshake;
    int response;
    int moved;
    int hits[TRIALS];
    bit counted;
    job_result_t want;
    logic [31:0] value;
    logic [1:0] resp;
    rule = "STAT_CLEAR meets a counter update";
    $display("test order statistics clear: %s", rule);
    for (int t = 0; t < TRIALS; t++) hits[t] = 0;
    cpl_exact = 1'b1;
    order_log = 1'b1;
    measure_tail(rule, 16'hA680, latency);

    for (int trial = 0; trial < TRIALS; trial++) begin
      id = next_id;
      submit(3, OP_DECODE_HARD, 0, 1, 16'(16'hA681 + trial), STATUS_OK);
      hold_record(rule);
      write_ok(STAT_CLEAR, 32'h1);
      clear_order_log();

      // CQ_TAIL shows the move in the cycle after it is made, so aim one cycle later
      start = cycle + 6;
      cpl_done_at = start + trial + 1 - latency;
      timed_write(STAT_CLEAR, 32'h1, start, handshake, response, resp);
      expect_eq({rule, ": write response"}, resp, OKAY);
      wait_cycles(8);
      moved = (log_tail.size() != 0) ? log_tail[0] - 1 : -1;
      checks++;
      if (moved < 0) begin
        fail($sformatf("%s: trial %0d record never landed", rule, trial));
        break;
      end
      if (moved - handshake >= 0 && moved - handshake < TRIALS) hits[moved-handshake]++;

      // The record counts once when its move is made in the effect cycle or later
      counted = moved > handshake;
      want = planned_result(id, '0);
      read_reg(STAT_OK, value);
      $display("order statistics clear: CQ_TAIL moved %0d cycles after the STAT_CLEAR handshake, STAT_OK reads %0d",
               moved - handshake, value);
      expect_eq($sformatf("%s: STAT_OK with the move %0d cycles after the handshake", rule, moved - handshake),
                value, counted);
      read_reg(STAT_ZERO_TO_ONE_LO, value);
      expect_eq($sformatf("%s: ZERO_TO_ONE sum with the move %0d cycles after the handshake", rule,
                          moved - handshake), value, counted ? 32'(want.zero_to_one) : 0);
      run_until_recorded(id);
    end
    checks++;
    if (hits[0] == 0 || hits[1] == 0 || hits[2] == 0)
      fail($sformatf("%s: CQ_TAIL moved in the handshake cycle %0d times, the effect cycle %0d times, one after %0d times",
                     rule, hits[0], hits[1], hits[2]));
    cpl_exact = 1'b0;
    cpl_done_at = -1;
    order_log = 1'b0;
  endtask

  // Test: STAT_OK read as a record moves CQ_TAIL. The move is placed from six cycles before the
  // read's address handshake to the cycle after it. A move made four or more cycles before the
  // handshake is seen, one made in the cycle after it is not, and once a move is seen every
  // earlier one must be
  task automatic test_order_stat_read();
    localparam int TRIALS = 8;
    string rule;
    int latency;
    int id;
    int start;
    int handshake;
    int moved;
    int distance;
    int seen_at[int];
    bit seen;
    logic [31:0] count_before;
    logic [31:0] value;
    rule = "counter read meets a counter update";
    $display("test order statistics read: %s", rule);
    cpl_exact = 1'b1;
    order_log = 1'b1;
    measure_tail(rule, 16'hA690, latency);

    for (int trial = 0; trial < TRIALS; trial++) begin
      id = next_id;
      submit(3, OP_DECODE_HARD, 0, 1, 16'(16'hA691 + trial), STATUS_OK);
      hold_record(rule);
      wait_cycles(8);
      read_reg(STAT_OK, count_before);
      clear_order_log();

      // CQ_TAIL shows the move in the cycle after it is made, so aim one cycle later
      start = cycle + 12;
      cpl_done_at = start + trial - 6 + 1 - latency;
      timed_read(STAT_OK, start, handshake, value);
      wait_cycles(8);
      moved = (log_tail.size() != 0) ? log_tail[0] - 1 : -1;
      checks++;
      if (moved < 0) begin
        fail($sformatf("%s: trial %0d record never landed", rule, trial));
        break;
      end
      distance = moved - handshake;
      checks++;
      if (value != count_before && value != count_before + 1) begin
        fail($sformatf("%s: STAT_OK read %0d with %0d before the move", rule, value, count_before));
      end
      seen = value == count_before + 1;
      seen_at[distance] = seen;
      $display("order statistics read: CQ_TAIL moved %0d cycles after the read's handshake, %s", distance,
               string'(seen ? "seen" : "not seen"));
      if (distance <= -4) expect_eq($sformatf("%s: move %0d cycles before the handshake seen", rule, -distance), seen, 1);
      if (distance >= 1) expect_eq($sformatf("%s: move %0d cycles after the handshake seen", rule, distance), seen, 0);
      run_until_recorded(id);
    end

    // Seen moves lie before unseen ones, and both ends of the rule were met
    foreach (seen_at[d]) begin
      foreach (seen_at[e]) begin
        checks++;
        if (e < d && seen_at[d] && !seen_at[e])
          fail($sformatf("%s: a move %0d cycles after the handshake seen and one at %0d not", rule, d, e));
      end
    end
    checks++;
    if (!seen_at.exists(-4) || !seen_at.exists(1))
      fail($sformatf("%s: no move four cycles before the handshake or in the cycle after it", rule));
    cpl_exact = 1'b0;
    cpl_done_at = -1;
    order_log = 1'b0;
  endtask

  // Test: stale answers with buffers while the sequencer holds rr_rel_ready low. Releases queue,
  // rr_rsp_ready stays high until 14 addresses wait and then low, so the queue of 16 never
  // overflows, and every buffer is released once after rr_rel_ready returns
  task automatic test_order_release_full();
    localparam int ANSWERS = 24;
    string rule;
    int taken_blocked;
    int released_blocked;
    int taken_before;
    int released_before;
    int early_low;
    int since;
    flash_answer_t answer;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    rule = "buffer release meets rr_rel_ready low";
    $display("test order release full: %s", rule);
    wait_cycles(100);
    expect_eq({rule, ": flash answers pending at the start"}, flash_queue.size(), 0);
    read_reg(RR_STALE, stale_before);
    flash_exact = 1'b1;
    flash_release_block = 1'b1;
    wait_cycles(2);

    // Offer stale answers of another epoch back to back
    taken_before = rsp_taken_count;
    released_before = rel_count;
    rsp_watch_taken = 0;
    rsp_low_early = 0;
    rsp_low_watch = 1'b1;
    for (int i = 0; i < ANSWERS; i++) begin
      answer.id    = {fw_epoch ^ 4'h3, 5'(i), 3'(i % 7), 4'h0};
      answer.error = 1'b0;
      answer.addr  = STALE_BASE + 64'h20_0000 + 64'h40 * longint'(i);
      answer.due   = cycle;
      flash_queue.push_back(answer);
    end
    wait_cycles(200);
    taken_blocked = rsp_taken_count - taken_before;
    released_blocked = rel_count - released_before;
    early_low = rsp_low_early;
    rsp_low_watch = 1'b0;
    $display("order release full: %0d answers taken and %0d released while rr_rel_ready was low, rr_rsp_ready low %0d times before 14",
             taken_blocked, released_blocked, early_low);
    checks++;
    if (taken_blocked < 14 || taken_blocked > 16)
      fail($sformatf("%s: %0d answers taken while rr_rel_ready was low, expected 14 to 16", rule, taken_blocked));
    expect_eq({rule, ": rr_rsp_ready low before 14 addresses waited"}, early_low, 0);
    expect_eq({rule, ": releases while rr_rel_ready was low"}, released_blocked, 0);
    expect_eq({rule, ": rr_rsp_ready with the queue full"}, rr_rsp_ready, 0);
    expect_eq({rule, ": release offered with the queue full"}, rr_rel_valid, 1);

    // Let the releases go, and every answer is taken and its buffer released once
    flash_release_block = 1'b0;
    since = cycle;
    while ((rsp_taken_count - taken_before < ANSWERS || rel_count - released_before < ANSWERS) &&
           cycle - since < 2000) begin
      wait_cycles(1);
    end
    wait_cycles(20);
    expect_eq({rule, ": answers taken"}, rsp_taken_count - taken_before, ANSWERS);
    expect_eq({rule, ": buffers released"}, rel_count - released_before, ANSWERS);
    expect_eq({rule, ": buffers still held"}, flash_held.size(), 0);
    expect_eq({rule, ": rr_rsp_ready after the releases"}, rr_rsp_ready, 1);
    read_reg(RR_STALE, stale_after);
    expect_eq({rule, ": stale answers counted"}, stale_after - stale_before, ANSWERS);
    flash_exact = 1'b0;
  endtask

  // Test: a doorbell written as the fetcher decides the next burst of its ring. The first burst of
  // eight is held at its last beat and let go so that the second burst is offered from the
  // handshake cycle to six cycles after the effect cycle. The fetcher's decision is not seen at
  // its ports, so a burst offered by the effect cycle must carry only the descriptors of the old
  // tail, and in every trial each descriptor is fetched and recorded once
  task automatic test_order_doorbell_fetch();
    localparam int TRIALS = 9;
    localparam int FIRST = 10;
    localparam int LATER = 3;
    string rule;
    int first;
    int start;
    int handshake;
    int response;
    int latency;
    int offer;
    int fetched;
    int hits_effect;
    int hits_new;
    logic [1:0] resp;
    rule = "doorbell meets a fetch decision";
    $display("test order doorbell fetch: %s", rule);
    hits_effect = 0;
    hits_new = 0;
    // Give ring 0 a weight of exactly one trial's descriptors, so that every trial starts a visit
    write_ok(sq_reg(0, 'h14), 32'(FIRST + LATER));
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;

    latency = 0;
    for (int trial = 0; trial < TRIALS; trial++) begin
      // Hold the first burst of eight at its last beat, then place three more without a doorbell
      write_ok(sq_reg(0, 'h08), 32'd6);
      fw_sq_tail[0] = 0;
      first = next_id;
      for (int i = 0; i < FIRST; i++) place(0, OP_DECODE_HARD, 0, 1, 16'(16'hA6A0 + i), STATUS_OK);
      hold_fetch(0, rule);
      for (int i = 0; i < LATER; i++) place(0, OP_DECODE_HARD, 0, 1, 16'(16'hA6B0 + i), STATUS_OK);
      clear_order_log();
      fetch_burst_count.delete();
      fetch_burst_ring.delete();

      // Measure the cycles from the last beat to the next offer in the first trial, then aim the
      // offer at the handshake cycle and the seven cycles after it
      start = cycle + 40;
      fetch_last_at = (trial == 0) ? start - 30 : start + trial - 1 - latency;
      timed_write(sq_reg(0, 'h10), 32'(fw_sq_tail[0]), start, handshake, response, resp);
      expect_eq({rule, ": write response"}, resp, OKAY);
      wait_cycles(200);
      if (trial == 0 && log_fetch_offer.size() != 0 && log_fetch_last.size() != 0)
        latency = log_fetch_offer[0] - log_fetch_last[0];
      checks++;
      if (log_fetch_offer.size() == 0 || fetch_burst_count.size() == 0) begin
        fail($sformatf("%s: trial %0d fetched no second burst", rule, trial));
        break;
      end
      offer = log_fetch_offer[0];
      fetched = 0;
      foreach (fetch_burst_count[i]) fetched += fetch_burst_count[i];
      if (offer == handshake + 1) hits_effect++;
      if (fetch_burst_count[0] == FIRST - 8 + LATER) hits_new++;
      $display("order doorbell fetch: second burst offered %0d cycles after the handshake with %0d descriptors, %0d bursts after the first",
               offer - handshake, fetch_burst_count[0], fetch_burst_count.size());

      // A burst offered by the effect cycle uses the old tail, and nothing is skipped or fetched twice
      if (offer <= handshake + 1)
        expect_eq($sformatf("%s: descriptors of the burst offered %0d cycles after the handshake", rule,
                            offer - handshake), fetch_burst_count[0], FIRST - 8);
      expect_eq({rule, ": descriptors fetched after the first burst"}, fetched, FIRST - 8 + LATER);
      expect_eq({rule, ": descriptors accepted"}, log_accept.size(), FIRST + LATER);
      read_expect(sq_reg(0, 'h0C), 32'(FIRST + LATER));
      drain_all("order doorbell fetch");
      for (int id = first; id < next_id; id++) expect_eq({rule, ": job recorded once"}, db[id].recorded, 1);
    end
    checks++;
    if (hits_effect == 0 || hits_new == 0)
      fail($sformatf("%s: second burst offered in the effect cycle %0d times, with the new tail %0d times", rule,
                     hits_effect, hits_new));
    write_ok(sq_reg(0, 'h14), 32'd1);
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    fetch_last_at = -1;
  endtask

  // Test: a RECOVER job that finds all 32 waiting entries held. The holders were accepted while
  // RR_TIMEOUT was 0 and their answers are held. The job must wait without requesting or timing
  // out, far past RR_TIMEOUT + 8, and take the first entry freed
  task automatic test_order_entries_held();
    string rule;
    int counts[RUNGS];
    int first;
    int waiter;
    int since;
    int freed;
    logic [31:0] status;
    rule = "RECOVER job meets 32 held entries";
    $display("test order entries held: %s", rule);
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_slow_cycles = 1000000;
    clear_flash_log();

    // Hold every entry with an unanswered read
    first = next_id;
    for (int i = 0; i < RR_ENTRIES; i++) begin
      place(2, OP_RECOVER, 0, 0, 16'(16'hA6C0 + i), STATUS_OK);
      db[next_id-1].slow_read = 0;
    end
    doorbell(2);
    since = cycle;
    while (!flash_req_id.exists(next_id - 1) && cycle - since < 4000) wait_cycles(4);
    expect_eq({rule, ": every holder requested"}, flash_req_id.exists(next_id - 1), 1);

    // The waiting job neither requests nor times out
    write_ok(RR_TIMEOUT, 32'd200);
    waiter = next_id;
    place(0, OP_RECOVER, 0, 0, 16'hA6E0, STATUS_OK);
    doorbell(0);
    wait_cycles(1000);
    read_reg(STATUS, status);
    expect_eq({rule, ": jobs in the table"}, status[22:16], RR_ENTRIES + 1);
    expect_eq({rule, ": waiting job requested"}, flash_req_id.exists(waiter), 0);
    drain_some();
    expect_eq({rule, ": waiting job recorded"}, db[waiter].recorded, 0);

    // Answer one holder, and the waiting job takes the entry it frees
    freed = cycle;
    answer_now(flash_req_id[first]);
    since = cycle;
    while (!db[waiter].recorded && cycle - since < 4000) drain_some();
    expect_eq({rule, ": first holder recorded"}, db[first].recorded, 1);
    expect_eq({rule, ": waiting job recorded"}, db[waiter].recorded, 1);
    checks++;
    if (!flash_req_id.exists(waiter) || flash_req_cycle[waiter] <= freed)
      fail({rule, ": waiting job requested before an entry was freed"});
    else if (flash_req_id[waiter][11:7] != flash_req_id[first][11:7])
      fail({rule, ": waiting job took an entry that was not freed"});
    else $display("order entries held: waiting job requested %0d cycles after the answer that freed its entry",
                  flash_req_cycle[waiter] - freed);

    // Answer the other holders
    foreach (flash_queue[i]) flash_queue[i].due = cycle;
    drain_all("order entries held");
    wait_cycles(200);
    expect_eq("buffers not released after the entries held test", flash_held.size(), 0);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_slow_cycles = 0;
  endtask

  // Test: a register read and a write offered together or overlapping. A read of the written
  // register returns the old or the new value, the old one when it ends before the write is taken
  // and the new one when it starts after the write's response. A read of another register, or of
  // one whose write is refused, returns that register's own value
  task automatic test_order_read_write();
    string rule;
    axil_pair_t result;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] other_value;
    logic [31:0] want;
    int b_before;
    int r_before;
    int start;
    int offset;
    int same_cycle;
    int overlapping;
    int saw_old;
    int saw_new;
    rule = "register read meets a write";
    $display("test order read write: %s", rule);
    same_cycle = 0;
    overlapping = 0;
    saw_old = 0;
    saw_new = 0;

    // One register, the read moved from four cycles before the write to six after it
    for (int trial = 0; trial < 22; trial++) begin
      offset    = trial % 11 - 4;
      old_value = $urandom;
      new_value = old_value ^ (32'h0100_0001 | $urandom);
      write_ok(COAL_TIME, old_value);
      b_before = axil_b_count;
      r_before = axil_r_count;
      start = cycle + 3;
      axil_pair(COAL_TIME, new_value, 4'hF, start, (trial >= 11) ? 6 : 0, COAL_TIME, start + offset,
                (trial >= 11) ? 0 : 6, result);
      expect_eq({rule, ": write response"}, result.bresp, OKAY);
      expect_eq({rule, ": read response"}, result.rresp, OKAY);
      expect_eq({rule, ": write responses"}, axil_b_count - b_before, 1);
      expect_eq({rule, ": read responses"}, axil_r_count - r_before, 1);
      checks++;
      if (result.read_handshake == result.write_handshake) same_cycle++;
      if (result.read_handshake <= result.write_response && result.read_response >= result.write_handshake)
        overlapping++;
      if (result.read_response < result.write_handshake) begin
        if (result.rdata != old_value)
          fail($sformatf("%s: read ended %0d cycles before the write was taken and returned 0x%08h, expected the old 0x%08h",
                         rule, result.write_handshake - result.read_response, result.rdata, old_value));
      end else if (result.read_handshake > result.write_response) begin
        if (result.rdata != new_value)
          fail($sformatf("%s: read taken %0d cycles after the write's response returned 0x%08h, expected the new 0x%08h",
                         rule, result.read_handshake - result.write_response, result.rdata, new_value));
      end else if (result.rdata != old_value && result.rdata != new_value) begin
        fail($sformatf("%s: read taken %0d cycles after the write returned 0x%08h, neither the old 0x%08h nor the new 0x%08h",
                       rule, result.read_handshake - result.write_handshake, result.rdata, old_value, new_value));
      end
      if (result.rdata == old_value) saw_old++;
      if (result.rdata == new_value) saw_new++;
      $display("order read write: read taken %0d cycles after the write, answered %0d after it, write answered %0d after it, %s value",
               result.read_handshake - result.write_handshake, result.read_response - result.write_handshake,
               result.write_response - result.write_handshake, (result.rdata == new_value) ? "new" : "old");
      read_expect(COAL_TIME, new_value);
    end

    // Another register read in the cycle of a write, both ways round
    for (int trial = 0; trial < 6; trial++) begin
      offset      = trial % 3 - 1;
      other_value = 32'($urandom_range(2, 16'hFFFF));
      old_value   = $urandom;
      new_value   = ~old_value;
      write_ok(COAL_COUNT, other_value);
      write_ok(COAL_TIME, old_value);
      start = cycle + 3;
      if (trial < 3) begin
        axil_pair(COAL_TIME, new_value, 4'hF, start, 0, COAL_COUNT, start + offset, 0, result);
        want = other_value;
      end else begin
        axil_pair(COAL_COUNT, 32'(other_value + 1), 4'hF, start, 0, COAL_TIME, start + offset, 0, result);
        want = old_value;
      end
      if (result.read_handshake == result.write_handshake) same_cycle++;
      expect_eq($sformatf("%s: other register read %0d cycles after the write", rule,
                          result.read_handshake - result.write_handshake), result.rdata, want);
      expect_eq({rule, ": other register write response"}, result.bresp, OKAY);
    end

    // Refused writes change nothing, so a read that meets one returns the old value
    for (int trial = 0; trial < 6; trial++) begin
      offset    = trial % 3 - 1;
      old_value = 32'($urandom_range(1, 32'h7FFF_FFFF));
      write_ok(RR_TIMEOUT, old_value);
      write_ok(COAL_TIME, old_value);
      start = cycle + 3;
      if (trial < 3) axil_pair(RR_TIMEOUT, 32'h8000_0000 | $urandom, 4'hF, start, 0, RR_TIMEOUT, start + offset, 0,
                               result);
      else axil_pair(COAL_TIME, ~old_value, 4'h7, start, 0, COAL_TIME, start + offset, 0, result);
      if (result.read_handshake == result.write_handshake) same_cycle++;
      expect_eq($sformatf("%s: refused write's response, read %0d cycles after it", rule,
                          result.read_handshake - result.write_handshake), result.bresp, SLVERR);
      expect_eq($sformatf("%s: read %0d cycles after a refused write", rule,
                          result.read_handshake - result.write_handshake), result.rdata, old_value);
      read_expect((trial < 3) ? RR_TIMEOUT : COAL_TIME, old_value);
    end
    write_ok(RR_TIMEOUT, 32'd0);
    write_ok(COAL_TIME, 32'd0);
    write_ok(COAL_COUNT, 32'd1);
    $display("order read write: %0d reads in progress with the write of their register, %0d taken in the cycle of a write, %0d old and %0d new values",
             overlapping, same_cycle, saw_old, saw_new);
    checks++;
    if (overlapping == 0) fail($sformatf("%s: no read was in progress with the write of its register", rule));
  endtask

  // Sign-extended LLR table word with random entries
  function automatic logic [31:0] random_llr_word();
    logic [31:0] word;
    for (int i = 0; i < 4; i++) begin
      logic [5:0] entry;
      entry = 6'($urandom);
      word[8*i+:8] = {{2{entry[5]}}, entry};
    end
    return word;
  endfunction

  // Offer one queue of writes and compare the responses
  task automatic write_queue_expect(string what, logic [15:0] addrs[$], logic [31:0] values[$],
                                    logic [3:0] strobes[$], logic [1:0] want[$], inout int overlapped);
    logic [1:0] resps[$];
    int taken_early;
    axil_write_queue(addrs, values, strobes, 16, resps, taken_early);
    if (taken_early > 1) overlapped++;
    $display("order write pair: %s, %0d of %0d writes taken before the first response", what, taken_early,
             addrs.size());
    foreach (want[i]) begin
      if (i < resps.size()) expect_eq($sformatf("two register writes: %s, response %0d", what, i), resps[i], want[i]);
    end
  endtask

  // Test: writes offered back to back with their responses held. They take effect in the order of
  // their responses, so the later write of one register wins, a commit sees the staging write
  // offered before it and not the one after it, and the responses keep the writes' order
  task automatic test_order_write_pair();
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    logic [3:0] strobes[$];
    logic [1:0] want[$];
    logic [31:0] first_value;
    logic [31:0] second_value;
    logic [31:0] words[4];
    logic [31:0] valid_geometry;
    logic [31:0] invalid_geometry;
    int overlapped;
    $display("test order write pair: two register writes, the second offered before the first's response");
    overlapped = 0;
    read_expect(LLR_BUSY, 0);
    read_expect(SLOT_BUSY, 0);

    // Two writes of one register, then one of them refused
    for (int trial = 0; trial < 3; trial++) begin
      first_value  = $urandom;
      second_value = ~first_value;
      addrs   = '{COAL_TIME, COAL_TIME};
      values  = '{first_value, second_value};
      strobes = '{(trial == 1) ? 4'h3 : 4'hF, (trial == 2) ? 4'hC : 4'hF};
      want    = '{(trial == 1) ? SLVERR : OKAY, (trial == 2) ? SLVERR : OKAY};
      write_ok(COAL_TIME, 32'h0000_0005);
      write_queue_expect($sformatf("COAL_TIME twice, trial %0d", trial), addrs, values, strobes, want, overlapped);
      read_expect(COAL_TIME, (trial == 2) ? first_value : second_value);
    end
    write_ok(COAL_TIME, 32'd0);

    // Four LLR table words, the first written again last
    for (int w = 0; w < 4; w++) words[w] = random_llr_word();
    addrs   = '{llr_reg(31, 0), llr_reg(31, 1), llr_reg(30, 0), llr_reg(31, 0)};
    values  = '{words[0], words[1], words[2], words[3]};
    strobes = '{4'hF, 4'hF, 4'hF, 4'hF};
    want    = '{OKAY, OKAY, OKAY, OKAY};
    write_queue_expect("four LLR table words", addrs, values, strobes, want, overlapped);
    read_expect(llr_reg(31, 0), words[3]);
    read_expect(llr_reg(31, 1), words[1]);
    read_expect(llr_reg(30, 0), words[2]);

    // A commit checks the staging written before it and not after it
    valid_geometry   = 32'(64) | (32'(24) << 8);
    invalid_geometry = 32'(64) | (32'(11) << 8);
    load_slot(14, 24, 64, 5);
    write_ok(SLOT_COMMIT, 32'h0000_010E);
    fw_slot_valid[14] = 1'b0;
    addrs   = '{STG_GEOMETRY, SLOT_COMMIT};
    values  = '{invalid_geometry, 32'd14};
    strobes = '{4'hF, 4'hF};
    want    = '{OKAY, SLVERR};
    write_queue_expect("invalid staging, then a commit", addrs, values, strobes, want, overlapped);
    read_expect(SLOT_VALID, 32'(fw_slot_valid));
    values  = '{valid_geometry, 32'd14};
    want    = '{OKAY, OKAY};
    write_queue_expect("valid staging, then a commit", addrs, values, strobes, want, overlapped);
    fw_slot_valid[14] = 1'b1;
    read_expect(SLOT_VALID, 32'(fw_slot_valid));
    addrs   = '{SLOT_COMMIT, STG_GEOMETRY, SLOT_COMMIT};
    values  = '{32'h0000_010E, invalid_geometry, 32'd15};
    strobes = '{4'hF, 4'hF, 4'hF};
    want    = '{OKAY, OKAY, SLVERR};
    write_queue_expect("a clear, invalid staging and a commit", addrs, values, strobes, want, overlapped);
    fw_slot_valid[14] = 1'b0;
    read_expect(SLOT_VALID, 32'(fw_slot_valid));
    addrs   = '{SLOT_COMMIT, STG_GEOMETRY};
    values  = '{32'd15, valid_geometry};
    strobes = '{4'hF, 4'hF};
    want    = '{SLVERR, OKAY};
    write_queue_expect("a commit, then valid staging", addrs, values, strobes, want, overlapped);
    read_expect(SLOT_VALID, 32'(fw_slot_valid));
    read_expect(STG_GEOMETRY, valid_geometry);
    $display("order write pair: %0d of 8 queues had more than one write taken before the first response", overlapped);
  endtask

  // Descriptors waiting on a full job table
  bit table_watch = 1'b0;
  int table_over = 0;
  int table_fetch_offers = 0;

  always @(negedge clk) begin
    if (rst_n && table_watch) begin
      if (int'(jobs) > JOBS) table_over++;
      if (fetch_req_valid) table_fetch_offers++;
    end
  end

  // Test: 64 jobs held in the job table while twelve more descriptors wait on ring 2. No fetch
  // starts while the table is full, aborts of queued jobs free one, three and eight entries, and
  // the descriptors fetched after each never exceed the entries freed so far
  task automatic test_order_full_table();
    string rule;
    logic [31:0] value;
    logic [15:0] group_tag[3];
    int group_size[3];
    int first;
    int budget;
    int since;
    int head0;
    int head2;
    rule = "descriptors meet a full job table";
    $display("test order full table: %s", rule);
    group_tag  = '{16'hF001, 16'hF003, 16'hF008};
    group_size = '{1, 3, 8};
    units_enabled = 1'b0;
    write_ok(sq_reg(2, 'h14), 32'd8);
    head0 = fw_sq_tail[0];
    head2 = fw_sq_tail[2];

    // Fill 40 entries from ring 0, with the three abort groups first
    first = next_id;
    for (int i = 0; i < 40; i++) begin
      logic [15:0] tag;
      tag = (i == 0) ? group_tag[0] : (i < 4) ? group_tag[1] : (i < 12) ? group_tag[2] : 16'(16'hF010 + i);
      place(0, OP_DECODE_HARD, 0, 1, tag, STATUS_OK);
    end
    doorbell(0);
    value = 0;
    since = cycle;
    while (value[22:16] != 40 && cycle - since < TIMEOUT) read_reg(STATUS, value);
    expect_eq({rule, ": jobs from ring 0"}, value[22:16], 40);

    // Fill the table from ring 2, then ring its doorbell for twelve more
    for (int i = 0; i < 24; i++) place(2, OP_DECODE_HARD, 0, 1, 16'(16'hF100 + i), STATUS_OK);
    doorbell(2);
    since = cycle;
    while (value[22:16] != JOBS && cycle - since < 4000) read_reg(STATUS, value);
    expect_eq({rule, ": jobs with ring 2's descriptors"}, value[22:16], JOBS);
    wait_cycles(50);
    for (int i = 24; i < 36; i++) place(2, OP_DECODE_HARD, 0, 1, 16'(16'hF100 + i), STATUS_OK);
    doorbell(2);
    table_over = 0;
    table_fetch_offers = 0;
    table_watch = 1'b1;
    fetch_burst_count.delete();
    fetch_burst_ring.delete();
    wait_cycles(500);
    read_reg(STATUS, value);
    expect_eq({rule, ": STATUS.JOBS with the table full"}, value[22:16], JOBS);
    expect_eq({rule, ": STATUS.BUSY with the table full"}, value[1], 1);
    expect_eq({rule, ": fetch requests offered while the table is full"}, table_fetch_offers, 0);
    read_expect(sq_reg(0, 'h0C), 32'((head0 + 40) % fw_sq_size[0]));
    read_expect(sq_reg(2, 'h0C), 32'((head2 + 24) % fw_sq_size[2]));

    // Free entries by aborting queued jobs, and count what is fetched after each abort
    budget = 0;
    for (int step = 0; step < 3; step++) begin
      int total;
      for (int id = first; id < next_id; id++) if (db[id].tag == group_tag[step]) db[id].abort_requested = 1'b1;
      fetch_burst_count.delete();
      fetch_burst_ring.delete();
      table_fetch_offers = 0;
      write_ok(ABORT, 32'(group_tag[step]));
      budget += group_size[step];
      since = cycle;
      do begin
        wait_cycles(50);
        read_reg(STATUS, value);
      end while (value[22:16] != JOBS && cycle - since < 3000);
      wait_cycles(300);
      total = 0;
      foreach (fetch_burst_count[i]) begin
        total += fetch_burst_count[i];
        checks++;
        if (fetch_burst_ring[i] != 2) fail($sformatf("%s: burst from ring %0d", rule, fetch_burst_ring[i]));
        if (total > budget)
          fail($sformatf("%s: %0d descriptors fetched with %0d entries freed (burst of %0d)", rule, total, budget,
                         fetch_burst_count[i]));
      end
      budget -= total;
      $display("order full table: %0d entries freed, %0d descriptors fetched in %0d bursts, JOBS reads %0d", group_size[step],
               total, fetch_burst_count.size(), value[22:16]);
    end
    read_expect(sq_reg(2, 'h0C), 32'((head2 + 36) % fw_sq_size[2]));
    table_watch = 1'b0;
    expect_eq({rule, ": STATUS.JOBS above 64"}, table_over, 0);
    units_enabled = 1'b1;
    drain_all("order full table");
    for (int id = first; id < next_id; id++) begin
      expect_eq({rule, ": job recorded"}, db[id].recorded, 1);
      expect_eq({rule, ": aborted job dispatched"}, db[id].dispatched, !db[id].abort_requested);
    end
    write_ok(sq_reg(2, 'h14), 32'd1);
  endtask

  // Test: a doorbell written while the ring is stopped is answered OKAY, nothing is fetched from
  // the ring until SQ_ERROR restarts it, and then every descriptor from HEAD runs once
  task automatic test_order_doorbell_stopped();
    string rule;
    logic [31:0] value;
    logic [31:0] head;
    longint unsigned addr;
    int first;
    rule = "doorbell on a stopped ring";
    $display("test order doorbell stopped: %s", rule);
    write_ok(ERR_STATUS, 32'h3);
    first = next_id;
    addr = SQ_BASE + SQ_STRIDE * 2 + 64'hE00 + 64 * longint'(fw_sq_tail[2]);
    fetch_error_lo = addr;
    fetch_error_hi = addr + 64;
    submit(2, OP_DECODE_HARD, 0, 1, 16'hF201, STATUS_OK);
    value = 0;
    while (!value[0]) read_reg(sq_reg(2, 'h18), value);
    fetch_error_hi = 0;
    read_reg(sq_reg(2, 'h0C), head);

    // Ring the doorbell on the stopped ring
    for (int i = 0; i < 5; i++) place(2, OP_DECODE_HARD, 0, 1, 16'(16'hF202 + i), STATUS_OK);
    fetch_burst_ring.delete();
    fetch_burst_count.delete();
    doorbell(2);
    read_expect(sq_reg(2, 'h10), 32'(fw_sq_tail[2]));
    wait_cycles(400);
    checks++;
    foreach (fetch_burst_ring[i]) if (fetch_burst_ring[i] == 2) fail($sformatf("%s: ring 2 fetched while stopped", rule));
    read_expect(sq_reg(2, 'h0C), head);
    read_expect(sq_reg(2, 'h18), 32'h1);
    read_reg(STATUS, value);
    expect_eq({rule, ": STATUS.SQ_STOPPED"}, value[7:4], 4'b0100);

    // The restart fetches from HEAD, the doorbell's descriptors included
    write_ok(ERR_STATUS, 32'h1);
    write_ok(sq_reg(2, 'h18), 32'h1);
    drain_all("order doorbell stopped");
    for (int id = first; id < next_id; id++) expect_eq({rule, ": job recorded"}, db[id].recorded, 1);
    read_expect(sq_reg(2, 'h0C), 32'(fw_sq_tail[2]));
    read_expect(sq_reg(2, 'h18), 32'h0);
  endtask

  // Test: SLOT_COMMIT CLEAR, or an LLR table write, as a descriptor naming the slot or table is
  // accepted two cycles before the handshake to two after it. A descriptor accepted up to the
  // handshake makes the write refused and runs, none is accepted in the effect cycle, and one
  // accepted later is checked against the cleared slot or leaves the table write taken
  task automatic test_order_slot_accept(bit table_write);
    string rule;
    int id;
    int latency;
    int lead;
    int handshake;
    int response;
    int accepted;
    int hits_before;
    int hits_same;
    int hits_effect;
    int table_index;
    bit in_table;
    logic [31:0] old_word;
    logic [31:0] new_word;
    logic [1:0] resp;
    string name;
    string verdict;
    if (table_write) begin
      name = "order table accept";
      rule = "LLR table write meets a descriptor naming the table";
    end else begin
      name = "order slot accept";
      rule = "SLOT_COMMIT meets a descriptor naming the slot";
    end
    $display("test %s: %s", name, rule);
    hits_before = 0;
    hits_same   = 0;
    hits_effect = 0;
    load_slot(13, 16, 96, 4);
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;
    units_enabled = 1'b0;

    // Measure the path from the last beat to the job table
    id = next_id;
    place(0, OP_DECODE_HARD, 13, 1, 16'hF300, STATUS_OK);
    measure_accept(rule, latency);
    run_until_recorded(id);
    units_enabled = 1'b0;

    for (int trial = 0; trial < 10; trial++) begin
      lead = trial % 5 - 2;
      id = next_id;
      if (table_write) begin
        place(0, OP_DECODE_SOFT, 13, 2, 16'(16'hF301 + trial), STATUS_OK);
        table_index = db[id].llr_table;
        old_word = random_llr_word();
        write_ok(llr_reg(table_index, 1), old_word);
        new_word = ~old_word;
        write_at_accept(rule, llr_reg(table_index, 1), new_word, latency, lead, handshake, response, resp, accepted);
      end else begin
        place(0, OP_DECODE_HARD, 13, 1, 16'(16'hF301 + trial), STATUS_OK);
        write_at_accept(rule, SLOT_COMMIT, 32'h0000_010D, latency, lead, handshake, response, resp, accepted);
      end
      if (accepted < 0) break;
      in_table = accepted <= handshake;
      if (accepted == handshake - 1) hits_before++;
      if (accepted == handshake) hits_same++;
      if (logged(log_offer, handshake + 1)) hits_effect++;
      if (in_table) verdict = "write must be refused";
      else verdict = "write must be taken";
      $display("%s: descriptor accepted %0d cycles after the handshake, %s", name, accepted - handshake, verdict);
      checks++;
      if (accepted == handshake + 1) fail($sformatf("%s: descriptor accepted in the effect cycle", rule));
      expect_eq($sformatf("%s: response with the descriptor accepted %0d cycles after the handshake", rule,
                          accepted - handshake), resp, in_table ? SLVERR : OKAY);
      if (table_write) begin
        read_expect(llr_reg(table_index, 1), in_table ? old_word : new_word);
      end else begin
        if (!in_table) begin
          fw_slot_valid[13] = 1'b0;
          db[id].invalid = 1'b1;
        end
        read_expect(SLOT_VALID, 32'(fw_slot_valid));
      end
      run_until_recorded(id);
      units_enabled = 1'b0;
      expect_eq($sformatf("%s: record of the descriptor accepted %0d cycles after the handshake", rule,
                          accepted - handshake), db[id].recorded, 1);
      expect_eq($sformatf("%s: dispatch of the descriptor accepted %0d cycles after the handshake", rule,
                          accepted - handshake), db[id].dispatched, table_write || in_table);
      if (!fw_slot_valid[13]) load_slot(13, 16, 96, 4);
    end
    checks++;
    if (hits_before == 0 || hits_same == 0 || hits_effect == 0)
      fail($sformatf("%s: accepted the cycle before %0d times, in the cycle %0d times, offered in the effect cycle %0d times",
                     rule, hits_before, hits_same, hits_effect));
    units_enabled = 1'b1;
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    drain_all(name);
  endtask

  // Re-read offers and releases, and the jobs behind the results, for the ordering tests below
  int log_rr_offer[$];
  int log_rr_order_desc[$];
  int log_rr_order_read[$];
  longint unsigned log_rel_addr[$];
  int log_rel_cycle[$];
  int log_head_move[$];
  int job_desc[JOBS];
  int result_cycle[DESCS];
  bit rr_req_waiting = 1'b0;
  logic [RING_INDEX_BITS-1:0] head_seen = '0;

  always @(negedge clk) begin
    if (rst_n && order_log) begin
      if (rr_req_valid && !rr_req_waiting) log_rr_offer.push_back(cycle);
      if (rr_req_valid && rr_req_ready) begin
        log_rr_order_desc.push_back(int'(rr_req_block));
        log_rr_order_read.push_back(int'(rr_req_id[6:4]));
      end
      if (rr_rel_valid && rr_rel_ready) begin
        log_rel_addr.push_back(rr_rel_addr);
        log_rel_cycle.push_back(cycle);
      end
      if (sq_head[0] != head_seen) log_head_move.push_back(cycle);
    end
    if (rst_n) begin
      for (int u = 0; u < UNITS; u++) begin
        if (unit_job_valid[u] && unit_job_ready[u]) job_desc[unit_job_index[u]] = dst_id(unit_job_dst[u]);
        if (unit_result_valid[u] && unit_result_ready[u]) result_cycle[job_desc[unit_result[u].job]] = cycle;
      end
    end
    rr_req_waiting = rr_req_valid && !rr_req_ready;
    head_seen = sq_head[0];
  end

  // Forget the logged offers, releases and head moves
  task automatic clear_reread_log();
    log_rr_offer.delete();
    log_rr_order_desc.delete();
    log_rr_order_read.delete();
    log_rel_addr.delete();
    log_rel_cycle.delete();
    log_head_move.delete();
  endtask

  // Whether the record of a job shows among the new entries of the completion ring
  function automatic bit record_in_ring(int id);
    for (int i = 0; i < fw_cq_size; i++) begin
      int entry;
      logic [31:0] w0;
      bit phase;
      entry = (fw_cq_head + i) % fw_cq_size;
      phase = (entry < fw_cq_head) ? !fw_cq_phase : fw_cq_phase;
      w0 = mem_read32(CQ_BASE + CPL_BYTES * longint'(entry));
      if (w0[31] != phase) return 0;
      if (w0[15:0] == db[id].tag) return 1;
    end
    return 0;
  endfunction

  // Test: HALT set as a RECOVER job's first request comes up. The descriptor is accepted at a
  // measured cycle, so the request would be offered from the CTRL write's handshake cycle to
  // four cycles after it. A request can rise up to the cycle after the effect cycle, and none
  // rises later while HALT is set
  task automatic test_order_halt_request();
    string rule;
    int counts[RUNGS];
    int id;
    int latency;
    int release_at;
    int offer_at;
    int handshake;
    int response;
    int hits_bound;
    int hits_held;
    logic [1:0] resp;
    rule = "HALT set meets a new re-read request";
    $display("test order halt request: %s", rule);
    counts = '{1, 0, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;
    hits_bound = 0;
    hits_held = 0;

    // Measure the cycles from the held last beat to the request offer
    id = next_id;
    place(0, OP_RECOVER, 0, 0, 16'hF400, STATUS_OK);
    hold_fetch(0, rule);
    clear_order_log();
    clear_reread_log();
    fetch_last_at = cycle + 2;
    wait_cycles(150);
    latency = 0;
    checks++;
    if (log_rr_offer.size() == 0 || log_fetch_last.size() == 0) fail({rule, ": no request offer to measure"});
    else latency = log_rr_offer[0] - log_fetch_last[0];
    $display("order halt request: request offered %0d cycles after the descriptor's last beat", latency);
    run_until_recorded(id);

    // Aim the offer at one cycle before the handshake up to three after the effect cycle
    for (int lead = -1; lead <= 4; lead++) begin
      int late;
      id = next_id;
      place(0, OP_RECOVER, 0, 0, 16'(16'hF401 + lead + 1), STATUS_OK);
      hold_fetch(0, rule);
      clear_order_log();
      clear_reread_log();
      release_at    = cycle + 8;
      fetch_last_at = release_at;
      offer_at      = release_at + latency;
      timed_write(CTRL, 32'h3, offer_at - lead, handshake, response, resp);
      expect_eq({rule, ": HALT write response"}, resp, OKAY);
      wait_cycles(200);
      late = 0;
      foreach (log_rr_offer[i]) if (log_rr_offer[i] > handshake + 2) late++;
      $display("order halt request: offer aimed at %0d cycles after the handshake, %s", offer_at - handshake,
               (log_rr_offer.size() == 0) ? "none offered while HALT is set" :
               $sformatf("offered %0d cycles after it", log_rr_offer[0] - handshake));
      checks++;
      if (late != 0)
        fail($sformatf("%s: request offered %0d cycles after the handshake, later than the cycle after the effect cycle",
                       rule, log_rr_offer[0] - handshake));
      if (log_rr_offer.size() != 0) begin
        expect_eq({rule, ": offered request accepted while HALT is set"}, log_rr_order_desc.size(), 1);
        if (log_rr_offer[0] == handshake + 2) hits_bound++;
      end else if (offer_at >= handshake + 3) begin
        hits_held++;
      end

      // The request follows once HALT is cleared, and the job ends once
      write_ok(CTRL, 32'h1);
      run_until_recorded(id);
      expect_eq({rule, ": job recorded"}, db[id].recorded, 1);
      expect_eq({rule, ": requests of the job"}, log_rr_order_desc.size(), 1);
    end
    $display("order halt request: %0d trials offered in the cycle after the effect cycle, %0d held an offer aimed later",
             hits_bound, hits_held);
    checks++;
    if (hits_held == 0) fail({rule, ": no offer aimed past the cycle after the effect cycle was held back"});
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    fetch_last_at = -1;
    drain_all("order halt request");
    wait_cycles(200);
    expect_eq("buffers not released after the halt request test", flash_held.size(), 0);
  endtask

  // Test: SQ_WEIGHT of ring 0 written while its first fetch of a visit of 12 is held at its last
  // beat. A new weight of 2 leaves the visit its count of 12 and sets the next visits, and a new
  // weight of 0 ends the visit, so no fetch from ring 0 starts after the effect cycle
  task automatic test_order_weight_visit();
    string rule;
    int first;
    int handshake;
    int response;
    int runs_ring[$];
    int runs_count[$];
    int runs_largest[$];
    logic [1:0] resp;
    rule = "SQ_WEIGHT write meets a visit of that ring";
    $display("test order weight visit: %s", rule);
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;
    for (int step = 0; step < 2; step++) begin
      // Empty rings 0 and 2 from entry 0, so every fetch starts at a fixed place
      write_ok(sq_reg(0, 'h08), 32'd6);
      write_ok(sq_reg(2, 'h08), 32'd6);
      fw_sq_tail[0] = 0;
      fw_sq_tail[2] = 0;
      write_ok(sq_reg(0, 'h14), 32'd12);
      write_ok(sq_reg(2, 'h14), 32'd8);
      first = next_id;
      for (int i = 0; i < 20; i++) place(0, OP_DECODE_HARD, 0, 1, 16'(16'hF500 + 32 * step + i), STATUS_OK);
      for (int i = 0; i < 4; i++) place(2, OP_DECODE_HARD, 0, 1, 16'(16'hF520 + 32 * step + i), STATUS_OK);
      fetch_burst_ring.delete();
      fetch_burst_count.delete();
      hold_fetch(0, rule);
      doorbell(2);
      clear_order_log();
      timed_write(sq_reg(0, 'h14), (step == 0) ? 32'd2 : 32'd0, cycle + 4, handshake, response, resp);
      expect_eq({rule, ": write response"}, resp, OKAY);
      fetch_last_at = cycle + 2;
      wait_cycles(400);

      // Group the bursts into runs of one ring
      runs_ring.delete();
      runs_count.delete();
      runs_largest.delete();
      foreach (fetch_burst_ring[i]) begin
        if (runs_ring.size() == 0 || runs_ring[$] != fetch_burst_ring[i]) begin
          runs_ring.push_back(fetch_burst_ring[i]);
          runs_count.push_back(0);
          runs_largest.push_back(0);
        end
        runs_count[$] = runs_count[$] + fetch_burst_count[i];
        if (fetch_burst_count[i] > runs_largest[$]) runs_largest[$] = fetch_burst_count[i];
      end
      foreach (runs_ring[i])
        $display("order weight visit: weight %0d written, run %0d: %0d descriptors from ring %0d, largest burst %0d",
                 (step == 0) ? 2 : 0, i, runs_count[i], runs_ring[i], runs_largest[i]);
      checks++;
      if (runs_ring.size() < 2 || runs_ring[0] != 0 || runs_ring[1] != 2 || runs_count[1] != 4) begin
        fail($sformatf("%s: the fetches after the held one are not ring 0's visit followed by ring 2's four", rule));
      end else if (step == 0) begin
        // The visit keeps its count, and the next visits have the new weight
        expect_eq({rule, ": descriptors of the visit in progress"}, runs_count[0], 12);
        expect_eq({rule, ": runs after the write"}, runs_ring.size(), 3);
        if (runs_ring.size() == 3) begin
          expect_eq({rule, ": ring of the later visits"}, runs_ring[2], 0);
          expect_eq({rule, ": descriptors of the later visits"}, runs_count[2], 8);
          checks++;
          if (runs_largest[2] > 2) fail($sformatf("%s: a fetch of %0d with weight 2", rule, runs_largest[2]));
        end
      end else begin
        // Weight 0 ends the visit, so ring 0 keeps its other twelve descriptors
        expect_eq({rule, ": descriptors of the visit ended by weight 0"}, runs_count[0], 8);
        expect_eq({rule, ": runs after weight 0"}, runs_ring.size(), 2);
        checks++;
        foreach (log_fetch_offer[i]) begin
          if (log_fetch_offer[i] > handshake + 1 && i + 1 < fetch_burst_ring.size() && fetch_burst_ring[i+1] == 0)
            fail($sformatf("%s: ring 0 fetch offered %0d cycles after the handshake of weight 0", rule,
                           log_fetch_offer[i] - handshake));
        end
        read_expect(sq_reg(0, 'h0C), 32'd8);
        write_ok(sq_reg(0, 'h14), 32'd1);
      end
      fetch_last_at = -1;
      fetch_exact = 1'b0;
      drain_all("order weight visit");
      for (int id = first; id < next_id; id++) expect_eq({rule, ": job recorded"}, db[id].recorded, 1);
      fetch_exact = 1'b1;
    end
    write_ok(sq_reg(0, 'h14), 32'd1);
    write_ok(sq_reg(2, 'h14), 32'd1);
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
  endtask

  // Weighted round-robin visits as the interface specification gives them, judged at every fetch
  // request. The start of a visit or of a fetch is not seen at the ports, so a register write
  // between the earliest start and the request allows either value, and a fetch size is checked
  // exactly only where all of its inputs are known
  bit visit_watch = 1'b0;
  int visit_size[RINGS];
  int visit_head[RINGS];
  int visit_tail[RINGS];
  int visit_tail_prev[RINGS];
  int visit_tail_at[RINGS];
  int visit_eligible_at[RINGS];
  int visit_weight[RINGS];
  int visit_weight_prev[RINGS];
  int visit_weight_at[RINGS];
  int visit_ring = -1;
  int visit_rest = 0;
  bit visit_open = 1'b0;
  bit visit_exact = 1'b0;
  bit visit_any_ring = 1'b1;
  int visit_zero_ring = -1;
  int visit_zero_at = -1;
  int visit_free_min = 1 << 30;
  int visit_accepted = 0;
  int visit_sized = 0;
  bit visit_aw_seen = 1'b0;
  bit visit_w_seen = 1'b0;
  logic [15:0] visit_aw_addr = '0;
  logic [31:0] visit_w_data = '0;

  // Fetches seen, with the cycles of the request, the first descriptor's second beat, the last beat
  // and the acceptance of the last descriptor
  int fetch_log_ring[$];
  int fetch_log_request[$];
  int fetch_log_count[$];
  int fetch_log_first[$];
  int fetch_log_last[$];
  int fetch_log_beats[$];
  int fetch_log_taken[$];
  int fetch_log_handed[$];
  int fetch_hand_next = 0;

  // Visits seen, with the count left when each ended
  int visit_log_ring[$];
  int visit_log_count[$];
  int visit_log_rest[$];

  function automatic int ring_fill(int ring, int tail);
    return (visit_size[ring] == 0) ? 0 : (tail - visit_head[ring] + visit_size[ring]) % visit_size[ring];
  endfunction

  function automatic bit ring_eligible(int ring);
    return visit_size[ring] != 0 && visit_weight[ring] != 0 && ring_fill(ring, visit_tail[ring]) != 0;
  endfunction

  // A ring that held descriptors and a weight above 0 through every cycle from cycle from
  function automatic bit ring_surely_eligible(int ring, int from);
    return ring_eligible(ring) && visit_eligible_at[ring] < from &&
           (visit_weight_at[ring] <= from || visit_weight_prev[ring] != 0);
  endfunction

  // No ring can be visited, so the fetcher's place in the order is not given
  function automatic bit rings_idle();
    for (int r = 0; r < RINGS; r++) if (ring_eligible(r)) return 1'b0;
    return 1'b1;
  endfunction

  // Apply a ring register write in its effect cycle
  task automatic visit_register(logic [15:0] addr, logic [31:0] data, int effect);
    int ring;
    if (addr < 16'h0100 || addr >= 16'h0180) return;
    ring = int'(addr - 16'h0100) / 32;
    case (addr[4:0])
      5'h08: begin
        visit_size[ring]      = (data[4:0] == 0) ? 0 : 1 << data[4:0];
        visit_head[ring]      = 0;
        visit_tail[ring]      = 0;
        visit_tail_prev[ring] = 0;
        visit_tail_at[ring]   = effect;
      end
      5'h10: begin
        if (ring_fill(ring, visit_tail[ring]) == 0) visit_eligible_at[ring] = effect;
        visit_tail_prev[ring] = visit_tail[ring];
        visit_tail[ring]      = int'(data[15:0]);
        visit_tail_at[ring]   = effect;
      end
      5'h14: begin
        if (visit_weight[ring] == 0 && data[7:0] != 0 && effect > visit_eligible_at[ring])
          visit_eligible_at[ring] = effect;
        visit_weight_prev[ring] = visit_weight[ring];
        visit_weight[ring]      = int'(data[7:0]);
        visit_weight_at[ring]   = effect;

        // End the visit, and let only a fetch started by the effect cycle follow
        if (data[7:0] == 0 && visit_open && visit_ring == ring) begin
          visit_open      = 1'b0;
          visit_zero_ring = ring;
          visit_zero_at   = effect;
          visit_log_rest[$] = visit_rest;
          visit_any_ring  = rings_idle();
        end
      end
      default: ;
    endcase
  endtask

  // Judge one fetch request against the visit order and the fetch size rule
  task automatic visit_fetch(longint unsigned addr, int bytes, int at);
    int ring;
    int entry;
    int count;
    int fetch;
    int fill;
    int fill_low;
    int earliest_fetch;
    int earliest_visit;
    int to_page;
    int limit;
    int other;
    bit continues;
    bit after_zero;
    ring  = int'((addr - SQ_BASE) / SQ_STRIDE);
    entry = int'((addr - SQ_BASE - SQ_STRIDE * longint'(ring) - 64'hE00) / DESC_BYTES);
    count = bytes / DESC_BYTES;
    fetch = fetch_log_ring.size();
    fetch_log_ring.push_back(ring);
    fetch_log_request.push_back(at);
    fetch_log_count.push_back(count);
    fetch_log_first.push_back(-1);
    fetch_log_last.push_back(-1);
    fetch_log_beats.push_back(0);
    fetch_log_taken.push_back(0);
    fetch_log_handed.push_back(-1);
    checks++;
    if (ring < 0 || ring >= RINGS || visit_size[ring] == 0) begin
      fail($sformatf("fetch at 0x%0h outside every configured ring", addr));
      return;
    end

    // A fetch starts after the previous one's descriptors are in the job table, and a visit no
    // earlier than the start of the previous fetch
    earliest_fetch = (fetch >= 1 && fetch_log_last[fetch-1] >= 0) ? fetch_log_last[fetch-1] + 1 : at;
    if (fetch >= 1 && fetch_log_handed[fetch-1] >= earliest_fetch) earliest_fetch = fetch_log_handed[fetch-1] + 1;
    earliest_visit = (fetch >= 2) ? fetch_log_last[fetch-2] + 1 : 0;
    if (earliest_visit < visit_eligible_at[ring]) earliest_visit = visit_eligible_at[ring];

    // Every descriptor once and in ring order
    checks++;
    if (entry != visit_head[ring]) begin
      fail($sformatf("fetch of ring %0d from entry %0d, the next entry to fetch is %0d", ring, entry,
                     visit_head[ring]));
      visit_head[ring] = entry;
    end

    // A fetch that could have started before the last doorbell saw the old tail, unless that left
    // the ring empty
    fill     = ring_fill(ring, visit_tail[ring]);
    fill_low = (visit_tail_at[ring] < earliest_fetch) ? fill : ring_fill(ring, visit_tail_prev[ring]);
    if (fill_low == 0) fill_low = fill;

    // A visit in progress on another ring must have spent its count or run its ring empty
    checks++;
    if (visit_open && visit_ring != ring) begin
      fail($sformatf("ring %0d fetched while ring %0d's visit has %0d of its count left and %0d descriptors",
                     ring, visit_ring, visit_rest, ring_fill(visit_ring, visit_tail[visit_ring])));
      visit_open = 1'b0;
      visit_log_rest[$] = visit_rest;
    end
    after_zero = visit_zero_ring == ring && earliest_fetch <= visit_zero_at;
    continues  = (visit_open && visit_ring == ring) || after_zero;
    visit_zero_ring = -1;

    if (!continues) begin
      // Go to the first ring in order that surely holds descriptors
      if (!visit_any_ring && visit_ring >= 0) begin
        checks++;
        for (int step = 1; step <= RINGS; step++) begin
          other = (visit_ring + step) % RINGS;
          if (other == ring) break;
          if (ring_surely_eligible(other, earliest_visit)) begin
            fail($sformatf("ring %0d visited after ring %0d, passing ring %0d with %0d descriptors", ring,
                           visit_ring, other, ring_fill(other, visit_tail[other])));
            break;
          end
        end
      end

      // Take the weight of the visit's start, either value when a write may meet it
      visit_exact = !(visit_weight_at[ring] > earliest_visit && visit_weight_at[ring] <= at);
      visit_rest  = (visit_exact || visit_weight[ring] > visit_weight_prev[ring]) ? visit_weight[ring] :
                    visit_weight_prev[ring];
      checks++;
      if (visit_rest == 0) fail($sformatf("fetch from ring %0d of weight 0", ring));
      visit_ring     = ring;
      visit_any_ring = 1'b0;
      visit_log_ring.push_back(ring);
      visit_log_count.push_back(0);
      visit_log_rest.push_back(visit_rest);
    end

    // Cut the visit's rest at the descriptors held, 8, the end of the ring and 4 KiB
    to_page = int'((64'd4096 - ((SQ_BASE + SQ_STRIDE * longint'(ring) + 64'hE00 + 64 * longint'(entry)) % 4096)) /
                   64);
    limit = (fill < visit_rest) ? fill : visit_rest;
    if (limit > 8) limit = 8;
    if (limit > visit_size[ring] - entry) limit = visit_size[ring] - entry;
    if (limit > to_page) limit = to_page;
    checks++;
    if (count < 1 || count > fill)
      fail($sformatf("fetch of %0d descriptors from ring %0d, which holds %0d", count, ring, fill));
    else if (count > visit_rest)
      fail($sformatf("fetch of %0d descriptors from ring %0d with %0d left of its visit's count", count, ring,
                     visit_rest));
    else if (count > limit)
      fail($sformatf("fetch of %0d descriptors from ring %0d entry %0d, at most %0d allowed", count, ring, entry,
                     limit));
    else if (visit_exact && fill_low == fill && visit_free_min >= limit) begin
      checks++;
      visit_sized++;
      if (count != limit)
        fail($sformatf("fetch of %0d descriptors from ring %0d with %0d left of its visit's count, expected %0d",
                       count, ring, visit_rest, limit));
    end

    // Move past the fetch and end the visit when its count is spent or its ring is empty
    visit_head[ring]       = (entry + count) % visit_size[ring];
    visit_rest             = visit_rest - count;
    visit_log_count[$]     = visit_log_count[$] + count;
    visit_log_rest[$]      = visit_rest;
    visit_open             = !after_zero && visit_rest > 0 && ring_fill(ring, visit_tail[ring]) > 0;
    if (!visit_open) visit_any_ring = rings_idle();
    visit_free_min         = 1 << 30;
  endtask

  always @(negedge clk) begin
    if (rst_n && visit_watch) begin
      if (int'(free_entries) < visit_free_min) visit_free_min = int'(free_entries);
      if (desc_valid && desc_ready) begin
        visit_accepted++;
        while (fetch_hand_next < fetch_log_ring.size() &&
               fetch_log_taken[fetch_hand_next] == fetch_log_count[fetch_hand_next])
          fetch_hand_next++;
        if (fetch_hand_next < fetch_log_ring.size()) begin
          fetch_log_taken[fetch_hand_next]++;
          if (fetch_log_taken[fetch_hand_next] == fetch_log_count[fetch_hand_next])
            fetch_log_handed[fetch_hand_next] = cycle;
        end
      end
      if (fetch_rd_valid && fetch_rd_ready && fetch_log_ring.size() != 0 && fetch_log_last[$] < 0) begin
        fetch_log_beats[$] = fetch_log_beats[$] + 1;
        if (fetch_log_beats[$] == 2) fetch_log_first[$] = cycle;
        if (fetch_rd_last) fetch_log_last[$] = cycle;
      end
      if (fetch_req_valid && fetch_req_ready) visit_fetch(fetch_req.addr, int'(fetch_req.bytes), cycle);

      // A register write takes effect in the cycle after its address and data are both taken
      if (s_axil_awvalid && s_axil_awready) begin
        visit_aw_seen = 1'b1;
        visit_aw_addr = 16'(s_axil_awaddr);
      end
      if (s_axil_wvalid && s_axil_wready) begin
        visit_w_seen = 1'b1;
        visit_w_data = s_axil_wdata;
      end
      if (visit_aw_seen && visit_w_seen) begin
        visit_register(visit_aw_addr, visit_w_data, cycle + 1);
        visit_aw_seen = 1'b0;
        visit_w_seen  = 1'b0;
      end
    end else begin
      visit_aw_seen = 1'b0;
      visit_w_seen  = 1'b0;
    end
  end

  // Start the visit model on empty rings, with the sizes and weights read back
  task automatic visit_begin(string rule);
    logic [31:0] value;
    for (int r = 0; r < RINGS; r++) begin
      read_reg(sq_reg(r, 'h0C), value);
      expect_eq($sformatf("%s: ring %0d empty at the start", rule, r), value, fw_sq_tail[r]);
      visit_head[r]      = int'(value[15:0]);
      visit_tail[r]      = int'(value[15:0]);
      visit_tail_prev[r] = int'(value[15:0]);
      visit_tail_at[r]   = -1;
      read_reg(sq_reg(r, 'h08), value);
      visit_size[r] = (value[4:0] == 0) ? 0 : 1 << value[4:0];
      read_reg(sq_reg(r, 'h14), value);
      visit_weight[r]      = int'(value[7:0]);
      visit_weight_prev[r] = int'(value[7:0]);
      visit_weight_at[r]   = -1;
      visit_eligible_at[r] = cycle;
    end
    visit_ring      = -1;
    visit_rest      = 0;
    visit_open      = 1'b0;
    visit_any_ring  = 1'b1;
    visit_zero_ring = -1;
    visit_free_min  = 1 << 30;
    visit_accepted  = 0;
    visit_sized     = 0;
    fetch_log_ring.delete();
    fetch_log_request.delete();
    fetch_log_count.delete();
    fetch_log_first.delete();
    fetch_log_last.delete();
    fetch_log_beats.delete();
    fetch_log_taken.delete();
    fetch_log_handed.delete();
    fetch_hand_next = 0;
    visit_log_ring.delete();
    visit_log_count.delete();
    visit_log_rest.delete();
    visit_watch = 1'b1;
  endtask

  function automatic string visits_text(int from);
    string text;
    text = "";
    for (int i = from; i < visit_log_ring.size(); i++)
      text = {text, $sformatf(" %0d:%0d", visit_log_ring[i], visit_log_count[i])};
    return (text == "") ? " none" : text;
  endfunction

  // Wait until the model has seen a ring's descriptors fetched up to its tail
  task automatic visit_wait_ring(string rule, int ring);
    int since;
    since = cycle;
    while (visit_head[ring] != visit_tail[ring] && cycle - since < TIMEOUT) wait_cycles(1);
    checks++;
    if (visit_head[ring] != visit_tail[ring])
      fail($sformatf("%s: ring %0d not fetched to its tail, %0d descriptors left", rule, ring,
                     ring_fill(ring, visit_tail[ring])));
  endtask

  // Write SQ_WEIGHT once the first descriptor of a fetch from the ring, counted from fetch from,
  // has arrived, and check that the write took effect before that fetch's last beat, so that no
  // later fetch of the visit had started
  task automatic visit_weight_write(string rule, int ring, int from, int weight, output int fetch);
    int since;
    int handshake;
    int response;
    logic [1:0] resp;
    since = cycle;
    fetch = -1;
    while (fetch < 0 && cycle - since < 3000) begin
      for (int i = from; i < fetch_log_ring.size() && fetch < 0; i++)
        if (fetch_log_ring[i] == ring && fetch_log_first[i] >= 0) fetch = i;
      if (fetch < 0) wait_cycles(1);
    end
    checks++;
    if (fetch < 0) begin
      fail($sformatf("%s: no descriptor of ring %0d arrived", rule, ring));
      return;
    end
    timed_write(sq_reg(ring, 'h14), 32'(weight), cycle + 1, handshake, response, resp);
    expect_eq({rule, ": SQ_WEIGHT write response"}, resp, OKAY);
    since = cycle;
    while (fetch_log_last[fetch] < 0 && cycle - since < 2000) wait_cycles(1);
    $display("order visit empty: weight %0d taken %0d cycles after the first descriptor of a fetch of %0d from ring %0d, %0d cycles before its last beat",
             weight, handshake - fetch_log_first[fetch], fetch_log_count[fetch], ring, fetch_log_last[fetch] - handshake);
    checks++;
    if (handshake <= fetch_log_first[fetch] || fetch_log_last[fetch] < 0 || handshake + 1 >= fetch_log_last[fetch])
      fail($sformatf("%s: weight %0d did not take effect between the first descriptor and the last beat of ring %0d's fetch",
                     rule, weight, ring));
  endtask

  // Test: a fetch visit ends when its ring runs empty or its weight is written to 0, so the ring's
  // next visit has the SQ_WEIGHT of that time and keeps it through a later write. The descriptors
  // are invalid, the models' readies are high and every fetch is answered 60 cycles after its
  // request. The visit model judges every fetch
  task automatic test_order_visit_empty();
    string rule;
    int first;
    int from;
    int mark;
    int fetch;
    int fetched;
    string visits;
    string ones;
    rule = "a visit ends when its ring runs empty or has weight 0";
    $display("test order visit empty: %s", rule);
    fetch_exact       = 1'b1;
    fetch_accept_from = 0;
    fetch_last_at     = 0;
    fetch_latency     = 60;
    cpl_ready_all     = 1'b1;
    first             = next_id;

    // Run ring 0 empty in a visit of one with two of its count of three left
    write_ok(sq_reg(0, 'h08), 32'd6);
    fw_sq_tail[0] = 0;
    write_ok(sq_reg(0, 'h14), 32'd3);
    visit_begin(rule);
    for (int i = 0; i < 22; i++) place(0, 3'd0, 0, 1, 16'(16'hE700 + i), STATUS_ABORTED, 1'b1);
    doorbell(0);
    drain_all("order visit empty, weight 3");
    $display("order visit empty: weight 3, visits%s", visits_text(0));
    checks++;
    if (visit_log_ring.size() == 0 || visit_log_ring[$] != 0 || visit_log_count[$] != 1 || visit_log_rest[$] != 2)
      fail({rule, ": ring 0 did not run empty in a visit of one with two of its count left"});

    // Clear ENABLE and give ring 0 24 descriptors of weight 16 and ring 1 three of weight 3
    write_ok(CTRL, 32'h0);
    setup_sq(0, 6, 16);
    setup_sq(1, 5, 3);
    write_ok(sq_reg(2, 'h14), 32'd0);
    write_ok(sq_reg(3, 'h14), 32'd0);
    for (int i = 0; i < 24; i++) place(0, 3'd0, 0, 1, 16'(16'hE720 + i), STATUS_ABORTED, 1'b1);
    for (int i = 0; i < 3; i++) place(1, 3'd0, 0, 1, 16'(16'hE740 + i), STATUS_ABORTED, 1'b1);
    doorbell(0);
    doorbell(1);
    mark    = visit_log_ring.size();
    from    = fetch_log_ring.size();
    fetched = visit_accepted;

    // Set ENABLE and write weight 1 once ring 0's first descriptor has arrived
    write_ok(CTRL, 32'h1);
    visit_weight_write(rule, 0, from, 1, fetch);
    drain_all("order visit empty, weight 16");
    $display("order visit empty: weight 16 then 1, visits%s", visits_text(mark));

    // Sixteen of ring 0 and three of ring 1 in either order, then ring 0 one a visit
    ones = "";
    for (int i = 0; i < 8; i++) ones = {ones, " 0:1"};
    visits = visits_text(mark);
    checks++;
    if (visits != {" 0:16 1:3", ones} && visits != {" 1:3 0:16", ones})
      fail($sformatf("%s: visits%s after weight 16, expected 0:16 and 1:3 in either order, then eight of 0:1", rule,
                     visits_text(mark)));
    read_expect(sq_reg(0, 'h0C), 32'd24);
    read_expect(sq_reg(1, 'h0C), 32'd3);
    expect_eq({rule, ": descriptors accepted after weight 16"}, visit_accepted - fetched, 27);

    // Run ring 0 empty again with two of a count of three left, and write weight 1 once HEAD has
    // moved past every descriptor, so the visit has ended
    write_ok(sq_reg(0, 'h14), 32'd3);
    mark = visit_log_ring.size();
    for (int i = 0; i < 7; i++) place(0, 3'd0, 0, 1, 16'(16'hE750 + i), STATUS_ABORTED, 1'b1);
    doorbell(0);
    drain_all("order visit empty, weight 3 again");
    read_expect(sq_reg(0, 'h0C), 32'd31);
    $display("order visit empty: weight 3 again, visits%s", visits_text(mark));
    checks++;
    if (visits_text(mark) != " 0:3 0:3 0:1" || visit_log_rest[$] != 2)
      fail($sformatf("%s: visits%s of weight 3, expected 0:3 0:3 0:1 with two left", rule, visits_text(mark)));
    write_ok(sq_reg(0, 'h14), 32'd1);
    mark = visit_log_ring.size();
    for (int i = 0; i < 6; i++) place(0, 3'd0, 0, 1, 16'(16'hE760 + i), STATUS_ABORTED, 1'b1);
    doorbell(0);
    drain_all("order visit empty, weight 1 written while empty");
    $display("order visit empty: weight 1 written while empty, visits%s", visits_text(mark));
    checks++;
    if (visits_text(mark) != " 0:1 0:1 0:1 0:1 0:1 0:1")
      fail($sformatf("%s: visits%s after weight 1 was written while ring 0 was empty, expected six of 0:1", rule,
                     visits_text(mark)));

    // Clear ENABLE and give ring 0 24 descriptors of weight 16 and ring 1 four of weight 2
    write_ok(CTRL, 32'h0);
    setup_sq(0, 6, 16);
    setup_sq(1, 5, 2);
    for (int i = 0; i < 24; i++) place(0, 3'd0, 0, 1, 16'(16'hE770 + i), STATUS_ABORTED, 1'b1);
    for (int i = 0; i < 4; i++) place(1, 3'd0, 0, 1, 16'(16'hE790 + i), STATUS_ABORTED, 1'b1);
    doorbell(0);
    doorbell(1);
    mark = visit_log_ring.size();
    from = fetch_log_ring.size();

    // Set ENABLE and write weight 0 once ring 0's first descriptor has arrived
    write_ok(CTRL, 32'h1);
    visit_weight_write(rule, 0, from, 0, fetch);
    visit_wait_ring(rule, 1);
    wait_cycles(300);
    $display("order visit empty: weight 0 in ring 0's first fetch, visits%s", visits_text(mark));
    checks++;
    visits = visits_text(mark);
    if (visits != " 0:8 1:2 1:2" && visits != " 1:2 0:8 1:2")
      fail($sformatf("%s: visits%s after weight 0, expected 0:8 and two of 1:2 in the order of the rings", rule,
                     visits_text(mark)));
    read_expect(sq_reg(0, 'h0C), 32'd8);

    // Set weight 3, and ring 0's next visits have three each
    write_ok(sq_reg(0, 'h14), 32'd3);
    mark = visit_log_ring.size();
    drain_all("order visit empty, weight 0 then 3");
    $display("order visit empty: weight 3 after weight 0, visits%s", visits_text(mark));
    checks++;
    if (visits_text(mark) != " 0:3 0:3 0:3 0:3 0:3 0:1")
      fail($sformatf("%s: visits%s after weight 3, expected five of 0:3 and 0:1", rule, visits_text(mark)));
    read_expect(sq_reg(0, 'h0C), 32'd24);
    for (int id = first; id < next_id; id++) expect_eq({rule, ": job recorded"}, db[id].recorded, 1);

    $display("order visit empty: %0d fetches, %0d of them checked against an exact size", fetch_log_ring.size(),
             visit_sized);

    // Give the rings back their sizes and weights
    visit_watch = 1'b0;
    setup_sq(1, 4, 1);
    for (int r = 0; r < RINGS; r++) write_ok(sq_reg(r, 'h14), 32'd1);
    fetch_exact       = 1'b0;
    fetch_accept_from = -1;
    fetch_last_at     = -1;
    fetch_latency     = 0;
    cpl_ready_all     = 1'b0;
  endtask

  // Meetings of a weight 0 write with a fetch of ring 0
  typedef enum int {
    ZERO_AT_DATA,
    ZERO_AT_DRAIN,
    ZERO_AT_REQUEST
  } zero_meeting_e;

  localparam int AIM_AT_OFFER = -1000;

  // First request offered from a given cycle on, with its ring
  bit zero_watch = 1'b0;
  int zero_offer_from = 0;
  int zero_offer_at = -1;
  int zero_offer_ring = -1;

  always @(negedge clk) begin
    if (rst_n && zero_watch && zero_offer_at < 0 && cycle >= zero_offer_from && fetch_req_valid) begin
      zero_offer_at   = cycle;
      zero_offer_ring = int'((fetch_req.addr - SQ_BASE) / SQ_STRIDE);
    end
  end

  // Visits after a visit of ring 0, when ring 1's visit of one is followed by ring 0's visit ended
  // after its first descriptors and both rings then have weight 1
  function automatic string zero_visits(int first, int ring0, int ring1);
    string text;
    int rest0;
    int rest1;
    text  = $sformatf(" 1:1 0:%0d", first);
    rest0 = ring0 - first;
    rest1 = ring1 - 1;
    while (rest0 > 0 || rest1 > 0) begin
      if (rest1 > 0) text = {text, " 1:1"};
      if (rest0 > 0) text = {text, " 0:1"};
      rest1--;
      rest0--;
    end
    return text;
  endfunction

  // One trial: ring 0 gets count invalid descriptors of the given weight and ring 1 six of weight 1,
  // and SQ_WEIGHT(0) is written to 0 and then to 1 at the meeting. For a meeting at the request,
  // aim is the handshake cycle of the weight 0 write counted from the release of the last beat of
  // ring 0's first fetch, or AIM_AT_OFFER for the cycle after the next request is offered. The
  // cycles are returned counted from that release, and first is the size of ring 0's visit seen
  task automatic weight_zero_trial(string rule, string label, zero_meeting_e meeting, int weight, int count,
                                   int latency, int aim, output int first, output int effect, output int last_beat,
                                   output int offer, output int offer_ring, output string visits);
    int first_id;
    int mark;
    int from;
    int accepted;
    int fetch;
    int since;
    int stalled;
    int held_accepted;
    int release_at;
    int handshake;
    int response;
    int handshake_one;
    int response_one;
    int fetched;
    logic [1:0] resp;
    first      = -1;
    effect     = -1;
    last_beat  = -1;
    offer      = -1;
    offer_ring = -1;
    visits     = "";

    // Visit ring 0 alone, so ring 1 has the next visit
    setup_sq(0, 6, 1);
    place(0, 3'd0, 0, 1, 16'hE7FF, STATUS_ABORTED, 1'b1);
    doorbell(0);
    drain_all({"order weight zero, ", label, ", ring 0 visited"});

    // Fill both rings from entry 0 with ENABLE clear, then set it
    write_ok(CTRL, 32'h0);
    setup_sq(0, 6, weight);
    setup_sq(1, 5, 1);
    first_id = next_id;
    for (int i = 0; i < count; i++) place(0, 3'd0, 0, 1, 16'(16'hE800 + i), STATUS_ABORTED, 1'b1);
    for (int i = 0; i < 6; i++) place(1, 3'd0, 0, 1, 16'(16'hE840 + i), STATUS_ABORTED, 1'b1);
    doorbell(0);
    doorbell(1);
    mark              = visit_log_ring.size();
    from              = fetch_log_ring.size();
    accepted          = visit_accepted;
    fetch_latency     = latency;
    fetch_accept_from = 0;
    fetch_last_at     = 0;
    cpl_exact         = 1'b1;
    cpl_done_at       = (meeting == ZERO_AT_DRAIN) ? -1 : 0;
    write_ok(CTRL, 32'h1);

    // Find ring 0's first fetch
    fetch = -1;
    since = cycle;
    while (fetch < 0 && cycle - since < 3000) begin
      for (int i = from; i < fetch_log_ring.size() && fetch < 0; i++) if (fetch_log_ring[i] == 0) fetch = i;
      if (fetch < 0) wait_cycles(1);
    end
    checks++;
    if (fetch < 0) begin
      fail($sformatf("%s, %s: ring 0 never fetched", rule, label));
      cpl_done_at = cycle;
    end else if (meeting == ZERO_AT_DATA) begin
      // Write while the fetch waits for its data
      timed_write(sq_reg(0, 'h14), 32'd0, cycle + 8, handshake, response, resp);
      expect_eq({rule, ": weight 0 write response"}, resp, OKAY);
      timed_write(sq_reg(0, 'h14), 32'd1, cycle + 1, handshake_one, response_one, resp);
      expect_eq({rule, ": weight 1 write response"}, resp, OKAY);
      $display("order weight zero: %s, weight 0 taken %0d cycles after the request of ring 0's fetch of %0d, weight 1 answered %0d cycles before its data",
               label, handshake - fetch_log_request[fetch], fetch_log_count[fetch],
               fetch_log_request[fetch] + latency - response_one);
      checks++;
      if (fetch_log_beats[fetch] != 0 || fetch_log_ring.size() != fetch + 1)
        fail($sformatf("%s, %s: the weights were not written while ring 0's fetch waited for its data", rule,
                       label));
    end else if (meeting == ZERO_AT_DRAIN) begin
      // Write while a descriptor of ring 0 waits for the job table, which takes none while 16 records wait
      stalled = 0;
      since   = cycle;
      while (stalled < 16 && cycle - since < 3000) begin
        @(negedge clk);
        stalled = (desc_valid && !desc_ready && fetch_log_ring[$] == 0) ? stalled + 1 : 0;
      end
      fetch         = fetch_log_ring.size() - 1;
      held_accepted = visit_accepted;
      timed_write(sq_reg(0, 'h14), 32'd0, cycle + 1, handshake, response, resp);
      expect_eq({rule, ": weight 0 write response"}, resp, OKAY);
      timed_write(sq_reg(0, 'h14), 32'd1, cycle + 1, handshake_one, response_one, resp);
      expect_eq({rule, ": weight 1 write response"}, resp, OKAY);
      $display("order weight zero: %s, hand-over of ring 0's fetch %0d of the trial held with %0d descriptors accepted, weights written then",
               label, fetch - from, visit_accepted - accepted);
      checks++;
      if (stalled < 16 || fetch_log_ring[fetch] != 0 || fetch_log_last[fetch] < 0 || !desc_valid || desc_ready ||
          visit_accepted != held_accepted || fetch_log_ring.size() != fetch + 1)
        fail($sformatf("%s, %s: the weights were not written while ring 0's descriptors waited for the job table",
                       rule, label));
      cpl_done_at = cycle;
    end else begin
      // Hold the last beat of ring 0's first fetch and every request after it
      fetch_last_at     = -1;
      fetch_accept_from = -1;
      fetch_accept_at   = -1;
      since             = cycle;
      while (!fetch_last_held && cycle - since < 2000) wait_cycles(1);
      checks++;
      if (!fetch_last_held) fail($sformatf("%s, %s: ring 0's first fetch not held at its last beat", rule, label));
      release_at      = cycle + 4;
      fetch_last_at   = release_at;
      zero_offer_from = release_at;
      zero_offer_at   = -1;
      zero_watch      = 1'b1;
      if (aim == AIM_AT_OFFER) begin
        since = cycle;
        while (zero_offer_at < 0 && cycle - since < 2000) wait_cycles(1);
        timed_write(sq_reg(0, 'h14), 32'd0, zero_offer_at + 1, handshake, response, resp);
      end else begin
        timed_write(sq_reg(0, 'h14), 32'd0, release_at + aim, handshake, response, resp);
      end
      expect_eq({rule, ": weight 0 write response"}, resp, OKAY);
      timed_write(sq_reg(0, 'h14), 32'd1, cycle + 1, handshake_one, response_one, resp);
      expect_eq({rule, ": weight 1 write response"}, resp, OKAY);
      since = cycle;
      while (zero_offer_at < 0 && cycle - since < 200) wait_cycles(1);
      zero_watch = 1'b0;
      checks++;
      if (fetch_log_last[fetch] < 0 || zero_offer_at < 0 || fetch_log_ring.size() != fetch + 1)
        fail($sformatf("%s, %s: no request offered after ring 0's last beat, or one taken before the writes", rule,
                       label));
      fetch_accept_from = cycle + 2;
      effect            = handshake + 1 - release_at;
      last_beat         = fetch_log_last[fetch] - release_at;
      offer             = (zero_offer_at < 0) ? -1000 : zero_offer_at - release_at;
      offer_ring        = zero_offer_ring;
    end

    // Every descriptor fetched, accepted and recorded once
    drain_all({"order weight zero, ", label});
    cpl_exact   = 1'b0;
    cpl_done_at = -1;
    visits      = visits_text(mark);
    $display("order weight zero: %s, visits%s", label, visits);
    if (visit_log_ring.size() > mark + 1 && visit_log_ring[mark+1] == 0) first = visit_log_count[mark+1];
    read_expect(sq_reg(0, 'h0C), 32'(count));
    read_expect(sq_reg(1, 'h0C), 32'd6);
    expect_eq({rule, ": descriptors accepted"}, visit_accepted - accepted, count + 6);
    for (int id = first_id; id < next_id; id++) expect_eq({rule, ": job recorded"}, db[id].recorded, 1);

    // Ring 0's visit ends with the fetches requested by the effect cycle of the weight 0 write
    if (meeting != ZERO_AT_REQUEST && fetch >= 0) begin
      fetched = 0;
      for (int i = from; i <= fetch; i++) if (fetch_log_ring[i] == 0) fetched += fetch_log_count[i];
      checks++;
      if (visits != zero_visits(fetched, count, 6))
        fail($sformatf("%s, %s: visits%s, expected%s", rule, label, visits, zero_visits(fetched, count, 6)));
    end
  endtask

  // Run one trial at ring 0's second request and judge the visits by the cycles seen. A fetch
  // offered by the effect cycle had started and completes the visit, one that can only start after
  // it must not, and either is allowed in between
  task automatic weight_zero_request(string rule, int aim, inout int trials, inout int hits_ended,
                                     inout int hits_kept, output int offer, output int last_beat);
    string label;
    string visits;
    int first;
    int effect;
    int offer_ring;
    label = $sformatf("request %0d", trials);
    weight_zero_trial(rule, label, ZERO_AT_REQUEST, 24, 24, 20, aim, first, effect, last_beat, offer, offer_ring,
                      visits);
    $display("order weight zero: %s, weight 0 effect cycle %0d after the last beat, ring %0d offered %0d after it, ring 0's visit %0d",
             label, effect - last_beat, offer_ring, offer - last_beat, first);
    checks++;
    if (offer_ring == 0 && offer <= effect) begin
      if (visits != zero_visits(16, 24, 6))
        fail($sformatf("%s, %s: visits%s, expected%s", rule, label, visits, zero_visits(16, 24, 6)));
    end else if (effect <= last_beat) begin
      if (visits != zero_visits(8, 24, 6))
        fail($sformatf("%s, %s: visits%s, expected%s", rule, label, visits, zero_visits(8, 24, 6)));
    end else if (visits != zero_visits(8, 24, 6) && visits != zero_visits(16, 24, 6)) begin
      fail($sformatf("%s, %s: visits%s, expected%s or%s", rule, label, visits, zero_visits(8, 24, 6),
                     zero_visits(16, 24, 6)));
    end
    if (visits == zero_visits(8, 24, 6)) hits_ended++;
    if (visits == zero_visits(16, 24, 6)) hits_kept++;
    trials++;
  endtask

  // Test: SQ_WEIGHT of ring 0 written to 0 and back to 1 while a fetch of its visit waits for its
  // data, while its descriptors wait for the job table, and around its request. The visit ends
  // with the fetch in flight, ring 1 has the next visit and ring 0's later visits have weight 1.
  // The descriptors are invalid and the visit model judges every fetch
  task automatic test_order_weight_zero();
    string rule;
    string visits;
    int first;
    int effect;
    int last_beat;
    int offer;
    int offer_ring;
    int trials;
    int hits_ended;
    int hits_kept;
    int aims[$];
    rule = "weight 0 ends a visit whose fetch is in flight";
    $display("test order weight zero: %s", rule);
    fetch_exact       = 1'b1;
    fetch_accept_from = 0;
    fetch_last_at     = 0;
    cpl_ready_all     = 1'b1;

    visit_begin(rule);
    write_ok(sq_reg(2, 'h14), 32'd0);
    write_ok(sq_reg(3, 'h14), 32'd0);

    // Write weight 0 while the fetch waits for its data, as ring 0 weight 16 and 22 descriptors
    weight_zero_trial(rule, "data", ZERO_AT_DATA, 16, 22, 80, 0, first, effect, last_beat, offer, offer_ring, visits);

    // Write weight 0 while the fetch's descriptors wait for the job table
    weight_zero_trial(rule, "hand-over", ZERO_AT_DRAIN, 24, 26, 30, 0, first, effect, last_beat, offer, offer_ring,
                      visits);

    // Measure the request after ring 0's first fetch, then move the weight 0 write's effect cycle
    // from that fetch's last beat to the cycle after the request is offered
    hits_ended = 0;
    hits_kept  = 0;
    trials     = 0;
    weight_zero_request(rule, AIM_AT_OFFER, trials, hits_ended, hits_kept, offer, last_beat);
    aims.push_back(last_beat - 1);
    for (int target = offer - 6; target <= offer + 1; target++) if (target > last_beat) aims.push_back(target - 1);
    foreach (aims[i]) weight_zero_request(rule, aims[i], trials, hits_ended, hits_kept, offer, last_beat);
    $display("order weight zero: %0d trials at the request, %0d ended the visit before it and %0d after it", trials,
             hits_ended, hits_kept);
    checks++;
    if (hits_ended == 0 || hits_kept == 0)
      fail({rule, ": the weight 0 write did not meet ring 0's request from both sides"});
    $display("order weight zero: %0d fetches, %0d of them checked against an exact size", fetch_log_ring.size(),
             visit_sized);

    // Give the rings back their sizes and weights
    visit_watch = 1'b0;
    setup_sq(1, 4, 1);
    for (int r = 0; r < RINGS; r++) write_ok(sq_reg(r, 'h14), 32'd1);
    fetch_exact       = 1'b0;
    fetch_accept_from = -1;
    fetch_last_at     = -1;
    fetch_latency     = 0;
    cpl_ready_all     = 1'b0;
  endtask

  // Test: a RECOVER ladder ends on an error answer to read 1 of rung 1 while read 2 is offered and
  // not taken. The request stays offered with its fields, the record has RR_ERROR, and the answer
  // to read 2 once it is taken is stale and its buffer released
  task automatic test_order_ladder_offer();
    string rule;
    int counts[RUNGS];
    int id;
    int since;
    int changed;
    int recorded_at;
    logic [15:0] held_id;
    logic [15:0] held_block;
    logic [15:0] held_page;
    logic [7:0] held_thresh;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    rule = "ladder end meets a request offered on rr_req";
    $display("test order ladder offer: %s", rule);
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_slow_cycles = 1000000;
    flash_refuse = 1'b1;
    flash_accept_cycle = -1;
    clear_flash_log();
    read_reg(RR_STALE, stale_before);

    // Rung 0 fails, read 1 of rung 1 will answer with an error, and read 2 is never taken
    id = next_id;
    place(1, OP_RECOVER, 0, 1, 16'hF600, STATUS_OK, 1'b0, 1, 1);
    db[id].slow_read = 1;
    doorbell(1);
    since = cycle;
    while (cycle - since < 6000) begin
      wait_cycles(1);
      if (rr_req_valid && int'(rr_req_block) == id && rr_req_id[6:4] == 3'd2) break;
      if (rr_req_valid && flash_accept_cycle < cycle) flash_accept_cycle = cycle + 1;
    end
    checks++;
    if (!(rr_req_valid && int'(rr_req_block) == id && rr_req_id[6:4] == 3'd2)) begin
      fail({rule, ": read 2 of rung 1 never offered"});
    end else begin
      held_id     = rr_req_id;
      held_block  = rr_req_block;
      held_page   = rr_req_page;
      held_thresh = rr_req_thresh;

      // Answer read 1 with its error, so the ladder ends while read 2 is offered
      answer_now(flash_req_id[id]);
      changed = 0;
      recorded_at = -1;
      since = cycle;
      while (cycle - since < 1500) begin
        wait_cycles(1);
        if (!rr_req_valid || rr_req_id != held_id || rr_req_block != held_block || rr_req_page != held_page ||
            rr_req_thresh != held_thresh)
          changed++;
        if (recorded_at < 0) begin
          drain_some();
          if (db[id].recorded) recorded_at = cycle;
        end
      end
      $display("order ladder offer: record %s, read 2 still offered %0d cycles after the error answer",
               db[id].recorded ? $sformatf("read %0d cycles after the error answer", recorded_at - since) : "not written",
               cycle - since);
      expect_eq({rule, ": cycles with the offered request dropped or changed"}, changed, 0);
      expect_eq({rule, ": record with RR_ERROR while read 2 is offered"}, db[id].recorded, 1);

      // Take read 2, and its answer is stale
      flash_accept_cycle = cycle + 2;
      wait_cycles(200);
      read_reg(RR_STALE, stale_after);
      expect_eq({rule, ": read 2 taken"}, flash_req_id[id], held_id);
      expect_eq({rule, ": stale answers"}, stale_after - stale_before, 1);
      expect_eq({rule, ": request offered after read 2"}, rr_req_valid, 0);
    end
    flash_refuse = 1'b0;
    flash_slow_cycles = 0;
    foreach (flash_queue[i]) flash_queue[i].due = cycle;
    drain_all("order ladder offer");
    wait_cycles(200);
    expect_eq("buffers not released after the ladder offer test", flash_held.size(), 0);
  endtask

  // Last job handshake of each descriptor with a unit
  int dispatch_cycle[DESCS];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < UNITS; u++)
        if (unit_job_valid[u] && unit_job_ready[u]) dispatch_cycle[dst_id(unit_job_dst[u])] = cycle;
    end
  end

  // Re-read port events by descriptor and read (key 8 x descriptor + read), for the tests from two
  // ladders on. Answers whose id matches no accepted request are logged by their buffer
  localparam int HOLD_FOREVER = 32'h3FFF_FFFF;
  bit pair_log = 1'b0;
  int pair_key_of_id[int];
  int pair_offer[int];
  int pair_request[int];
  int pair_request_order[$];
  int pair_answer[int];
  int pair_answer_order[$];
  int pair_other_answer[longint unsigned];
  int pair_release[longint unsigned];
  int pair_releases[longint unsigned];
  longint unsigned pair_release_order[$];

  always @(negedge clk) begin
    if (rst_n && pair_log) begin
      if (rr_req_valid && !pair_offer.exists(8 * int'(rr_req_block) + int'(rr_req_id[6:4])))
        pair_offer[8*int'(rr_req_block)+int'(rr_req_id[6:4])] = cycle;
      if (rr_req_valid && rr_req_ready) begin
        pair_key_of_id[int'(rr_req_id)] = 8 * int'(rr_req_block) + int'(rr_req_id[6:4]);
        pair_request[8*int'(rr_req_block)+int'(rr_req_id[6:4])] = cycle;
        pair_request_order.push_back(8 * int'(rr_req_block) + int'(rr_req_id[6:4]));
      end
      if (rr_rsp_valid && rr_rsp_ready) begin
        if (pair_key_of_id.exists(int'(rr_rsp_id))) begin
          pair_answer[pair_key_of_id[int'(rr_rsp_id)]] = cycle;
          pair_answer_order.push_back(pair_key_of_id[int'(rr_rsp_id)]);
        end else begin
          pair_other_answer[rr_rsp_addr] = cycle;
        end
      end
      if (rr_rel_valid && rr_rel_ready) begin
        pair_release[rr_rel_addr] = cycle;
        pair_releases[rr_rel_addr] = pair_releases.exists(rr_rel_addr) ? pair_releases[rr_rel_addr] + 1 : 1;
        pair_release_order.push_back(rr_rel_addr);
      end
    end
  end

  task automatic pair_clear_log();
    pair_key_of_id.delete();
    pair_offer.delete();
    pair_request.delete();
    pair_request_order.delete();
    pair_answer.delete();
    pair_answer_order.delete();
    pair_other_answer.delete();
    pair_release.delete();
    pair_releases.delete();
    pair_release_order.delete();
  endtask

  // Position of a request in the logged acceptance order, -1 when it was not accepted
  function automatic int pair_request_rank(int key);
    foreach (pair_request_order[i]) if (pair_request_order[i] == key) return i;
    return -1;
  endfunction

  // Check that a buffer was released exactly once, not before the given cycle
  task automatic expect_released(string what, longint unsigned addr, int after);
    checks++;
    if (!pair_releases.exists(addr)) fail($sformatf("%s: buffer 0x%0h never released", what, addr));
    else if (pair_releases[addr] != 1) fail($sformatf("%s: buffer 0x%0h released %0d times", what, addr, pair_releases[addr]));
    else if (pair_release[addr] < after)
      fail($sformatf("%s: buffer 0x%0h released at cycle %0d, before cycle %0d", what, addr, pair_release[addr], after));
  endtask

  // Wait for a condition of a test below, at most a given number of cycles
  task automatic wait_until_key(int key, int limit, bit answered);
    int since;
    since = cycle;
    while (!(answered ? pair_answer.exists(key) : pair_request.exists(key)) && cycle - since < limit) wait_cycles(1);
  endtask

  // Test: two RECOVER ladders, A (rung 0 fails, rung 1 OK) and B (rung 0 fails, read 2 of rung 1
  // answers with an error). Each placed trial first places B's acceptance against the result of A's
  // rung 0, so that B's read 0 and A's read 1 fall due in one cycle or up to six cycles apart either
  // way, and the two jobs' requests come in either order. It then ends both ladders together, A by
  // its last result and B by its error answer, from six cycles apart to one cycle, with a stale
  // answer placed among them. The first trial, with the three events apart, measures the cycles
  // from each job's end to its releases and from the stale answer's handshake to its release. The
  // swept trials then move the stale release from the cycle before each job's release pass to the
  // cycle after it, so that it falls due with each of the job's held buffer releases. The first
  // and the swept trials hold rr_rel_ready high, so every release leaves the queue in the cycle it
  // is offered and two releases due in one cycle show as one of them a cycle late. Every read is
  // requested once and in read order, every buffer released once and after its job's end, and
  // each job has its own record
  task automatic test_order_two_ladders();
    localparam int SPREAD = 6;
    localparam int PLACED = 2 * SPREAD + 1;
    localparam int APART = 60;
    string rule;
    string job_end[2];
    int counts[RUNGS];
    int ids[2];
    int buffers[2];
    int last_to_request;
    int result_to_request;
    int firsts[2];
    int due_together;
    int ends_together;
    int stale_together;
    int release_mixed;
    int release_before;
    int release_after;
    int end_delay[2];
    int stale_latency;
    int release_offset[2][3];
    int release_first[2];
    int release_last[2];
    int sweeps[2];
    int pass_meetings[2];
    bit read_met[2][3];
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    rule = "re-read requests and releases of two jobs";
    $display("test order two ladders: %s", rule);
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    write_ok(sq_reg(0, 'h08), 32'd6);
    fw_sq_tail[0] = 0;
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    flash_exact = 1'b1;
    flash_slow_cycles = 1000000;
    order_log = 1'b1;
    pair_log = 1'b1;
    job_end = '{"A's last result", "B's error answer"};
    buffers = '{3, 2};
    last_to_request = 0;
    result_to_request = 0;
    firsts = '{0, 0};
    due_together = 0;
    ends_together = 0;
    stale_together = 0;
    release_mixed = 0;
    release_before = 0;
    release_after = 0;
    end_delay = '{0, 0};
    stale_latency = 0;
    release_first = '{0, 0};
    release_last = '{0, 0};
    sweeps = '{0, 0};
    pass_meetings = '{0, 0};
    read_met = '{default: 1'b0};

    // Trial -1 measures the latencies with the events far apart, and the swept trials follow the
    // placed ones once it has given the length of each release pass
    for (int trial = -1; trial < PLACED + sweeps[0] + sweeps[1]; trial++) begin
      int offset;
      int lead;
      int last_beat;
      int result_at;
      int end_at;
      int error_at;
      int stale_at;
      int record_at[2];
      int rank_a;
      int rank_b;
      int result_a;
      int error_b;
      int stale_b;
      int ends[2];
      int next_read[2];
      int sweep_job;
      int sweep_step;
      longint unsigned stale_addr;
      int owner;
      int owner_changes;
      bit placed;
      bit released_all;
      bit mixed;
      string order_seen;
      flash_answer_t stale;
      placed = trial >= 0 && trial < PLACED;
      offset = trial - SPREAD;
      sweep_job = (trial - PLACED < sweeps[0]) ? 0 : 1;
      sweep_step = trial - PLACED - sweep_job * sweeps[0];
      flash_release_open = !placed;
      pair_clear_log();
      clear_order_log();
      read_reg(RR_STALE, stale_before);

      // A runs rung 0 and its result is held in the core
      ids[0] = next_id;
      place(0, OP_RECOVER, 0, 1, 16'(16'hF700 + 2 * (trial + 1)), STATUS_OK, 1'b0, 1);
      result_hold_until[ids[0]] = HOLD_FOREVER;
      fetch_last_at = 0;
      doorbell(0);
      for (int waited = 0; waited < 4000 && db[ids[0]].attempts == 0; waited++) wait_cycles(1);
      checks++;
      if (db[ids[0]].attempts == 0) begin
        fail($sformatf("%s: trial %0d, rung 0 of A never dispatched", rule, trial));
        break;
      end

      // The unit model finishes a job 10 to 120 cycles after taking it, so let that time pass
      // before the held result is placed
      while (cycle < dispatch_cycle[ids[0]] + 121) wait_cycles(1);

      // B's descriptor is held at its last beat, then let go against A's result
      ids[1] = next_id;
      place(0, OP_RECOVER, 0, 1, 16'(16'hF701 + 2 * (trial + 1)), STATUS_OK, 1'b0, 1, 2);
      db[ids[1]].slow_read = 2;
      hold_fetch(0, rule);
      clear_order_log();
      lead = result_to_request - last_to_request + SPREAD;
      fetch_last_at = cycle + 10 + ((lead > 0) ? lead : 0);
      result_at = placed ? fetch_last_at + last_to_request - result_to_request + offset : fetch_last_at + 150;
      result_hold_until[ids[0]] = result_at;
      wait_until_key(8 * ids[0] + 1, 4000, 1'b0);
      wait_until_key(8 * ids[1] + 0, 4000, 1'b0);
      fetch_last_at = -1;
      result_hold_until[ids[0]] = HOLD_FOREVER;
      last_beat = (log_fetch_last.size() != 0) ? log_fetch_last[0] : -1;
      result_a = result_cycle[ids[0]];
      checks++;
      if (last_beat < 0 || !pair_offer.exists(8 * ids[0] + 1) || !pair_offer.exists(8 * ids[1])) begin
        fail($sformatf("%s: trial %0d, A's read 1 or B's read 0 never offered", rule, trial));
        break;
      end
      if (trial < 0) begin
        last_to_request = pair_offer[8*ids[1]] - last_beat;
        result_to_request = pair_offer[8*ids[0]+1] - result_a;
        $display("order two ladders: read 0 offered %0d cycles after the descriptor's last beat, read 1 %0d cycles after rung 0's result",
                 last_to_request, result_to_request);
      end else if (placed) begin
        rank_a = pair_request_rank(8 * ids[0] + 1);
        rank_b = pair_request_rank(8 * ids[1]);
        if (rank_a < rank_b) firsts[0]++;
        else firsts[1]++;
        if (result_a + result_to_request == last_beat + last_to_request) due_together++;
        $display("order two ladders: trial %0d, A's read 1 due %0d cycles after B's read 0, %s requested first",
                 trial, (result_a + result_to_request) - (last_beat + last_to_request),
                 (rank_a < rank_b) ? "A's read 1" : "B's read 0");
      end

      // Wait until A's rung 1 attempt is in a core and B waits on its read 2 alone
      for (int waited = 0; waited < 6000 && !(db[ids[0]].attempts == 2 && pair_request.exists(8 * ids[1] + 2) &&
                                              pair_answer.exists(8 * ids[1] + 1)); waited++)
        wait_cycles(1);
      checks++;
      if (!(db[ids[0]].attempts == 2 && pair_request.exists(8 * ids[1] + 2) && pair_answer.exists(8 * ids[1] + 1))) begin
        fail($sformatf("%s: trial %0d, A's rung 1 attempt or B's read 2 never came", rule, trial));
        break;
      end

      // Place A's result, B's error answer and the stale answer: offset cycles apart in a placed
      // trial, far apart in the measuring one, and the stale release swept across one job's release
      // pass in a swept one
      if (placed) begin
        end_at = (cycle + 12 > dispatch_cycle[ids[0]] + 121) ? cycle + 12 : dispatch_cycle[ids[0]] + 121;
        error_at = end_at + offset;
        stale_at = end_at + (offset + 2 * SPREAD + 1) % (2 * SPREAD + 1) - SPREAD;
      end else begin
        end_at = (cycle + APART > dispatch_cycle[ids[0]] + 121) ? cycle + APART : dispatch_cycle[ids[0]] + 121;
        error_at = end_at + APART;
        if (trial < 0) stale_at = end_at - APART / 2;
        else
          stale_at = end_at + sweep_job * APART + end_delay[sweep_job] + release_first[sweep_job] - 1 + sweep_step -
                     stale_latency;
      end
      result_hold_until[ids[0]] = end_at;
      foreach (flash_queue[i]) if (flash_queue[i].id == flash_req_id[ids[1]]) flash_queue[i].due = error_at;
      stale_addr = STALE_BASE + 64'h8000 + 64'h40 * longint'(trial + 1);
      stale.id = flash_req_id[ids[1]];
      stale.id[15:12] = fw_epoch ^ 4'h5;
      stale.error = 1'b0;
      stale.addr = stale_addr;
      stale.due = stale_at;
      flash_queue.push_back(stale);
      for (int j = 0; j < 2; j++) begin
        run_until_recorded(ids[j]);
        expect_eq({rule, ": job recorded"}, db[ids[j]].recorded, 1);
      end
      wait_cycles(100);
      result_hold_until[ids[0]] = 0;
      read_reg(RR_STALE, stale_after);
      expect_eq($sformatf("%s: trial %0d, stale answers", rule, trial), stale_after - stale_before, 1);
      result_a = result_cycle[ids[0]];
      error_b = pair_answer.exists(8 * ids[1] + 2) ? pair_answer[8*ids[1]+2] : -1;
      stale_b = pair_other_answer.exists(stale_addr) ? pair_other_answer[stale_addr] : -1;
      ends = '{result_a, error_b};
      checks++;
      if (error_b < 0 || stale_b < 0) begin
        fail($sformatf("%s: trial %0d, B's error answer or the stale answer not taken", rule, trial));
        break;
      end
      if (placed && error_b == result_a) ends_together++;
      if (placed && stale_b == result_a) stale_together++;

      // Every read once and in read order within a job
      next_read = '{0, 0};
      foreach (pair_request_order[i]) begin
        int j;
        j = (pair_request_order[i] / 8 == ids[0]) ? 0 : (pair_request_order[i] / 8 == ids[1]) ? 1 : -1;
        checks++;
        if (j < 0) begin
          fail($sformatf("%s: request for descriptor %0d", rule, pair_request_order[i] / 8));
        end else begin
          if (pair_request_order[i] % 8 != next_read[j])
            fail($sformatf("%s: job %0d requested read %0d where read %0d was due", rule, j, pair_request_order[i] % 8,
                           next_read[j]));
          next_read[j]++;
        end
      end
      for (int j = 0; j < 2; j++) expect_eq({rule, ": requests of one job"}, next_read[j], 3);

      // Every buffer once and after its job's end, the error answer's never
      for (int r = 0; r < 3; r++) expect_released($sformatf("%s: A's read %0d", rule, r), buffer_addr(ids[0], r), result_a);
      for (int r = 0; r < 2; r++) expect_released($sformatf("%s: B's read %0d", rule, r), buffer_addr(ids[1], r), error_b);
      expect_released({rule, ": stale answer"}, stale_addr, stale_b);
      expect_eq({rule, ": releases"}, pair_release_order.size(), 6);

      // Judge release cycles only with every buffer released, as the checks above require
      released_all = pair_release.exists(stale_addr);
      for (int j = 0; j < 2; j++)
        for (int r = 0; r < buffers[j]; r++) if (!pair_release.exists(buffer_addr(ids[j], r))) released_all = 1'b0;
      if (!released_all) continue;

      // Measure the cycles from each job's end to its releases and from the stale handshake to its release
      if (trial < 0) begin
        end_delay = '{result_a - end_at, error_b - error_at};
        stale_latency = pair_release[stale_addr] - stale_b;
        for (int j = 0; j < 2; j++) begin
          for (int r = 0; r < buffers[j]; r++) begin
            release_offset[j][r] = pair_release[buffer_addr(ids[j], r)] - ends[j];
            if (r == 0 || release_offset[j][r] < release_first[j]) release_first[j] = release_offset[j][r];
            if (r == 0 || release_offset[j][r] > release_last[j]) release_last[j] = release_offset[j][r];
          end
        end
        $display("order two ladders: A's releases %0d to %0d cycles after its last result, B's %0d to %0d after its error answer, the stale answer's %0d after its handshake",
                 release_first[0], release_last[0], release_first[1], release_last[1], stale_latency);
        checks++;
        if (pair_release[stale_addr] >= result_a + release_first[0] ||
            result_a + release_last[0] >= error_b + release_first[1]) begin
          fail($sformatf("%s: the measured release passes overlapped", rule));
          break;
        end
        sweeps = '{release_last[0] - release_first[0] + 3, release_last[1] - release_first[1] + 3};
      end

      // Judge the swept trial by the cycles seen. The stale release meets a held release when both
      // fall due in one cycle and every release of the job due before it came at its measured cycle
      if (trial >= PLACED) begin
        int stale_due;
        int met;
        bit on_time;
        string seen;
        string verdict;
        stale_due = stale_b + stale_latency;
        met = -1;
        on_time = 1'b1;
        seen = "";
        for (int r = 0; r < buffers[sweep_job]; r++) begin
          int due;
          due = ends[sweep_job] + release_offset[sweep_job][r];
          if (due == stale_due) met = r;
          if (due < stale_due && pair_release[buffer_addr(ids[sweep_job], r)] != due) on_time = 1'b0;
          seen = {seen, $sformatf(" %0d", pair_release[buffer_addr(ids[sweep_job], r)] - ends[sweep_job])};
        end
        if (met >= 0 && on_time) begin
          pass_meetings[sweep_job]++;
          read_met[sweep_job][met] = 1'b1;
          verdict = $sformatf("due with read %0d's release", met);
        end else if (met >= 0) begin
          verdict = "aimed at a release, but earlier releases came off their measured cycles";
        end else begin
          verdict = "due with no release";
        end
        $display("order two ladders: trial %0d, stale release due %0d cycles after %s and seen after %0d, releases of reads 0 up seen after%s, %s",
                 trial, stale_due - ends[sweep_job], job_end[sweep_job], pair_release[stale_addr] - ends[sweep_job],
                 seen, verdict);
        continue;
      end

      // Count the changes of owner along the releases, more than one when the jobs interleave
      owner = -1;
      owner_changes = 0;
      foreach (pair_release_order[i]) begin
        if (pair_release_order[i] >= BUF_BASE && pair_release_order[i] < STALE_BASE) begin
          if (owner >= 0 && owner != int'((pair_release_order[i] - BUF_BASE) / JOB_SPAN)) owner_changes++;
          owner = int'((pair_release_order[i] - BUF_BASE) / JOB_SPAN);
        end
      end
      mixed = owner_changes > 1;
      if (placed && mixed) release_mixed++;

      // Releases and records in either order
      record_at = '{-1, -1};
      foreach (log_tail[i]) begin
        if (i == 0) record_at[0] = log_tail[i];
        record_at[1] = log_tail[i];
      end
      if (placed && pair_release[buffer_addr(ids[0], 2)] < record_at[1]) release_before++;
      else if (placed) release_after++;
      if (mixed) order_seen = "of both jobs mixed";
      else order_seen = "one job after the other";
      $display("order two ladders: trial %0d, B's error answer %0d and the stale answer %0d cycles after A's last result, releases %s",
               trial, error_b - result_a, stale_b - result_a, order_seen);
    end
    flash_release_open = 1'b0;
    $display("order two ladders: A's read 1 requested first %0d times and B's read 0 %0d times, due in one cycle %0d times",
             firsts[0], firsts[1], due_together);
    $display("order two ladders: A's last result and B's error answer in one cycle %0d times, with the stale answer %0d times, releases mixed in %0d placed trials, A's last release before the last record %0d times and after it %0d times",
             ends_together, stale_together, release_mixed, release_before, release_after);
    $display("order two ladders: the stale release fell due with one of A's releases in %0d of %0d swept trials and with one of B's in %0d of %0d",
             pass_meetings[0], sweeps[0], pass_meetings[1], sweeps[1]);
    checks++;
    if (firsts[0] == 0 || firsts[1] == 0 || due_together == 0 || ends_together == 0 || stale_together == 0)
      fail($sformatf("%s: a case was never reached (A first %0d, B first %0d, due together %0d, ends together %0d, stale together %0d)",
                     rule, firsts[0], firsts[1], due_together, ends_together, stale_together));
    for (int j = 0; j < 2; j++) begin
      for (int r = 0; r < buffers[j]; r++) begin
        checks++;
        if (!read_met[j][r])
          fail($sformatf("%s: the stale release never fell due with the release of %s's read %0d", rule,
                         (j == 0) ? "A" : "B", r));
      end
    end
    pair_log = 1'b0;
    order_log = 1'b0;
    flash_exact = 1'b0;
    flash_slow_cycles = 0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    drain_all("order two ladders");
    wait_cycles(200);
    expect_eq("buffers not released after the two ladders test", flash_held.size(), 0);
  endtask

  // Test: SQ_BASE and SQ_SIZE written while a fetch from ring 0 is held at its last beat are refused
  // and change nothing. Then SQ_SIZE is written around the fetch's end, from three cycles before
  // its last beat. A write whose effect cycle comes up to the last beat is refused, one whose effect
  // cycle comes after the descriptor's acceptance with HEAD at TAIL is taken, and either may
  // happen in between, because the rule gives no cycle in which a fetch ends. The descriptor runs
  // once in every case
  task automatic test_order_ring_resize();
    string rule;
    int id;
    int handshake;
    int response;
    int accept_latency;
    int head_latency;
    int refused_in_flight;
    int taken_after;
    int between_refused;
    int between_taken;
    logic [31:0] base_lo;
    logic [1:0] resp;
    rule = "SQ_BASE or SQ_SIZE written with a fetch from that ring in flight";
    $display("test order ring resize: %s", rule);
    fetch_exact = 1'b1;
    fetch_accept_from = 0;
    order_log = 1'b1;
    refused_in_flight = 0;
    taken_after = 0;
    between_refused = 0;
    between_taken = 0;
    base_lo = 32'(SQ_BASE + 64'hE00);
    write_ok(sq_reg(0, 'h08), 32'd6);
    fw_sq_tail[0] = 0;

    // Held at the last beat: every ring address write is refused
    id = next_id;
    place(0, OP_DECODE_HARD, 0, 1, 16'hF800, STATUS_OK);
    hold_fetch(0, rule);
    write_refused(sq_reg(0, 'h00), base_lo + 32'h1000);
    write_refused(sq_reg(0, 'h04), 32'h0000_0009);
    write_refused(sq_reg(0, 'h08), 32'd5);
    read_expect(sq_reg(0, 'h00), base_lo);
    read_expect(sq_reg(0, 'h04), 32'(SQ_BASE >> 32));
    read_expect(sq_reg(0, 'h08), 32'd6);
    read_expect(sq_reg(0, 'h0C), 32'd0);
    read_expect(sq_reg(0, 'h10), 32'd1);

    // Measure the last beat to the acceptance and to the HEAD move
    clear_order_log();
    clear_reread_log();
    fetch_last_at = cycle + 2;
    wait_cycles(50);
    accept_latency = (log_accept.size() != 0 && log_fetch_last.size() != 0) ? log_accept[0] - log_fetch_last[0] : 0;
    head_latency = (log_head_move.size() != 0 && log_fetch_last.size() != 0) ? log_head_move[0] - log_fetch_last[0] : 0;
    $display("order ring resize: descriptor accepted %0d cycles and HEAD moved %0d cycles after the last beat",
             accept_latency, head_latency);
    run_until_recorded(id);
    expect_eq({rule, ": held descriptor recorded"}, db[id].recorded, 1);

    // Move the SQ_SIZE write's handshake from three cycles before the last beat to two after
    // the later of the acceptance and the HEAD move
    for (int lead = -3; lead <= ((accept_latency > head_latency) ? accept_latency : head_latency) + 2; lead++) begin
      int last_beat;
      int done;
      bit in_flight;
      bit finished;
      id = next_id;
      place(0, OP_DECODE_HARD, 0, 1, 16'(16'hF801 + lead + 3), STATUS_OK);
      hold_fetch(0, rule);
      clear_order_log();
      clear_reread_log();
      fetch_last_at = cycle + 6;
      timed_write(sq_reg(0, 'h08), 32'd6, fetch_last_at + lead, handshake, response, resp);
      wait_cycles(30);
      fetch_last_at = -1;
      last_beat = (log_fetch_last.size() != 0) ? log_fetch_last[0] : -1;
      done = -1;
      if (log_accept.size() != 0 && log_head_move.size() != 0)
        done = (log_accept[0] > log_head_move[0]) ? log_accept[0] : log_head_move[0];
      in_flight = last_beat < 0 || handshake + 1 <= last_beat;
      finished = done >= 0 && handshake + 1 > done;
      $display("order ring resize: handshake %0d cycles after the last beat, %s, answered %s", handshake - last_beat,
               in_flight ? "fetch in flight in the effect cycle" : finished ? "fetch ended before the effect cycle" :
               "fetch ending", (resp == OKAY) ? "OKAY" : "SLVERR");
      checks++;
      if (in_flight) begin
        refused_in_flight++;
        expect_eq($sformatf("%s: response with the effect cycle %0d cycles before the last beat", rule,
                            last_beat - handshake - 1), resp, SLVERR);
      end else if (finished) begin
        taken_after++;
        expect_eq($sformatf("%s: response with the effect cycle %0d cycles after the fetch ended", rule,
                            handshake + 1 - done), resp, OKAY);
      end else if (resp == OKAY) begin
        between_taken++;
      end else begin
        between_refused++;
      end

      // A taken write empties the ring, a refused one leaves HEAD past the descriptor
      if (resp == OKAY) begin
        read_expect(sq_reg(0, 'h0C), 32'd0);
        read_expect(sq_reg(0, 'h10), 32'd0);
        fw_sq_tail[0] = 0;
      end else begin
        read_expect(sq_reg(0, 'h0C), 32'(fw_sq_tail[0]));
        read_expect(sq_reg(0, 'h10), 32'(fw_sq_tail[0]));
      end
      run_until_recorded(id);
      expect_eq({rule, ": descriptor recorded"}, db[id].recorded, 1);
      expect_eq({rule, ": descriptor dispatched"}, db[id].dispatched, 1);
      if (resp != OKAY) begin
        write_ok(sq_reg(0, 'h08), 32'd6);
        fw_sq_tail[0] = 0;
      end
    end
    $display("order ring resize: %0d refused with the fetch in flight, %0d taken after it ended, %0d taken and %0d refused as it ended",
             refused_in_flight, taken_after, between_taken, between_refused);
    checks++;
    if (refused_in_flight == 0 || taken_after == 0)
      fail({rule, ": no write with the fetch in flight or none after it ended"});
    order_log = 1'b0;
    fetch_exact = 1'b0;
    fetch_accept_from = -1;
    drain_all("order ring resize");
  endtask

  // Test: the reads of a rung answered in another order than their requests, in consecutive
  // cycles and spread out, within one job and across two jobs. Each answer is matched by its id,
  // so every attempt gets each read's buffer in its place, joins the dispatch queue only after its
  // last answer and ends OK, and every buffer is released once after the job's last result
  task automatic test_order_answer_reverse();
    localparam int TRIALS = 6;
    string rule;
    int counts[RUNGS];
    int orders[TRIALS][3];
    int gaps[TRIALS];
    int reversed;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    rule = "re-read answers in another order than their requests";
    $display("test order answer reverse: %s", rule);
    counts = '{1, 4, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    orders = '{'{3, 2, 1}, '{3, 2, 1}, '{2, 3, 1}, '{3, 1, 2}, '{1, 3, 2}, '{3, 2, 1}};
    gaps = '{1, 5, 1, 1, 2, 1};
    flash_exact = 1'b1;
    flash_hold_all = 1'b1;
    pair_log = 1'b1;
    reversed = 0;
    read_reg(RR_STALE, stale_before);
    for (int trial = 0; trial < TRIALS; trial++) begin
      int jobs;
      int ids[2];
      int at;
      int last_answer[2];
      bit ready;
      pair_clear_log();

      // Rung 0 fails and rung 1 requests reads 1 to 3. The last trial runs two jobs and answers
      // the later job's reads first
      jobs = (trial == TRIALS - 1) ? 2 : 1;
      for (int j = 0; j < jobs; j++) begin
        ids[j] = next_id;
        place(2, OP_RECOVER, 0, 1, 16'(16'hF900 + 2 * trial + j), STATUS_OK, 1'b0, 1);
      end
      doorbell(2);
      for (int j = 0; j < jobs; j++) begin
        wait_until_key(8 * ids[j], 4000, 1'b0);
        answer_now(flash_req_id[ids[j]]);
      end
      ready = 1'b0;
      for (int waited = 0; waited < 6000 && !ready; waited++) begin
        wait_cycles(1);
        ready = 1'b1;
        for (int j = 0; j < jobs; j++) if (!pair_request.exists(8 * ids[j] + 3)) ready = 1'b0;
      end
      checks++;
      if (!ready) begin
        fail($sformatf("%s: trial %0d, reads 1 to 3 never requested", rule, trial));
        break;
      end

      // Answer in the trial's order, the later job first
      at = cycle + 4;
      for (int j = jobs - 1; j >= 0; j--) begin
        for (int k = 0; k < 3; k++) begin
          foreach (flash_queue[i]) begin
            if (pair_key_of_id.exists(int'(flash_queue[i].id)) &&
                pair_key_of_id[int'(flash_queue[i].id)] == 8 * ids[j] + orders[trial][k])
              flash_queue[i].due = at;
          end
          at += gaps[trial];
        end
      end
      for (int j = 0; j < jobs; j++) begin
        run_until_recorded(ids[j]);
        expect_eq($sformatf("%s: trial %0d, job recorded", rule, trial), db[ids[j]].recorded, 1);
      end
      wait_cycles(60);

      // Answers taken in the order given, each attempt after its last answer
      for (int j = 0; j < jobs; j++) begin
        last_answer[j] = -1;
        for (int r = 1; r <= 3; r++) begin
          checks++;
          if (!pair_answer.exists(8 * ids[j] + r)) fail($sformatf("%s: trial %0d, read %0d not answered", rule, trial, r));
          else if (pair_answer[8*ids[j]+r] > last_answer[j]) last_answer[j] = pair_answer[8*ids[j]+r];
        end
        expect_eq($sformatf("%s: trial %0d, attempts", rule, trial), db[ids[j]].attempts, 2);
        checks++;
        if (dispatch_cycle[ids[j]] <= last_answer[j])
          fail($sformatf("%s: trial %0d, rung 1 attempt dispatched at cycle %0d, its last answer at %0d", rule, trial,
                         dispatch_cycle[ids[j]], last_answer[j]));
        for (int r = 0; r <= 3; r++)
          expect_released($sformatf("%s: trial %0d, read %0d", rule, trial, r), buffer_addr(ids[j], r), result_cycle[ids[j]]);
      end
      expect_eq($sformatf("%s: trial %0d, releases", rule, trial), pair_release_order.size(), 4 * jobs);
      checks++;
      if (pair_answer_order.size() != 4 * jobs) begin
        fail($sformatf("%s: trial %0d, %0d answers taken", rule, trial, pair_answer_order.size()));
      end else begin
        for (int j = jobs - 1; j >= 0; j--) begin
          for (int k = 0; k < 3; k++) begin
            if (pair_answer_order[jobs+3*(jobs-1-j)+k] != 8 * ids[j] + orders[trial][k])
              fail($sformatf("%s: trial %0d, answer %0d taken out of the order given", rule, trial, k));
          end
        end
        if (jobs == 2 || orders[trial][0] == 3) reversed++;
      end
      $display("order answer reverse: trial %0d, reads %0d, %0d, %0d answered %0d cycles apart%s, attempt dispatched %0d cycles after the last answer",
               trial, orders[trial][0], orders[trial][1], orders[trial][2], gaps[trial],
               (jobs == 2) ? ", the later job first" : "", dispatch_cycle[ids[0]] - last_answer[0]);
    end
    read_reg(RR_STALE, stale_after);
    expect_eq({rule, ": stale answers"}, stale_after - stale_before, 0);
    $display("order answer reverse: %0d trials answered read 3 first or the later job first", reversed);
    checks++;
    if (reversed == 0) fail({rule, ": no trial answered in reverse order"});
    pair_log = 1'b0;
    flash_hold_all = 1'b0;
    flash_exact = 1'b0;
    drain_all("order answer reverse");
    wait_cycles(200);
    expect_eq("buffers not released after the answer reverse test", flash_held.size(), 0);
  endtask

  // Test: an ABORT write meets the answer to read 1 of a ladder that waits on reads 1 and 2 of its
  // rung 1. The answer's handshake is placed from four cycles before the abort handshake to eight
  // after it. The job completes ABORTED in every trial. An answer taken after the abort response
  // is stale, and one taken earlier may be taken or stale. Either way its buffer is released once,
  // as is the buffer of read 0 and that of read 2, whose answer comes after the record
  task automatic test_order_abort_answer();
    localparam int FIRST = -4;
    localparam int LAST = 8;
    string rule;
    int counts[RUNGS];
    int before_abort;
    int after_response;
    int between;
    int taken_count;
    rule = "abort meets a re-read answer";
    $display("test order abort answer: %s", rule);
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'd0);
    flash_exact = 1'b1;
    flash_hold_all = 1'b1;
    pair_log = 1'b1;
    before_abort = 0;
    after_response = 0;
    between = 0;
    taken_count = 0;
    for (int offset = FIRST; offset <= LAST; offset++) begin
      int id;
      int start;
      int handshake;
      int response;
      int answered;
      int stale;
      logic [15:0] tag;
      logic [15:0] read_two;
      logic [31:0] stale_before;
      logic [31:0] stale_after;
      logic [1:0] resp;
      pair_clear_log();
      read_reg(RR_STALE, stale_before);

      // Rung 0 fails, and reads 1 and 2 of rung 1 wait for their answers
      id = next_id;
      tag = 16'(16'hFC00 + offset - FIRST);
      place(1, OP_RECOVER, 0, 1, tag, STATUS_OK, 1'b0, 1);
      doorbell(1);
      wait_until_key(8 * id, 4000, 1'b0);
      answer_now(flash_req_id[id]);
      wait_until_key(8 * id + 2, 6000, 1'b0);
      checks++;
      if (!pair_request.exists(8 * id + 2)) begin
        fail($sformatf("%s: reads of rung 1 never requested", rule));
        break;
      end
      read_two = flash_req_id[id];

      // Answer read 1 offset cycles after the abort handshake
      start = cycle + 6;
      foreach (flash_queue[i]) begin
        if (pair_key_of_id.exists(int'(flash_queue[i].id)) && pair_key_of_id[int'(flash_queue[i].id)] == 8 * id + 1)
          flash_queue[i].due = start + offset;
      end
      db[id].abort_requested = 1'b1;
      timed_write(ABORT, 32'(tag), start, handshake, response, resp);
      expect_eq({rule, ": abort response"}, resp, OKAY);
      run_until_recorded(id);
      expect_eq({rule, ": job recorded"}, db[id].recorded, 1);
      expect_eq({rule, ": attempts"}, db[id].attempts, 1);

      // Read 2's answer comes after the record and is stale
      answer_now(read_two);
      wait_cycles(80);
      read_reg(RR_STALE, stale_after);
      answered = pair_answer.exists(8 * id + 1) ? pair_answer[8*id+1] : -1;
      stale = stale_after - stale_before;
      checks++;
      if (answered < 0 || !pair_answer.exists(8 * id + 2)) begin
        fail($sformatf("%s: answer to read 1 or read 2 not taken", rule));
        break;
      end
      expect_eq($sformatf("%s: answer %0d cycles after the abort handshake aimed at %0d", rule, answered - handshake,
                          offset), answered - handshake, offset);
      checks++;
      if (stale < 1 || stale > 2)
        fail($sformatf("%s: %0d stale answers with read 1 answered %0d cycles after the abort handshake", rule, stale,
                       answered - handshake));
      if (answered > response) begin
        after_response++;
        expect_eq($sformatf("%s: stale answers with read 1 answered %0d cycles after the abort response", rule,
                            answered - response), stale, 2);
      end else begin
        if (answered < handshake) before_abort++;
        else between++;
        if (stale == 1) taken_count++;
      end
      for (int r = 0; r < 3; r++)
        expect_released($sformatf("%s: read %0d", rule, r), buffer_addr(id, r), (r == 0) ? handshake : pair_answer[8*id+r]);
      expect_eq({rule, ": releases"}, pair_release_order.size(), 3);
      $display("order abort answer: read 1 answered %0d cycles after the abort handshake, response after %0d, %s",
               answered - handshake, response - handshake, (stale == 1) ? "taken" : "stale");
    end
    $display("order abort answer: %0d answers before the abort handshake, %0d up to its response (%0d taken in all before it), %0d after it",
             before_abort, between, taken_count, after_response);
    checks++;
    if (before_abort == 0 || after_response == 0)
      fail($sformatf("%s: %0d answers before the abort and %0d after its response", rule, before_abort, after_response));
    pair_log = 1'b0;
    flash_hold_all = 1'b0;
    flash_exact = 1'b0;
    drain_all("order abort answer");
    wait_cycles(200);
    expect_eq("buffers not released after the abort answer test", flash_held.size(), 0);
  endtask

  // Test: an ABORT write meets a re-read timeout and, in a second sweep, an error answer, both to
  // read 0 of a ladder. With RR_TIMEOUT at 100 the abort handshake is placed from 94 to 110
  // cycles after the read's acceptance. The job completes ABORTED when the abort response comes
  // fewer than RR_TIMEOUT cycles after the acceptance and UNCORRECTABLE with RR_TIMEOUT when the
  // handshake comes RR_TIMEOUT + 8 or more cycles after it, with one cut between the two. The error
  // answer is then placed from two cycles before the abort handshake to eight after it, and the job
  // completes ABORTED when the answer comes after the abort response, and ABORTED or with RR_ERROR
  // before it. Each sweep must reach both ends
  task automatic test_order_abort_timeout();
    localparam int TIMEOUT_CYCLES = 100;
    string rule;
    int counts[RUNGS];
    int aborted_low;
    int timed_out_high;
    int cut_breaks;
    int error_after;
    int error_before;
    bit seen_timeout;
    rule = "abort meets a re-read timeout or error answer";
    $display("test order abort timeout: %s", rule);
    counts = '{1, 3, 0, 0, 0, 0, 0};
    load_ladder(counts);
    write_ok(RR_TIMEOUT, 32'(TIMEOUT_CYCLES));
    flash_late_cycles = 400;
    flash_slow_cycles = 1000000;
    flash_exact = 1'b1;
    pair_log = 1'b1;
    aborted_low = 0;
    timed_out_high = 0;
    cut_breaks = 0;
    error_after = 0;
    error_before = 0;
    seen_timeout = 1'b0;

    // Sweep 0 meets the timeout, sweep 1 the error answer, which comes with timeouts off
    for (int sweep = 0; sweep < 2; sweep++) begin
      if (sweep == 1) write_ok(RR_TIMEOUT, 32'd0);
      for (int offset = (sweep == 0) ? TIMEOUT_CYCLES - 6 : -2; offset <= ((sweep == 0) ? TIMEOUT_CYCLES + 10 : 8);
           offset++) begin
        int id;
        int accepted;
        int start;
        int handshake;
        int response;
        int answered;
        logic [15:0] tag;
        logic [1:0] resp;
        pair_clear_log();
        id = next_id;
        tag = 16'(16'hFE00 + 32 * sweep + offset - ((sweep == 0) ? TIMEOUT_CYCLES - 6 : -2));
        if (sweep == 0) begin
          place(1, OP_RECOVER, 0, 1, tag, STATUS_OK, 1'b0, 1, -1, 0);
        end else begin
          place(1, OP_RECOVER, 0, 1, tag, STATUS_OK, 1'b0, 1, 0);
          db[id].slow_read = 0;
        end
        doorbell(1);
        wait_until_key(8 * id, 4000, 1'b0);
        checks++;
        if (!pair_request.exists(8 * id)) begin
          fail($sformatf("%s: read 0 never requested", rule));
          break;
        end
        accepted = pair_request[8*id];

        // Abort offset cycles after the acceptance, or answer with the error offset cycles after the
        // abort handshake
        start = (sweep == 0) ? accepted + offset : cycle + 6;
        if (sweep == 1) begin
          foreach (flash_queue[i]) begin
            if (pair_key_of_id.exists(int'(flash_queue[i].id)) && pair_key_of_id[int'(flash_queue[i].id)] == 8 * id)
              flash_queue[i].due = start + offset;
          end
        end
        db[id].abort_requested = 1'b1;
        timed_write(ABORT, 32'(tag), start, handshake, response, resp);
        expect_eq({rule, ": abort response"}, resp, OKAY);
        run_until_recorded(id);
        expect_eq({rule, ": job recorded"}, db[id].recorded, 1);
        expect_eq({rule, ": attempts"}, db[id].attempts, 0);
        if (sweep == 0) begin
          expect_eq($sformatf("%s: abort handshake %0d cycles after the read's acceptance, aimed at %0d", rule,
                              handshake - accepted, offset), handshake - accepted, offset);
          $display("order abort timeout: abort handshake %0d cycles after read 0's acceptance, response after %0d, %s",
                   handshake - accepted, response - accepted, db[id].recorded_aborted ? "ABORTED" : "RR_TIMEOUT");
          if (response - accepted < TIMEOUT_CYCLES) begin
            aborted_low++;
            expect_eq($sformatf("%s: ABORTED with the abort response %0d cycles after the acceptance", rule,
                                response - accepted), db[id].recorded_aborted, 1);
          end
          if (handshake - accepted >= TIMEOUT_CYCLES + 8) begin
            timed_out_high++;
            expect_eq($sformatf("%s: RR_TIMEOUT with the abort handshake %0d cycles after the acceptance", rule,
                                handshake - accepted), db[id].recorded_aborted, 0);
          end
          if (seen_timeout && db[id].recorded_aborted) cut_breaks++;
          if (!db[id].recorded_aborted) seen_timeout = 1'b1;
        end else begin
          answered = pair_answer.exists(8 * id) ? pair_answer[8*id] : -1;
          checks++;
          if (answered < 0) begin
            fail($sformatf("%s: error answer not taken", rule));
          end else begin
            $display("order abort timeout: error answer %0d cycles after the abort handshake, response after %0d, %s",
                     answered - handshake, response - handshake, db[id].recorded_aborted ? "ABORTED" : "RR_ERROR");
            if (answered > response) begin
              error_after++;
              expect_eq($sformatf("%s: ABORTED with the error answer %0d cycles after the abort response", rule,
                                  answered - response), db[id].recorded_aborted, 1);
            end else if (answered < handshake) begin
              error_before++;
            end
          end
        end
        wait_cycles((sweep == 0) ? 420 : 20);
      end
    end
    $display("order abort timeout: %0d trials ABORTED below RR_TIMEOUT, %0d timed out from RR_TIMEOUT + 8, %0d error answers before the abort and %0d after its response",
             aborted_low, timed_out_high, error_before, error_after);
    expect_eq({rule, ": ABORTED trials after a timed-out one"}, cut_breaks, 0);
    checks++;
    if (aborted_low == 0 || timed_out_high == 0 || error_before == 0 || error_after == 0)
      fail({rule, ": a sweep did not reach both of its ends"});
    pair_log = 1'b0;
    flash_exact = 1'b0;
    flash_late_cycles = 0;
    flash_slow_cycles = 0;
    write_ok(RR_TIMEOUT, 32'd0);
    drain_all("order abort timeout");
    wait_cycles(200);
    expect_eq("buffers not released after the abort timeout test", flash_held.size(), 0);
  endtask

  // Test: a CQ_HEAD write that leaves one record unacknowledged meets the coalescing timer reaching
  // COAL_TIME. The write's effect cycle is placed from seven cycles before to one cycle after the
  // cycle in which irq rose without a write. Every write restarts the timer, so irq must be low from
  // four cycles after the effect cycle until COAL_TIME cycles after it and high again four cycles
  // later. Trials in which irq rose before the write took effect and trials in which it did not
  // must both occur
  task automatic test_order_head_timer();
    localparam int TIME = 200;
    localparam int FIRST = -7;
    localparam int LAST = 1;
    string rule;
    int rise_delay;
    int expired_first;
    int restarted_first;
    logic [31:0] value;
    rule = "CQ_HEAD write meets the coalescing timer";
    $display("test order head timer: %s", rule);
    drain_all("order head timer, before");
    write_ok(IRQ_ENABLE, 32'h1);
    write_ok(COAL_COUNT, 32'd100);
    write_ok(COAL_TIME, 32'(TIME));
    order_log = 1'b1;
    rise_delay = -1;
    expired_first = 0;
    restarted_first = 0;

    // Trial FIRST - 1 measures the cycles from the first record's CQ_TAIL move to irq
    for (int offset = FIRST - 1; offset <= LAST; offset++) begin
      int moved;
      int rise;
      int handshake;
      int response;
      int effect;
      int taken;
      int low_late;
      int high_at;
      int since;
      bit rose_early;
      logic [1:0] resp;
      clear_order_log();
      place(3, OP_DECODE_HARD, 0, 1, 16'(16'hFA00 + 2 * (offset - FIRST + 1)), STATUS_OK);
      place(3, OP_DECODE_HARD, 0, 1, 16'(16'hFA01 + 2 * (offset - FIRST + 1)), STATUS_OK);
      doorbell(3);
      since = cycle;
      while (log_tail.size() == 0 && cycle - since < 4000) wait_cycles(1);
      checks++;
      if (log_tail.size() == 0) begin
        fail($sformatf("%s: no record landed", rule));
        break;
      end

      // CQ_TAIL shows a move in the cycle after it is made
      moved = log_tail[0] - 1;
      if (offset < FIRST) begin
        while (!irq && cycle - moved < TIME + 100) wait_cycles(1);
        rise_delay = cycle - moved;
        $display("order head timer: irq rose %0d cycles after the first record's CQ_TAIL move", rise_delay);
        checks++;
        if (!irq || rise_delay <= TIME || rise_delay > TIME + 5)
          fail($sformatf("%s: irq after %0d cycles with COAL_TIME %0d", rule, rise_delay, TIME));
        drain_all("order head timer, measure");
        wait_cycles(8);
        continue;
      end
      rise = moved + rise_delay;
      while (log_tail.size() < 2 && cycle < rise - 20) wait_cycles(1);
      checks++;
      if (log_tail.size() < 2) begin
        fail($sformatf("%s: second record landed too late for offset %0d", rule, offset));
        drain_all("order head timer, late");
        continue;
      end

      // Acknowledge the first record only, with the effect cycle offset cycles from the rise
      read_new_records(taken);
      expect_eq({rule, ": records read"}, taken, 2);
      rose_early = 1'b0;
      low_late = 0;
      high_at = -1;
      fork
        timed_write(CQ_HEAD, 32'((fw_cq_head + fw_cq_size - 1) % fw_cq_size), rise + offset - 1, handshake, response,
                    resp);
        begin
          while (cycle < rise + offset + TIME + 30) begin
            @(negedge clk);
            if (irq && cycle <= rise + offset + 4) rose_early = 1'b1;
            if (irq && cycle >= rise + offset + 5 && cycle <= rise + offset + TIME) low_late++;
            if (irq && high_at < 0 && cycle > rise + offset + TIME) high_at = cycle;
          end
        end
      join
      effect = handshake + 1;
      expect_eq({rule, ": write response"}, resp, OKAY);
      expect_eq($sformatf("%s: effect cycle aimed %0d cycles from the rise", rule, offset), effect - rise, offset);
      if (rose_early) expired_first++;
      else restarted_first++;
      $display("order head timer: effect cycle %0d cycles from the rise, irq %s before it, high again %0d cycles after it",
               effect - rise, rose_early ? "rose" : "stayed low", high_at - effect);

      // The restarted timer holds irq low, then raises it COAL_TIME cycles after the write
      expect_eq($sformatf("%s: cycles with irq high after the effect cycle %0d cycles from the rise", rule, offset),
                low_late, 0);
      checks++;
      if (high_at < 0 || high_at > effect + TIME + 5)
        fail($sformatf("%s: irq high again %0d cycles after the effect cycle %0d cycles from the rise", rule,
                       high_at - effect, offset));
      read_reg(IRQ_STATUS, value);
      expect_eq({rule, ": IRQ_STATUS.CPL with one record"}, value[0], 1);
      write_ok(CQ_HEAD, 32'(fw_cq_head));
      wait_cycles(8);
      expect_eq({rule, ": irq with every record acknowledged"}, irq, 0);
    end
    $display("order head timer: irq rose before the write took effect in %0d trials and not in %0d", expired_first,
             restarted_first);
    checks++;
    if (expired_first == 0 || restarted_first == 0)
      fail($sformatf("%s: the timer reached COAL_TIME first in %0d trials and the write came first in %0d", rule,
                     expired_first, restarted_first));
    order_log = 1'b0;
    write_ok(COAL_COUNT, 32'd1);
    write_ok(COAL_TIME, 32'd0);
    write_ok(IRQ_ENABLE, 32'h0);
  endtask

  // Test: COAL_TIME and COAL_COUNT written while one record is unacknowledged. COAL_TIME is raised
  // from 200 to 300 with the effect cycle from seven cycles before to one cycle after the cycle in
  // which irq rose without a write, so the write meets the timer reaching the old value. The timer
  // keeps counting, so irq must be low from four cycles after the effect cycle and rise again 300
  // cycles after the record's CQ_TAIL move, within the four cycles the interrupt may take. Then
  // COAL_COUNT is lowered from 100 to 1 before the timer runs out, and irq must rise within four
  // cycles after the effect cycle and not before it
  task automatic test_order_coalescing_write();
    localparam int TIME = 200;
    localparam int LONGER = 300;
    localparam int FIRST = -7;
    localparam int LAST = 1;
    string rule;
    int rise_delay;
    int expired_first;
    int written_first;
    rule = "COAL_TIME or COAL_COUNT written with a record unacknowledged";
    $display("test order coalescing write: %s", rule);
    drain_all("order coalescing write, before");
    write_ok(IRQ_ENABLE, 32'h1);
    write_ok(COAL_COUNT, 32'd100);
    order_log = 1'b1;
    rise_delay = -1;
    expired_first = 0;
    written_first = 0;

    // Offset FIRST - 1 measures the cycles from the record's CQ_TAIL move to irq, and offset LAST + 1
    // lowers COAL_COUNT
    for (int offset = FIRST - 1; offset <= LAST + 1; offset++) begin
      int moved;
      int rise;
      int handshake;
      int response;
      int effect;
      int early;
      int low_late;
      int high_at;
      int since;
      bit rose_early;
      string early_seen;
      string rise_seen;
      logic [1:0] resp;
      write_ok(COAL_TIME, 32'(TIME));
      clear_order_log();
      submit(3, OP_DECODE_HARD, 0, 1, 16'(16'hFD00 + offset - FIRST + 1), STATUS_OK);
      since = cycle;
      while (log_tail.size() == 0 && cycle - since < 4000) wait_cycles(1);
      checks++;
      if (log_tail.size() == 0) begin
        fail($sformatf("%s: no record landed", rule));
        break;
      end
      moved = log_tail[0] - 1;
      if (offset < FIRST) begin
        while (!irq && cycle - moved < TIME + 100) wait_cycles(1);
        rise_delay = cycle - moved;
        $display("order coalescing write: irq rose %0d cycles after the record's CQ_TAIL move", rise_delay);
        checks++;
        if (!irq || rise_delay <= TIME || rise_delay > TIME + 5)
          fail($sformatf("%s: irq after %0d cycles with COAL_TIME %0d", rule, rise_delay, TIME));
        drain_all("order coalescing write, measure");
        wait_cycles(8);
        continue;
      end
      rise = moved + rise_delay;
      early = 0;
      low_late = 0;
      high_at = -1;
      rose_early = 1'b0;

      // Lower COAL_COUNT to 1 well before the timer
      if (offset > LAST) begin
        fork
          timed_write(COAL_COUNT, 32'd1, moved + 40, handshake, response, resp);
          begin
            while (cycle < moved + 80) begin
              @(negedge clk);
              if (irq && cycle <= moved + 41) early++;
              if (irq && high_at < 0) high_at = cycle;
            end
          end
        join
        effect = handshake + 1;
        expect_eq({rule, ": COAL_COUNT write response"}, resp, OKAY);
        if (high_at < 0) rise_seen = "irq did not rise after the effect cycle";
        else rise_seen = $sformatf("irq high %0d cycles after the effect cycle", high_at - effect);
        $display("order coalescing write: COAL_COUNT lowered to 1, %s", rise_seen);
        expect_eq({rule, ": cycles with irq high before COAL_COUNT took effect"}, early, 0);
        checks++;
        if (high_at < 0 || high_at > effect + 5 || high_at <= effect) fail($sformatf("%s: %s", rule, rise_seen));
        drain_all("order coalescing write, count");
        write_ok(COAL_COUNT, 32'd100);
        wait_cycles(8);
        continue;
      end

      // Raise COAL_TIME with the effect cycle offset cycles from the rise
      fork
        timed_write(COAL_TIME, 32'(LONGER), rise + offset - 1, handshake, response, resp);
        begin
          while (cycle < moved + LONGER + 30) begin
            @(negedge clk);
            if (irq && cycle <= rise + offset + 4) rose_early = 1'b1;
            if (irq && cycle >= rise + offset + 5 && cycle <= moved + LONGER) low_late++;
            if (irq && high_at < 0 && cycle > moved + LONGER) high_at = cycle;
          end
        end
      join
      effect = handshake + 1;
      expect_eq({rule, ": COAL_TIME write response"}, resp, OKAY);
      expect_eq($sformatf("%s: effect cycle aimed %0d cycles from the rise", rule, offset), effect - rise, offset);
      if (rose_early) expired_first++;
      else written_first++;
      if (rose_early) early_seen = "rose";
      else early_seen = "stayed low";
      if (high_at < 0) rise_seen = $sformatf("did not rise again within %0d cycles of the move", LONGER + 30);
      else rise_seen = $sformatf("high again %0d cycles after the move", high_at - moved);
      $display("order coalescing write: effect cycle %0d cycles from the rise, irq %s before it, %s", effect - rise,
               early_seen, rise_seen);
      expect_eq($sformatf("%s: cycles with irq high under the new COAL_TIME, effect cycle %0d cycles from the rise", rule,
                          offset), low_late, 0);
      checks++;
      if (high_at < 0 || high_at > moved + LONGER + 5)
        fail($sformatf("%s: with COAL_TIME raised to %0d, irq %s", rule, LONGER, rise_seen));
      drain_all("order coalescing write, time");
      wait_cycles(8);
      expect_eq({rule, ": irq with every record acknowledged"}, irq, 0);
    end
    $display("order coalescing write: irq rose before the COAL_TIME write took effect in %0d trials and not in %0d",
             expired_first, written_first);
    checks++;
    if (expired_first == 0 || written_first == 0)
      fail($sformatf("%s: the timer reached COAL_TIME first in %0d trials and the write came first in %0d", rule,
                     expired_first, written_first));
    order_log = 1'b0;
    write_ok(COAL_COUNT, 32'd1);
    write_ok(COAL_TIME, 32'd0);
    write_ok(IRQ_ENABLE, 32'h0);
  endtask

  // Test: a reset in mid-traffic with a register write and a read in progress, and a write and a
  // read offered from the first cycle after rst_n rises and held until taken. The accesses in
  // progress get no response. No port takes a transfer or offers one while rst_n is low and in the
  // first cycle after it rises. The bench drives the units' reset without the subsystem's reset
  // synchronizer, so the three cycles of the interface specification are left to the subsystem
  // tests. Both new accesses are then taken and answered, the read with the reset value and the
  // write taking effect
  task automatic test_order_reset_access();
    string rule;
    int first;
    int quiet_bad;
    int write_handshake;
    int write_response;
    int read_handshake;
    int read_response;
    int stray;
    logic [31:0] status;
    logic [31:0] rdata;
    logic [1:0] bresp;
    rule = "register access in progress at a reset and in the first cycle after it";
    $display("test order reset access: %s", rule);
    for (int i = 0; i < 16; i++) place(i % RINGS, OP_DECODE_HARD, 0, 1, 16'(16'hFB00 + i), STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(120);

    // Halt, wait for IDLE, then leave a write and a read without their responses
    write_ok(CTRL, 32'h3);
    status = '0;
    first = cycle;
    while (!status[0] && cycle - first < TIMEOUT) read_reg(STATUS, status);
    expect_eq({rule, ": IDLE before the reset"}, status[0], 1);
    read_reg(STATUS, status);
    expect_eq({rule, ": jobs in the table at the reset"}, status[22:16] != 0, 1);
    drive_phase();
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = COAL_TIME;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'h0000_0555;
    s_axil_wstrb   = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = ID;
    write_handshake = -1;
    read_handshake = -1;
    for (int step = 0; step < 50 && (write_handshake < 0 || read_handshake < 0); step++) begin
      @(negedge clk);
      if (write_handshake < 0 && s_axil_awready && s_axil_wready) write_handshake = cycle;
      if (read_handshake < 0 && s_axil_arready) read_handshake = cycle;
      drive_phase();
      if (write_handshake >= 0) begin
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
      end
      if (read_handshake >= 0) s_axil_arvalid = 1'b0;
    end
    checks++;
    if (write_handshake < 0 || read_handshake < 0) fail({rule, ": write or read before the reset not taken"});
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    wait_cycles(3);
    checks++;
    if (!s_axil_bvalid || !s_axil_rvalid) fail({rule, ": write and read not answered before the reset"});

    // Reset with the responses still offered, and take any response from then on
    rst_n = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    quiet_bad = 0;
    stray = 0;
    repeat (3) begin
      @(negedge clk);
      if (s_axil_bvalid || s_axil_rvalid) stray++;
      if (s_axil_awready || s_axil_wready || s_axil_arready || rr_req_valid || rr_rsp_ready || rr_rel_valid || irq)
        quiet_bad++;
      drive_phase();
    end

    // Offer a write and a read from the first cycle after rst_n rises
    rst_n = 1'b1;
    first = cycle;
    for (int i = 0; i < DESCS; i++) db[i].used = 1'b0;
    next_id          = 0;
    outstanding      = 0;
    fw_slot_valid    = '0;
    job_held         = '0;
    fw_ladder_length = 0;
    fw_epoch         = '0;
    clear_expected_statistics();
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = COAL_TIME;
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'h0000_1234;
    s_axil_wstrb   = 4'hF;
    s_axil_bready  = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = COAL_COUNT;
    write_handshake = -1;
    write_response = -1;
    read_handshake = -1;
    read_response = -1;
    bresp = SLVERR;
    rdata = '0;
    for (int step = 0; step < 60 && (write_response < 0 || read_response < 0); step++) begin
      @(negedge clk);
      if (cycle == first) begin
        if (s_axil_awready || s_axil_wready || s_axil_arready || rr_req_valid || rr_rsp_ready || rr_rel_valid || irq)
          quiet_bad++;
      end
      if (write_handshake < 0 && s_axil_awready && s_axil_wready) write_handshake = cycle;
      else if (write_handshake < 0 && s_axil_bvalid) stray++;
      else if (write_handshake >= 0 && write_response < 0 && s_axil_bvalid) begin
        write_response = cycle;
        bresp = s_axil_bresp;
      end
      if (read_handshake < 0 && s_axil_arready) read_handshake = cycle;
      else if (read_handshake < 0 && s_axil_rvalid) stray++;
      else if (read_handshake >= 0 && read_response < 0 && s_axil_rvalid) begin
        read_response = cycle;
        rdata = s_axil_rdata;
      end
      drive_phase();
      if (write_handshake >= 0) begin
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
      end
      if (read_handshake >= 0) s_axil_arvalid = 1'b0;
      if (write_response >= 0) s_axil_bready = 1'b0;
      if (read_response >= 0) s_axil_rready = 1'b0;
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_rready  = 1'b0;
    $display("order reset access: write taken %0d and read taken %0d cycles after rst_n rose, answered after %0d and %0d",
             write_handshake - first, read_handshake - first, write_response - first, read_response - first);
    expect_eq({rule, ": port transfers or offers in reset and the first cycle after it"}, quiet_bad, 0);
    expect_eq({rule, ": responses to accesses from before the reset"}, stray, 0);
    checks++;
    if (write_handshake < 0 || read_handshake < 0 || write_response < 0 || read_response < 0) begin
      fail({rule, ": access offered in the first cycle after the reset not answered"});
    end else begin
      checks++;
      if (write_handshake == first || read_handshake == first)
        fail({rule, ": access taken in the first cycle after the reset"});
      expect_eq({rule, ": write response"}, bresp, OKAY);
      expect_eq({rule, ": COAL_COUNT read after the reset"}, rdata, 1);
    end
    read_expect(COAL_TIME, 32'h0000_1234);
    read_expect(CTRL, 0);
    read_expect(STATUS, 0);
    write_ok(COAL_TIME, 32'd0);
    bring_up();
  endtask

  // Test: read back the ring, interrupt and staging registers
  task automatic test_register_readback();
    logic [31:0] saved;
    logic [31:0] lo;
    logic [ 1:0] resp;
    $display("test register readback: ring, interrupt, staging and HI counter words");

    // Ring registers hold what firmware wrote
    for (int r = 0; r < RINGS; r++) begin
      read_expect(sq_reg(r, 'h04), 32'((SQ_BASE + SQ_STRIDE * longint'(r)) >> 32));
      read_expect(sq_reg(r, 'h08), 32'($clog2(fw_sq_size[r])));
    end
    read_expect(CQ_BASE_HI, 32'(CQ_BASE >> 32));
    read_expect(CQ_SIZE, 32'($clog2(fw_cq_size)));
    read_expect(CQ_HEAD, 32'(fw_cq_head));

    // Interrupt enables read back, then the old value returns
    axil_read(IRQ_ENABLE, saved, resp);
    expect_eq("IRQ_ENABLE read", resp, OKAY);
    write_ok(IRQ_ENABLE, 32'h2);
    read_expect(IRQ_ENABLE, 32'h2);
    write_ok(IRQ_ENABLE, 32'h1);
    read_expect(IRQ_ENABLE, 32'h1);
    write_ok(IRQ_ENABLE, saved);

    // Staged decode fields and coefficients read back
    write_ok(STG_DECODE, 32'd17 | (32'd5 << 8) | (32'd21 << 16));
    read_expect(STG_DECODE, 32'd17 | (32'd5 << 8) | (32'd21 << 16));
    for (int r = 0; r < 2; r++) begin
      for (int w = 0; w < 6; w++) begin
        write_ok(staged_coef(r, w), {8'(6'h3F - 6'(w)), 8'(6'(r + 1)), 8'(6'(w + 9)), 8'(6'(8 * r + w + 1))});
        read_expect(staged_coef(r, w), {8'(6'h3F - 6'(w)), 8'(6'(r + 1)), 8'(6'(w + 9)), 8'(6'(8 * r + w + 1))});
      end
    end

    // A HI word read after the LO word of another counter gives the current
    // bits 47:32, which are 0 this far below 2^32 events
    axil_read(STAT_ZERO_TO_ONE_LO, lo, resp);
    expect_eq("STAT_ZERO_TO_ONE_LO read", resp, OKAY);
    read_expect(STAT_ONE_TO_ZERO_LO + 16'h4, 0);
    read_expect(STAT_CORE_BUSY_LO + 16'h4, 0);
  endtask

  // Bring the subsystem to a running state
  task automatic bring_up();
    for (int r = 0; r < RINGS; r++) setup_sq(r, (r == 1) ? 4 : 6, 1);
    setup_cq(5);
    load_slot(0, 24, 64, 7);
    load_slot(1, 12, 128, 30);
    load_slot(2, 24, 64, 11);
    load_slot(3, 16, 96, 2);
    write_ok(CTRL, 32'h1);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("host unit testbench, %0d cores, seed %0d", CORES, seed);
    s_axil_awvalid = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = '0;
    s_axil_rready  = 1'b0;
    rst_n          = 1'b0;
    wait_cycles(5);

    // An access offered in the first cycle after reset waits
    rst_n          = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = ID;
    @(negedge clk);
    expect_eq("read taken in first cycle after reset", s_axil_arready, 0);
    drive_phase();
    s_axil_arvalid = 1'b0;

    test_registers();
    reset_subsystem();
    test_slots();
    bring_up();
    test_traffic(300);
    test_weights();
    test_slot_busy();
    test_abort();
    test_fetch_error();
    test_cpl_error();
    test_coalescing();
    test_statistics();
    test_resize();
    test_ladder();
    test_recover(150);
    test_recover_abort();
    test_recover_abort_issue();
    test_recover_error_pair();
    test_recover_abort_decided();
    test_recover_offer_held();
    test_recover_slow_head();
    test_recover_alias();
    test_recover_reserved_gen();
    test_recover_late_timeout();
    test_recover_halt();
    test_recover_reset_reserved();
    test_cpl_ring_late();
    test_cpl_resize_irq();
    test_recover_timeout_shortened();
    test_order_err_clear();
    test_order_idle_restart();
    test_order_timeout_write();
    test_order_head_past_tail();
    test_order_abort_accept();
    test_order_recover_accept();
    test_order_timeout_answer();
    test_order_enable_burst();
    test_order_error_cycles();
    test_order_error_timeout();
    test_order_release_full();
    test_order_head_landing();
    test_order_stat_clear();
    test_order_stat_read();
    test_order_doorbell_fetch();
    test_order_entries_held();
    test_order_read_write();
    test_order_write_pair();
    test_order_full_table();
    test_order_doorbell_stopped();
    test_order_slot_accept(1'b0);
    test_order_slot_accept(1'b1);
    test_order_halt_request();
    test_order_weight_visit();
    test_order_visit_empty();
    test_order_weight_zero();
    test_order_ladder_offer();
    test_order_two_ladders();
    test_order_ring_resize();
    test_order_answer_reverse();
    test_order_abort_answer();
    test_order_abort_timeout();
    test_order_head_timer();
    test_order_coalescing_write();
    test_order_reset_access();
    test_register_readback();

    // Reset under traffic after the halt sequence
    $display("test reset: halt, idle, reset mid-traffic");
    for (int i = 0; i < 30; i++)
    place(i % RINGS, OP_DECODE_HARD, 0, 1, 16'(16'hD000 + i), STATUS_OK);
    for (int r = 0; r < RINGS; r++) doorbell(r);
    wait_cycles(150);
    reset_subsystem();
    read_expect(CTRL, 0);
    read_expect(STATUS, 0);
    read_expect(SLOT_VALID, 0);
    read_expect(sq_reg(0, 'h0C), 0);
    read_expect(llr_reg(7, 0), 0);
    bring_up();
    test_traffic(100);
    test_full_ring();
    wait_cycles(8);
    check_statistics("end of run", 0);

    $display("host: attempts joined the dispatch queue at most %0d cycles after their last answer",
             join_latency_run_max);
    $display("host: run ended after %0d cycles", cycle);
    $display("RESULT: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

  // End a hung run after 800,000 cycles, almost three times the longest whole run
  // (284,695 cycles, small build, seed 7)
  initial begin
    #(2 * 800000);
    $display("ERROR: global timeout");
    $display("RESULT: %0d passed, %0d failed", checks - errors, errors + 1);
    $finish;
  end

endmodule
