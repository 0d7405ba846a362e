// Output writer

module bal_output
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned ROW_BITS = build_row_bits(BUILD)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       ctrl_out_valid,
    output logic                                       ctrl_out_ready,
    input  out_cmd_t                                   ctrl_out,
    output logic                                       out_ctrl_done_valid,
    input  logic                                       out_ctrl_done_ready,
    output out_done_t                                  out_ctrl_done,
    output logic                                       out_dec_rd_valid,
    output logic      [ DEC_BUF_BITS-1:0]              out_dec_rd_buf,
    output logic      [    BANK_BITS-1:0]              out_dec_rd_bank,
    output logic      [     ROW_BITS-1:0]              out_dec_rd_row,
    input  logic      [            P-1:0][GF_BITS-1:0] dec_out_rd_data,
    output logic                                       out_channel_hd_rd_valid,
    output logic      [ DEC_BUF_BITS-1:0]              out_channel_hd_rd_buf,
    output logic      [    BANK_BITS-1:0]              out_channel_hd_rd_bank,
    output logic      [     ROW_BITS-1:0]              out_channel_hd_rd_row,
    input  logic      [            P-1:0][GF_BITS-1:0] channel_hd_out_rd_data,
    output logic                                       core_dma_wr_req_valid,
    input  logic                                       core_dma_wr_req_ready,
    output dma_req_t                                   core_dma_wr_req,
    output logic                                       core_dma_wr_valid,
    input  logic                                       core_dma_wr_ready,
    output logic      [AXI_DATA_BITS-1:0]              core_dma_wr_data,
    output logic                                       core_dma_wr_last,
    input  logic                                       dma_core_wr_done,
    input  logic                                       dma_core_wr_error
);

  localparam int unsigned CHUNK = 16;
  localparam int unsigned CHUNK_BITS = CHUNK * GF_BITS;
  localparam int unsigned ENTRIES = Z_MAX;
  localparam int unsigned W_STEP = CHUNK / P;
  localparam int unsigned P_SHIFT = $clog2(P);
  localparam int unsigned ACCUMULATOR_BITS = AXI_DATA_BITS + CHUNK_BITS;
  localparam int unsigned LEVEL_BITS = $clog2(ACCUMULATOR_BITS);
  localparam int unsigned BEAT_COUNT_BITS = DMA_BYTES_BITS - 5;
  localparam int unsigned LANE_COUNT_BITS = $clog2(GF_BITS + 1);
  localparam int unsigned GROUP_COUNT_BITS = $clog2(P * GF_BITS + 1);
  localparam int unsigned LEFT_BITS = SYM_IDX_BITS + 1;
  localparam int unsigned BIT_COUNT_BITS = 14;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_SHAPE,
    OUT_SIZE,
    OUT_READ,
    OUT_PACK,
    OUT_FLUSH,
    OUT_WAIT,
    OUT_DONE
  } out_state_e;

  // Command and frame shape
  out_state_e                                                    state_q;
  out_cmd_t                                                      cmd_q;
  logic        [          SYM_IDX_BITS-1:0]                      symbols_q;
  logic        [          SYM_IDX_BITS-1:0]                      user_q;
  logic        [        DMA_BYTES_BITS-1:0]                      user_bytes_q;
  logic        [       BEAT_COUNT_BITS-1:0]                      beats_q;
  logic        [GROUPS_PER_COLUMN_BITS-1:0]                      width_q;
  logic        [                       2:0]                      width_select;
  logic        [          SYM_IDX_BITS-1:0]                      user_symbols;
  logic        [          SYM_IDX_BITS+2:0]                      user_bits;
  logic                                                          accept;
  logic                                                          awake_q;

  // Column walk
  logic        [               DC_BITS-1:0]                      column_q;
  logic        [GROUPS_PER_COLUMN_BITS-1:0]                      group_q;
  logic        [          SYM_IDX_BITS-1:0]                      column_base_q;
  logic signed [             LEFT_BITS-1:0]                      user_left_q;
  logic        [                Z_BITS-1:0]                      column_user_q;
  logic        [                       3:0]                      chunk_q;
  logic        [                       3:0]                      chunk_count;
  logic                                                          read_fire;
  logic                                                          read_last;
  logic        [ GROUPS_PER_FRAME_BITS-1:0]                      read_group;
  logic                                                          data_valid_q;
  logic        [GROUPS_PER_COLUMN_BITS-1:0]                      data_group_q;
  logic        [          SYM_IDX_BITS-1:0]                      data_base_q;
  logic                                                          column_last;

  // Column decision buffer
  logic        [               ENTRIES-1:0][        GF_BITS-1:0] column_buffer_q;

  // Correction counts
  logic        [                     P-1:0]                      lane_known_zero;
  logic        [      GROUP_COUNT_BITS-1:0]                      group_corrected;
  logic        [      GROUP_COUNT_BITS-1:0]                      group_zero_to_one;
  logic        [      GROUP_COUNT_BITS-1:0]                      group_one_to_zero;
  logic                                                          count_valid_q;
  logic        [                     P-1:0]                      lane_corrected;
  logic        [                     P-1:0][LANE_COUNT_BITS-1:0] lane_zero_to_one;
  logic        [                     P-1:0][LANE_COUNT_BITS-1:0] lane_one_to_zero;
  logic        [                     P-1:0]                      lane_corrected_q;
  logic        [                     P-1:0][LANE_COUNT_BITS-1:0] lane_zero_to_one_q;
  logic        [                     P-1:0][LANE_COUNT_BITS-1:0] lane_one_to_zero_q;
  logic        [          SYM_IDX_BITS-1:0]                      corrected_q;
  logic        [        BIT_COUNT_BITS-1:0]                      zero_to_one_q;
  logic        [        BIT_COUNT_BITS-1:0]                      one_to_zero_q;

  // Packer state
  logic        [      ACCUMULATOR_BITS-1:0]                      accumulator_q;
  logic        [            LEVEL_BITS-1:0]                      level_q;
  logic        [      ACCUMULATOR_BITS-1:0]                      accumulator_next;
  logic        [            LEVEL_BITS-1:0]                      level_next;
  logic        [                       4:0]                      chunk_symbols;
  logic                                                          pack_fire;
  logic                                                          beat_valid_q;
  logic        [         AXI_DATA_BITS-1:0]                      beat_data_q;
  logic                                                          beat_last_q;
  logic                                                          beat_free;
  logic        [       BEAT_COUNT_BITS-1:0]                      beats_sent_q;
  logic                                                          flush_fire;
  logic                                                          req_sent_q;
  logic                                                          write_done_q;
  logic                                                          error_q;
  logic                                                          write_skip;

  // Accept nothing until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) awake_q <= 1'b0;
    else awake_q <= 1'b1;
  end

  assign ctrl_out_ready = awake_q && (state_q == OUT_IDLE);
  assign accept = ctrl_out_valid && ctrl_out_ready;
  assign width_select = 3'(cmd_q.code.z[Z_BITS-1:4] - 1'b1);

  // Derive the frame shape
  assign user_symbols = symbols_q - SYM_IDX_BITS'({cmd_q.code.z, 1'b0}) - cmd_q.code.shortening;
  assign user_bits    = (SYM_IDX_BITS + 3)'({user_symbols, 2'b00}) + (SYM_IDX_BITS + 3)'({user_symbols, 1'b0});

  always_ff @(posedge clk) begin
    if (accept) cmd_q <= ctrl_out;
    if (state_q == OUT_SHAPE) symbols_q <= SYM_IDX_BITS'(cmd_q.code.dc * cmd_q.code.z);
    if (state_q == OUT_SIZE) begin
      user_q       <= user_symbols;
      user_bytes_q <= DMA_BYTES_BITS'(user_bits + (SYM_IDX_BITS + 3)'(7)) >> 3;
      beats_q      <= BEAT_COUNT_BITS'((user_bits + (SYM_IDX_BITS + 3)'(AXI_DATA_BITS - 1)) >> 8);
      width_q      <= GROUPS_PER_COLUMN_BITS'(cmd_q.code.z >> P_SHIFT);
    end
  end

  // Read groups, then pack symbols
  assign read_group  = GROUPS_PER_FRAME_BITS'(column_q) * GROUPS_PER_FRAME_BITS'(width_q)
                       + GROUPS_PER_FRAME_BITS'(group_q);
  assign read_fire = (state_q == OUT_READ);
  assign read_last = read_fire && (group_q == width_q - 1'b1);
  assign chunk_count = 4'((column_user_q + Z_BITS'(CHUNK - 1)) >> 4);
  assign column_last = (column_q == cmd_q.code.dc - 1'b1);
  assign beat_free = !beat_valid_q || (core_dma_wr_ready && req_sent_q) || write_skip;
  assign pack_fire   = (state_q == OUT_PACK) && !data_valid_q && beat_free && (chunk_q != chunk_count);
  assign flush_fire = (state_q == OUT_FLUSH) && beat_free && (level_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= OUT_IDLE;
      column_q      <= '0;
      group_q       <= '0;
      column_base_q <= '0;
      user_left_q   <= '0;
      column_user_q <= '0;
      chunk_q       <= '0;
    end else begin
      case (state_q)
        OUT_IDLE:  if (accept) state_q <= OUT_SHAPE;
        OUT_SHAPE: state_q <= OUT_SIZE;
        OUT_SIZE: begin
          state_q       <= OUT_READ;
          column_q      <= '0;
          group_q       <= '0;
          column_base_q <= '0;
          user_left_q   <= LEFT_BITS'(user_symbols);
        end
        OUT_READ: begin
          group_q <= group_q + 1'b1;
          if (read_last) begin
            group_q <= '0;
            chunk_q <= '0;
            if (user_left_q <= 0) column_user_q <= '0;
            else if (user_left_q >= LEFT_BITS'(cmd_q.code.z)) column_user_q <= cmd_q.code.z;
            else column_user_q <= Z_BITS'(user_left_q);
            state_q <= OUT_PACK;
          end
        end
        OUT_PACK: begin
          if (pack_fire) chunk_q <= chunk_q + 1'b1;
          if (!data_valid_q && (chunk_q == chunk_count)) begin
            column_q      <= column_q + 1'b1;
            column_base_q <= column_base_q + SYM_IDX_BITS'(cmd_q.code.z);
            user_left_q   <= user_left_q - LEFT_BITS'(cmd_q.code.z);
            state_q       <= column_last ? OUT_FLUSH : OUT_READ;
          end
        end
        OUT_FLUSH: begin
          if (beat_free && (level_q == '0) && !count_valid_q) state_q <= OUT_WAIT;
        end
        OUT_WAIT: begin
          if ((write_done_q || (user_q == '0) || write_skip) && !beat_valid_q) state_q <= OUT_DONE;
        end
        OUT_DONE:  if (out_ctrl_done_ready) state_q <= OUT_IDLE;
        default:   state_q <= OUT_IDLE;
      endcase
    end
  end

  // Read decisions and hard symbols
  assign out_dec_rd_valid        = read_fire;
  assign out_dec_rd_buf          = cmd_q.dec_buf;
  assign out_dec_rd_bank         = BANK_BITS'(read_group >> ROW_BITS);
  assign out_dec_rd_row          = read_group[ROW_BITS-1:0];
  assign out_channel_hd_rd_valid = read_fire;
  assign out_channel_hd_rd_buf   = cmd_q.dec_buf;
  assign out_channel_hd_rd_bank  = out_dec_rd_bank;
  assign out_channel_hd_rd_row   = out_dec_rd_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) data_valid_q <= 1'b0;
    else data_valid_q <= read_fire;
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      data_group_q <= group_q;
      data_base_q  <= column_base_q;
    end
  end

  // Place group q lane l at entry l x W + W - 1 and shift, so it lands on l x W + q
  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      for (int e = 0; e < ENTRIES - 1; e++) column_buffer_q[e] <= column_buffer_q[e+1];
      for (int j = 0; j < 8; j++) begin
        if (width_select == 3'(j)) begin
          for (int l = 0; l < P; l++) begin
            if ((l + 1) * (j + 1) * W_STEP - 1 < ENTRIES)
              column_buffer_q[(l+1)*(j+1)*W_STEP-1] <= dec_out_rd_data[l];
          end
        end
      end
    end else if (pack_fire) begin
      for (int e = 0; e < ENTRIES - CHUNK; e++) column_buffer_q[e] <= column_buffer_q[e+CHUNK];
    end
  end

  // Count corrections of each lane
  always_comb begin
    logic [SYM_IDX_BITS-1:0] symbol;
    logic [     GF_BITS-1:0] flips;
    for (int l = 0; l < P; l++) begin
      symbol = data_base_q + SYM_IDX_BITS'(l) * SYM_IDX_BITS'(width_q) + SYM_IDX_BITS'(data_group_q);
      lane_known_zero[l] = (symbol >= user_q) && (symbol < symbols_q - SYM_IDX_BITS'({cmd_q.code.z, 1'b0}));
      flips = (dec_out_rd_data[l] ^ channel_hd_out_rd_data[l]) & {GF_BITS{!lane_known_zero[l]}};
      lane_corrected[l] = (flips != '0);
      lane_zero_to_one[l] = '0;
      lane_one_to_zero[l] = '0;
      for (int i = 0; i < GF_BITS; i++) begin
        lane_zero_to_one[l] = lane_zero_to_one[l] + LANE_COUNT_BITS'(flips[i] && dec_out_rd_data[l][i]);
        lane_one_to_zero[l] = lane_one_to_zero[l] + LANE_COUNT_BITS'(flips[i] && channel_hd_out_rd_data[l][i]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_valid_q <= 1'b0;
    else count_valid_q <= data_valid_q;
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      lane_corrected_q   <= lane_corrected;
      lane_zero_to_one_q <= lane_zero_to_one;
      lane_one_to_zero_q <= lane_one_to_zero;
    end
  end

  // Add the lanes pairwise
  always_comb begin
    logic [P-1:0][GROUP_COUNT_BITS-1:0] corrected_tree;
    logic [P-1:0][GROUP_COUNT_BITS-1:0] zero_to_one_tree;
    logic [P-1:0][GROUP_COUNT_BITS-1:0] one_to_zero_tree;
    for (int l = 0; l < P; l++) begin
      corrected_tree[l]   = GROUP_COUNT_BITS'(lane_corrected_q[l]);
      zero_to_one_tree[l] = GROUP_COUNT_BITS'(lane_zero_to_one_q[l]);
      one_to_zero_tree[l] = GROUP_COUNT_BITS'(lane_one_to_zero_q[l]);
    end
    for (int span = 1; span < P; span = span * 2) begin
      for (int l = 0; l + span < P; l = l + 2 * span) begin
        corrected_tree[l]   = corrected_tree[l] + corrected_tree[l+span];
        zero_to_one_tree[l] = zero_to_one_tree[l] + zero_to_one_tree[l+span];
        one_to_zero_tree[l] = one_to_zero_tree[l] + one_to_zero_tree[l+span];
      end
    end
    group_corrected   = corrected_tree[0];
    group_zero_to_one = zero_to_one_tree[0];
    group_one_to_zero = one_to_zero_tree[0];
  end

  always_ff @(posedge clk) begin
    if (state_q == OUT_SIZE) begin
      corrected_q   <= '0;
      zero_to_one_q <= '0;
      one_to_zero_q <= '0;
    end else if (count_valid_q) begin
      corrected_q   <= corrected_q + SYM_IDX_BITS'(group_corrected);
      zero_to_one_q <= zero_to_one_q + BIT_COUNT_BITS'(group_zero_to_one);
      one_to_zero_q <= one_to_zero_q + BIT_COUNT_BITS'(group_one_to_zero);
    end
  end

  // Append a chunk
  always_comb begin
    logic [CHUNK_BITS-1:0] chunk_bits;
    if (column_user_q - Z_BITS'({chunk_q, 4'b0000}) >= Z_BITS'(CHUNK)) chunk_symbols = 5'(CHUNK);
    else chunk_symbols = 5'(column_user_q - Z_BITS'({chunk_q, 4'b0000}));
    for (int i = 0; i < CHUNK; i++) begin
      chunk_bits[i*GF_BITS+:GF_BITS] = (5'(i) < chunk_symbols) ? column_buffer_q[i] : '0;
    end
    accumulator_next = accumulator_q | (ACCUMULATOR_BITS'(chunk_bits) << level_q);
    level_next       = level_q + LEVEL_BITS'(chunk_symbols) * LEVEL_BITS'(GF_BITS);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulator_q <= '0;
      level_q       <= '0;
      beat_valid_q  <= 1'b0;
      beats_sent_q  <= '0;
    end else begin
      if ((core_dma_wr_valid && core_dma_wr_ready) || write_skip) beat_valid_q <= 1'b0;
      if (state_q == OUT_SIZE) begin
        accumulator_q <= '0;
        level_q       <= '0;
        beats_sent_q  <= '0;
      end else if (pack_fire) begin
        if (level_next >= LEVEL_BITS'(AXI_DATA_BITS)) begin
          beat_valid_q  <= 1'b1;
          beats_sent_q  <= beats_sent_q + 1'b1;
          accumulator_q <= accumulator_next >> AXI_DATA_BITS;
          level_q       <= level_next - LEVEL_BITS'(AXI_DATA_BITS);
        end else begin
          accumulator_q <= accumulator_next;
          level_q       <= level_next;
        end
      end else if (flush_fire) begin
        beat_valid_q  <= 1'b1;
        beats_sent_q  <= beats_sent_q + 1'b1;
        accumulator_q <= '0;
        level_q       <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pack_fire || flush_fire) begin
      beat_data_q <= flush_fire ? accumulator_q[AXI_DATA_BITS-1:0] : accumulator_next[AXI_DATA_BITS-1:0];
      beat_last_q <= (beats_sent_q == beats_q - 1'b1);
    end
  end

  // Hold beats for the request
  assign core_dma_wr_valid = beat_valid_q && req_sent_q;
  assign core_dma_wr_data = beat_data_q;
  assign core_dma_wr_last = beat_last_q;

  // Drop the data of a failed attempt that another ladder rung will retry
  assign write_skip = (cmd_q.status != STATUS_OK) && cmd_q.job.retry_follows;

  // Request the user bytes
  assign core_dma_wr_req_valid = !req_sent_q && (state_q > OUT_SIZE) && (state_q < OUT_DONE) && (user_q != '0) &&
                                 !write_skip;
  assign core_dma_wr_req.addr = cmd_q.job.dst;
  assign core_dma_wr_req.bytes = user_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sent_q   <= 1'b0;
      write_done_q <= 1'b0;
      error_q      <= 1'b0;
    end else if (state_q == OUT_SIZE) begin
      req_sent_q   <= 1'b0;
      write_done_q <= 1'b0;
      error_q      <= 1'b0;
    end else begin
      if (core_dma_wr_req_valid && core_dma_wr_req_ready) req_sent_q <= 1'b1;
      if (dma_core_wr_done && req_sent_q) begin
        write_done_q <= 1'b1;
        error_q      <= dma_core_wr_error;
      end
    end
  end

  // Answer with the counts
  assign out_ctrl_done_valid                    = (state_q == OUT_DONE);
  assign out_ctrl_done.result.job               = cmd_q.job.job;
  assign out_ctrl_done.result.status            = error_q ? STATUS_AXI_ERROR : cmd_q.status;
  assign out_ctrl_done.result.invalid           = 1'b0;
  assign out_ctrl_done.result.iterations        = cmd_q.iterations;
  assign out_ctrl_done.result.corrected_symbols = corrected_q;
  assign out_ctrl_done.result.zero_to_one       = zero_to_one_q;
  assign out_ctrl_done.result.one_to_zero       = one_to_zero_q;
  assign out_ctrl_done.dec_buf                  = cmd_q.dec_buf;
  assign out_ctrl_done.error                    = error_q;

endmodule
