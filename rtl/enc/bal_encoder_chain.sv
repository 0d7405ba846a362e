// Encoder staircase chain

module bal_encoder_chain
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    input  logic                                                                start_valid,
    input  enc_chain_const_t                                                    start_const,
    input  logic             [     Z16_BITS-1:0]                                start_z16,
    input  logic                                                                start_buffer,
    output logic                                                                read_buffer,
    output logic             [   BLOCK_BITS-1:0]                                read_block,
    input  logic             [         ROWS-1:0][WORD_SYMBOLS-1:0][GF_BITS-1:0] read_data,
    output logic                                                                release_valid,
    output logic             [PARITY_CHUNKS-1:0][   WORD_BITS-1:0]              parity,
    output logic                                                                parity_ready
);

  localparam int unsigned CHUNK_BITS = $clog2(PARITY_CHUNKS);

  typedef logic [WORD_SYMBOLS-1:0][GF_BITS-1:0] symbols_t;

  // Block control
  typedef struct packed {
    logic                  closing;
    logic                  first;
    logic                  last;
    logic [BLOCK_BITS-1:0] block;
  } step_t;

  // Issue the open pass, then the closed pass, over the blocks
  logic                              issue_active_q;
  logic                              issue_closing_q;
  logic             [BLOCK_BITS-1:0] issue_block_q;
  logic             [  Z16_BITS-1:0] z16_q;
  logic                              buffer_q;
  enc_chain_const_t                  const_q;
  logic                              issue_last;

  assign issue_last    = (Z16_BITS'(issue_block_q) + Z16_BITS'(1) == z16_q);
  assign read_buffer   = buffer_q;
  assign read_block    = issue_block_q;
  assign release_valid = issue_active_q && issue_closing_q && issue_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q  <= 1'b0;
      issue_closing_q <= 1'b0;
      issue_block_q   <= '0;
    end else if (start_valid) begin
      issue_active_q  <= 1'b1;
      issue_closing_q <= 1'b0;
      issue_block_q   <= '0;
    end else if (issue_active_q) begin
      if (issue_last) begin
        issue_block_q   <= '0;
        issue_closing_q <= 1'b1;
        if (issue_closing_q) issue_active_q <= 1'b0;
      end else begin
        issue_block_q <= issue_block_q + BLOCK_BITS'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      const_q  <= start_const;
      z16_q    <= start_z16;
      buffer_q <= start_buffer;
    end
  end

  // Read 16 sum pairs
  logic     valid_s1;
  step_t    step_s1;
  symbols_t even_s1;
  symbols_t odd_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= issue_active_q;
  end

  always_ff @(posedge clk) begin
    if (issue_active_q) begin
      step_s1 <= '{
          closing: issue_closing_q,
          first: (issue_block_q == '0),
          last: issue_last,
          block: issue_block_q
      };
      even_s1 <= read_data[0];
      odd_s1 <= read_data[1];
    end
  end

  // Form the pair input y(k) = s(2k+1) + b s(2k)
  logic     valid_s2;
  step_t    step_s2;
  symbols_t even_s2;
  symbols_t pair_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      step_s2 <= step_s1;
      even_s2 <= even_s1;
      for (int i = 0; i < CHAIN_PAIRS; i++) begin
        pair_s2[i] <= odd_s1[i] ^ gf_mul(const_q.odd_gain, even_s1[i]);
      end
    end
  end

  // Prefix spans of 2 and 4
  logic     valid_s3;
  step_t    step_s3;
  symbols_t even_s3;
  symbols_t span4_s3;
  symbols_t span2;
  symbols_t span4;

  always_comb begin
    for (int i = 0; i < CHAIN_PAIRS; i++) begin
      span2[i] = pair_s2[i];
      if (i >= 1) span2[i] = pair_s2[i] ^ gf_mul(const_q.rho_pow[0], pair_s2[i-1]);
    end
    for (int i = 0; i < CHAIN_PAIRS; i++) begin
      span4[i] = span2[i];
      if (i >= 2) span4[i] = span2[i] ^ gf_mul(const_q.rho_pow[1], span2[i-2]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      step_s3  <= step_s2;
      even_s3  <= even_s2;
      span4_s3 <= span4;
    end
  end

  // Prefix spans of 8 and 16
  logic     valid_s4;
  step_t    step_s4;
  symbols_t even_s4;
  symbols_t open_s4;
  symbols_t span8;
  symbols_t span16;

  always_comb begin
    for (int i = 0; i < CHAIN_PAIRS; i++) begin
      span8[i] = span4_s3[i];
      if (i >= 4) span8[i] = span4_s3[i] ^ gf_mul(const_q.rho_pow[3], span4_s3[i-4]);
    end
    for (int i = 0; i < CHAIN_PAIRS; i++) begin
      span16[i] = span8[i];
      if (i >= 8) span16[i] = span8[i] ^ gf_mul(const_q.rho_pow[7], span8[i-8]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      step_s4 <= step_s3;
      even_s4 <= even_s3;
      open_s4 <= span16;
    end
  end

  // Add the carry from the previous block, q(k) = p(2k+1)
  logic                      valid_s5;
  logic                      closing_s5;
  logic                      last_s5;
  logic     [BLOCK_BITS-1:0] block_s5;
  symbols_t                  even_s5;
  symbols_t                  odd_parity_s5;
  logic     [   GF_BITS-1:0] carry_s5;
  logic     [   GF_BITS-1:0] carry_q;
  logic     [   GF_BITS-1:0] carry_in;
  symbols_t                  odd_parity;

  // The first closed block restarts from lambda = p'(2Z-1) / (1 + rho^Z), which is p(2Z-1).
  always_comb begin
    carry_in = carry_q;
    if (step_s4.first) carry_in = step_s4.closing ? gf_mul(carry_q, const_q.close_gain) : '0;
    for (int i = 0; i < CHAIN_PAIRS; i++) begin
      odd_parity[i] = open_s4[i] ^ gf_mul(const_q.rho_pow[i], carry_in);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s5 <= 1'b0;
    else valid_s5 <= valid_s4;
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      carry_q       <= odd_parity[CHAIN_PAIRS-1];
      closing_s5    <= step_s4.closing;
      last_s5       <= step_s4.last;
      block_s5      <= step_s4.block;
      even_s5       <= even_s4;
      odd_parity_s5 <= odd_parity;
      carry_s5      <= carry_in;
    end
  end

  // Form p(2k) = s(2k) + a q(k-1) and store both columns
  symbols_t even_parity;
  symbols_t previous_odd;

  assign previous_odd = {odd_parity_s5[CHAIN_PAIRS-2:0], carry_s5};

  always_comb begin
    for (int i = 0; i < CHAIN_PAIRS; i++) begin
      even_parity[i] = even_s5[i] ^ gf_mul(const_q.even_gain, previous_odd[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5 && closing_s5) begin
      parity[CHUNK_BITS'(block_s5)]                    <= even_parity;
      parity[CHUNK_BITS'(z16_q)+CHUNK_BITS'(block_s5)] <= odd_parity_s5;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) parity_ready <= 1'b0;
    else if (start_valid) parity_ready <= 1'b0;
    else if (valid_s5 && closing_s5 && last_s5) parity_ready <= 1'b1;
  end

endmodule
