// Slot decision compare and store

module bal_slot_decide
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned G = BANK_DEPTH_SYMBOLS / P,
    localparam int unsigned G_BITS = $clog2(G)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic      [       DC_MAX-1:0]                             vnp_decide_start,
    input  logic      [       DC_MAX-1:0][        P-1:0][GF_BITS-1:0] vnp_decide_decision,
    output logic      [SLOT_TAG_BITS-1:0]                             decide_ring_tag,
    // Only the buffers, frame and each column's mark and placement are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                                     ring_decide_slot,
    input  slot_col_t [       DC_MAX-1:0]                             ring_decide_col,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [ DEC_BUF_BITS-1:0]                             engine_dec_rd_buf,
    output logic      [        BANKS-1:0]                             engine_dec_rd_bank_en,
    output logic      [        BANKS-1:0][   G_BITS-1:0]              engine_dec_rd_row,
    input  logic      [        BANKS-1:0][P*GF_BITS-1:0]              dec_engine_rd_data,
    output logic      [ DEC_BUF_BITS-1:0]                             engine_dec_wr_buf,
    output logic      [        BANKS-1:0]                             engine_dec_wr_bank_en,
    output logic      [        BANKS-1:0][   G_BITS-1:0]              engine_dec_wr_row,
    output logic      [        BANKS-1:0][P*GF_BITS-1:0]              engine_dec_wr_data,
    output logic                                                      decide_ctrl_valid,
    output logic                                                      decide_ctrl_frame,
    output logic                                                      decide_ctrl_changed
);

  localparam bank_map_t REACH = bank_reach_table(P);

  logic [SLOT_TAG_BITS-1:0]                tag_q;
  logic [       DC_MAX-1:0]                pending_q;
  logic [       DC_MAX-1:0][BANK_BITS-1:0] bank_q;
  logic [       DC_MAX-1:0][   G_BITS-1:0] row_q;
  logic [       DC_MAX-1:0][P*GF_BITS-1:0] decision_q;
  logic [ DEC_BUF_BITS-1:0]                buf_q;
  logic                                    frame_q;
  logic                                    no_message_q;
  logic [       DC_MAX-1:0][    BANKS-1:0] read_hit;
  logic [       DC_MAX-1:0][    BANKS-1:0] write_hit;
  logic [       DC_MAX-1:0]                column_changed;

  // Column 0 always reads first, so its result opens the next slot.
  assign decide_ring_tag = vnp_decide_start[0] ? tag_q + 1'b1 : tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '1;
      pending_q <= '0;
    end else begin
      tag_q <= decide_ring_tag;
      for (int c = 0; c < DC_MAX; c++)
      pending_q[c] <= vnp_decide_start[c] && ring_decide_col[c].used;
    end
  end

  // Read stored decisions
  always_comb begin
    engine_dec_rd_buf = ring_decide_slot.dec_buf;
    for (int c = 0; c < DC_MAX; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        read_hit[c][b] = REACH[c][b] && vnp_decide_start[c] && (ring_decide_col[c].bank == BANK_BITS'(b));
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      engine_dec_rd_bank_en[b] = 1'b0;
      engine_dec_rd_row[b] = '0;
      for (int c = 0; c < DC_MAX; c++) begin
        if (read_hit[c][b]) begin
          engine_dec_rd_bank_en[b] = 1'b1;
          engine_dec_rd_row[b] = engine_dec_rd_row[b] | ring_decide_col[c].row[G_BITS-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < DC_MAX; c++) begin
      if (vnp_decide_start[c]) begin
        bank_q[c] <= ring_decide_col[c].bank;
        row_q[c] <= ring_decide_col[c].row[G_BITS-1:0];
        decision_q[c] <= vnp_decide_decision[c];
      end
    end
    if (|vnp_decide_start) begin
      buf_q <= ring_decide_slot.dec_buf;
      frame_q <= ring_decide_slot.frame;
      no_message_q <= ring_decide_slot.no_message;
    end
  end

  // Compare and store decisions
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      logic [P*GF_BITS-1:0] stored;
      stored = '0;
      for (int b = 0; b < BANKS; b++) begin
        write_hit[c][b] = REACH[c][b] && pending_q[c] && (bank_q[c] == BANK_BITS'(b));
        if (write_hit[c][b]) stored = stored | dec_engine_rd_data[b];
      end
      column_changed[c] = pending_q[c] && (stored != decision_q[c]);
    end
    engine_dec_wr_buf = buf_q;
    for (int b = 0; b < BANKS; b++) begin
      engine_dec_wr_bank_en[b] = 1'b0;
      engine_dec_wr_row[b] = '0;
      engine_dec_wr_data[b] = '0;
      for (int c = 0; c < DC_MAX; c++) begin
        if (write_hit[c][b]) begin
          engine_dec_wr_bank_en[b] = 1'b1;
          engine_dec_wr_row[b] = engine_dec_wr_row[b] | row_q[c];
          engine_dec_wr_data[b] = engine_dec_wr_data[b] | decision_q[c];
        end
      end
    end
  end

  // The first read of a frame decides the channel symbol, which needs no compare.
  assign decide_ctrl_valid   = |pending_q;
  assign decide_ctrl_frame   = frame_q;
  assign decide_ctrl_changed = (|column_changed) && !no_message_q;

endmodule
