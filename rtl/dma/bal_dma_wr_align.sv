// DMA write realigner and data buffer

module bal_dma_wr_align
  import bal_pkg::*;
  import bal_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 32,
    parameter int unsigned REQ_DEPTH = 2,
    parameter int unsigned DONE_DEPTH = 8,
    parameter int unsigned READY_DEPTH = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         live,
    input  logic                                         req_valid,
    output logic                                         req_ready,
    input  dma_req_t                                     req,
    input  logic                                         data_valid,
    output logic                                         data_ready,
    input  logic       [              AXI_DATA_BITS-1:0] data,
    output logic                                         burst_valid,
    output dma_burst_t                                   burst,
    input  logic                                         burst_grant,
    input  logic                                         read_enable,
    output logic       [AXI_STRB_BITS+AXI_DATA_BITS-1:0] read_word,
    input  logic                                         resp_valid,
    input  logic                                         resp_error,
    output logic                                         done,
    output logic                                         done_error
);

  localparam int unsigned PTR_BITS = $clog2(BUFFER_BEATS);
  localparam int unsigned USED_BITS = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned REQ_COUNT_BITS = $clog2(REQ_DEPTH + 1);
  localparam int unsigned DONE_COUNT_BITS = $clog2(DONE_DEPTH + 1);
  localparam int unsigned READY_COUNT_BITS = $clog2(READY_DEPTH + 1);

  typedef struct packed {
    logic [AXI_STRB_BITS-1:0] strobe;
    logic                     burst_end;
    dma_burst_t               burst;
  } beat_side_t;

  logic                              fifo_push_ready;
  logic                              fifo_pop_valid;
  logic                              fifo_pop_ready;
  dma_req_t                          fifo_pop_data;

  // Slot counters guarantee room and the tail byte is not needed on the write side
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  REQ_COUNT_BITS-1:0] fifo_count;
  dma_span_t                         span_q;
  logic                              ready_push_ready;
  logic       [READY_COUNT_BITS-1:0] ready_count;
  logic                              done_head_valid;
  logic       [ DONE_COUNT_BITS-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                              span_valid_q;
  logic                              span_take;
  logic       [ BEAT_INDEX_BITS-1:0] span_burst_sum;

  logic                              active_valid_q;
  logic       [BYTE_OFFSET_BITS-1:0] offset_q;
  logic       [BYTE_OFFSET_BITS-1:0] end_byte_q;
  logic                              first_q;
  logic       [ BEAT_INDEX_BITS-1:0] beats_left_q;
  logic       [ BEAT_INDEX_BITS-1:0] inputs_left_q;
  logic       [  BEAT_ADDR_BITS-1:0] burst_addr_q;
  logic       [  BURST_LEN_BITS-1:0] burst_position_q;
  logic       [  BURST_LEN_BITS-1:0] burst_count_q;
  logic       [   AXI_DATA_BITS-1:0] prev_q;
  logic                              active_free;

  logic       [       USED_BITS-1:0] used_q;
  logic       [READY_COUNT_BITS-1:0] bursts_q;
  logic                              room;
  logic                              need_input;
  logic                              op_take;
  logic                              op_flush;
  logic                              op_step;
  logic                              beat_last;
  logic                              burst_end;
  logic       [   AXI_STRB_BITS-1:0] strobe;
  logic       [   AXI_DATA_BITS-1:0] low;
  logic       [   AXI_DATA_BITS-1:0] high;
  logic       [BYTE_OFFSET_BITS-1:0] shift;
  beat_side_t                        side;

  logic                              shifted_valid;
  logic       [   AXI_DATA_BITS-1:0] shifted_data;
  beat_side_t                        shifted_side;
  logic       [          PTR_BITS:0] write_ptr_q;
  logic       [          PTR_BITS:0] read_ptr_q;

  logic                              done_push_ready;
  logic       [BURST_COUNT_BITS-1:0] done_head;
  logic       [BURST_COUNT_BITS-1:0] resp_count_q;
  logic                              resp_error_q;
  logic                              resp_final;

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

  // Start the next request as the previous one writes its final beat
  assign active_free = !active_valid_q || (op_step && beat_last);
  assign span_take = span_valid_q && active_free && done_push_ready;
  assign span_burst_sum = BEAT_INDEX_BITS'(span_q.beat_addr[BURST_LEN_BITS-1:0]) + span_q.last_beat;

  // Step once per client beat, plus one flush beat when the data spills over
  assign need_input = (inputs_left_q != '0);
  assign room = (used_q < USED_BITS'(BUFFER_BEATS)) && (bursts_q < READY_COUNT_BITS'(READY_DEPTH));
  assign data_ready = live && active_valid_q && need_input && room;
  assign op_take = data_ready && data_valid;
  assign op_flush = active_valid_q && !need_input && room;
  assign op_step = op_take || op_flush;
  assign beat_last = (beats_left_q == '0);
  assign burst_end = beat_last || (burst_position_q == '1);

  // Place bytes in lanes
  assign strobe = (first_q ? ({AXI_STRB_BITS{1'b1}} << offset_q) : '1)
                & (beat_last ? ({AXI_STRB_BITS{1'b1}} >> ~end_byte_q) : '1);
  assign low = (offset_q == '0) ? data : (first_q ? '0 : prev_q);
  assign high = need_input ? data : '0;
  assign shift = '0 - offset_q;

  assign side.strobe = strobe;
  assign side.burst_end = burst_end;
  assign side.burst.beat_addr = burst_addr_q;
  assign side.burst.len = burst_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q   <= 1'b0;
      offset_q         <= '0;
      end_byte_q       <= '0;
      first_q          <= 1'b0;
      beats_left_q     <= '0;
      inputs_left_q    <= '0;
      burst_addr_q     <= '0;
      burst_position_q <= '0;
      burst_count_q    <= '0;
    end else if (span_take) begin
      active_valid_q   <= 1'b1;
      offset_q         <= span_q.offset;
      end_byte_q       <= span_q.end_byte;
      first_q          <= 1'b1;
      beats_left_q     <= span_q.last_beat;
      inputs_left_q    <= BEAT_INDEX_BITS'(span_q.client_last) + 1'b1;
      burst_addr_q     <= span_q.beat_addr;
      burst_position_q <= span_q.beat_addr[BURST_LEN_BITS-1:0];
      burst_count_q    <= '0;
    end else if (op_step) begin
      if (beat_last) active_valid_q <= 1'b0;
      first_q      <= 1'b0;
      beats_left_q <= beats_left_q - 1'b1;
      if (op_take) inputs_left_q <= inputs_left_q - 1'b1;
      burst_position_q <= burst_position_q + 1'b1;
      if (burst_end) begin
        burst_addr_q <= {
          burst_addr_q[BEAT_ADDR_BITS-1:BURST_LEN_BITS] + 1'b1, {BURST_LEN_BITS{1'b0}}
        };
        burst_count_q <= '0;
      end else begin
        burst_count_q <= burst_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_take) prev_q <= data;
  end

  bal_dma_funnel #(
      .SIDE_BITS($bits(beat_side_t))
  ) u_funnel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_step),
      .in_low   (low),
      .in_high  (high),
      .in_shift (shift),
      .in_keep  (strobe),
      .in_side  (side),
      .out_valid(shifted_valid),
      .out_data (shifted_data),
      .out_side (shifted_side)
  );

  // Reserve buffer and burst slots when a beat enters the shifter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q   <= '0;
      bursts_q <= '0;
    end else begin
      if (op_step != read_enable) begin
        used_q <= op_step ? used_q + 1'b1 : used_q - 1'b1;
      end
      if ((op_step && burst_end) != burst_grant) begin
        bursts_q <= burst_grant ? bursts_q - 1'b1 : bursts_q + 1'b1;
      end
    end
  end

  // Buffer realigned beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (shifted_valid) write_ptr_q <= write_ptr_q + 1'b1;
      if (read_enable) read_ptr_q <= read_ptr_q + 1'b1;
    end
  end

  bal_ram_1r1w #(
      .WIDTH(AXI_STRB_BITS + AXI_DATA_BITS),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk         (clk),
      .write_enable(shifted_valid),
      .write_addr  (write_ptr_q[PTR_BITS-1:0]),
      .write_data  ({shifted_side.strobe, shifted_data}),
      .read_enable (read_enable),
      .read_addr   (read_ptr_q[PTR_BITS-1:0]),
      .read_data   (read_word)
  );

  // Offer complete bursts
  bal_fifo #(
      .WIDTH($bits(dma_burst_t)),
      .DEPTH(READY_DEPTH)
  ) u_ready_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(shifted_valid && shifted_side.burst_end),
      .push_ready(ready_push_ready),
      .push_data (shifted_side.burst),
      .pop_valid (burst_valid),
      .pop_ready (burst_grant),
      .pop_data  (burst),
      .count     (ready_count)
  );

  // Count responses per request and report done in request order
  bal_fifo #(
      .WIDTH(BURST_COUNT_BITS),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(span_take),
      .push_ready(done_push_ready),
      .push_data (BURST_COUNT_BITS'(span_burst_sum >> BURST_LEN_BITS)),
      .pop_valid (done_head_valid),
      .pop_ready (resp_final),
      .pop_data  (done_head),
      .count     (done_count)
  );

  assign resp_final = resp_valid && (resp_count_q == done_head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_count_q <= '0;
      resp_error_q <= 1'b0;
      done         <= 1'b0;
      done_error   <= 1'b0;
    end else begin
      done       <= resp_final;
      done_error <= resp_final && (resp_error_q || resp_error);
      if (resp_final) begin
        resp_count_q <= '0;
        resp_error_q <= 1'b0;
      end else if (resp_valid) begin
        resp_count_q <= resp_count_q + 1'b1;
        resp_error_q <= resp_error_q || resp_error;
      end
    end
  end

endmodule
