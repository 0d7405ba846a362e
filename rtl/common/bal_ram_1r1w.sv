// Two-port RAM wrapper, one read and one write port

module bal_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [WIDTH-1:0]         write_data,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [WIDTH-1:0]         read_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write port
  always_ff @(posedge clk) begin
    if (write_enable) mem_q[write_addr] <= write_data;
  end

  // Registered read, old data on a same-address collision
  always_ff @(posedge clk) begin
    if (read_enable) read_data <= mem_q[read_addr];
  end

endmodule
