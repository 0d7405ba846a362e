// First clock edge flag for checkers

module bal_first_edge (
    input  logic clk,
    output logic done
);

  // Start low and set on the first edge. A synchronized reset that starts
  // low gives no falling edge, so the flops are first reset by that edge.
  initial done = 1'b0;
  always @(posedge clk) done <= 1'b1;

endmodule
