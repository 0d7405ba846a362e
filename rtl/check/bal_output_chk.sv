// Output writer checker

module bal_output_chk
  import bal_pkg::*;
  import bal_core_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctrl_out_valid,
    input logic                          ctrl_out_ready,
    input logic                          out_ctrl_done_valid,
    input logic                          out_ctrl_done_ready,
    input out_done_t                     out_ctrl_done,
    input logic                          core_dma_wr_req_valid,
    input logic                          core_dma_wr_req_ready,
    input dma_req_t                      core_dma_wr_req,
    input logic                          core_dma_wr_valid,
    input logic                          core_dma_wr_ready,
    input logic      [AXI_DATA_BITS-1:0] core_dma_wr_data,
    input logic                          core_dma_wr_last,
    input logic                          dma_core_wr_done
);

  localparam int unsigned BEAT_BITS = DMA_BYTES_BITS - 4;

  logic                 busy_q;
  logic                 requested_q;
  logic                 written_q;
  logic [BEAT_BITS-1:0] beats_q;
  logic [BEAT_BITS-1:0] beats_expected_q;
  logic                 req_fire;
  logic                 beat_fire;

  assign req_fire  = core_dma_wr_req_valid && core_dma_wr_req_ready;
  assign beat_fire = core_dma_wr_valid && core_dma_wr_ready;

  // Follow one command
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= 1'b0;
      requested_q      <= 1'b0;
      written_q        <= 1'b0;
      beats_q          <= '0;
      beats_expected_q <= '0;
    end else begin
      if (ctrl_out_valid && ctrl_out_ready) begin
        busy_q      <= 1'b1;
        requested_q <= 1'b0;
        written_q   <= 1'b0;
        beats_q     <= '0;
      end
      if (req_fire) begin
        requested_q <= 1'b1;
        beats_expected_q <= BEAT_BITS'((core_dma_wr_req.bytes + DMA_BYTES_BITS'(AXI_BEAT_BYTES - 1)) >> 5);
      end
      if (beat_fire) beats_q <= beats_q + 1'b1;
      if (dma_core_wr_done && requested_q) written_q <= 1'b1;
      if (out_ctrl_done_valid && out_ctrl_done_ready) busy_q <= 1'b0;
    end
  end

  // Skip the first edge
  logic first_edge_done;

  bal_first_edge u_first_edge (
      .clk (clk),
      .done(first_edge_done)
  );

  // Nothing is accepted or offered in reset
  assert property (@(posedge clk) first_edge_done && !rst_n |-> !ctrl_out_ready && !out_ctrl_done_valid && !core_dma_wr_req_valid
                                             && !core_dma_wr_valid);

  // Held channels keep their payload
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ctrl_done_valid && !out_ctrl_done_ready |=> out_ctrl_done_valid && $stable(
      out_ctrl_done
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    core_dma_wr_req_valid && !core_dma_wr_req_ready |=> core_dma_wr_req_valid && $stable(
      core_dma_wr_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    core_dma_wr_valid && !core_dma_wr_ready |=> core_dma_wr_valid && $stable(
      core_dma_wr_data
  ) && $stable(
      core_dma_wr_last
  ));

  // One request per command
  assert property (@(posedge clk) disable iff (!rst_n) core_dma_wr_req_valid |-> busy_q && !requested_q);
  assert property (@(posedge clk) disable iff (!rst_n) core_dma_wr_req_valid |-> core_dma_wr_req.bytes != '0);
  assert property (@(posedge clk) disable iff (!rst_n) core_dma_wr_valid |-> requested_q && (beats_q < beats_expected_q));
  assert property (@(posedge clk) disable iff (!rst_n)
    core_dma_wr_valid |-> core_dma_wr_last == (beats_q == beats_expected_q - 1'b1));

  // Answer after every beat
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_out_ready |-> !busy_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ctrl_done_valid |-> !requested_q || (written_q && (beats_q == beats_expected_q)));
  assert property (@(posedge clk) disable iff (!rst_n) out_ctrl_done_valid |-> out_ctrl_done.error == (out_ctrl_done.result.status == STATUS_AXI_ERROR) || !out_ctrl_done.error);

endmodule

bind bal_output bal_output_chk u_bal_output_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_out_valid       (ctrl_out_valid),
    .ctrl_out_ready       (ctrl_out_ready),
    .out_ctrl_done_valid  (out_ctrl_done_valid),
    .out_ctrl_done_ready  (out_ctrl_done_ready),
    .out_ctrl_done        (out_ctrl_done),
    .core_dma_wr_req_valid(core_dma_wr_req_valid),
    .core_dma_wr_req_ready(core_dma_wr_req_ready),
    .core_dma_wr_req      (core_dma_wr_req),
    .core_dma_wr_valid    (core_dma_wr_valid),
    .core_dma_wr_ready    (core_dma_wr_ready),
    .core_dma_wr_data     (core_dma_wr_data),
    .core_dma_wr_last     (core_dma_wr_last),
    .dma_core_wr_done     (dma_core_wr_done)
);
