// FIFO checker

module bal_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);
  localparam logic [COUNT_BITS-1:0] FULL = COUNT_BITS'(DEPTH);

  logic [COUNT_BITS-1:0] count_expected_q;

  // Track occupancy from the handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_expected_q <= '0;
    else begin
      count_expected_q <= count + COUNT_BITS'(push_valid && push_ready)
                        - COUNT_BITS'(pop_valid && pop_ready);
    end
  end

  // Occupancy stays in range, where the count can pass it
  if (FULL != '1) begin : g_range
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);
  end

  // Full and empty flags
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != FULL));
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  // Occupancy follows the handshakes
  assert property (@(posedge clk) disable iff (!rst_n) count == count_expected_q);

endmodule

bind bal_fifo bal_fifo_chk #(
    .DEPTH(DEPTH)
) u_bal_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .count     (count)
);
