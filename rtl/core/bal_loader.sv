// Frame loader

module bal_loader
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned ROW_BITS = build_row_bits(BUILD),
    localparam int unsigned ADDR_BITS = build_intrinsic_addr_bits(BUILD)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               ctrl_load_valid,
    output logic                                               ctrl_load_ready,
    input  load_cmd_t                                          ctrl_load,
    input  logic                                               ctrl_load_abort,
    output logic                                               load_ctrl_done_valid,
    input  logic                                               load_ctrl_done_ready,
    output load_done_t                                         load_ctrl_done,
    output logic       [    LLR_TABLE_BITS-1:0]                core_regs_table_sel,
    input  llr_table_t                                         regs_core_table,
    output logic                                               core_dma_rd_req_valid,
    input  logic                                               core_dma_rd_req_ready,
    output dma_req_t                                           core_dma_rd_req,
    input  logic                                               dma_core_rd_valid,
    output logic                                               dma_core_rd_ready,
    input  logic       [     AXI_DATA_BITS-1:0]                dma_core_rd_data,
    input  logic                                               dma_core_rd_last,
    input  logic                                               dma_core_rd_error,
    output logic                                               load_intrinsic_wr_valid,
    output logic       [INTRINSIC_BUF_BITS-1:0]                load_intrinsic_wr_buf,
    output logic       [             BANKS-1:0]                load_intrinsic_wr_bank_en,
    output logic       [             BANKS-1:0][ADDR_BITS-1:0] load_intrinsic_wr_addr,
    output couple_t    [             BANKS-1:0][        P-1:0] load_intrinsic_wr_data,
    output logic                                               load_channel_hd_wr_valid,
    output logic       [      DEC_BUF_BITS-1:0]                load_channel_hd_wr_buf,
    output logic       [         BANK_BITS-1:0]                load_channel_hd_wr_bank,
    output logic       [          ROW_BITS-1:0]                load_channel_hd_wr_row,
    output logic       [                 P-1:0][  GF_BITS-1:0] load_channel_hd_wr_data
);

  localparam int unsigned WORDS = (N_MAX * GF_BITS) / AXI_DATA_BITS;
  localparam int unsigned WORD_BITS = $clog2(WORDS);
  localparam int unsigned GROUPS = build_groups(BUILD);
  localparam int unsigned GROUP_BITS = $clog2(GROUPS);
  localparam int unsigned LANE_BITS = GF_BITS * REGION_BITS + 1;

  // Command and phase state
  logic                                                       phase_abort;
  logic                                                       fetch_start;
  logic       [       READ_COUNT_BITS-1:0]                    fetch_reads;
  logic       [             READS_MAX-1:0][AXI_ADDR_BITS-1:0] fetch_src;
  logic       [        DMA_BYTES_BITS-1:0]                    fetch_bytes;
  logic                                                       fetch_single_beat;
  logic                                                       fetch_done;
  logic                                                       fetch_error;
  logic                                                       gather_start;
  logic       [                Z_BITS-1:0]                    gather_z;
  logic       [               DC_BITS-1:0]                    gather_dc;
  logic       [GROUPS_PER_COLUMN_BITS-1:0]                    gather_width;
  logic       [          SYM_IDX_BITS-1:0]                    gather_info;
  logic                                                       gather_done;
  logic                                                       sweep_start;
  logic       [ GROUPS_PER_FRAME_BITS-1:0]                    sweep_groups;
  logic       [             BANK_BITS-1:0]                    sweep_banks;
  llr_table_t                                                 sweep_table;
  logic       [    INTRINSIC_BUF_BITS-1:0]                    sweep_intrinsic_buf;
  logic       [          DEC_BUF_BITS-1:0]                    sweep_dec_buf;
  logic                                                       sweep_done;

  // Count memory ports
  logic                                                       fetch_count_rd_enable;
  logic       [             WORD_BITS-1:0]                    fetch_count_rd_addr;
  logic                                                       gather_count_rd_enable;
  logic       [             WORD_BITS-1:0]                    gather_count_rd_addr;
  logic       [         AXI_DATA_BITS-1:0][  REGION_BITS-1:0] count_rd_data;
  logic                                                       count_wr_enable;
  logic       [             WORD_BITS-1:0]                    count_wr_addr;
  logic       [         AXI_DATA_BITS-1:0][  REGION_BITS-1:0] count_wr_data;

  // Group memory ports
  logic                                                       group_wr_enable;
  logic       [            GROUP_BITS-1:0]                    group_wr_addr;
  logic       [                     P-1:0][    LANE_BITS-1:0] group_wr_data;
  logic                                                       group_rd_enable;
  logic       [            GROUP_BITS-1:0]                    group_rd_addr;
  logic       [                     P-1:0][    LANE_BITS-1:0] group_rd_data;

  // Sequence the phases
  bal_loader_control #(
      .BUILD(BUILD)
  ) u_control (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_load_valid       (ctrl_load_valid),
      .ctrl_load_ready       (ctrl_load_ready),
      .ctrl_load             (ctrl_load),
      .ctrl_load_abort       (ctrl_load_abort),
      .load_ctrl_done_valid  (load_ctrl_done_valid),
      .load_ctrl_done_ready  (load_ctrl_done_ready),
      .load_ctrl_done        (load_ctrl_done),
      .core_regs_table_sel   (core_regs_table_sel),
      .regs_core_table       (regs_core_table),
      .phase_abort           (phase_abort),
      .fetch_start           (fetch_start),
      .fetch_reads           (fetch_reads),
      .fetch_src             (fetch_src),
      .fetch_bytes           (fetch_bytes),
      .fetch_single_beat     (fetch_single_beat),
      .fetch_done            (fetch_done),
      .fetch_error           (fetch_error),
      .fetch_count_rd_enable (fetch_count_rd_enable),
      .fetch_count_rd_addr   (fetch_count_rd_addr),
      .count_rd_data         (count_rd_data),
      .count_wr_enable       (count_wr_enable),
      .count_wr_addr         (count_wr_addr),
      .count_wr_data         (count_wr_data),
      .gather_start          (gather_start),
      .gather_z              (gather_z),
      .gather_dc             (gather_dc),
      .gather_width          (gather_width),
      .gather_info           (gather_info),
      .gather_done           (gather_done),
      .gather_count_rd_enable(gather_count_rd_enable),
      .gather_count_rd_addr  (gather_count_rd_addr),
      .group_wr_enable       (group_wr_enable),
      .group_wr_addr         (group_wr_addr),
      .group_wr_data         (group_wr_data),
      .sweep_start           (sweep_start),
      .sweep_groups          (sweep_groups),
      .sweep_banks           (sweep_banks),
      .sweep_table           (sweep_table),
      .sweep_intrinsic_buf   (sweep_intrinsic_buf),
      .sweep_dec_buf         (sweep_dec_buf),
      .sweep_done            (sweep_done),
      .group_rd_enable       (group_rd_enable),
      .group_rd_addr         (group_rd_addr),
      .group_rd_data         (group_rd_data)
  );

  // Read and combine the frame
  bal_loader_fetch #(
      .WORDS(WORDS)
  ) u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fetch_start          (fetch_start),
      .fetch_reads          (fetch_reads),
      .fetch_src            (fetch_src),
      .fetch_bytes          (fetch_bytes),
      .fetch_single_beat    (fetch_single_beat),
      .fetch_abort          (phase_abort),
      .fetch_done           (fetch_done),
      .fetch_error          (fetch_error),
      .core_dma_rd_req_valid(core_dma_rd_req_valid),
      .core_dma_rd_req_ready(core_dma_rd_req_ready),
      .core_dma_rd_req      (core_dma_rd_req),
      .dma_core_rd_valid    (dma_core_rd_valid),
      .dma_core_rd_ready    (dma_core_rd_ready),
      .dma_core_rd_data     (dma_core_rd_data),
      .dma_core_rd_last     (dma_core_rd_last),
      .dma_core_rd_error    (dma_core_rd_error),
      .count_rd_enable      (fetch_count_rd_enable),
      .count_rd_addr        (fetch_count_rd_addr),
      .count_rd_data        (count_rd_data),
      .count_wr_enable      (count_wr_enable),
      .count_wr_addr        (count_wr_addr),
      .count_wr_data        (count_wr_data)
  );

  // Gather the columns into lane order
  bal_loader_gather #(
      .BUILD(BUILD),
      .WORDS(WORDS)
  ) u_gather (
      .clk            (clk),
      .rst_n          (rst_n),
      .gather_start   (gather_start),
      .gather_z       (gather_z),
      .gather_dc      (gather_dc),
      .gather_width   (gather_width),
      .gather_info    (gather_info),
      .gather_done    (gather_done),
      .count_rd_enable(gather_count_rd_enable),
      .count_rd_addr  (gather_count_rd_addr),
      .count_rd_data  (count_rd_data),
      .group_wr_enable(group_wr_enable),
      .group_wr_addr  (group_wr_addr),
      .group_wr_data  (group_wr_data)
  );

  // Turn the groups into intrinsic messages
  bal_loader_sweep #(
      .BUILD(BUILD)
  ) u_sweep (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sweep_start              (sweep_start),
      .sweep_groups             (sweep_groups),
      .sweep_banks              (sweep_banks),
      .sweep_table              (sweep_table),
      .sweep_intrinsic_buf      (sweep_intrinsic_buf),
      .sweep_dec_buf            (sweep_dec_buf),
      .sweep_abort              (phase_abort),
      .sweep_done               (sweep_done),
      .group_rd_enable          (group_rd_enable),
      .group_rd_addr            (group_rd_addr),
      .group_rd_data            (group_rd_data),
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

endmodule
