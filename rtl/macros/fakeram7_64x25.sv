// fakeram7_64x25 simulation model

module fakeram7_64x25 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  localparam int unsigned WIDTH = 25;
  localparam int unsigned DEPTH = 64;

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write or read one word, hold the output otherwise
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem_q[addr_in] <= wd_in;
      else rd_out <= mem_q[addr_in];
    end
  end

endmodule
