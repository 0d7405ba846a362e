// DMA read plan checker

module bal_dma_rd_chk
  import bal_dma_pkg::*;
#(
    parameter int unsigned CLIENTS = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic         [CLIENTS-1:0] plan_valid,
    input logic         [CLIENTS-1:0] plan_ready,
    input dma_rd_plan_t [CLIENTS-1:0] plan
);

  // Hold each plan until the realigner takes it
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid[client] && !plan_ready[client] |=> plan_valid[client] && $stable(
        plan[client]
    ));
  end

endmodule

bind bal_dma_rd bal_dma_rd_chk #(
    .CLIENTS(CLIENTS)
) u_bal_dma_rd_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .plan_valid(plan_valid),
    .plan_ready(plan_ready),
    .plan      (plan)
);
