// DMA read buffer and realigner

module bal_dma_rd_align
  import bal_pkg::*;
  import bal_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 64,
    parameter int unsigned PLAN_DEPTH   = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             plan_valid,
    output logic                             plan_ready,
    input  dma_rd_plan_t                     plan,
    input  logic                             beat_valid,
    input  logic         [AXI_DATA_BITS-1:0] beat_data,
    input  logic                             beat_error,
    output logic                             beat_taken,
    output logic                             rd_valid,
    input  logic                             rd_ready,
    output logic         [AXI_DATA_BITS-1:0] rd_data,
    output logic                             rd_last,
    output logic                             rd_error
);

  localparam int unsigned PTR_BITS = $clog2(BUFFER_BEATS);
  localparam int unsigned PLAN_COUNT_BITS = $clog2(PLAN_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned OUT_COUNT_BITS = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_WORD_BITS = AXI_DATA_BITS + 2;
  localparam int unsigned INFLIGHT_BITS = 2;

  typedef struct packed {
    logic                     error;
    logic [AXI_DATA_BITS-1:0] data;
  } buffer_word_t;

  typedef struct packed {
    logic                     last;
    logic                     error;
    logic [AXI_DATA_BITS-1:0] data;
  } out_word_t;

  logic         [          PTR_BITS:0] write_ptr_q;
  logic         [          PTR_BITS:0] read_ptr_q;
  buffer_word_t                        buffer_word;

  logic                                head_valid;
  dma_rd_plan_t                        head;

  logic         [ BEAT_INDEX_BITS-1:0] beat_index_q;
  logic                                flushing_q;
  logic         [   INFLIGHT_BITS-1:0] inflight_q;
  logic         [  OUT_COUNT_BITS-1:0] out_count;
  logic                                out_room;
  logic                                buffer_filled;
  logic                                take_last;
  logic                                op_take;
  logic                                op_flush;
  logic                                op_emit;
  logic                                op_last;

  logic                                valid_p1_q;
  logic                                take_p1_q;
  logic                                emit_p1_q;
  logic                                last_p1_q;
  logic         [BYTE_OFFSET_BITS-1:0] offset_p1_q;
  logic         [BYTE_OFFSET_BITS-1:0] tail_p1_q;
  logic         [   AXI_DATA_BITS-1:0] prev_q;
  logic                                error_accumulator_q;
  logic                                error_p1;
  logic         [   AXI_DATA_BITS-1:0] low_p1;
  logic         [   AXI_DATA_BITS-1:0] high_p1;
  logic         [   AXI_STRB_BITS-1:0] keep_p1;

  logic                                shifted_valid;
  logic         [   AXI_DATA_BITS-1:0] shifted_data;
  logic         [                 1:0] shifted_side;
  out_word_t                           out_push;
  out_word_t                           out_pop;

  // The output credit guarantees room, so the full flag goes unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                out_push_ready;
  logic         [ PLAN_COUNT_BITS-1:0] plan_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Store R beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (beat_valid) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  bal_ram_1r1w #(
      .WIDTH($bits(buffer_word_t)),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk         (clk),
      .write_enable(beat_valid),
      .write_addr  (write_ptr_q[PTR_BITS-1:0]),
      .write_data  ({beat_error, beat_data}),
      .read_enable (op_take),
      .read_addr   (read_ptr_q[PTR_BITS-1:0]),
      .read_data   (buffer_word)
  );

  // Queue plans in request order
  bal_fifo #(
      .WIDTH($bits(dma_rd_plan_t)),
      .DEPTH(PLAN_DEPTH)
  ) u_plan_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_valid),
      .push_ready(plan_ready),
      .push_data (plan),
      .pop_valid (head_valid),
      .pop_ready (op_last),
      .pop_data  (head),
      .count     (plan_count)
  );

  // Choose a take or flush step when the output has room
  assign buffer_filled = (write_ptr_q != read_ptr_q);
  assign out_room      = ((OUT_COUNT_BITS + 1)'(out_count) + (OUT_COUNT_BITS + 1)'(inflight_q))
                         < (OUT_COUNT_BITS + 1)'(OUT_DEPTH);
  assign take_last = (beat_index_q == head.last_beat);
  assign op_take = head_valid && !flushing_q && buffer_filled && out_room;
  assign op_flush = head_valid && flushing_q && out_room;
  assign op_emit = op_flush || (op_take && ((head.offset == '0) || (beat_index_q != '0)));
  assign op_last = op_flush || (op_take && take_last && !head.flush);
  assign beat_taken = op_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q   <= '0;
      beat_index_q <= '0;
      flushing_q   <= 1'b0;
    end else begin
      if (op_take) begin
        read_ptr_q   <= read_ptr_q + 1'b1;
        beat_index_q <= take_last ? '0 : beat_index_q + 1'b1;
      end
      if (op_take && take_last && head.flush) begin
        flushing_q <= 1'b1;
      end else if (op_flush) begin
        flushing_q <= 1'b0;
      end
    end
  end

  // Count beats in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (op_emit != shifted_valid) begin
      inflight_q <= op_emit ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  // Carry the step to the RAM output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1_q  <= 1'b0;
      take_p1_q   <= 1'b0;
      emit_p1_q   <= 1'b0;
      last_p1_q   <= 1'b0;
      offset_p1_q <= '0;
      tail_p1_q   <= '0;
    end else begin
      valid_p1_q <= op_take || op_flush;
      if (op_take || op_flush) begin
        take_p1_q   <= op_take;
        emit_p1_q   <= op_emit;
        last_p1_q   <= op_last;
        offset_p1_q <= head.offset;
        tail_p1_q   <= head.tail;
      end
    end
  end

  // Pair adjacent beats
  always_ff @(posedge clk) begin
    if (valid_p1_q && take_p1_q) prev_q <= buffer_word.data;
  end

  assign error_p1 = error_accumulator_q || (take_p1_q && buffer_word.error);
  assign low_p1   = (offset_p1_q == '0) ? buffer_word.data : prev_q;
  assign high_p1  = (offset_p1_q != '0) && take_p1_q ? buffer_word.data : '0;
  assign keep_p1  = last_p1_q ? ({AXI_STRB_BITS{1'b1}} >> ~tail_p1_q) : '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_accumulator_q <= 1'b0;
    end else if (valid_p1_q) begin
      error_accumulator_q <= last_p1_q ? 1'b0 : error_p1;
    end
  end

  bal_dma_funnel #(
      .SIDE_BITS(2)
  ) u_funnel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_p1_q && emit_p1_q),
      .in_low   (low_p1),
      .in_high  (high_p1),
      .in_shift (offset_p1_q),
      .in_keep  (keep_p1),
      .in_side  ({last_p1_q, error_p1}),
      .out_valid(shifted_valid),
      .out_data (shifted_data),
      .out_side (shifted_side)
  );

  // Buffer the client stream
  assign out_push.last  = shifted_side[1];
  assign out_push.error = shifted_side[0];
  assign out_push.data  = shifted_data;

  bal_fifo #(
      .WIDTH(OUT_WORD_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(shifted_valid),
      .push_ready(out_push_ready),
      .push_data (out_push),
      .pop_valid (rd_valid),
      .pop_ready (rd_ready),
      .pop_data  (out_pop),
      .count     (out_count)
  );

  // Qualify flags with valid so that they are known after reset
  assign rd_data  = out_pop.data;
  assign rd_last  = rd_valid && out_pop.last;
  assign rd_error = rd_valid && out_pop.last && out_pop.error;

endmodule
