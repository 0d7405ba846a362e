// Encoder frame output

module bal_encoder_output
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      info_write_valid,
    input  logic                                      info_write_buffer,
    input  logic [BEAT_INDEX_BITS-1:0]                info_write_index,
    input  logic [      BEAT_BITS-1:0]                info_write_data,
    input  logic                                      start_valid,
    input  logic                                      start_buffer,
    input  logic [ FRAME_BIT_BITS-1:0]                start_info_bits,
    // Only the position within the last beat matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ FRAME_BIT_BITS-1:0]                start_frame_bits,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [BEAT_INDEX_BITS-1:0]                start_out_beats,
    input  logic                                      request_sent,
    input  logic [  PARITY_CHUNKS-1:0][WORD_BITS-1:0] parity,
    input  logic                                      parity_ready,
    output logic                                      active,
    output logic                                      buffer,
    output logic                                      info_done,
    output logic [BEAT_INDEX_BITS-1:0]                info_read_count,
    output logic                                      issue_last,
    output logic                                      out_valid,
    input  logic                                      out_ready,
    output logic [      BEAT_BITS-1:0]                out_data,
    output logic                                      out_last
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_COUNT_BITS = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SHIFT_BITS_OUT = BEAT_OFFSET_BITS + 1;

  typedef logic [PARITY_BEATS-1:0][BEAT_BITS-1:0] parity_beats_t;

  // Beat kinds
  typedef enum logic [1:0] {
    BEAT_INFO   = 2'd0,
    BEAT_MIXED  = 2'd1,
    BEAT_PARITY = 2'd2
  } beat_kind_e;

  // User data store, two frames of 64 beats
  logic                          ram_read_enable;
  logic [$clog2(INFO_DEPTH)-1:0] ram_read_addr;
  logic [         BEAT_BITS-1:0] ram_read_data;

  bal_ram_1r1w #(
      .WIDTH(BEAT_BITS),
      .DEPTH(INFO_DEPTH)
  ) u_info_ram (
      .clk         (clk),
      .write_enable(info_write_valid),
      .write_addr  ({info_write_buffer, info_write_index}),
      .write_data  (info_write_data),
      .read_enable (ram_read_enable),
      .read_addr   (ram_read_addr),
      .read_data   (ram_read_data)
  );

  // Frame state
  logic                        active_q;
  logic                        buffer_q;
  logic [ BEAT_INDEX_BITS-1:0] beat_q;
  logic [ BEAT_INDEX_BITS-1:0] mixed_beat_q;
  logic [BEAT_OFFSET_BITS-1:0] info_tail_q;
  logic [ BEAT_INDEX_BITS-1:0] out_beats_q;
  logic [  SHIFT_BITS_OUT-1:0] last_bits_q;

  logic [ FIFO_COUNT_BITS-1:0] fifo_count;
  logic                        fifo_push_ready;
  logic                        issue;
  logic                        credit;
  logic                        valid_s1;
  logic [ BEAT_INDEX_BITS-1:0] parity_beat;

  assign active = active_q;
  assign buffer = buffer_q;
  assign info_done = !active_q || (beat_q > mixed_beat_q);
  assign info_read_count = beat_q;
  assign credit = (fifo_count + FIFO_COUNT_BITS'(valid_s1)) < FIFO_COUNT_BITS'(FIFO_DEPTH);
  assign issue = active_q && request_sent && credit && ((beat_q < mixed_beat_q) || parity_ready);
  assign issue_last = issue && (beat_q + BEAT_INDEX_BITS'(1) == out_beats_q);
  assign parity_beat = beat_q - mixed_beat_q;
  assign ram_read_enable = issue && (beat_q <= mixed_beat_q);
  assign ram_read_addr = {buffer_q, beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (start_valid) begin
      active_q <= 1'b1;
      beat_q   <= '0;
    end else if (issue) begin
      beat_q <= beat_q + BEAT_INDEX_BITS'(1);
      if (issue_last) active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      buffer_q <= start_buffer;
      mixed_beat_q <= BEAT_INDEX_BITS'(start_info_bits >> BEAT_OFFSET_BITS);
      info_tail_q <= start_info_bits[BEAT_OFFSET_BITS-1:0];
      out_beats_q <= start_out_beats;
      last_bits_q  <= (start_frame_bits[BEAT_OFFSET_BITS-1:0] == '0)
                    ? SHIFT_BITS_OUT'(BEAT_BITS)
                    : SHIFT_BITS_OUT'(start_frame_bits[BEAT_OFFSET_BITS-1:0]);
    end
  end

  // Pick adjacent parity words
  parity_beats_t                        parity_beats;
  beat_kind_e                           kind_s1;
  logic                                 last_s1;
  logic          [       BEAT_BITS-1:0] parity_high_s1;
  logic          [       BEAT_BITS-1:0] parity_low_s1;
  logic          [BEAT_OFFSET_BITS-1:0] info_tail_s1;
  logic          [  SHIFT_BITS_OUT-1:0] last_bits_s1;

  assign parity_beats = parity_beats_t'(parity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      if (beat_q < mixed_beat_q) kind_s1 <= BEAT_INFO;
      else if (beat_q == mixed_beat_q) kind_s1 <= BEAT_MIXED;
      else kind_s1 <= BEAT_PARITY;
      parity_high_s1 <= '0;
      parity_low_s1  <= '0;
      if ((beat_q >= mixed_beat_q) && (parity_beat < BEAT_INDEX_BITS'(PARITY_BEATS))) begin
        parity_high_s1 <= parity_beats[parity_beat];
      end
      if ((beat_q > mixed_beat_q) && (parity_beat <= BEAT_INDEX_BITS'(PARITY_BEATS))) begin
        parity_low_s1 <= parity_beats[parity_beat-BEAT_INDEX_BITS'(1)];
      end
      info_tail_s1 <= info_tail_q;
      last_s1      <= issue_last;
      last_bits_s1 <= issue_last ? last_bits_q : SHIFT_BITS_OUT'(BEAT_BITS);
    end
  end

  // Merge user data and shifted parity, clear past the frame
  logic [BEAT_BITS-1:0] info_mask;
  logic [BEAT_BITS-1:0] end_mask;
  logic [BEAT_BITS-1:0] parity_part;
  logic [BEAT_BITS-1:0] merged;

  // The lower half of the shifted pair falls before this beat
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_BITS-1:0] parity_before;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {parity_part, parity_before} = {parity_high_s1, parity_low_s1} << info_tail_s1;

  always_comb begin
    for (int j = 0; j < BEAT_BITS; j++) begin
      info_mask[j] = (kind_s1 == BEAT_INFO)
                   || ((kind_s1 == BEAT_MIXED) && (BEAT_OFFSET_BITS'(j) < info_tail_s1));
      end_mask[j] = (SHIFT_BITS_OUT'(j) < last_bits_s1);
    end
    merged = ((ram_read_data & info_mask) | parity_part) & end_mask;
  end

  // Queue the beats
  // The issue credit keeps every push accepted.
  logic [BEAT_BITS:0] fifo_pop_data;

  bal_fifo #(
      .WIDTH(BEAT_BITS + 1),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(valid_s1),
      .push_ready(fifo_push_ready),
      .push_data ({last_s1, merged}),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count)
  );

  assign out_data = fifo_pop_data[BEAT_BITS-1:0];
  assign out_last = fifo_pop_data[BEAT_BITS];

endmodule
