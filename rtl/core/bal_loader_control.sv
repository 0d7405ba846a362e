// Loader command and phase control

module bal_loader_control
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned WORDS = (N_MAX * GF_BITS) / AXI_DATA_BITS,
    localparam int unsigned WORD_BITS = $clog2(WORDS),
    localparam int unsigned GROUPS = build_groups(BUILD),
    localparam int unsigned GROUP_BITS = $clog2(GROUPS),
    localparam int unsigned LANE_BITS = GF_BITS * REGION_BITS + 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       ctrl_load_valid,
    output logic                                                       ctrl_load_ready,
    input  load_cmd_t                                                  ctrl_load,
    input  logic                                                       ctrl_load_abort,
    output logic                                                       load_ctrl_done_valid,
    input  logic                                                       load_ctrl_done_ready,
    output load_done_t                                                 load_ctrl_done,
    output logic       [        LLR_TABLE_BITS-1:0]                    core_regs_table_sel,
    input  llr_table_t                                                 regs_core_table,
    output logic                                                       phase_abort,
    output logic                                                       fetch_start,
    output logic       [       READ_COUNT_BITS-1:0]                    fetch_reads,
    output logic       [             READS_MAX-1:0][AXI_ADDR_BITS-1:0] fetch_src,
    output logic       [        DMA_BYTES_BITS-1:0]                    fetch_bytes,
    output logic                                                       fetch_single_beat,
    input  logic                                                       fetch_done,
    input  logic                                                       fetch_error,
    input  logic                                                       fetch_count_rd_enable,
    input  logic       [             WORD_BITS-1:0]                    fetch_count_rd_addr,
    output logic       [         AXI_DATA_BITS-1:0][  REGION_BITS-1:0] count_rd_data,
    input  logic                                                       count_wr_enable,
    input  logic       [             WORD_BITS-1:0]                    count_wr_addr,
    input  logic       [         AXI_DATA_BITS-1:0][  REGION_BITS-1:0] count_wr_data,
    output logic                                                       gather_start,
    output logic       [                Z_BITS-1:0]                    gather_z,
    output logic       [               DC_BITS-1:0]                    gather_dc,
    output logic       [GROUPS_PER_COLUMN_BITS-1:0]                    gather_width,
    output logic       [          SYM_IDX_BITS-1:0]                    gather_info,
    input  logic                                                       gather_done,
    input  logic                                                       gather_count_rd_enable,
    input  logic       [             WORD_BITS-1:0]                    gather_count_rd_addr,
    input  logic                                                       group_wr_enable,
    input  logic       [            GROUP_BITS-1:0]                    group_wr_addr,
    input  logic       [                     P-1:0][    LANE_BITS-1:0] group_wr_data,
    output logic                                                       sweep_start,
    output logic       [ GROUPS_PER_FRAME_BITS-1:0]                    sweep_groups,
    output logic       [             BANK_BITS-1:0]                    sweep_banks,
    output llr_table_t                                                 sweep_table,
    output logic       [    INTRINSIC_BUF_BITS-1:0]                    sweep_intrinsic_buf,
    output logic       [          DEC_BUF_BITS-1:0]                    sweep_dec_buf,
    input  logic                                                       sweep_done,
    input  logic                                                       group_rd_enable,
    input  logic       [            GROUP_BITS-1:0]                    group_rd_addr,
    output logic       [                     P-1:0][    LANE_BITS-1:0] group_rd_data
);

  localparam int unsigned P_SHIFT = $clog2(P);
  localparam int unsigned G_SHIFT = build_row_bits(BUILD);
  localparam int unsigned G = build_groups_per_bank(BUILD);

  // Frame shape
  typedef struct packed {
    logic [Z_BITS-1:0]                 z;
    logic [DC_BITS-1:0]                dc;
    logic [GROUPS_PER_COLUMN_BITS-1:0] groups_per_column;
    logic [SYM_IDX_BITS-1:0]           info_stored;
    logic [DMA_BYTES_BITS-1:0]         frame_bytes;
    logic                              single_beat;
    logic [GROUPS_PER_FRAME_BITS-1:0]  groups;
    logic [BANK_BITS-1:0]              banks;
  } load_geometry_t;

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_SHAPE,
    LOAD_SIZE,
    LOAD_FETCH,
    LOAD_GATHER,
    LOAD_SWEEP,
    LOAD_DONE
  } load_state_e;

  // Loader control state
  load_state_e                                state_q;
  load_cmd_t                                  cmd_q;
  load_geometry_t                             geometry_q;
  llr_table_t                                 table_q;
  logic                                       abort_q;
  logic                                       error_q;
  logic           [         SYM_IDX_BITS-1:0] symbols_q;
  logic                                       accept;
  logic                                       awake_q;

  // Frame shape
  logic           [         SYM_IDX_BITS-1:0] info_stored;
  logic           [         SYM_IDX_BITS-1:0] stored;
  logic           [         SYM_IDX_BITS+2:0] stored_bits;
  logic           [GROUPS_PER_FRAME_BITS-1:0] groups;

  // Shared count read port
  logic                                       count_rd_enable;
  logic           [            WORD_BITS-1:0] count_rd_addr;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  assign ctrl_load_ready = awake_q && (state_q == LOAD_IDLE);
  assign accept = ctrl_load_valid && ctrl_load_ready;

  // Derive the frame shape over two cycles
  assign info_stored = symbols_q - SYM_IDX_BITS'({cmd_q.code.z, 1'b0}) - cmd_q.code.shortening;
  assign stored = symbols_q - cmd_q.code.shortening;
  assign stored_bits = (SYM_IDX_BITS + 3)'({stored, 2'b00}) + (SYM_IDX_BITS + 3)'({stored, 1'b0});
  assign groups = GROUPS_PER_FRAME_BITS'(symbols_q >> P_SHIFT);

  always_ff @(posedge clk) begin
    if (accept) cmd_q <= ctrl_load;
    if (state_q == LOAD_SHAPE) symbols_q <= SYM_IDX_BITS'(cmd_q.code.dc * cmd_q.code.z);
    if (state_q == LOAD_SIZE) begin
      geometry_q.z <= cmd_q.code.z;
      geometry_q.dc <= cmd_q.code.dc;
      geometry_q.groups_per_column <= GROUPS_PER_COLUMN_BITS'(cmd_q.code.z >> P_SHIFT);
      geometry_q.info_stored <= info_stored;
      geometry_q.frame_bytes <= DMA_BYTES_BITS'(stored_bits + (SYM_IDX_BITS + 3)'(7)) >> 3;
      geometry_q.single_beat <= (stored_bits <= (SYM_IDX_BITS + 3)'(AXI_DATA_BITS));
      geometry_q.groups <= groups;
      geometry_q.banks <= BANK_BITS'((groups + GROUPS_PER_FRAME_BITS'(G - 1)) >> G_SHIFT);
      table_q <= regs_core_table;
    end
  end

  assign core_regs_table_sel = cmd_q.hard ? cmd_q.code.hard_table : cmd_q.job.llr_table;

  // Step through the phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOAD_IDLE;
      abort_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      if (ctrl_load_abort && (state_q != LOAD_IDLE) && (state_q != LOAD_DONE)) abort_q <= 1'b1;
      case (state_q)
        LOAD_IDLE: begin
          if (accept) begin
            state_q <= LOAD_SHAPE;
            abort_q <= 1'b0;
            error_q <= 1'b0;
          end
        end
        LOAD_SHAPE: state_q <= LOAD_SIZE;
        LOAD_SIZE: state_q <= LOAD_FETCH;
        LOAD_FETCH: begin
          if (fetch_done) begin
            error_q <= fetch_error;
            if (fetch_error || abort_q || ctrl_load_abort) state_q <= LOAD_DONE;
            else state_q <= LOAD_GATHER;
          end
        end
        LOAD_GATHER: begin
          if (gather_done) state_q <= (abort_q || ctrl_load_abort) ? LOAD_DONE : LOAD_SWEEP;
        end
        LOAD_SWEEP: begin
          if (sweep_done) state_q <= LOAD_DONE;
        end
        LOAD_DONE: begin
          if (load_ctrl_done_ready) state_q <= LOAD_IDLE;
        end
        default: state_q <= LOAD_IDLE;
      endcase
    end
  end

  assign fetch_start = (state_q == LOAD_SIZE);
  assign gather_start = (state_q == LOAD_FETCH) && fetch_done && !fetch_error && !abort_q && !ctrl_load_abort;
  assign sweep_start = (state_q == LOAD_GATHER) && gather_done && !abort_q && !ctrl_load_abort;

  // Answer the engine
  assign load_ctrl_done_valid = (state_q == LOAD_DONE);
  assign load_ctrl_done.job = cmd_q.job.job;
  assign load_ctrl_done.intrinsic_buf = cmd_q.intrinsic_buf;
  assign load_ctrl_done.dec_buf = cmd_q.dec_buf;
  assign load_ctrl_done.error = error_q;
  assign load_ctrl_done.aborted = abort_q;

  // Hand the command and the frame shape to the phases
  assign phase_abort = abort_q || ctrl_load_abort;
  assign fetch_reads = cmd_q.hard ? READ_COUNT_BITS'(1) : cmd_q.job.read_count;
  assign fetch_src = cmd_q.job.src;
  assign fetch_bytes = geometry_q.frame_bytes;
  assign fetch_single_beat = geometry_q.single_beat;
  assign gather_z = geometry_q.z;
  assign gather_dc = geometry_q.dc;
  assign gather_width = geometry_q.groups_per_column;
  assign gather_info = geometry_q.info_stored;
  assign sweep_groups = geometry_q.groups;
  assign sweep_banks = geometry_q.banks;
  assign sweep_table = table_q;
  assign sweep_intrinsic_buf = cmd_q.intrinsic_buf;
  assign sweep_dec_buf = cmd_q.dec_buf;

  // Share the count read port
  assign count_rd_enable = (state_q == LOAD_GATHER) ? gather_count_rd_enable : fetch_count_rd_enable;
  assign count_rd_addr = (state_q == LOAD_GATHER) ? gather_count_rd_addr : fetch_count_rd_addr;

  bal_ram_1r1w #(
      .WIDTH(AXI_DATA_BITS * REGION_BITS),
      .DEPTH(WORDS)
  ) u_count_ram (
      .clk         (clk),
      .write_enable(count_wr_enable),
      .write_addr  (count_wr_addr),
      .write_data  (count_wr_data),
      .read_enable (count_rd_enable),
      .read_addr   (count_rd_addr),
      .read_data   (count_rd_data)
  );

  // Keep the lane-ordered groups for the sweep
  bal_ram_1r1w #(
      .WIDTH(P * LANE_BITS),
      .DEPTH(GROUPS)
  ) u_group_ram (
      .clk         (clk),
      .write_enable(group_wr_enable),
      .write_addr  (group_wr_addr),
      .write_data  (group_wr_data),
      .read_enable (group_rd_enable),
      .read_addr   (group_rd_addr),
      .read_data   (group_rd_data)
  );

endmodule
