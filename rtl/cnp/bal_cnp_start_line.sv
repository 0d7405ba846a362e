// Check start delay line

module bal_cnp_start_line #(
    parameter int unsigned LENGTH = 58
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_start,
    output logic [LENGTH:0] out_tap
);

  logic [LENGTH-1:0] start_q;

  // Delay the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= '0;
    else start_q <= {start_q[LENGTH-2:0], in_start};
  end

  assign out_tap = {start_q, in_start};

endmodule
