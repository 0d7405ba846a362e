// Channel hard decision memory

module bal_chd_mem
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned ROW_BITS = build_row_bits(BUILD)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 load_channel_hd_wr_valid,
    input  logic [DEC_BUF_BITS-1:0]              load_channel_hd_wr_buf,
    input  logic [   BANK_BITS-1:0]              load_channel_hd_wr_bank,
    input  logic [    ROW_BITS-1:0]              load_channel_hd_wr_row,
    input  logic [           P-1:0][GF_BITS-1:0] load_channel_hd_wr_data,
    input  logic                                 out_channel_hd_rd_valid,
    input  logic [DEC_BUF_BITS-1:0]              out_channel_hd_rd_buf,
    input  logic [   BANK_BITS-1:0]              out_channel_hd_rd_bank,
    input  logic [    ROW_BITS-1:0]              out_channel_hd_rd_row,
    output logic [           P-1:0][GF_BITS-1:0] channel_hd_out_rd_data
);

  localparam int unsigned G = build_groups_per_bank(BUILD);
  localparam int unsigned DEPTH = DEC_BUFS * G;

  logic [BANK_BITS-1:0]                     out_bank_q;
  logic [    BANKS-1:0][P-1:0][GF_BITS-1:0] out_bank_data;

  // Remember the requested bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_bank_q <= '0;
    else if (out_channel_hd_rd_valid) out_bank_q <= out_channel_hd_rd_bank;
  end

  // Store symbols per bank
  for (genvar j = 0; j < BANKS; j++) begin : g_bank

    logic write;

    assign write = load_channel_hd_wr_valid && (load_channel_hd_wr_bank == BANK_BITS'(j));

    bal_ram_1r1w #(
        .WIDTH(P * GF_BITS),
        .DEPTH(DEPTH)
    ) u_output_ram (
        .clk         (clk),
        .write_enable(write),
        .write_addr  ({load_channel_hd_wr_buf, load_channel_hd_wr_row}),
        .write_data  (load_channel_hd_wr_data),
        .read_enable (out_channel_hd_rd_valid && (out_channel_hd_rd_bank == BANK_BITS'(j))),
        .read_addr   ({out_channel_hd_rd_buf, out_channel_hd_rd_row}),
        .read_data   (out_bank_data[j])
    );

  end

  assign channel_hd_out_rd_data = out_bank_data[out_bank_q];

endmodule
