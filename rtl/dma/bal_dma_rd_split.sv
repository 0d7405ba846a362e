// DMA read burst splitter

module bal_dma_rd_split
  import bal_pkg::*;
  import bal_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 64,
    parameter int unsigned REQ_DEPTH = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         live,
    input  logic         req_valid,
    output logic         req_ready,
    input  dma_req_t     req,
    output logic         plan_valid,
    input  logic         plan_ready,
    output dma_rd_plan_t plan,
    output logic         burst_valid,
    output dma_burst_t   burst,
    input  logic         burst_grant,
    input  logic         beat_taken
);

  localparam int unsigned CREDIT_BITS = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned REQ_COUNT_BITS = $clog2(REQ_DEPTH + 1);

  logic                             fifo_push_ready;
  logic                             fifo_pop_valid;
  logic                             fifo_pop_ready;
  dma_req_t                         fifo_pop_data;

  // Occupancy and the end byte are not needed on the read side
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ REQ_COUNT_BITS-1:0] fifo_count;
  dma_span_t                        span_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                             span_valid_q;
  logic                             span_take;

  logic                             proposal_valid_q;
  dma_burst_t                       proposal_q;
  logic       [  BEAT_INDEX_BITS:0] first_excess;
  logic                             first_fits;
  logic       [BEAT_INDEX_BITS-1:0] rest_q;
  logic                             proposal_free;
  logic       [ BURST_LEN_BITS-1:0] room_m1;

  logic       [    CREDIT_BITS-1:0] free_q;
  logic       [    CREDIT_BITS-1:0] free_spent;

  // Accept after reset
  assign req_ready = live && fifo_push_ready;

  bal_fifo #(
      .WIDTH($bits(dma_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid && live),
      .push_ready(fifo_push_ready),
      .push_data (req),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop_ready),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count)
  );

  // Decode the next request
  assign fifo_pop_ready = !span_valid_q || span_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_valid_q <= 1'b0;
    end else if (fifo_pop_ready) begin
      span_valid_q <= fifo_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop_ready && fifo_pop_valid) span_q <= dma_span(fifo_pop_data);
  end

  // Hand the plan to the realigner as the first burst is proposed
  assign proposal_free  = !proposal_valid_q || (burst_grant && (rest_q == '0));
  assign plan_valid     = span_valid_q && proposal_free;
  assign span_take      = plan_valid && plan_ready;

  assign plan.offset    = span_q.offset;
  assign plan.tail      = span_q.tail;
  assign plan.last_beat = span_q.last_beat;
  assign plan.flush     = (span_q.offset != '0) && (span_q.last_beat == {1'b0, span_q.client_last});

  // Size the first burst up to the next 16-beat boundary
  assign room_m1        = ~span_q.beat_addr[BURST_LEN_BITS-1:0];
  assign first_excess   = {1'b0, span_q.last_beat} - (BEAT_INDEX_BITS + 1)'(room_m1);
  assign first_fits     = first_excess[BEAT_INDEX_BITS] || (first_excess == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proposal_valid_q <= 1'b0;
      proposal_q       <= '0;
      rest_q           <= '0;
    end else if (span_take) begin
      proposal_valid_q     <= 1'b1;
      proposal_q.beat_addr <= span_q.beat_addr;
      proposal_q.len       <= first_fits ? span_q.last_beat[BURST_LEN_BITS-1:0] : room_m1;
      rest_q               <= first_fits ? '0 : first_excess[BEAT_INDEX_BITS-1:0];
    end else if (burst_grant) begin
      if (rest_q == '0) begin
        proposal_valid_q <= 1'b0;
      end else begin
        proposal_q.beat_addr <= {
          proposal_q.beat_addr[BEAT_ADDR_BITS-1:BURST_LEN_BITS] + 1'b1, {BURST_LEN_BITS{1'b0}}
        };
        proposal_q.len <= (rest_q >= BEAT_INDEX_BITS'(AXI_BURST_BEATS_MAX)) ?
            BURST_LEN_BITS'(AXI_BURST_BEATS_MAX - 1) : BURST_LEN_BITS'(rest_q - 1'b1);
        rest_q <= (rest_q >= BEAT_INDEX_BITS'(AXI_BURST_BEATS_MAX)) ?
            rest_q - BEAT_INDEX_BITS'(AXI_BURST_BEATS_MAX) : '0;
      end
    end
  end

  // Offer the burst only when the client buffer can hold all of it
  assign burst       = proposal_q;
  assign burst_valid = proposal_valid_q && (CREDIT_BITS'(proposal_q.len) < free_q);
  assign free_spent  = burst_grant ? CREDIT_BITS'(proposal_q.len) + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= CREDIT_BITS'(BUFFER_BEATS);
    end else if (burst_grant || beat_taken) begin
      free_q <= free_q + CREDIT_BITS'(beat_taken) - free_spent;
    end
  end

endmodule
