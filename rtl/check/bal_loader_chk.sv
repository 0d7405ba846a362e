// Frame loader checker

module bal_loader_chk
  import bal_pkg::*;
  import bal_core_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctrl_load_valid,
    input logic                   ctrl_load_ready,
    input logic                   load_ctrl_done_valid,
    input logic                   load_ctrl_done_ready,
    input load_done_t             load_ctrl_done,
    input logic                   core_dma_rd_req_valid,
    input logic                   core_dma_rd_req_ready,
    input dma_req_t               core_dma_rd_req,
    input logic                   dma_core_rd_valid,
    input logic                   dma_core_rd_ready,
    input logic                   dma_core_rd_last,
    input logic                   load_intrinsic_wr_valid,
    input logic       [BANKS-1:0] load_intrinsic_wr_bank_en,
    input logic                   load_channel_hd_wr_valid
);

  localparam int unsigned READ_BITS = READ_COUNT_BITS + 1;

  logic [READ_BITS-1:0] outstanding_q;
  logic [READ_BITS-1:0] requested_q;
  logic                 busy_q;
  logic                 req_fire;
  logic                 last_fire;

  assign req_fire  = core_dma_rd_req_valid && core_dma_rd_req_ready;
  assign last_fire = dma_core_rd_valid && dma_core_rd_ready && dma_core_rd_last;

  // Count reads per load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      requested_q   <= '0;
      busy_q        <= 1'b0;
    end else begin
      if (req_fire && !last_fire) outstanding_q <= outstanding_q + 1'b1;
      else if (!req_fire && last_fire) outstanding_q <= outstanding_q - 1'b1;
      if (ctrl_load_valid && ctrl_load_ready) begin
        requested_q <= '0;
        busy_q      <= 1'b1;
      end else if (req_fire) begin
        requested_q <= requested_q + 1'b1;
      end
      if (load_ctrl_done_valid && load_ctrl_done_ready) busy_q <= 1'b0;
    end
  end

  // Skip the first edge
  logic first_edge_done;

  bal_first_edge u_first_edge (
      .clk (clk),
      .done(first_edge_done)
  );

  // Nothing is accepted or offered in reset
  assert property (@(posedge clk) first_edge_done && !rst_n |-> !ctrl_load_ready && !load_ctrl_done_valid && !core_dma_rd_req_valid
                                             && !dma_core_rd_ready && !load_intrinsic_wr_valid && !load_channel_hd_wr_valid);

  // Held channels keep their payload
  assert property (@(posedge clk) disable iff (!rst_n)
    load_ctrl_done_valid && !load_ctrl_done_ready |=> load_ctrl_done_valid && $stable(
      load_ctrl_done
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    core_dma_rd_req_valid && !core_dma_rd_req_ready |=> core_dma_rd_req_valid && $stable(
      core_dma_rd_req
  ));

  // One load at a time, at most seven reads, all drained before the answer
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_load_ready |-> !busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) core_dma_rd_req_valid |-> busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) requested_q <= READ_BITS'(READS_MAX));
  assert property (@(posedge clk) disable iff (!rst_n) load_ctrl_done_valid |-> outstanding_q == '0);
  assert property (@(posedge clk) disable iff (!rst_n) last_fire |-> outstanding_q != '0);

  // Answers carry at most one outcome besides success, and writes name a bank
  assert property (@(posedge clk) disable iff (!rst_n) load_ctrl_done_valid |-> busy_q);
  assert property (@(posedge clk) disable iff (!rst_n) load_intrinsic_wr_valid == (|load_intrinsic_wr_bank_en));
  assert property (@(posedge clk) disable iff (!rst_n) (load_intrinsic_wr_valid || load_channel_hd_wr_valid) |-> busy_q);

endmodule

bind bal_loader bal_loader_chk u_bal_loader_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctrl_load_valid          (ctrl_load_valid),
    .ctrl_load_ready          (ctrl_load_ready),
    .load_ctrl_done_valid     (load_ctrl_done_valid),
    .load_ctrl_done_ready     (load_ctrl_done_ready),
    .load_ctrl_done           (load_ctrl_done),
    .core_dma_rd_req_valid    (core_dma_rd_req_valid),
    .core_dma_rd_req_ready    (core_dma_rd_req_ready),
    .core_dma_rd_req          (core_dma_rd_req),
    .dma_core_rd_valid        (dma_core_rd_valid),
    .dma_core_rd_ready        (dma_core_rd_ready),
    .dma_core_rd_last         (dma_core_rd_last),
    .load_intrinsic_wr_valid  (load_intrinsic_wr_valid),
    .load_intrinsic_wr_bank_en(load_intrinsic_wr_bank_en),
    .load_channel_hd_wr_valid (load_channel_hd_wr_valid)
);
