// Encoder check-sum row

module bal_encoder_accum_row
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   group_valid,
    input  logic [ GROUP_WORDS-1:0]                                group_word_valid,
    input  logic [ GROUP_WORDS-1:0][  BLOCK_BITS-1:0]              group_word_block,
    input  logic [ GROUP_WORDS-1:0][     GF_BITS-1:0]              group_word_coefficient,
    input  logic [ GROUP_WORDS-1:0][  SHIFT_BITS-1:0]              group_word_shift,
    input  logic [     GF_BITS-1:0]                                group_row_scale,
    input  logic [    Z16_BITS-1:0]                                group_z16,
    input  logic                                                   valid_s2,
    input  logic [ GROUP_WORDS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] data_s2,
    input  logic                                                   valid_s3,
    input  logic                                                   buffer_s3,
    output logic                                                   placed_s3,
    input  logic                                                   clear_valid,
    input  logic                                                   clear_buffer,
    input  logic                                                   read_buffer,
    input  logic [  BLOCK_BITS-1:0]                                read_block,
    output logic [WORD_SYMBOLS-1:0][     GF_BITS-1:0]              read_data
);

  // Word placement in the row
  typedef struct packed {
    logic                   valid;
    logic [GF_BITS-1:0]     coefficient;
    logic [BLOCK_BITS-1:0]  block_high;
    logic [BLOCK_BITS-1:0]  block_low;
    logic [ROTATE_BITS-1:0] rotate;
  } placement_t;

  // Scale and find target blocks
  placement_t [GROUP_WORDS-1:0] placement_s2;
  placement_t [GROUP_WORDS-1:0] placement_next;
  logic       [     Z_BITS-1:0] z_size;

  assign z_size = Z_BITS'(group_z16) << 4;

  always_comb begin
    for (int w = 0; w < GROUP_WORDS; w++) begin
      logic [    Z_BITS-1:0] target;
      logic [BLOCK_BITS-1:0] block_next;
      target = Z_BITS'({group_word_block[w], 4'b0}) - Z_BITS'(group_word_shift[w]);
      if (Z_BITS'({group_word_block[w], 4'b0}) < Z_BITS'(group_word_shift[w]))
        target = target + z_size;
      block_next                    = target[ROTATE_BITS+:BLOCK_BITS] + BLOCK_BITS'(1);
      placement_next[w].valid       = group_word_valid[w];
      placement_next[w].coefficient = gf_mul(group_word_coefficient[w], group_row_scale);
      placement_next[w].block_high  = target[ROTATE_BITS+:BLOCK_BITS];
      placement_next[w].block_low   = (Z16_BITS'(block_next) == group_z16) ? '0 : block_next;
      placement_next[w].rotate      = target[ROTATE_BITS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid) placement_s2 <= placement_next;
  end

  // Weight and rotate into check order
  placement_t [GROUP_WORDS-1:0]                                placement_s3;
  logic       [GROUP_WORDS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] rotated_s3;
  logic       [GROUP_WORDS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] rotated_next;

  always_comb begin
    for (int w = 0; w < GROUP_WORDS; w++) begin
      logic [WORD_SYMBOLS-1:0][GF_BITS-1:0] weighted;
      for (int i = 0; i < WORD_SYMBOLS; i++)
      weighted[i] = gf_mul(placement_s2[w].coefficient, data_s2[w][i]);
      for (int y = 0; y < WORD_SYMBOLS; y++) begin
        rotated_next[w][y] = weighted[ROTATE_BITS'(y)-placement_s2[w].rotate];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      placement_s3 <= placement_s2;
      rotated_s3   <= rotated_next;
    end
  end

  // Add both pieces of every word into its two blocks
  logic [BUFFERS-1:0][      BLOCKS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] sum_q;
  logic [ BLOCKS-1:0][WORD_SYMBOLS-1:0][     GF_BITS-1:0]              contribution;

  always_comb begin
    contribution = '0;
    placed_s3    = 1'b0;
    for (int w = 0; w < GROUP_WORDS; w++) begin
      if (placement_s3[w].valid) placed_s3 = 1'b1;
      for (int b = 0; b < BLOCKS; b++) begin
        for (int y = 0; y < WORD_SYMBOLS; y++) begin
          logic wrapped;
          logic hit;
          wrapped = ROTATE_BITS'(y) < placement_s3[w].rotate;
          hit = wrapped ? (placement_s3[w].block_low == BLOCK_BITS'(b))
                        : (placement_s3[w].block_high == BLOCK_BITS'(b));
          if (placement_s3[w].valid && hit) contribution[b][y] ^= rotated_s3[w][y];
        end
      end
    end
  end

  // Clear on frame start
  // A row with no placed word adds nothing, so it updates only with its own words.
  always_ff @(posedge clk) begin
    for (int f = 0; f < BUFFERS; f++) begin
      if (clear_valid && (clear_buffer == 1'(f))) sum_q[f] <= '0;
      else if (valid_s3 && placed_s3 && (buffer_s3 == 1'(f))) sum_q[f] <= sum_q[f] ^ contribution;
    end
  end

  // Read the chain port
  assign read_data = sum_q[read_buffer][read_block];

endmodule
