// Encoder job control checker

module bal_encoder_control_chk
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         alive,
    input logic                         scheduler_enc_job_valid,
    input logic                         scheduler_enc_job_ready,
    input logic [   CODE_SLOT_BITS-1:0] job_code_slot,
    input logic                         enc_code_rd_valid,
    input logic [   CODE_SLOT_BITS-1:0] enc_code_rd_slot,
    input logic                         setup_code_valid,
    input logic                         dma_enc_rd_ready,
    input logic                         dma_enc_wr_done,
    input logic [RESULT_COUNT_BITS-1:0] done_count,
    input logic                         done_valid,
    input logic                         done_push_ready,
    input logic                         result_push_valid,
    input logic                         result_push_ready,
    input logic [RESULT_COUNT_BITS-1:0] result_count,
    input logic                         setup_move,
    input logic                         input_valid,
    input logic                         input_done,
    input logic [          BUFFERS-1:0] buffer_busy,
    input logic                         next_buffer,
    input logic                         setup_needs_buffer,
    input logic                         wait_valid,
    input logic                         wait_sums,
    input logic                         wait_start,
    input logic                         wait_drop
);

  // Nothing is accepted before the unit is out of reset
  assert property (@(posedge clk) disable iff (!rst_n) scheduler_enc_job_ready |-> alive);
  assert property (@(posedge clk) disable iff (!rst_n) dma_enc_rd_ready |-> alive);

  // Read the slot of every accepted job once, the cycle after it is taken
  logic [CODE_SLOT_BITS-1:0] accepted_slot_q;

  always_ff @(posedge clk) begin
    if (scheduler_enc_job_valid && scheduler_enc_job_ready) begin
      accepted_slot_q <= job_code_slot;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    scheduler_enc_job_valid && scheduler_enc_job_ready |=> enc_code_rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_code_rd_valid |-> enc_code_rd_slot == accepted_slot_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_code_rd_valid |-> !scheduler_enc_job_ready && !setup_code_valid);
  assert property (@(posedge clk) disable iff (!rst_n) enc_code_rd_valid |=> setup_code_valid);

  // Done only for a write in flight
  assert property (@(posedge clk) disable iff (!rst_n) dma_enc_wr_done |-> done_valid);

  // Credit checks keep every queue push accepted
  assert property (@(posedge clk) disable iff (!rst_n) wait_start |-> done_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n) result_push_valid |-> result_push_ready);

  // Result queues never overflow
  assert property (@(posedge clk) disable iff (!rst_n) 32'(done_count) + 32'(result_count) <= 4);

  // One frame in input stage
  assert property (@(posedge clk) disable iff (!rst_n) setup_move |-> !input_valid || input_done);
  assert property (@(posedge clk) disable iff (!rst_n) input_done |-> !wait_valid);

  // Start frames on free check-sum buffers
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_move && setup_needs_buffer |-> !buffer_busy[next_buffer]);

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

bind bal_encoder_control bal_encoder_control_chk u_bal_encoder_control_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .alive                  (alive_q),
    .scheduler_enc_job_valid(scheduler_enc_job_valid),
    .scheduler_enc_job_ready(scheduler_enc_job_ready),
    .job_code_slot          (scheduler_enc_job.code_slot),
    .enc_code_rd_valid      (enc_code_rd_valid),
    .enc_code_rd_slot       (enc_code_rd_slot),
    .setup_code_valid       (setup_code_valid),
    .dma_enc_rd_ready       (dma_enc_rd_ready),
    .dma_enc_wr_done        (dma_enc_wr_done),
    .done_count             (done_count),
    .done_valid             (done_valid),
    .done_push_ready        (done_push_ready),
    .result_push_valid      (result_push_valid),
    .result_push_ready      (result_push_ready),
    .result_count           (result_count),
    .setup_move             (setup_move),
    .input_valid            (input_valid_q),
    .input_done             (input_done),
    .buffer_busy            (buffer_busy_q),
    .next_buffer            (next_buffer_q),
    .setup_needs_buffer     (setup_needs_buffer),
    .wait_valid             (wait_valid_q),
    .wait_sums              (wait_sums_q),
    .wait_start             (wait_start),
    .wait_drop              (wait_drop)
);
