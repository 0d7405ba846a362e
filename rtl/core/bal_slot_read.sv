// Slot read sequencer

module bal_slot_read
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned NM = build_nm(BUILD),
    localparam int unsigned G = BANK_DEPTH_SYMBOLS / P,
    localparam int unsigned INTRINSIC_ADDR_BITS = $clog2(G * NM),
    localparam int unsigned C2V_ADDR_BITS = $clog2(FRAMES * G * NM)
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        addr_read_start,
    output logic                                                        read_busy,
    output logic      [     SLOT_TAG_BITS-1:0]                          read_ring_tag,
    // The decision buffer and dc are not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                                       ring_read_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_col_t [            DC_MAX-1:0]                          ring_read_col,
    input  logic      [            DC_MAX-1:0][                  P-1:0] ring_read_known_zero,
    output logic                                                        engine_intrinsic_rd_valid,
    output logic      [INTRINSIC_BUF_BITS-1:0]                          engine_intrinsic_rd_buf,
    output logic      [             BANKS-1:0]                          engine_intrinsic_rd_bank_en,
    output logic      [             BANKS-1:0][INTRINSIC_ADDR_BITS-1:0] engine_intrinsic_rd_addr,
    input  couple_t   [             BANKS-1:0][                  P-1:0] intrinsic_engine_rd_data,
    output logic                                                        engine_c2v_rd_row,
    output logic      [             BANKS-1:0]                          engine_c2v_rd_bank_en,
    output logic      [             BANKS-1:0][      C2V_ADDR_BITS-1:0] engine_c2v_rd_addr,
    input  couple_t   [             BANKS-1:0][                  P-1:0] c2v_engine_rd_data,
    output logic      [            DC_MAX-1:0]                          read_vnp_start,
    output couple_t   [            DC_MAX-1:0][                  P-1:0] read_vnp_intrinsic,
    output couple_t   [            DC_MAX-1:0][                  P-1:0] read_vnp_c2v,
    output logic                                                        read_vnp_no_message,
    output logic      [            DC_MAX-1:0][                  P-1:0] read_vnp_known_zero,
    output logic      [          LLR_BITS-1:0]                          read_vnp_offset
);

  localparam int unsigned WORD_BITS = $clog2(NM);
  localparam int unsigned G_BITS = $clog2(G);
  localparam bank_map_t REACH = bank_reach_table(P);
  localparam int unsigned GROUP_BANKS = 4;
  localparam int unsigned GROUPS = BANKS / GROUP_BANKS;

  logic                                                 busy_q;
  logic    [   PHASE_BITS-1:0]                          phase_q;
  logic    [    WORD_BITS-1:0]                          word_q;
  logic    [       GROUPS-1:0][          WORD_BITS-1:0] group_word_q;
  logic    [SLOT_TAG_BITS-1:0]                          tag_q;
  logic                                                 last_word;
  logic    [       DC_MAX-1:0][              BANKS-1:0] hit_s0;
  logic    [        BANKS-1:0]                          bank_en_s0;
  logic    [        BANKS-1:0][INTRINSIC_ADDR_BITS-1:0] intrinsic_addr_s0;
  logic    [        BANKS-1:0][      C2V_ADDR_BITS-1:0] c2v_addr_s0;
  logic    [       DC_MAX-1:0][              BANKS-1:0] hit_s1;
  logic    [       DC_MAX-1:0][              BANKS-1:0] hit_s2;
  logic                                                 first_word_s1;
  logic                                                 first_word_s2;
  logic    [       DC_MAX-1:0]                          column_s2;
  couple_t [       DC_MAX-1:0][                  P-1:0] intrinsic_s2;
  couple_t [       DC_MAX-1:0][                  P-1:0] c2v_s2;

  assign last_word = (word_q == WORD_BITS'(NM - 1));

  // Walk the phases of the slot, one word of every column per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      phase_q <= '0;
      word_q <= '0;
      group_word_q <= '0;
      tag_q <= '0;
    end else begin
      if (addr_read_start) begin
        busy_q <= 1'b1;
        phase_q <= '0;
        word_q <= '0;
        group_word_q <= '0;
      end else if (busy_q) begin
        word_q <= last_word ? '0 : word_q + 1'b1;
        for (int g = 0; g < GROUPS; g++) begin
          group_word_q[g] <= (group_word_q[g] == WORD_BITS'(NM - 1)) ? '0 : group_word_q[g] + 1'b1;
        end
        if (last_word) begin
          phase_q <= phase_q + 1'b1;
          if (phase_q == ring_read_slot.phases_m1) begin
            busy_q <= 1'b0;
            tag_q  <= tag_q + 1'b1;
          end
        end
      end
    end
  end

  assign read_busy = busy_q;
  assign read_ring_tag = tag_q;

  // Match active columns to banks
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        hit_s0[c][b] = REACH[c][b] && busy_q && (ring_read_col[c].phase == phase_q)
                       && (ring_read_col[c].bank == BANK_BITS'(b));
      end
    end
  end

  // Form per-bank enables and addresses
  // Each group of four banks takes its word from its own counter copy, so
  // that no counter bit drives more than eight address registers.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [G_BITS-1:0] row;
      row = '0;
      bank_en_s0[b] = 1'b0;
      for (int c = 0; c < DC_MAX; c++) begin
        if (hit_s0[c][b]) begin
          bank_en_s0[b] = 1'b1;
          row = row | ring_read_col[c].row[G_BITS-1:0];
        end
      end
      intrinsic_addr_s0[b] = INTRINSIC_ADDR_BITS'(row) * INTRINSIC_ADDR_BITS'(NM)
                             + INTRINSIC_ADDR_BITS'(group_word_q[b/GROUP_BANKS]);
      c2v_addr_s0[b] = C2V_ADDR_BITS'(ring_read_slot.frame) * C2V_ADDR_BITS'(G * NM)
                       + C2V_ADDR_BITS'(intrinsic_addr_s0[b]);
    end
  end

  // Register the bank requests
  // Each bank gets its own address register, so that no flop drives the
  // address pins of more than five RAM wrappers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_intrinsic_rd_valid <= 1'b0;
      engine_intrinsic_rd_buf <= '0;
      engine_intrinsic_rd_bank_en <= '0;
      engine_c2v_rd_row <= 1'b0;
      engine_c2v_rd_bank_en <= '0;
    end else begin
      engine_intrinsic_rd_valid <= busy_q;
      engine_intrinsic_rd_bank_en <= bank_en_s0;
      engine_c2v_rd_bank_en <= ring_read_slot.no_message ? '0 : bank_en_s0;
      if (busy_q) begin
        engine_intrinsic_rd_buf <= ring_read_slot.intrinsic_buf;
        engine_c2v_rd_row <= !ring_read_slot.row;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (bank_en_s0[b]) begin
        engine_intrinsic_rd_addr[b] <= intrinsic_addr_s0[b];
        engine_c2v_rd_addr[b] <= c2v_addr_s0[b];
      end
    end
  end

  // Remember each column's bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_s1 <= '0;
      hit_s2 <= '0;
    end else begin
      hit_s1 <= hit_s0;
      hit_s2 <= hit_s1;
    end
  end

  always_ff @(posedge clk) begin
    first_word_s1 <= (word_q == '0);
    first_word_s2 <= first_word_s1;
  end

  // Steer bank data to columns
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      column_s2[c] = |hit_s2[c];
      intrinsic_s2[c] = '0;
      c2v_s2[c] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (hit_s2[c][b]) begin
          intrinsic_s2[c] = intrinsic_s2[c] | intrinsic_engine_rd_data[b];
          c2v_s2[c] = c2v_s2[c] | c2v_engine_rd_data[b];
        end
      end
    end
  end

  // Register the VNP inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_vnp_start <= '0;
    end else begin
      for (int c = 0; c < DC_MAX; c++) begin
        read_vnp_start[c] <= column_s2[c] && first_word_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < DC_MAX; c++) begin
      if (column_s2[c]) begin
        read_vnp_intrinsic[c] <= intrinsic_s2[c];
        read_vnp_c2v[c] <= c2v_s2[c];
      end
      if (column_s2[c] && first_word_s2) begin
        read_vnp_known_zero[c] <= ring_read_known_zero[c];
      end
    end
    if (first_word_s2 && (|column_s2)) begin
      read_vnp_no_message <= ring_read_slot.no_message;
      read_vnp_offset <= ring_read_slot.offset;
    end
  end

endmodule
