// Encoder input unpacker

module bal_encoder_unpack
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start_valid,
    input  logic         [       Z16_BITS-1:0]              start_z16,
    input  logic         [   SYM_IDX_BITS-1:0]              start_user_symbols,
    input  logic         [ USER_WORD_BITS-1:0]              start_user_words,
    input  logic         [BEAT_INDEX_BITS-1:0]              start_beats,
    input  enc_columns_t                                    start_columns,
    input  logic                                            start_buffer,
    input  logic                                            drop,
    input  logic                                            hold,
    input  logic                                            beat_valid,
    output logic                                            beat_ready,
    input  logic         [      BEAT_BITS-1:0]              beat_data,
    output logic                                            beat_last,
    output logic         [BEAT_INDEX_BITS-1:0]              beat_index,
    output logic                                            frame_done,
    output logic                                            group_valid,
    output enc_word_t    [    GROUP_WORDS-1:0]              group_word,
    output logic                                            group_buffer,
    output logic                                            group_end,
    output logic         [           ROWS-1:0][GF_BITS-1:0] group_row_scale,
    output logic         [       Z16_BITS-1:0]              group_z16
);

  localparam int unsigned RESIDUE_BITS = 64;
  localparam int unsigned COMBINED_BITS = BEAT_BITS + RESIDUE_BITS;

  typedef enum logic [1:0] {
    RESIDUE_NONE = 2'd0,
    RESIDUE_32   = 2'd1,
    RESIDUE_64   = 2'd2
  } residue_e;

  // Frame state
  logic                                active_q;
  logic                                flush_q;
  logic         [ BEAT_INDEX_BITS-1:0] beats_left_q;
  logic         [ BEAT_INDEX_BITS-1:0] beat_index_q;
  logic         [  USER_WORD_BITS-1:0] words_left_q;
  logic         [    SYM_IDX_BITS-1:0] symbols_left_q;
  logic         [     COLUMN_BITS-1:0] column_q;
  logic         [      BLOCK_BITS-1:0] block_q;
  residue_e                            residue_kind_q;
  logic         [    RESIDUE_BITS-1:0] residue_q;
  logic         [        Z16_BITS-1:0] z16_q;
  enc_columns_t                        columns_q;
  logic                                buffer_q;

  logic                                beat_fire;
  logic         [   COMBINED_BITS-1:0] combined;
  logic         [GROUP_COUNT_BITS-1:0] available;
  residue_e                            residue_kind_next;
  logic         [    RESIDUE_BITS-1:0] residue_next;
  logic         [GROUP_COUNT_BITS-1:0] emit_count;
  logic                                finishing;

  assign beat_last  = (beats_left_q == BEAT_INDEX_BITS'(1));
  assign beat_ready = active_q && !flush_q && (beats_left_q != '0) && !(beat_last && hold);
  assign beat_fire  = beat_valid && beat_ready;
  assign beat_index = beat_index_q;

  // Join residue and beat
  always_comb begin
    combined          = '0;
    available         = GROUP_COUNT_BITS'(2);
    residue_kind_next = RESIDUE_NONE;
    residue_next      = '0;
    unique case (residue_kind_q)
      RESIDUE_32: begin
        combined  = {32'b0, beat_data, residue_q[31:0]};
        available = GROUP_COUNT_BITS'(3);
      end
      RESIDUE_64: begin
        combined          = {beat_data, residue_q};
        available         = GROUP_COUNT_BITS'(3);
        residue_kind_next = RESIDUE_32;
        residue_next      = {32'b0, combined[COMBINED_BITS-1-:32]};
      end
      default: begin
        combined          = {64'b0, beat_data};
        residue_kind_next = RESIDUE_64;
        residue_next      = combined[BEAT_BITS-1-:RESIDUE_BITS];
      end
    endcase
  end

  // Count this frame's words
  always_comb begin
    emit_count = '0;
    if (flush_q) emit_count = GROUP_COUNT_BITS'(1);
    else if (beat_fire) begin
      emit_count = (USER_WORD_BITS'(available) < words_left_q) ? available
                                                                 : GROUP_COUNT_BITS'(words_left_q);
    end
  end

  assign finishing  = flush_q
                    || (beat_fire && beat_last && (words_left_q == USER_WORD_BITS'(emit_count)))
                    || (active_q && !flush_q && (beats_left_q == '0));
  assign frame_done = active_q && finishing && !hold;

  // Place words in columns
  logic      [COLUMN_BITS-1:0] word_column[GROUP_WORDS+1];
  logic      [ BLOCK_BITS-1:0] word_block [GROUP_WORDS+1];
  enc_word_t [GROUP_WORDS-1:0] word;

  assign word_column[0] = column_q;
  assign word_block[0]  = block_q;

  for (genvar w = 0; w < GROUP_WORDS; w++) begin : g_position
    logic column_end;

    assign column_end       = (Z16_BITS'(word_block[w]) + Z16_BITS'(1) == z16_q);
    assign word_column[w+1] = column_end ? word_column[w] + COLUMN_BITS'(1) : word_column[w];
    assign word_block[w+1]  = column_end ? '0 : word_block[w] + BLOCK_BITS'(1);
  end

  always_comb begin
    for (int w = 0; w < GROUP_WORDS; w++) begin
      logic [SYM_IDX_BITS-1:0] remaining;
      remaining     = symbols_left_q - SYM_IDX_BITS'(w * WORD_SYMBOLS);
      word[w].valid = (GROUP_COUNT_BITS'(w) < emit_count) && !drop;
      word[w].block = word_block[w];
      if (flush_q) word[w].data = (w == 0) ? WORD_BITS'(residue_q) : '0;
      else word[w].data = combined[w*WORD_BITS+:WORD_BITS];
      for (int i = 0; i < WORD_SYMBOLS; i++) begin
        if (SYM_IDX_BITS'(i) >= remaining) word[w].data[i] = '0;
      end
      for (int r = 0; r < ROWS; r++) begin
        word[w].coef[r]  = columns_q.coef[r][word_column[w]];
        word[w].shift[r] = columns_q.shift[r][word_column[w]];
      end
    end
  end

  // Advance the frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      flush_q        <= 1'b0;
      beats_left_q   <= '0;
      beat_index_q   <= '0;
      words_left_q   <= '0;
      symbols_left_q <= '0;
      column_q       <= '0;
      block_q        <= '0;
      residue_kind_q <= RESIDUE_NONE;
      z16_q          <= Z16_BITS'(1);
    end else if (start_valid) begin
      active_q       <= 1'b1;
      flush_q        <= 1'b0;
      beats_left_q   <= start_beats;
      beat_index_q   <= '0;
      words_left_q   <= start_user_words;
      symbols_left_q <= start_user_symbols;
      column_q       <= '0;
      block_q        <= '0;
      residue_kind_q <= RESIDUE_NONE;
      z16_q          <= start_z16;
    end else begin
      if (frame_done) active_q <= 1'b0;
      if (flush_q && !hold) flush_q <= 1'b0;
      if (beat_fire) begin
        beats_left_q   <= beats_left_q - BEAT_INDEX_BITS'(1);
        beat_index_q   <= beat_index_q + BEAT_INDEX_BITS'(1);
        residue_kind_q <= residue_kind_next;
        if (beat_last && (words_left_q != USER_WORD_BITS'(emit_count))) flush_q <= 1'b1;
      end
      if ((beat_fire || (flush_q && !hold)) && (emit_count != '0)) begin
        words_left_q <= words_left_q - USER_WORD_BITS'(emit_count);
        symbols_left_q <= (symbols_left_q > SYM_IDX_BITS'(emit_count) * SYM_IDX_BITS'(WORD_SYMBOLS))
                        ? symbols_left_q - SYM_IDX_BITS'(emit_count) * SYM_IDX_BITS'(WORD_SYMBOLS)
                        : '0;
        column_q <= word_column[emit_count];
        block_q <= word_block[emit_count];
      end
    end
  end

  // Store frame tables
  always_ff @(posedge clk) begin
    if (start_valid) begin
      columns_q <= start_columns;
      buffer_q  <= start_buffer;
    end
    if (beat_fire) residue_q <= residue_next;
  end

  // Output group
  logic emit_now;

  assign emit_now = (beat_fire || (flush_q && !hold) || frame_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_end   <= 1'b0;
    end else begin
      group_valid <= emit_now;
      group_end   <= frame_done;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_now) begin
      group_word      <= word;
      group_buffer    <= buffer_q;
      group_row_scale <= columns_q.row_scale;
      group_z16       <= z16_q;
    end
  end

endmodule
