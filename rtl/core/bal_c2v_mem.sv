// Check-to-variable message memory

module bal_c2v_mem
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned WORD_BITS = P * $bits(couple_t),
    localparam int unsigned DEPTH = FRAMES * (BANK_DEPTH_SYMBOLS / P) * build_nm(BUILD),
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                            clk,
    input  logic                            engine_c2v_rd_row,
    input  logic [BANKS-1:0]                engine_c2v_rd_bank_en,
    input  logic [BANKS-1:0][ADDR_BITS-1:0] engine_c2v_rd_addr,
    output logic [BANKS-1:0][WORD_BITS-1:0] c2v_engine_rd_data,
    input  logic                            engine_c2v_wr_row,
    input  logic [BANKS-1:0]                engine_c2v_wr_bank_en,
    input  logic [BANKS-1:0][ADDR_BITS-1:0] engine_c2v_wr_addr,
    input  logic [BANKS-1:0][WORD_BITS-1:0] engine_c2v_wr_data
);

  logic                                      rd_row_q;
  logic [ROWS-1:0][BANKS-1:0][WORD_BITS-1:0] bank_rd_data;

  // Select the read row
  always_ff @(posedge clk) begin
    rd_row_q <= engine_c2v_rd_row;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      bal_ram_1r1w #(
          .WIDTH(WORD_BITS),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk         (clk),
          .write_enable(engine_c2v_wr_bank_en[b] && (engine_c2v_wr_row == 1'(r))),
          .write_addr  (engine_c2v_wr_addr[b]),
          .write_data  (engine_c2v_wr_data[b]),
          .read_enable (engine_c2v_rd_bank_en[b] && (engine_c2v_rd_row == 1'(r))),
          .read_addr   (engine_c2v_rd_addr[b]),
          .read_data   (bank_rd_data[r][b])
      );
    end
  end

  assign c2v_engine_rd_data = bank_rd_data[rd_row_q];

endmodule
