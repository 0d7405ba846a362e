// Intrinsic message memory

module bal_intr_mem
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned ADDR_BITS = build_intrinsic_addr_bits(BUILD)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            engine_intrinsic_rd_valid,
    input  logic    [INTRINSIC_BUF_BITS-1:0]                engine_intrinsic_rd_buf,
    input  logic    [             BANKS-1:0]                engine_intrinsic_rd_bank_en,
    input  logic    [             BANKS-1:0][ADDR_BITS-1:0] engine_intrinsic_rd_addr,
    output couple_t [             BANKS-1:0][        P-1:0] intrinsic_engine_rd_data,
    input  logic                                            load_intrinsic_wr_valid,
    input  logic    [INTRINSIC_BUF_BITS-1:0]                load_intrinsic_wr_buf,
    input  logic    [             BANKS-1:0]                load_intrinsic_wr_bank_en,
    input  logic    [             BANKS-1:0][ADDR_BITS-1:0] load_intrinsic_wr_addr,
    input  couple_t [             BANKS-1:0][        P-1:0] load_intrinsic_wr_data
);

  localparam int unsigned DEPTH = build_intrinsic_depth(BUILD);

  logic    [INTRINSIC_BUF_BITS-1:0]                   read_buf_q;
  couple_t [    INTRINSIC_BUFS-1:0][BANKS-1:0][P-1:0] bank_data;

  // Remember the returning buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_buf_q <= '0;
    else if (engine_intrinsic_rd_valid) read_buf_q <= engine_intrinsic_rd_buf;
  end

  // Instantiate a bank per buffer and column
  for (genvar b = 0; b < INTRINSIC_BUFS; b++) begin : g_buffer
    for (genvar j = 0; j < BANKS; j++) begin : g_bank

      logic read;
      logic write;

      assign read  = engine_intrinsic_rd_valid && (engine_intrinsic_rd_buf == INTRINSIC_BUF_BITS'(b)) && engine_intrinsic_rd_bank_en[j];
      assign write = load_intrinsic_wr_valid && (load_intrinsic_wr_buf == INTRINSIC_BUF_BITS'(b)) && load_intrinsic_wr_bank_en[j];

      bal_ram_sp #(
          .WIDTH(P * $bits(couple_t)),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk         (clk),
          .enable      (read || write),
          .write_enable(write),
          .addr        (write ? load_intrinsic_wr_addr[j] : engine_intrinsic_rd_addr[j]),
          .write_data  (load_intrinsic_wr_data[j]),
          .read_data   (bank_data[b][j])
      );

    end
  end

  assign intrinsic_engine_rd_data = bank_data[read_buf_q];

endmodule
