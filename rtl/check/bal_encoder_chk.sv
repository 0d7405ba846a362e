// Encoder checker

module bal_encoder_chk
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                alive,
    input logic                                scheduler_enc_job_valid,
    input logic                                scheduler_enc_job_ready,
    input logic                                enc_scheduler_result_valid,
    input logic                                enc_scheduler_result_ready,
    input job_result_t                         enc_scheduler_result,
    input logic                                enc_dma_rd_req_valid,
    input logic                                enc_dma_rd_req_ready,
    input dma_req_t                            enc_dma_rd_req,
    input logic                                dma_enc_rd_valid,
    input logic                                dma_enc_rd_ready,
    input logic                                dma_enc_rd_last,
    input logic                                enc_dma_wr_req_valid,
    input logic                                enc_dma_wr_req_ready,
    input dma_req_t                            enc_dma_wr_req,
    input logic                                enc_dma_wr_valid,
    input logic                                enc_dma_wr_ready,
    input logic        [    AXI_DATA_BITS-1:0] enc_dma_wr_data,
    input logic                                enc_dma_wr_last,
    input logic                                dma_enc_wr_done,
    input logic        [RESULT_COUNT_BITS-1:0] done_count,
    input logic                                done_valid,
    input logic                                done_push_ready,
    input logic                                result_push_valid,
    input logic                                result_push_ready,
    input logic                                output_push_valid,
    input logic                                output_push_ready,
    input logic        [RESULT_COUNT_BITS-1:0] result_count,
    input logic                                beat_last,
    input logic                                setup_move,
    input logic                                input_valid,
    input logic                                input_done,
    input logic        [          BUFFERS-1:0] buffer_busy,
    input logic                                next_buffer,
    input logic                                setup_needs_buffer,
    input logic                                update_valid,
    input logic                                update_buffer,
    input logic                                chain_active,
    input logic                                chain_buffer,
    input logic                                wait_valid,
    input logic                                wait_sums,
    input logic                                wait_start,
    input logic                                wait_drop
);

  // Nothing is accepted before the unit is out of reset
  assert property (@(posedge clk) disable iff (!rst_n) scheduler_enc_job_ready |-> alive);
  assert property (@(posedge clk) disable iff (!rst_n) dma_enc_rd_ready |-> alive);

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

  // Write beats only after their request, and done only for a write in flight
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
  assert property (@(posedge clk) disable iff (!rst_n) dma_enc_wr_done |-> done_valid);

  // Credit checks keep every queue push accepted
  assert property (@(posedge clk) disable iff (!rst_n) wait_start |-> done_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) result_push_valid |-> result_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) output_push_valid |-> output_push_ready);

  // Result queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) 32'(done_count) + 32'(result_count) <= 4);

  // One frame in input stage
  assert property (@(posedge clk) disable iff (!rst_n) setup_move |-> !input_valid || input_done);
  assert property (@(posedge clk) disable iff (!rst_n) input_done |-> !wait_valid);

  // Start frames on free check-sum buffers, add sums only to held ones
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_move && setup_needs_buffer |-> !buffer_busy[next_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> buffer_busy[update_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n) chain_active |-> buffer_busy[chain_buffer]);
  assert property (@(posedge clk) disable iff (!rst_n)
    update_valid && chain_active |-> update_buffer != chain_buffer);

  // A job leaves the wait stage only with its sums complete, and only one way
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_start || wait_drop |-> wait_valid && wait_sums);
  assert property (@(posedge clk) disable iff (!rst_n) !(wait_start && wait_drop));

  // Cover accepted and dropped jobs
  encode_job_accepted :
  cover property (@(posedge clk) disable iff (!rst_n)
    scheduler_enc_job_valid && scheduler_enc_job_ready);
  encode_job_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) wait_drop);

endmodule

bind bal_encoder bal_encoder_chk u_bal_encoder_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .alive                     (alive_q),
    .scheduler_enc_job_valid   (scheduler_enc_job_valid),
    .scheduler_enc_job_ready   (scheduler_enc_job_ready),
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
    .dma_enc_wr_done           (dma_enc_wr_done),
    .done_count                (done_count),
    .done_valid                (done_valid),
    .done_push_ready           (done_push_ready),
    .result_push_valid         (result_push_valid),
    .result_push_ready         (result_push_ready),
    .output_push_valid         (u_output.valid_s1),
    .output_push_ready         (u_output.fifo_push_ready),
    .result_count              (result_count),
    .beat_last                 (beat_last),
    .setup_move                (setup_move),
    .input_valid               (input_valid_q),
    .input_done                (input_done),
    .buffer_busy               (buffer_busy_q),
    .next_buffer               (next_buffer_q),
    .setup_needs_buffer        (setup_needs_buffer),
    .update_valid              (update_valid),
    .update_buffer             (update_buffer),
    .chain_active              (u_chain.issue_active_q),
    .chain_buffer              (chain_read_buffer),
    .wait_valid                (wait_valid_q),
    .wait_sums                 (wait_sums_q),
    .wait_start                (wait_start),
    .wait_drop                 (wait_drop)
);
