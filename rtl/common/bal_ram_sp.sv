// Single-port RAM wrapper

module bal_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [WIDTH-1:0]         write_data,
    output logic [WIDTH-1:0]         read_data
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Access port, read data registered
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) mem_q[addr] <= write_data;
      else read_data <= mem_q[addr];
    end
  end

endmodule
