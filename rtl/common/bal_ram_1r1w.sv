// Two-port RAM wrapper, one read and one write port

module bal_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned ADDR_BITS = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Platform register files (fakeregfile), area in 0.001 um2
  localparam int unsigned MACRO_KINDS = 3;
  localparam int unsigned KIND_BITS = $clog2(MACRO_KINDS);
  localparam int unsigned MACRO_DEPTHS[MACRO_KINDS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTHS[MACRO_KINDS] = '{46, 64, 64};
  localparam int unsigned MACRO_AREAS[MACRO_KINDS] = '{102144, 234080, 280896};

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

    // Write port
    always_ff @(posedge clk) begin
      if (write_enable) mem_q[write_addr] <= write_data;
    end

    // Read registered, old data on a collision
    always_ff @(posedge clk) begin
      if (read_enable) read_data <= mem_q[read_addr];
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

    logic [TILE_ADDR_BITS-1:0]                   write_tile_addr;
    logic [      ROW_BITS-1:0]                   write_row;
    logic [  PADDED_WIDTH-1:0]                   write_data_padded;
    logic [TILE_ADDR_BITS-1:0]                   read_tile_addr;
    logic [      ROW_BITS-1:0]                   read_row;
    logic [      ROW_BITS-1:0]                   read_row_q;
    // verilator lint_off UNUSEDSIGNAL
    // Pad bits of the last column are written as zero and never read
    logic [          ROWS-1:0][PADDED_WIDTH-1:0] tile_read_data;
    // verilator lint_on UNUSEDSIGNAL

    // Split addresses
    assign write_tile_addr = TILE_ADDR_BITS'(write_addr);
    assign write_row = ROW_BITS'({1'b0, write_addr} >> TILE_ADDR_BITS);
    assign write_data_padded = PADDED_WIDTH'(write_data);
    assign read_tile_addr = TILE_ADDR_BITS'(read_addr);
    assign read_row = ROW_BITS'({1'b0, read_addr} >> TILE_ADDR_BITS);

    // Remember the answering row
    always_ff @(posedge clk) begin
      if (read_enable) read_row_q <= read_row;
    end

    // Tile the array over register files
    //
    // A same-address read and write fall in one tile, whose read port
    // returns the old word, so the wrapper keeps its collision rule.
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_write_enable;
      logic row_read_enable;

      assign row_write_enable = write_enable && (write_row == ROW_BITS'(row));
      assign row_read_enable  = read_enable && (read_row == ROW_BITS'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_write_data;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_write_data = write_data_padded[column*TILE_WIDTH+:TILE_WIDTH];
        assign tile_read_data[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (KIND == 0) begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata),
              .wen_in   (row_write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (KIND == 1) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata),
              .wen_in   (row_write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata),
              .wen_in   (row_write_enable),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    // Select the answering row
    // Read data holds between reads because the register files hold their
    // output while the read port is idle.
    assign read_data = WIDTH'(tile_read_data[read_row_q]);
  end

endmodule
