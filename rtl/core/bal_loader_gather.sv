// Loader column gather and lane transpose

module bal_loader_gather
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int unsigned WORDS = 36,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned WORD_BITS = $clog2(WORDS),
    localparam int unsigned GROUP_BITS = $clog2(build_groups(BUILD)),
    localparam int unsigned LANE_BITS = GF_BITS * REGION_BITS + 1
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               gather_start,
    input  logic [                Z_BITS-1:0]                  gather_z,
    input  logic [               DC_BITS-1:0]                  gather_dc,
    input  logic [GROUPS_PER_COLUMN_BITS-1:0]                  gather_width,
    input  logic [          SYM_IDX_BITS-1:0]                  gather_info,
    output logic                                               gather_done,
    output logic                                               count_rd_enable,
    output logic [             WORD_BITS-1:0]                  count_rd_addr,
    input  logic [         AXI_DATA_BITS-1:0][REGION_BITS-1:0] count_rd_data,
    output logic                                               group_wr_enable,
    output logic [            GROUP_BITS-1:0]                  group_wr_addr,
    output logic [                     P-1:0][  LANE_BITS-1:0] group_wr_data
);

  localparam int unsigned CHUNK = 16;
  localparam int unsigned ENTRIES = Z_MAX + CHUNK;
  localparam int unsigned WINDOW = 2 * AXI_DATA_BITS;
  localparam int unsigned CHUNK_POSITIONS = CHUNK * GF_BITS;
  localparam int unsigned SELECT_STEP = 32;
  localparam int unsigned W_STEP = CHUNK / P;
  localparam int unsigned CHUNK_INDEX_BITS = 7;
  localparam int unsigned LEFT_BITS = SYM_IDX_BITS + 1;
  localparam int unsigned CHUNK_COUNT_BITS = $clog2(ENTRIES / CHUNK + 1);
  localparam int unsigned WIDTHS = 8;
  localparam int unsigned WIDTH_SELECT_BITS = $clog2(WIDTHS);

  // Column entry, known-zero flag above six bit counts
  typedef logic [LANE_BITS-1:0] entry_t;

  typedef enum logic [2:0] {
    FILL_IDLE,
    FILL_PRELOAD,
    FILL_COLUMN,
    FILL_CHUNKS,
    FILL_FINISH
  } fill_state_e;

  // Fill side
  fill_state_e                                                           fill_state_q;
  logic        [                       1:0]                              preload_q;
  logic        [               DC_BITS-1:0]                              fill_column_q;
  logic signed [             LEFT_BITS-1:0]                              info_left_q;
  logic        [          SYM_IDX_BITS-1:0]                              info_start_q;
  logic        [          SYM_IDX_BITS-1:0]                              parity_start_q;
  logic        [      CHUNK_INDEX_BITS-1:0]                              chunk_base_q;
  logic        [      CHUNK_COUNT_BITS-1:0]                              chunk_count_q;
  logic        [      CHUNK_COUNT_BITS-1:0]                              chunk_q;
  logic        [                Z_BITS-1:0]                              stored_q;
  logic                                                                  fill_buffer_q;
  logic        [             WORD_BITS-1:0]                              window_word_q;
  logic        [         AXI_DATA_BITS-1:0][REGION_BITS-1:0]             window_low_q;
  logic        [         AXI_DATA_BITS-1:0][REGION_BITS-1:0]             window_high_q;

  // Column buffers
  entry_t      [                       1:0][          P-1:0][WIDTHS-1:0] column_tap;
  logic                                                                  fill_info_q;
  logic        [                       1:0]                              full_q;
  logic        [                       1:0][            3:0]             skip_q;
  logic        [                       1:0]                              all_zero_q;

  // Transpose side
  logic                                                                  drain_active_q;
  logic                                                                  drain_buffer_q;
  logic        [                       3:0]                              drain_skip_q;
  logic        [GROUPS_PER_COLUMN_BITS-1:0]                              drain_group_q;
  logic        [               DC_BITS-1:0]                              drain_column_q;
  logic        [            GROUP_BITS-1:0]                              group_q;

  // Column setup values
  logic                                                                  column_is_info;
  logic        [          SYM_IDX_BITS-1:0]                              column_start;
  logic        [                Z_BITS-1:0]                              column_stored;
  logic        [                       3:0]                              column_skip;
  logic        [                  Z_BITS:0]                              column_span;

  // Chunk extraction
  logic        [      CHUNK_INDEX_BITS-1:0]                              chunk_index;
  logic        [      CHUNK_INDEX_BITS+1:0]                              chunk_times_three;
  logic        [             WORD_BITS-1:0]                              chunk_word;
  logic                                                                  window_advance;
  logic        [                WINDOW-1:0][REGION_BITS-1:0]             window;
  logic        [                       2:0]                              chunk_select;
  logic        [       CHUNK_POSITIONS-1:0][REGION_BITS-1:0]             chunk_counts;
  logic                                                                  fill_write;
  logic                                                                  fill_last;

  // Transpose values
  logic                                                                  drain_start;
  logic                                                                  drain_write;
  logic                                                                  drain_last;
  logic        [     WIDTH_SELECT_BITS-1:0]                              width_select;
  logic        [GROUPS_PER_COLUMN_BITS-1:0]                              groups_per_column;

  assign groups_per_column = gather_width;
  assign width_select      = WIDTH_SELECT_BITS'(gather_z[Z_BITS-1:4] - 1'b1);

  // Set up the next column
  always_comb begin
    column_is_info = (fill_column_q < gather_dc - DC_BITS'(2));
    if (column_is_info) begin
      column_start = info_start_q;
      column_skip  = '0;
      if (info_left_q <= 0) column_stored = '0;
      else if (info_left_q >= LEFT_BITS'(gather_z)) column_stored = gather_z;
      else column_stored = Z_BITS'(info_left_q);
    end else begin
      column_start  = parity_start_q;
      column_skip   = parity_start_q[3:0];
      column_stored = gather_z;
    end
    column_span = (Z_BITS + 1)'(column_skip) + (Z_BITS + 1)'(column_stored) + (Z_BITS + 1)'(CHUNK - 1);
  end

  // Locate the chunk
  assign chunk_index = chunk_base_q + CHUNK_INDEX_BITS'(chunk_q);
  assign chunk_times_three = (CHUNK_INDEX_BITS + 2)'(chunk_index) * 3;
  assign chunk_word = WORD_BITS'(chunk_times_three >> 3);
  assign chunk_select = chunk_times_three[2:0];
  assign window_advance = (fill_state_q == FILL_CHUNKS) && (chunk_word != window_word_q);
  assign window = window_advance ? {count_rd_data, window_high_q} : {window_high_q, window_low_q};

  always_comb begin
    chunk_counts = '0;
    for (int k = 0; k < 8; k++) begin
      if (chunk_select == 3'(k)) chunk_counts = window[k*SELECT_STEP+:CHUNK_POSITIONS];
    end
  end

  assign fill_write = (fill_state_q == FILL_CHUNKS);
  assign fill_last = fill_write && (chunk_q == chunk_count_q - 1'b1);

  // Keep the word after the window in flight
  assign count_rd_enable = (fill_state_q != FILL_IDLE);
  always_comb begin
    if (fill_state_q == FILL_PRELOAD) count_rd_addr = WORD_BITS'(preload_q);
    else if (window_word_q + WORD_BITS'(2) >= WORD_BITS'(WORDS))
      count_rd_addr = WORD_BITS'(WORDS - 1);
    else count_rd_addr = window_word_q + WORD_BITS'(2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state_q   <= FILL_IDLE;
      preload_q      <= '0;
      fill_column_q  <= '0;
      info_left_q    <= '0;
      info_start_q   <= '0;
      parity_start_q <= '0;
      chunk_base_q   <= '0;
      chunk_count_q  <= '0;
      chunk_q        <= '0;
      stored_q       <= '0;
      fill_info_q    <= 1'b0;
      fill_buffer_q  <= 1'b0;
      window_word_q  <= '0;
    end else begin
      case (fill_state_q)
        FILL_IDLE: begin
          if (gather_start) begin
            fill_state_q   <= FILL_PRELOAD;
            preload_q      <= '0;
            fill_column_q  <= '0;
            info_left_q    <= LEFT_BITS'(gather_info);
            info_start_q   <= '0;
            parity_start_q <= gather_info;
            fill_buffer_q  <= 1'b0;
            window_word_q  <= '0;
          end
        end
        FILL_PRELOAD: begin
          preload_q <= preload_q + 1'b1;
          if (preload_q == 2'd2) fill_state_q <= FILL_COLUMN;
        end
        FILL_COLUMN: begin
          if (!full_q[fill_buffer_q]) begin
            chunk_base_q  <= CHUNK_INDEX_BITS'(column_start >> 4);
            chunk_count_q <= CHUNK_COUNT_BITS'(column_span >> 4);
            chunk_q       <= '0;
            stored_q      <= column_stored;
            fill_info_q   <= column_is_info;
            if (column_is_info) begin
              info_start_q <= info_start_q + SYM_IDX_BITS'(gather_z);
              info_left_q  <= info_left_q - LEFT_BITS'(gather_z);
            end else begin
              parity_start_q <= parity_start_q + SYM_IDX_BITS'(gather_z);
            end
            if (column_stored == '0) begin
              fill_buffer_q <= !fill_buffer_q;
              fill_column_q <= fill_column_q + 1'b1;
              if (fill_column_q == gather_dc - 1'b1) fill_state_q <= FILL_FINISH;
            end else begin
              fill_state_q <= FILL_CHUNKS;
            end
          end
        end
        FILL_CHUNKS: begin
          chunk_q <= chunk_q + 1'b1;
          if (window_advance) window_word_q <= window_word_q + 1'b1;
          if (fill_last) begin
            fill_buffer_q <= !fill_buffer_q;
            fill_column_q <= fill_column_q + 1'b1;
            if (fill_column_q == gather_dc - 1'b1) fill_state_q <= FILL_FINISH;
            else fill_state_q <= FILL_COLUMN;
          end
        end
        FILL_FINISH: begin
          if (gather_done) fill_state_q <= FILL_IDLE;
        end
        default: fill_state_q <= FILL_IDLE;
      endcase
    end
  end

  // Slide the window
  always_ff @(posedge clk) begin
    if ((fill_state_q == FILL_PRELOAD) && (preload_q == 2'd1)) window_low_q <= count_rd_data;
    if ((fill_state_q == FILL_PRELOAD) && (preload_q == 2'd2)) window_high_q <= count_rd_data;
    if (window_advance) begin
      window_low_q  <= window_high_q;
      window_high_q <= count_rd_data;
    end
  end

  // Hand over full columns
  assign drain_start = !drain_active_q && full_q[drain_buffer_q];
  assign drain_write = drain_active_q && (drain_skip_q == '0);
  assign drain_last  = drain_write && (drain_group_q == groups_per_column - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q         <= '0;
      skip_q         <= '0;
      all_zero_q     <= '0;
      drain_active_q <= 1'b0;
      drain_buffer_q <= 1'b0;
      drain_skip_q   <= '0;
      drain_group_q  <= '0;
      drain_column_q <= '0;
      group_q        <= '0;
    end else begin
      if (gather_start) begin
        full_q         <= '0;
        drain_active_q <= 1'b0;
        drain_buffer_q <= 1'b0;
        drain_column_q <= '0;
        group_q        <= '0;
      end else begin
        if ((fill_state_q == FILL_COLUMN) && !full_q[fill_buffer_q]) begin
          skip_q[fill_buffer_q]     <= column_skip;
          all_zero_q[fill_buffer_q] <= (column_stored == '0);
          if (column_stored == '0) full_q[fill_buffer_q] <= 1'b1;
        end
        if (fill_last) full_q[fill_buffer_q] <= 1'b1;
        if (drain_start) begin
          drain_active_q <= 1'b1;
          drain_skip_q   <= skip_q[drain_buffer_q];
          drain_group_q  <= '0;
        end else if (drain_active_q) begin
          if (drain_skip_q != '0) drain_skip_q <= drain_skip_q - 1'b1;
          if (drain_write) begin
            drain_group_q <= drain_group_q + 1'b1;
            group_q       <= group_q + 1'b1;
          end
          if (drain_last) begin
            drain_active_q         <= 1'b0;
            full_q[drain_buffer_q] <= 1'b0;
            drain_buffer_q         <= !drain_buffer_q;
            drain_column_q         <= drain_column_q + 1'b1;
          end
        end
      end
    end
  end

  assign gather_done = drain_last && (drain_column_q == gather_dc - 1'b1);

  // Fill chunks and shift
  for (genvar b = 0; b < 2; b++) begin : g_buffer

    entry_t [ENTRIES-1:0] entry_q;

    always_ff @(posedge clk) begin
      if (fill_write && (fill_buffer_q == 1'(b))) begin
        for (int k = 0; k < ENTRIES; k++) begin
          if (CHUNK_COUNT_BITS'(k / CHUNK) == chunk_q) begin
            entry_q[k] <= {
              fill_info_q && (k[Z_BITS-1:0] >= stored_q), chunk_counts[(k%CHUNK)*GF_BITS+:GF_BITS]
            };
          end else if (fill_last && (CHUNK_COUNT_BITS'(k / CHUNK) > chunk_q)) begin
            entry_q[k] <= {1'b1, (LANE_BITS - 1)'(0)};
          end
        end
      end else if (drain_active_q && (drain_buffer_q == 1'(b))) begin
        for (int k = 0; k < ENTRIES - 1; k++) entry_q[k] <= entry_q[k+1];
      end
    end

    for (genvar l = 0; l < P; l++) begin : g_lane
      for (genvar j = 0; j < WIDTHS; j++) begin : g_width
        assign column_tap[b][l][j] = entry_q[l*(j+1)*W_STEP];
      end
    end

  end

  // Pick lane l at entry l x W
  always_comb begin
    for (int l = 0; l < P; l++) begin
      group_wr_data[l] = '0;
      for (int j = 0; j < WIDTHS; j++) begin
        if (width_select == WIDTH_SELECT_BITS'(j))
          group_wr_data[l] = column_tap[drain_buffer_q][l][j];
      end
      if (all_zero_q[drain_buffer_q]) group_wr_data[l][LANE_BITS-1] = 1'b1;
    end
  end

  assign group_wr_enable = drain_write;
  assign group_wr_addr   = group_q;

endmodule
