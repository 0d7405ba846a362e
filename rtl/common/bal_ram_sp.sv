// Single-port RAM wrapper

module bal_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Platform single-port RAMs (fakeram7), area in 0.001 um2
  localparam int unsigned MACRO_KINDS = 9;
  localparam int unsigned KIND_BITS = $clog2(MACRO_KINDS);
  localparam int unsigned MACRO_DEPTHS[MACRO_KINDS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MACRO_WIDTHS[MACRO_KINDS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned MACRO_AREAS[MACRO_KINDS] = '{
      61712,
      78660,
      87780,
      1556100,
      361152,
      351120,
      375060,
      2793000,
      3386978
  };

  function automatic int unsigned tile_rows(logic [KIND_BITS-1:0] kind);
    return (DEPTH + MACRO_DEPTHS[kind] - 1) / MACRO_DEPTHS[kind];
  endfunction

  function automatic int unsigned tile_columns(logic [KIND_BITS-1:0] kind);
    return (WIDTH + MACRO_WIDTHS[kind] - 1) / MACRO_WIDTHS[kind];
  endfunction

  function automatic int unsigned tiled_area(logic [KIND_BITS-1:0] kind);
    return tile_rows(kind) * tile_columns(kind) * MACRO_AREAS[kind];
  endfunction

  // Pick the smallest tiling
  function automatic logic [KIND_BITS-1:0] best_kind();
    logic [KIND_BITS-1:0] best = '0;
    for (int unsigned index = 1; index < MACRO_KINDS; index++) begin
      logic [KIND_BITS-1:0] kind = KIND_BITS'(index);
      if (tiled_area(kind) < tiled_area(best)) best = kind;
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Access port, read data registered
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_enable) mem_q[addr] <= write_data;
        else read_data <= mem_q[addr];
      end
    end

  end else begin : g_macros
    localparam logic [KIND_BITS-1:0] KIND = best_kind();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTHS[KIND];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTHS[KIND];
    localparam int unsigned TILE_ADDR_BITS = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = tile_rows(KIND);
    localparam int unsigned COLUMNS = tile_columns(KIND);
    localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_BITS-1:0]                   tile_addr;
    logic [      ROW_BITS-1:0]                   row_select;
    logic [      ROW_BITS-1:0]                   read_row_q;
    logic [  PADDED_WIDTH-1:0]                   write_data_padded;
    // verilator lint_off UNUSEDSIGNAL
    // Pad bits of the last column are written as zero and never read
    logic [          ROWS-1:0][PADDED_WIDTH-1:0] tile_read_data;
    // verilator lint_on UNUSEDSIGNAL

    // Split the address
    assign tile_addr = TILE_ADDR_BITS'(addr);
    assign row_select = ROW_BITS'({1'b0, addr} >> TILE_ADDR_BITS);
    assign write_data_padded = PADDED_WIDTH'(write_data);

    // Remember the answering row
    always_ff @(posedge clk) begin
      if (enable && !write_enable) read_row_q <= row_select;
    end

    // Tile over single-port RAMs
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (row_select == ROW_BITS'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_write_data;
        logic [TILE_WIDTH-1:0] tile_rd_out;

        assign tile_write_data = write_data_padded[column*TILE_WIDTH+:TILE_WIDTH];
        assign tile_read_data[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rd_out;

        if (KIND == 0) begin : g_ram64x21
          fakeram7_64x21 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else if (KIND == 1) begin : g_ram64x25
          fakeram7_64x25 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else if (KIND == 2) begin : g_ram64x28
          fakeram7_64x28 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else if (KIND == 3) begin : g_ram64x256
          fakeram7_64x256 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else if (KIND == 4) begin : g_ram128x64
          fakeram7_128x64 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else if (KIND == 5) begin : g_ram256x32
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else if (KIND == 6) begin : g_ram256x34
          fakeram7_256x34 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else if (KIND == 7) begin : g_ram256x256
          fakeram7_256x256 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end else begin : g_ram2048x39
          fakeram7_2048x39 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write_enable),
              .addr_in(tile_addr),
              .wd_in (tile_write_data),
              .rd_out(tile_rd_out)
          );
        end
      end
    end

    // Select the answering row
    // Read data holds across writes and idle cycles because the RAMs change
    // their output only on a read.
    assign read_data = WIDTH'(tile_read_data[read_row_q]);
  end

endmodule
