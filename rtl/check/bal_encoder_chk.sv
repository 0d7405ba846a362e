// Encoder checker

module bal_encoder_chk
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            enc_scheduler_result_valid,
    input logic                            enc_scheduler_result_ready,
    input job_result_t                     enc_scheduler_result,
    input logic                            enc_dma_rd_req_valid,
    input logic                            enc_dma_rd_req_ready,
    input dma_req_t                        enc_dma_rd_req,
    input logic                            dma_enc_rd_valid,
    input logic                            dma_enc_rd_ready,
    input logic                            dma_enc_rd_last,
    input logic                            enc_dma_wr_req_valid,
    input logic                            enc_dma_wr_req_ready,
    input dma_req_t                        enc_dma_wr_req,
    input logic                            enc_dma_wr_valid,
    input logic                            enc_dma_wr_ready,
    input logic        [AXI_DATA_BITS-1:0] enc_dma_wr_data,
    input logic                            enc_dma_wr_last,
    input logic                            output_push_valid,
    input logic                            output_push_ready,
    input logic                            beat_last,
    input logic        [      BUFFERS-1:0] buffer_busy,
    input logic                            update_valid,
    input logic                            update_buffer,
    input logic                            chain_active,
    input logic                            chain_buffer
);

  // Output channels hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_scheduler_result_valid && !enc_scheduler_result_ready |=> enc_scheduler_result_valid && $stable(
      enc_scheduler_result
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_dma_rd_req_valid && !enc_dma_rd_req_ready |=> enc_dma_rd_req_valid && $stable(
      enc_dma_rd_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_dma_wr_req_valid && !enc_dma_wr_req_ready |=> enc_dma_wr_req_valid && $stable(
      enc_dma_wr_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_dma_wr_valid && !enc_dma_wr_ready |=> enc_dma_wr_valid && $stable(
      enc_dma_wr_data
  ) && $stable(
      enc_dma_wr_last
  ));

  // Input framing matches the DMA
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_enc_rd_valid && dma_enc_rd_ready |-> dma_enc_rd_last == beat_last);

  // Write beats only after their request
  logic [3:0] writes_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_open_q <= '0;
    else begin
      writes_open_q <= writes_open_q
                     + ((enc_dma_wr_req_valid && enc_dma_wr_req_ready) ? 4'd1 : 4'd0)
                     - ((enc_dma_wr_valid && enc_dma_wr_ready && enc_dma_wr_last) ? 4'd1 : 4'd0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    enc_dma_wr_valid && enc_dma_wr_ready |-> writes_open_q != '0);

  // The output queue's credit keeps every push accepted
  assert property (@(posedge clk) disable iff (!rst_n) output_push_valid |-> output_push_ready);

  // Add sums only to held buffers, and never to the one the chain reads
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> buffer_busy[update_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n) chain_active |-> buffer_busy[chain_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && chain_active |-> update_buffer != chain_buffer);

endmodule

bind bal_encoder bal_encoder_chk u_bal_encoder_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .enc_scheduler_result_valid(enc_scheduler_result_valid),
    .enc_scheduler_result_ready(enc_scheduler_result_ready),
    .enc_scheduler_result      (enc_scheduler_result),
    .enc_dma_rd_req_valid      (enc_dma_rd_req_valid),
    .enc_dma_rd_req_ready      (enc_dma_rd_req_ready),
    .enc_dma_rd_req            (enc_dma_rd_req),
    .dma_enc_rd_valid          (dma_enc_rd_valid),
    .dma_enc_rd_ready          (dma_enc_rd_ready),
    .dma_enc_rd_last           (dma_enc_rd_last),
    .enc_dma_wr_req_valid      (enc_dma_wr_req_valid),
    .enc_dma_wr_req_ready      (enc_dma_wr_req_ready),
    .enc_dma_wr_req            (enc_dma_wr_req),
    .enc_dma_wr_valid          (enc_dma_wr_valid),
    .enc_dma_wr_ready          (enc_dma_wr_ready),
    .enc_dma_wr_data           (enc_dma_wr_data),
    .enc_dma_wr_last           (enc_dma_wr_last),
    .output_push_valid         (u_output.valid_s1),
    .output_push_ready         (u_output.fifo_push_ready),
    .beat_last                 (beat_last),
    .buffer_busy               (u_control.buffer_busy_q),
    .update_valid              (update_valid),
    .update_buffer             (update_buffer),
    .chain_active              (u_chain.issue_active_q),
    .chain_buffer              (chain_read_buffer)
);
