// Decision memory

module bal_dec_mem
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned WORD_BITS = P * GF_BITS,
    localparam int unsigned DEPTH = BANK_DEPTH_SYMBOLS / P,
    localparam int unsigned ROW_BITS = $clog2(DEPTH)
) (
    input  logic                                   clk,
    input  logic [DEC_BUF_BITS-1:0]                engine_dec_rd_buf,
    input  logic [       BANKS-1:0]                engine_dec_rd_bank_en,
    input  logic [       BANKS-1:0][ ROW_BITS-1:0] engine_dec_rd_row,
    output logic [       BANKS-1:0][WORD_BITS-1:0] dec_engine_rd_data,
    input  logic [DEC_BUF_BITS-1:0]                engine_dec_wr_buf,
    input  logic [       BANKS-1:0]                engine_dec_wr_bank_en,
    input  logic [       BANKS-1:0][ ROW_BITS-1:0] engine_dec_wr_row,
    input  logic [       BANKS-1:0][WORD_BITS-1:0] engine_dec_wr_data,
    input  logic                                   out_dec_rd_valid,
    input  logic [DEC_BUF_BITS-1:0]                out_dec_rd_buf,
    input  logic [   BANK_BITS-1:0]                out_dec_rd_bank,
    input  logic [    ROW_BITS-1:0]                out_dec_rd_row,
    output logic [   WORD_BITS-1:0]                dec_out_rd_data
);

  logic [DEC_BUF_BITS-1:0]                           engine_rd_buf_q;
  logic [DEC_BUF_BITS-1:0]                           out_rd_buf_q;
  logic [   BANK_BITS-1:0]                           out_rd_bank_q;
  logic [    DEC_BUFS-1:0][BANKS-1:0][WORD_BITS-1:0] bank_rd_data;

  // Remember each port's buffer
  always_ff @(posedge clk) begin
    engine_rd_buf_q <= engine_dec_rd_buf;
    if (out_dec_rd_valid) begin
      out_rd_buf_q  <= out_dec_rd_buf;
      out_rd_bank_q <= out_dec_rd_bank;
    end
  end

  // The output writer never reads a buffer that the engine is deciding into, so each bank's
  // read port is given to whichever side names its buffer.
  for (genvar d = 0; d < DEC_BUFS; d++) begin : g_buf
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic engine_read;
      logic output_read;

      assign engine_read = engine_dec_rd_bank_en[b] && (engine_dec_rd_buf == DEC_BUF_BITS'(d));
      assign output_read = out_dec_rd_valid && (out_dec_rd_buf == DEC_BUF_BITS'(d))
                           && (out_dec_rd_bank == BANK_BITS'(b));

      bal_ram_1r1w #(
          .WIDTH(WORD_BITS),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk         (clk),
          .write_enable(engine_dec_wr_bank_en[b] && (engine_dec_wr_buf == DEC_BUF_BITS'(d))),
          .write_addr  (engine_dec_wr_row[b]),
          .write_data  (engine_dec_wr_data[b]),
          .read_enable (engine_read || output_read),
          .read_addr   (engine_read ? engine_dec_rd_row[b] : out_dec_rd_row),
          .read_data   (bank_rd_data[d][b])
      );
    end
  end

  assign dec_engine_rd_data = bank_rd_data[engine_rd_buf_q];
  assign dec_out_rd_data = bank_rd_data[out_rd_buf_q][out_rd_bank_q];

endmodule
