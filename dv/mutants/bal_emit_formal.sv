// Encoder emit condition equivalence

// The unpacker with the mutated emit condition keeps the same frame state and
// the same groups, and only adds groups that carry no word and no frame end.
module bal_emit_unpack_formal
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start_valid,
    input logic [       Z16_BITS-1:0] start_z16,
    input logic [   SYM_IDX_BITS-1:0] start_user_symbols,
    input logic [ USER_WORD_BITS-1:0] start_user_words,
    input logic [BEAT_INDEX_BITS-1:0] start_beats,
    input enc_columns_t               start_columns,
    input logic                       start_buffer,
    input logic                       drop,
    input logic                       hold_clear,
    input logic                       beat_valid,
    input logic [      BEAT_BITS-1:0] beat_data
);

  logic                                            gold_beat_ready;
  logic                                            gold_beat_last;
  logic         [BEAT_INDEX_BITS-1:0]              gold_beat_index;
  logic                                            gold_frame_done;
  logic                                            gold_group_valid;
  enc_word_t    [    GROUP_WORDS-1:0]              gold_group_word;
  logic                                            gold_group_buffer;
  logic                                            gold_group_end;
  logic         [           ROWS-1:0][GF_BITS-1:0] gold_group_row_scale;
  logic         [       Z16_BITS-1:0]              gold_group_z16;
  logic                                            mutant_beat_ready;
  logic                                            mutant_beat_last;
  logic         [BEAT_INDEX_BITS-1:0]              mutant_beat_index;
  logic                                            mutant_frame_done;
  logic                                            mutant_group_valid;
  enc_word_t    [    GROUP_WORDS-1:0]              mutant_group_word;
  logic                                            mutant_group_buffer;
  logic                                            mutant_group_end;
  logic         [           ROWS-1:0][GF_BITS-1:0] mutant_group_row_scale;
  logic         [       Z16_BITS-1:0]              mutant_group_z16;
  logic                                            hold_q;

  logic                                            started_q;
  logic                                            first_q = 1'b1;

  // Start every trace in reset
  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_n);

  // Give every frame a geometry that setup can produce, so no valid word reads past the columns
  always_comb begin
    if (start_valid) begin
      assume (start_z16 != '0 && start_z16 <= Z16_BITS'(Z_MAX / WORD_SYMBOLS));
      assume (32'(start_user_words) <= 32'(INFO_COLS_MAX) * 32'(start_z16));
    end
  end

  // Drive hold as the wait stage of bal_encoder does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= 1'b0;
    else if (gold_frame_done) hold_q <= 1'b1;
    else if (hold_clear) hold_q <= 1'b0;
  end

  // Note the first frame, which loads the tables that reset leaves undefined
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else if (start_valid) started_q <= 1'b1;
  end

  bal_encoder_unpack u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .start_z16         (start_z16),
      .start_user_symbols(start_user_symbols),
      .start_user_words  (start_user_words),
      .start_beats       (start_beats),
      .start_columns     (start_columns),
      .start_buffer      (start_buffer),
      .drop              (drop),
      .hold              (hold_q),
      .beat_valid        (beat_valid),
      .beat_ready        (gold_beat_ready),
      .beat_data         (beat_data),
      .beat_last         (gold_beat_last),
      .beat_index        (gold_beat_index),
      .frame_done        (gold_frame_done),
      .group_valid       (gold_group_valid),
      .group_word        (gold_group_word),
      .group_buffer      (gold_group_buffer),
      .group_end         (gold_group_end),
      .group_row_scale   (gold_group_row_scale),
      .group_z16         (gold_group_z16)
  );

  bal_encoder_unpack_mutant u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .start_z16         (start_z16),
      .start_user_symbols(start_user_symbols),
      .start_user_words  (start_user_words),
      .start_beats       (start_beats),
      .start_columns     (start_columns),
      .start_buffer      (start_buffer),
      .drop              (drop),
      .hold              (hold_q),
      .beat_valid        (beat_valid),
      .beat_ready        (mutant_beat_ready),
      .beat_data         (beat_data),
      .beat_last         (mutant_beat_last),
      .beat_index        (mutant_beat_index),
      .frame_done        (mutant_frame_done),
      .group_valid       (mutant_group_valid),
      .group_word        (mutant_group_word),
      .group_buffer      (mutant_group_buffer),
      .group_end         (mutant_group_end),
      .group_row_scale   (mutant_group_row_scale),
      .group_z16         (mutant_group_z16)
  );

  logic mutant_words_empty;
  logic words_match;

  // Compare the words that carry data, since the others read undefined table entries
  always_comb begin
    mutant_words_empty = 1'b1;
    words_match = 1'b1;
    for (int w = 0; w < GROUP_WORDS; w++) begin
      if (mutant_group_word[w].valid) mutant_words_empty = 1'b0;
      if (mutant_group_word[w].valid != gold_group_word[w].valid) words_match = 1'b0;
      if (gold_group_word[w].valid && (mutant_group_word[w] != gold_group_word[w])) words_match = 1'b0;
    end
  end

  // Check the frame state, the extra groups and the matching groups
  always_comb begin
    if (rst_n) begin
      assert (!(u_gold.flush_q && hold_q));
      assert (!u_gold.flush_q || u_gold.active_q);
      assert (!u_gold.active_q || started_q);
      assert (!gold_group_valid || started_q);
      assert (u_gold.z16_q != '0 && u_gold.z16_q <= Z16_BITS'(Z_MAX / WORD_SYMBOLS));
      assert (32'(u_gold.block_q) < 32'(u_gold.z16_q));
      assert (!u_gold.active_q || (32'(u_gold.column_q) * 32'(u_gold.z16_q) + 32'(u_gold.block_q)
                                   + 32'(u_gold.words_left_q) <= 32'(INFO_COLS_MAX) * 32'(u_gold.z16_q)));
      assert (u_gold.active_q == u_mutant.active_q);
      assert (u_gold.flush_q == u_mutant.flush_q);
      assert (u_gold.beats_left_q == u_mutant.beats_left_q);
      assert (u_gold.beat_index_q == u_mutant.beat_index_q);
      assert (u_gold.words_left_q == u_mutant.words_left_q);
      assert (u_gold.symbols_left_q == u_mutant.symbols_left_q);
      assert (u_gold.column_q == u_mutant.column_q);
      assert (u_gold.block_q == u_mutant.block_q);
      assert (u_gold.residue_kind_q == u_mutant.residue_kind_q);
      assert ((u_gold.residue_kind_q == 2'd0 && !u_gold.flush_q) || (u_gold.residue_q == u_mutant.residue_q));
      assert (u_gold.z16_q == u_mutant.z16_q);
      assert (!started_q || (u_gold.columns_q == u_mutant.columns_q));
      assert (!started_q || (u_gold.buffer_q == u_mutant.buffer_q));
      assert (gold_beat_ready == mutant_beat_ready);
      assert (gold_beat_last == mutant_beat_last);
      assert (gold_beat_index == mutant_beat_index);
      assert (gold_frame_done == mutant_frame_done);
      assert (!gold_group_valid || mutant_group_valid);
      assert (!gold_group_valid || words_match);
      assert (!gold_group_valid || (mutant_group_end == gold_group_end));
      assert (!gold_group_valid || (mutant_group_buffer == gold_group_buffer));
      assert (!gold_group_valid || (mutant_group_row_scale == gold_group_row_scale));
      assert (!gold_group_valid || (mutant_group_z16 == gold_group_z16));
      assert (gold_group_valid || !mutant_group_valid || (mutant_words_empty && !mutant_group_end));
    end
  end

endmodule

// The accumulator ignores a group that carries no word and no frame end.
module bal_emit_accum_formal
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    group_valid,
    input enc_word_t [GROUP_WORDS-1:0]             group_word,
    input logic                                    group_buffer,
    input logic                                    group_end,
    input logic      [       ROWS-1:0][GF_BITS-1:0] group_row_scale,
    input logic      [   Z16_BITS-1:0]             group_z16,
    input logic                                    empty_valid,
    input enc_word_t [GROUP_WORDS-1:0]             empty_word,
    input logic                                    empty_buffer,
    input logic      [       ROWS-1:0][GF_BITS-1:0] empty_row_scale,
    input logic      [   Z16_BITS-1:0]             empty_z16,
    input logic                                    clear_valid,
    input logic                                    clear_buffer,
    input logic                                    read_buffer,
    input logic      [ BLOCK_BITS-1:0]             read_block
);

  logic                                                      mutant_valid;
  enc_word_t [GROUP_WORDS-1:0]                               mutant_word;
  logic                                                      mutant_buffer;
  logic                                                      mutant_end;
  logic      [       ROWS-1:0][     GF_BITS-1:0]              mutant_row_scale;
  logic      [   Z16_BITS-1:0]                               mutant_z16;
  logic                                                      gold_end_done;
  logic                                                      gold_update_valid;
  logic                                                      gold_update_buffer;
  logic      [       ROWS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] gold_read_data;
  logic                                                      mutant_end_done;
  logic                                                      mutant_update_valid;
  logic                                                      mutant_update_buffer;
  logic      [       ROWS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] mutant_read_data;

  // Insert empty groups
  always_comb begin
    mutant_valid     = group_valid || empty_valid;
    mutant_word      = group_word;
    mutant_buffer    = group_valid ? group_buffer : empty_buffer;
    mutant_end       = group_valid ? group_end : 1'b0;
    mutant_row_scale = group_valid ? group_row_scale : empty_row_scale;
    mutant_z16       = group_valid ? group_z16 : empty_z16;
    for (int w = 0; w < GROUP_WORDS; w++) begin
      if (!group_valid || !group_word[w].valid) begin
        mutant_word[w]       = empty_word[w];
        mutant_word[w].valid = 1'b0;
      end
    end
  end

  bal_encoder_accum u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .group_valid    (group_valid),
      .group_word     (group_word),
      .group_buffer   (group_buffer),
      .group_end      (group_end),
      .group_row_scale(group_row_scale),
      .group_z16      (group_z16),
      .clear_valid    (clear_valid),
      .clear_buffer   (clear_buffer),
      .end_done       (gold_end_done),
      .update_valid   (gold_update_valid),
      .update_buffer  (gold_update_buffer),
      .read_buffer    (read_buffer),
      .read_block     (read_block),
      .read_data      (gold_read_data)
  );

  bal_encoder_accum u_mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .group_valid    (mutant_valid),
      .group_word     (mutant_word),
      .group_buffer   (mutant_buffer),
      .group_end      (mutant_end),
      .group_row_scale(mutant_row_scale),
      .group_z16      (mutant_z16),
      .clear_valid    (clear_valid),
      .clear_buffer   (clear_buffer),
      .end_done       (mutant_end_done),
      .update_valid   (mutant_update_valid),
      .update_buffer  (mutant_update_buffer),
      .read_buffer    (read_buffer),
      .read_block     (read_block),
      .read_data      (mutant_read_data)
  );

  logic [BUFFERS-1:0] cleared_q;
  logic               first_q = 1'b1;

  // Start every trace in reset
  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb if (first_q) assume (!rst_n);

  logic               s2_empty;
  logic               s3_empty;
  logic               s2_match;
  logic               s3_match;
  logic [ROWS-1:0]    row_s2_empty;
  logic [ROWS-1:0]    row_s3_empty;
  logic [ROWS-1:0]    row_s2_match;
  logic [ROWS-1:0]    row_s3_match;
  logic [ROWS-1:0]    row_sum_match;

  // Note the buffers cleared since reset, since reset leaves the sums undefined
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cleared_q <= '0;
    else if (clear_valid) cleared_q[clear_buffer] <= 1'b1;
  end

  // Compare data-carrying placements of each row
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    always_comb begin
      row_s2_empty[r]  = 1'b1;
      row_s3_empty[r]  = 1'b1;
      row_s2_match[r]  = 1'b1;
      row_s3_match[r]  = 1'b1;
      row_sum_match[r] = 1'b1;
      for (int w = 0; w < GROUP_WORDS; w++) begin
        if (u_mutant.g_row[r].u_row.placement_s2[w].valid) row_s2_empty[r] = 1'b0;
        if (u_mutant.g_row[r].u_row.placement_s3[w].valid) row_s3_empty[r] = 1'b0;
        if (u_mutant.g_row[r].u_row.placement_s2[w].valid != u_gold.g_row[r].u_row.placement_s2[w].valid)
          row_s2_match[r] = 1'b0;
        if (u_mutant.g_row[r].u_row.placement_s3[w].valid != u_gold.g_row[r].u_row.placement_s3[w].valid)
          row_s3_match[r] = 1'b0;
        if (u_gold.g_row[r].u_row.placement_s2[w].valid &&
            ((u_mutant.g_row[r].u_row.placement_s2[w] != u_gold.g_row[r].u_row.placement_s2[w])
            || (u_mutant.data_s2[w] != u_gold.data_s2[w])))
          row_s2_match[r] = 1'b0;
        if (u_gold.g_row[r].u_row.placement_s3[w].valid &&
            ((u_mutant.g_row[r].u_row.placement_s3[w] != u_gold.g_row[r].u_row.placement_s3[w])
            || (u_mutant.g_row[r].u_row.rotated_s3[w] != u_gold.g_row[r].u_row.rotated_s3[w])))
          row_s3_match[r] = 1'b0;
      end
      for (int f = 0; f < BUFFERS; f++) begin
        if (cleared_q[f] && (u_gold.g_row[r].u_row.sum_q[f] != u_mutant.g_row[r].u_row.sum_q[f]))
          row_sum_match[r] = 1'b0;
      end
    end
  end

  assign s2_empty = &row_s2_empty;
  assign s3_empty = &row_s3_empty;
  assign s2_match = &row_s2_match;
  assign s3_match = &row_s3_match;

  // Check outputs, sums and stages
  always_comb begin
    if (rst_n) begin
      assert (gold_end_done == mutant_end_done);
      assert (gold_update_valid == mutant_update_valid);
      assert (!gold_update_valid || (gold_update_buffer == mutant_update_buffer));
      assert (!cleared_q[read_buffer] || (gold_read_data == mutant_read_data));
      assert (&row_sum_match);
      assert (!u_gold.valid_s2 || u_mutant.valid_s2);
      assert (!u_gold.valid_s2 || (u_gold.end_s2 == u_mutant.end_s2));
      assert (!u_gold.valid_s2 || (u_gold.buffer_s2 == u_mutant.buffer_s2));
      assert (!u_gold.valid_s2 || s2_match);
      assert (u_gold.valid_s2 || !u_mutant.valid_s2 || (s2_empty && !u_mutant.end_s2));
      assert (!u_gold.valid_s3 || u_mutant.valid_s3);
      assert (!u_gold.valid_s3 || (u_gold.end_s3 == u_mutant.end_s3));
      assert (!u_gold.valid_s3 || (u_gold.buffer_s3 == u_mutant.buffer_s3));
      assert (!u_gold.valid_s3 || s3_match);
      assert (u_gold.valid_s3 || !u_mutant.valid_s3 || (s3_empty && !u_mutant.end_s3));
    end
  end

endmodule
