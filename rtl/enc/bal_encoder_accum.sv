// Encoder check-sum accumulator

module bal_encoder_accum
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       group_valid,
    input  enc_word_t [GROUP_WORDS-1:0]                                group_word,
    input  logic                                                       group_buffer,
    input  logic                                                       group_end,
    input  logic      [       ROWS-1:0][     GF_BITS-1:0]              group_row_scale,
    input  logic      [   Z16_BITS-1:0]                                group_z16,
    input  logic                                                       clear_valid,
    input  logic                                                       clear_buffer,
    output logic                                                       end_done,
    output logic                                                       update_valid,
    output logic                                                       update_buffer,
    input  logic                                                       read_buffer,
    input  logic      [ BLOCK_BITS-1:0]                                read_block,
    output logic      [       ROWS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] read_data
);

  // Word placement in a row
  typedef struct packed {
    logic                   valid;
    logic [GF_BITS-1:0]     coef;
    logic [BLOCK_BITS-1:0]  block_high;
    logic [BLOCK_BITS-1:0]  block_low;
    logic [ROTATE_BITS-1:0] rotate;
  } placement_t;

  // Scale and find target blocks
  logic                                                        valid_s2;
  logic                                                        end_s2;
  logic                                                        buffer_s2;
  logic       [GROUP_WORDS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] data_s2;
  placement_t [GROUP_WORDS-1:0][        ROWS-1:0]              place_s2;
  placement_t [GROUP_WORDS-1:0][        ROWS-1:0]              place_next;
  logic       [     Z_BITS-1:0]                                z_size;

  assign z_size = Z_BITS'(group_z16) << 4;

  always_comb begin
    for (int w = 0; w < GROUP_WORDS; w++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [    Z_BITS-1:0] target;
        logic [BLOCK_BITS-1:0] block_next;
        target = Z_BITS'({group_word[w].block, 4'b0}) - Z_BITS'(group_word[w].shift[r]);
        if (Z_BITS'({group_word[w].block, 4'b0}) < Z_BITS'(group_word[w].shift[r]))
          target = target + z_size;
        block_next                  = target[ROTATE_BITS+:BLOCK_BITS] + BLOCK_BITS'(1);
        place_next[w][r].valid      = group_word[w].valid;
        place_next[w][r].coef       = gf_mul(group_word[w].coef[r], group_row_scale[r]);
        place_next[w][r].block_high = target[ROTATE_BITS+:BLOCK_BITS];
        place_next[w][r].block_low  = (Z16_BITS'(block_next) == group_z16) ? '0 : block_next;
        place_next[w][r].rotate     = target[ROTATE_BITS-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= group_valid;
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      end_s2    <= group_end;
      buffer_s2 <= group_buffer;
      place_s2  <= place_next;
      for (int w = 0; w < GROUP_WORDS; w++) data_s2[w] <= group_word[w].data;
    end
  end

  // Weight and rotate into check order
  logic                                                                  valid_s3;
  logic                                                                  end_s3;
  logic                                                                  buffer_s3;
  placement_t [GROUP_WORDS-1:0][ROWS-1:0]                                place_s3;
  logic       [GROUP_WORDS-1:0][ROWS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] rotated_s3;
  logic       [GROUP_WORDS-1:0][ROWS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] rotated_next;

  always_comb begin
    for (int w = 0; w < GROUP_WORDS; w++) begin
      for (int r = 0; r < ROWS; r++) begin
        logic [WORD_SYMBOLS-1:0][GF_BITS-1:0] weighted;
        for (int i = 0; i < WORD_SYMBOLS; i++)
        weighted[i] = gf_mul(place_s2[w][r].coef, data_s2[w][i]);
        for (int y = 0; y < WORD_SYMBOLS; y++) begin
          rotated_next[w][r][y] = weighted[ROTATE_BITS'(y)-place_s2[w][r].rotate];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      end_s3     <= end_s2;
      buffer_s3  <= buffer_s2;
      place_s3   <= place_s2;
      rotated_s3 <= rotated_next;
    end
  end

  // Add both pieces of every word into its two blocks
  logic [BUFFERS-1:0][  ROWS-1:0][      BLOCKS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] sum_q;
  logic [   ROWS-1:0][BLOCKS-1:0][WORD_SYMBOLS-1:0][     GF_BITS-1:0]              contribution;
  logic                                                                            any_word_s3;

  always_comb begin
    contribution = '0;
    any_word_s3  = 1'b0;
    for (int w = 0; w < GROUP_WORDS; w++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (place_s3[w][r].valid) any_word_s3 = 1'b1;
        for (int b = 0; b < BLOCKS; b++) begin
          for (int y = 0; y < WORD_SYMBOLS; y++) begin
            logic wrapped;
            logic hit;
            wrapped = ROTATE_BITS'(y) < place_s3[w][r].rotate;
            hit = wrapped ? (place_s3[w][r].block_low == BLOCK_BITS'(b))
                          : (place_s3[w][r].block_high == BLOCK_BITS'(b));
            if (place_s3[w][r].valid && hit) contribution[r][b][y] ^= rotated_s3[w][r][y];
          end
        end
      end
    end
  end

  assign update_valid  = valid_s3 && any_word_s3;
  assign update_buffer = buffer_s3;
  assign end_done      = valid_s3 && end_s3;

  // Clear on frame start
  always_ff @(posedge clk) begin
    for (int f = 0; f < BUFFERS; f++) begin
      if (clear_valid && (clear_buffer == 1'(f))) sum_q[f] <= '0;
      else if (update_valid && (buffer_s3 == 1'(f))) sum_q[f] <= sum_q[f] ^ contribution;
    end
  end

  // Chain read port
  always_comb begin
    for (int r = 0; r < ROWS; r++) read_data[r] = sum_q[read_buffer][r][read_block];
  end

endmodule
