// Check context queue checker

module bal_cnp_context_chk (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic pop_ready,
    input logic pop_valid
);

  // Context queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) pop_ready |-> pop_valid);

endmodule

bind bal_cnp_context bal_cnp_context_chk u_bal_cnp_context_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_ready (pop_ready),
    .pop_valid (pop_valid)
);
