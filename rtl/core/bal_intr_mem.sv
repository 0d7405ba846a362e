// Intrinsic message memory

module bal_intr_mem
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned ADDR_BITS = build_intr_addr_bits(BUILD)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 eng_intr_rd_valid,
    input  logic [INTR_BUF_BITS-1:0]             eng_intr_rd_buf,
    input  logic [BANKS-1:0]                     eng_intr_rd_bank_en,
    input  logic [BANKS-1:0][ADDR_BITS-1:0]      eng_intr_rd_addr,
    output couple_t [BANKS-1:0][P-1:0]           intr_eng_rd_data,
    input  logic                                 load_intr_wr_valid,
    input  logic [INTR_BUF_BITS-1:0]             load_intr_wr_buf,
    input  logic [BANKS-1:0]                     load_intr_wr_bank_en,
    input  logic [BANKS-1:0][ADDR_BITS-1:0]      load_intr_wr_addr,
    input  couple_t [BANKS-1:0][P-1:0]           load_intr_wr_data
);

  localparam int unsigned DEPTH = build_intr_depth(BUILD);

  logic [INTR_BUF_BITS-1:0]                  read_buf_q;
  couple_t [INTR_BUFS-1:0][BANKS-1:0][P-1:0] bank_data;

  // Remember the returning buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_buf_q <= '0;
    else if (eng_intr_rd_valid) read_buf_q <= eng_intr_rd_buf;
  end

  // Bank per buffer and column
  for (genvar b = 0; b < INTR_BUFS; b++) begin : g_buffer
    for (genvar j = 0; j < BANKS; j++) begin : g_bank

      logic read;
      logic write;

      assign read  = eng_intr_rd_valid && (eng_intr_rd_buf == INTR_BUF_BITS'(b)) && eng_intr_rd_bank_en[j];
      assign write = load_intr_wr_valid && (load_intr_wr_buf == INTR_BUF_BITS'(b)) && load_intr_wr_bank_en[j];

      bal_ram_sp #(
          .WIDTH(P * $bits(couple_t)),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk         (clk),
          .enable      (read || write),
          .write_enable(write),
          .addr        (write ? load_intr_wr_addr[j] : eng_intr_rd_addr[j]),
          .write_data  (load_intr_wr_data[j]),
          .read_data   (bank_data[b][j])
      );

    end
  end

  assign intr_eng_rd_data = bank_data[read_buf_q];

endmodule
