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

  // Register the group shared by the rows
  logic                                                  valid_s2;
  logic                                                  end_s2;
  logic                                                  buffer_s2;
  logic [GROUP_WORDS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= group_valid;
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      end_s2    <= group_end;
      buffer_s2 <= group_buffer;
      for (int w = 0; w < GROUP_WORDS; w++) data_s2[w] <= group_word[w].data;
    end
  end

  logic valid_s3;
  logic end_s3;
  logic buffer_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      end_s3    <= end_s2;
      buffer_s3 <= buffer_s2;
    end
  end

  // Accumulate each check row on its own
  logic [ROWS-1:0] placed_s3;

  for (genvar r = 0; r < ROWS; r++) begin : g_row

    logic [GROUP_WORDS-1:0]                 word_valid;
    logic [GROUP_WORDS-1:0][BLOCK_BITS-1:0] word_block;
    logic [GROUP_WORDS-1:0][   GF_BITS-1:0] word_coefficient;
    logic [GROUP_WORDS-1:0][SHIFT_BITS-1:0] word_shift;

    // Take the row's lookups of each word
    always_comb begin
      for (int w = 0; w < GROUP_WORDS; w++) begin
        word_valid[w]       = group_word[w].valid;
        word_block[w]       = group_word[w].block;
        word_coefficient[w] = group_word[w].coef[r];
        word_shift[w]       = group_word[w].shift[r];
      end
    end

    bal_encoder_accum_row u_row (
        .clk                   (clk),
        .group_valid           (group_valid),
        .group_word_valid      (word_valid),
        .group_word_block      (word_block),
        .group_word_coefficient(word_coefficient),
        .group_word_shift      (word_shift),
        .group_row_scale       (group_row_scale[r]),
        .group_z16             (group_z16),
        .valid_s2              (valid_s2),
        .data_s2               (data_s2),
        .valid_s3              (valid_s3),
        .buffer_s3             (buffer_s3),
        .placed_s3             (placed_s3[r]),
        .clear_valid           (clear_valid),
        .clear_buffer          (clear_buffer),
        .read_buffer           (read_buffer),
        .read_block            (read_block),
        .read_data             (read_data[r])
    );

  end

  assign update_valid  = valid_s3 && (placed_s3 != '0);
  assign update_buffer = buffer_s3;
  assign end_done      = valid_s3 && end_s3;

endmodule
