// fakeregfile_128x64 simulation model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned WIDTH = 64;
  localparam int unsigned DEPTH = 128;

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write the unmasked bits
  always_ff @(posedge wclk) begin
    if (wen_in) mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
  end

  // Read the old word on a same-address collision, hold while idle
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem_q[raddr_in];
  end

endmodule
