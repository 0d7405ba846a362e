// Reference model imports

package bal_model_dpi_pkg;

  // Flat array sizes
  localparam int DPI_STRIDE = 16;
  localparam int DPI_MESSAGES = 24 * DPI_STRIDE;
  localparam int DPI_CODE_WORDS = 7 + 2 * 22 + 2 * 24;
  localparam int DPI_FRAME_BYTES = 1536;
  localparam int DPI_RESULT_WORDS = 5;

  // GF(64)
  import "DPI-C" function int bal_dpi_gf_mul(input int a, input int b);
  import "DPI-C" function int bal_dpi_gf_inv(input int a);

  // Nodes, couple n of input k at k * DPI_STRIDE + n
  import "DPI-C" function void bal_dpi_cnp(
    input int nm,
    input int in_llr[DPI_MESSAGES],
    input int in_sym[DPI_MESSAGES],
    input int coef[24],
    input int cz[24],
    output int out_llr[DPI_MESSAGES],
    output int out_sym[DPI_MESSAGES],
    output int parity
  );

  import "DPI-C" function void bal_dpi_vnp(
    input int nm,
    input int intrinsic_llr[DPI_STRIDE],
    input int intrinsic_sym[DPI_STRIDE],
    input int c2v_llr[DPI_STRIDE],
    input int c2v_sym[DPI_STRIDE],
    input int no_message,
    input int offset,
    input int known_zero,
    output int v2c_llr[DPI_STRIDE],
    output int v2c_sym[DPI_STRIDE],
    output int decision
  );

  import "DPI-C" function void bal_dpi_symbol_llr(
    input int nm,
    input int bit_llr[6],
    output int llr[DPI_STRIDE],
    output int sym[DPI_STRIDE]
  );

  // Frames
  // A code travels as the words valid, z, dc, shortening, iter_limit,
  // vnp_offset, hard_table, shift[2][22] and coef[2][24], and bytes travel one
  // per int.
  import "DPI-C" function int bal_dpi_code_words();
  import "DPI-C" function int bal_dpi_frame_bytes(input int code[DPI_CODE_WORDS]);
  import "DPI-C" function int bal_dpi_user_bytes(input int code[DPI_CODE_WORDS]);
  import "DPI-C" function int bal_dpi_code_singular(input int code[DPI_CODE_WORDS]);

  import "DPI-C" function int bal_dpi_encode(
    input int code[DPI_CODE_WORDS],
    input int user[DPI_FRAME_BYTES],
    output int frame[DPI_FRAME_BYTES]
  );

  import "DPI-C" function int bal_dpi_syndrome_weight(
    input int code[DPI_CODE_WORDS],
    input int frame[DPI_FRAME_BYTES]
  );

  import "DPI-C" function void bal_dpi_decode(
    input int nm,
    input int code[DPI_CODE_WORDS],
    input int reads,
    input int frames[7 * DPI_FRAME_BYTES],
    input int llr_table[8],
    output int user_out[DPI_FRAME_BYTES],
    output int result[DPI_RESULT_WORDS]
  );

endpackage
