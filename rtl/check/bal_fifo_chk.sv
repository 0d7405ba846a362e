// FIFO checker

module bal_fifo_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [WIDTH-1:0]           push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // Occupancy stays in range
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  // Full and empty match the handshakes
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != 0));

  // Occupancy follows the handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
    count == $past(count) + ($past(push_valid && push_ready) ? 1 : 0)
                          - ($past(pop_valid && pop_ready) ? 1 : 0));

endmodule

bind bal_fifo bal_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bal_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count)
);
