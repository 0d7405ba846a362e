// DMA round-robin arbiter

module bal_dma_arbiter #(
    parameter int unsigned PORTS = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [PORTS-1:0] request,
    output logic [PORTS-1:0] grant
);

  localparam int unsigned INDEX_BITS = (PORTS > 1) ? $clog2(PORTS) : 1;

  logic [INDEX_BITS-1:0] first_q;
  logic [INDEX_BITS-1:0] winner;
  logic                  found;

  // Pick the first request at or after the rotating start
  always_comb begin
    grant  = '0;
    winner = first_q;
    found  = 1'b0;
    for (int step = 0; step < PORTS; step++) begin
      logic [INDEX_BITS:0] index;
      index = {1'b0, first_q} + (INDEX_BITS + 1)'(step);
      if (index >= (INDEX_BITS + 1)'(PORTS)) index = index - (INDEX_BITS + 1)'(PORTS);
      if (!found && request[index[INDEX_BITS-1:0]]) begin
        found                        = 1'b1;
        winner                       = index[INDEX_BITS-1:0];
        grant[index[INDEX_BITS-1:0]] = 1'b1;
      end
    end
  end

  // Start after the last winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (found) begin
      first_q <= (winner == INDEX_BITS'(PORTS - 1)) ? '0 : winner + 1'b1;
    end
  end

endmodule
