// Encoder per-job constants

module bal_encoder_setup
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     in_valid,
    // Shifts and the decoder fields of the slot are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_slot_t                               in_code,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     out_valid,
    output enc_chain_const_t                         out_const,
    output enc_geometry_t                            out_geometry,
    output logic             [ROWS-1:0][GF_BITS-1:0] out_row_scale,
    output logic                                     out_singular
);

  typedef logic [LOG_BITS-1:0] exponent_t;

  // Take logarithms of the staircase coefficients and count the symbols
  logic      [     GF_BITS-1:0] coef_a0;
  logic      [     GF_BITS-1:0] coef_b0;
  logic      [     GF_BITS-1:0] coef_a1;
  logic      [     GF_BITS-1:0] coef_b1;
  logic      [    Z16_BITS-1:0] z16;
  logic      [  SYM_IDX_BITS:0] info_symbols;
  logic      [  SYM_IDX_BITS:0] code_symbols;
  logic                         valid_s1;
  exponent_t                    even_log_s1;
  exponent_t                    odd_log_s1;
  exponent_t [        ROWS-1:0] row_log_s1;
  logic                         invalid_s1;
  logic      [    Z16_BITS-1:0] z16_s1;
  logic      [SYM_IDX_BITS-1:0] user_symbols_s1;
  logic      [SYM_IDX_BITS-1:0] stored_symbols_s1;

  assign coef_a0 = in_code.coef[0][in_code.dc-DC_BITS'(2)];
  assign coef_b0 = in_code.coef[0][in_code.dc-DC_BITS'(1)];
  assign coef_a1 = in_code.coef[1][in_code.dc-DC_BITS'(2)];
  assign coef_b1 = in_code.coef[1][in_code.dc-DC_BITS'(1)];
  assign z16 = Z16_BITS'(in_code.z >> 4);
  assign info_symbols = ((SYM_IDX_BITS + 1)'(in_code.dc - DC_BITS'(2)) * (SYM_IDX_BITS + 1)'(z16)) << 4;
  assign code_symbols = ((SYM_IDX_BITS + 1)'(in_code.dc) * (SYM_IDX_BITS + 1)'(z16)) << 4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      even_log_s1 <= exponent_add(gf_log(coef_b0), exponent_negate(gf_log(coef_a0)));
      odd_log_s1 <= exponent_add(gf_log(coef_a1), exponent_negate(gf_log(coef_b1)));
      row_log_s1[0] <= exponent_negate(gf_log(coef_a0));
      row_log_s1[1] <= exponent_negate(gf_log(coef_b1));
      invalid_s1 <= !in_code.valid || (coef_a0 == '0) || (coef_b0 == '0) || (coef_a1 == '0)
                 || (coef_b1 == '0);
      z16_s1 <= z16;
      user_symbols_s1 <= SYM_IDX_BITS'(info_symbols - (SYM_IDX_BITS + 1)'(in_code.shortening));
      stored_symbols_s1 <= SYM_IDX_BITS'(code_symbols - (SYM_IDX_BITS + 1)'(in_code.shortening));
    end
  end

  // Derive the gains, rho and the frame length in bits
  logic                                        valid_s2;
  exponent_t                                   rho_log_s2;
  logic      [       GF_BITS-1:0]              even_gain_s2;
  logic      [       GF_BITS-1:0]              odd_gain_s2;
  logic      [          ROWS-1:0][GF_BITS-1:0] row_scale_s2;
  logic                                        invalid_s2;
  logic      [      Z16_BITS-1:0]              z16_s2;
  logic      [  SYM_IDX_BITS-1:0]              user_symbols_s2;
  logic      [FRAME_BIT_BITS-1:0]              info_bits_s2;
  logic      [FRAME_BIT_BITS-1:0]              frame_bits_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      rho_log_s2 <= exponent_add(even_log_s1, odd_log_s1);
      even_gain_s2 <= gf_alog(even_log_s1);
      odd_gain_s2 <= gf_alog(odd_log_s1);
      row_scale_s2[0] <= gf_alog(row_log_s1[0]);
      row_scale_s2[1] <= gf_alog(row_log_s1[1]);
      invalid_s2 <= invalid_s1;
      z16_s2 <= z16_s1;
      user_symbols_s2 <= user_symbols_s1;
      info_bits_s2 <= FRAME_BIT_BITS'(user_symbols_s1) * FRAME_BIT_BITS'(GF_BITS);
      frame_bits_s2 <= FRAME_BIT_BITS'(stored_symbols_s1) * FRAME_BIT_BITS'(GF_BITS);
    end
  end

  // Form 3 log(rho) and round the frame sizes to bytes, words and beats
  logic                                            valid_s3;
  exponent_t                                       rho_log_s3;
  exponent_t                                       rho_triple_s3;
  logic          [       GF_BITS-1:0]              even_gain_s3;
  logic          [       GF_BITS-1:0]              odd_gain_s3;
  logic          [          ROWS-1:0][GF_BITS-1:0] row_scale_s3;
  logic                                            invalid_s3;
  enc_geometry_t                                   geometry_s3;

  logic          [USER_WORD_BITS-1:0]              user_words;
  logic          [DMA_BYTES_BITS-1:0]              in_bytes;
  logic          [DMA_BYTES_BITS-1:0]              out_bytes;

  assign user_words = USER_WORD_BITS'((user_symbols_s2 + SYM_IDX_BITS'(WORD_SYMBOLS - 1)) >> 4);
  assign in_bytes = DMA_BYTES_BITS'(info_bits_s2 >> 3) + DMA_BYTES_BITS'(info_bits_s2[2:0] != '0);
  assign out_bytes = DMA_BYTES_BITS'(frame_bits_s2 >> 3) + DMA_BYTES_BITS'(frame_bits_s2[2:0] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      rho_log_s3 <= rho_log_s2;
      rho_triple_s3 <= exponent_add(rho_log_s2, exponent_rotate(rho_log_s2, 1));
      even_gain_s3 <= even_gain_s2;
      odd_gain_s3 <= odd_gain_s2;
      row_scale_s3 <= row_scale_s2;
      invalid_s3 <= invalid_s2;
      geometry_s3.z16 <= z16_s2;
      geometry_s3.user_symbols <= user_symbols_s2;
      geometry_s3.user_words <= user_words;
      geometry_s3.in_bytes <= in_bytes;
      geometry_s3.in_beats <= BEAT_INDEX_BITS'((info_bits_s2 + FRAME_BIT_BITS'(BEAT_BITS - 1)) >> 8);
      geometry_s3.info_bits <= info_bits_s2;
      geometry_s3.frame_bits <= frame_bits_s2;
      geometry_s3.out_bytes <= out_bytes;
      geometry_s3.out_beats <= BEAT_INDEX_BITS'((frame_bits_s2 + FRAME_BIT_BITS'(BEAT_BITS - 1)) >> 8);
    end
  end

  // Raise rho to the powers 1 to 16 and to Z, each from one addition of two exponent terms
  function automatic exponent_t multiple(exponent_t single, exponent_t triple, logic [4:0] count);
    exponent_t low;
    exponent_t high;
    unique case (count[1:0])
      2'd1: low = single;
      2'd2: low = exponent_rotate(single, 1);
      2'd3: low = triple;
      default: low = count[4] ? exponent_rotate(single, 4) : '0;
    endcase
    unique case (count[3:2])
      2'd1: high = exponent_rotate(single, 2);
      2'd2: high = exponent_rotate(single, 3);
      2'd3: high = exponent_rotate(triple, 2);
      default: high = '0;
    endcase
    return exponent_add(low, high);
  endfunction

  logic                                        valid_s4;
  enc_chain_const_t                            const_s4;
  enc_geometry_t                               geometry_s4;
  logic             [   ROWS-1:0][GF_BITS-1:0] row_scale_s4;
  logic             [GF_BITS-1:0]              rho_z_s4;
  logic                                        singular_s4;
  exponent_t                                   closed_log;

  assign closed_log = multiple(
      exponent_rotate(rho_log_s3, 4), exponent_rotate(rho_triple_s3, 4), 5'(geometry_s3.z16)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      const_s4.even_gain  <= even_gain_s3;
      const_s4.odd_gain   <= odd_gain_s3;
      const_s4.close_gain <= '0;
      for (int i = 0; i < CHAIN_PAIRS; i++) begin
        const_s4.rho_pow[i] <= gf_alog(multiple(rho_log_s3, rho_triple_s3, 5'(i + 1)));
      end
      rho_z_s4 <= gf_alog(closed_log);
      singular_s4 <= invalid_s3 || exponent_is_zero(closed_log);
      geometry_s4 <= geometry_s3;
      row_scale_s4 <= row_scale_s3;
    end
  end

  // Derive the closing gain 1 / (1 + rho^Z)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= valid_s4;
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      out_const <= const_s4;
      out_const.close_gain <= gf_alog(exponent_negate(gf_log(rho_z_s4 ^ GF_BITS'(1))));
      out_geometry <= geometry_s4;
      out_row_scale <= row_scale_s4;
      out_singular <= singular_s4;
    end
  end

endmodule
