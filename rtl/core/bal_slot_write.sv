// Slot write-back

module bal_slot_write
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned NM = build_nm(BUILD),
    localparam int unsigned G = BANK_DEPTH_SYMBOLS / P,
    localparam int unsigned C2V_ADDR_BITS = $clog2(FRAMES * G * NM)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             cnp_write_start,
    input  couple_t   [            P-1:0][       DC_MAX-1:0] cnp_write_couple,
    input  logic      [            P-1:0][      GF_BITS-1:0] cnp_write_parity,
    output logic      [SLOT_TAG_BITS-1:0]                    write_ring_tag,
    // Buffers, dc, offset and the no-message flag are not needed on the way back
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                            ring_write_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_col_t [       DC_MAX-1:0]                    ring_write_col,
    output logic                                             engine_c2v_wr_row,
    output logic      [        BANKS-1:0]                    engine_c2v_wr_bank_en,
    output logic      [        BANKS-1:0][C2V_ADDR_BITS-1:0] engine_c2v_wr_addr,
    output couple_t   [        BANKS-1:0][            P-1:0] engine_c2v_wr_data,
    output logic                                             write_ctrl_done,
    output logic                                             write_ctrl_release,
    output logic                                             write_ctrl_release_frame,
    output logic                                             write_ctrl_parity_valid,
    output logic                                             write_ctrl_parity_frame,
    output logic                                             write_ctrl_parity_bad
);

  localparam int unsigned LANE_BITS = $clog2(P);
  localparam int unsigned G_BITS = $clog2(G);
  localparam int unsigned WORD_BITS = $clog2(NM);
  localparam int unsigned DELAY_DEPTH = 64;
  localparam int unsigned TIME_BITS = $clog2(DELAY_DEPTH);
  localparam int unsigned LANE_WORD_BITS = P * $bits(couple_t);
  localparam bank_map_t REACH = bank_reach_table(P);

  logic    [SLOT_TAG_BITS-1:0]                     tag_q;
  logic    [       DC_MAX-1:0][     TIME_BITS-1:0] column_time_q;
  logic    [       DC_MAX-1:0][     TIME_BITS-1:0] column_read_addr_q;
  logic    [       DC_MAX-1:0]                     column_read_q;
  logic                                            running_q;
  logic    [   PHASE_BITS-1:0]                     phase_q;
  logic    [    WORD_BITS-1:0]                     word_q;
  logic                                            generate_valid;
  logic    [   PHASE_BITS-1:0]                     phase;
  logic    [    WORD_BITS-1:0]                     word;
  logic                                            word_last;
  logic                                            last;
  logic    [   PHASE_BITS-1:0]                     next_phase;
  logic                                            running_ahead;
  logic    [   PHASE_BITS-1:0]                     phase_ahead;
  logic    [    WORD_BITS-1:0]                     word_ahead;
  logic                                            word_last_ahead;
  logic                                            last_ahead;
  logic    [   PHASE_BITS-1:0]                     next_phase_ahead;
  logic    [    TIME_BITS-1:0]                     lag_ahead;
  couple_t [       DC_MAX-1:0][             P-1:0] by_column;
  couple_t [       DC_MAX-1:0][             P-1:0] rotated;
  logic    [       DC_MAX-1:0][LANE_WORD_BITS-1:0] delayed;
  logic                                            last_q;
  logic                                            release_q;
  logic    [       DC_MAX-1:0][         BANKS-1:0] column_bank;
  logic                                            frame_q;

  assign write_ring_tag = cnp_write_start ? tag_q + 1'b1 : tag_q;
  assign generate_valid = cnp_write_start || running_q;
  assign phase = cnp_write_start ? '0 : phase_q;
  assign word = cnp_write_start ? '0 : word_q;
  assign word_last = (word == WORD_BITS'(NM - 1));
  assign last = (phase == ring_write_slot.phases_m1) && word_last;
  assign next_phase = word_last ? phase + 1'b1 : phase;

  // Count write-back phases and words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '1;
      running_q <= 1'b0;
      phase_q <= '0;
      word_q <= '0;
    end else begin
      tag_q <= write_ring_tag;
      if (generate_valid) begin
        running_q <= !last;
        word_q <= word_last ? '0 : word + 1'b1;
        phase_q <= next_phase;
      end
    end
  end

  // Look one cycle ahead at the counters, for the registered delay reads
  // A start next cycle restarts the count at phase 0, which takes no delayed
  // data, so the look-ahead can ignore it.
  assign running_ahead = generate_valid ? !last : running_q;
  assign phase_ahead = generate_valid ? next_phase : phase_q;
  assign word_ahead = generate_valid ? (word_last ? '0 : word + 1'b1) : word_q;
  assign word_last_ahead = (word_ahead == WORD_BITS'(NM - 1));
  assign last_ahead = (phase_ahead == ring_write_slot.phases_m1) && word_last_ahead;
  assign next_phase_ahead = word_last_ahead ? phase_ahead + 1'b1 : phase_ahead;
  assign lag_ahead = TIME_BITS'(TIME_BITS'(next_phase_ahead) * TIME_BITS'(NM));

  // Register each delay RAM's addresses and read enable
  //
  // Every column keeps its own time count, so that each RAM's address pins
  // hang off flops of their own rather than one count bit driving them all.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_time_q <= '0;
      column_read_q <= '0;
    end else begin
      for (int c = 0; c < DC_MAX; c++) begin
        column_time_q[c] <= column_time_q[c] + 1'b1;
        column_read_q[c] <= running_ahead && !last_ahead && (next_phase_ahead != '0)
                            && (ring_write_col[c].phase == next_phase_ahead);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < DC_MAX; c++) begin
      if (running_ahead) begin
        column_read_addr_q[c] <= column_time_q[c] + TIME_BITS'(2) - lag_ahead;
      end
    end
  end

  // Rotate back to memory order
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      for (int i = 0; i < P; i++) begin
        by_column[c][i] = cnp_write_couple[i][c];
      end
    end
  end

  for (genvar c = 0; c < DC_MAX; c++) begin : g_column
    bal_rotate #(
        .LANES(P),
        .WIDTH($bits(couple_t)),
        .BACK (1'b1)
    ) u_rotate (
        .amount   (ring_write_col[c].rotation[LANE_BITS-1:0]),
        .in_lanes (by_column[c]),
        .out_lanes(rotated[c])
    );

    // Hold columns that wait for their bank, read one cycle ahead of their phase
    bal_ram_1r1w #(
        .WIDTH(LANE_WORD_BITS),
        .DEPTH(DELAY_DEPTH)
    ) u_delay (
        .clk         (clk),
        .write_enable(1'b1),
        .write_addr  (column_time_q[c]),
        .write_data  (rotated[c]),
        .read_enable (column_read_q[c]),
        .read_addr   (column_read_addr_q[c]),
        .read_data   (delayed[c])
    );
  end

  // Pick each column's write bank
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      for (int b = 0; b < BANKS; b++) begin
        column_bank[c][b] = REACH[c][b] && (ring_write_col[c].phase == phase)
                            && (ring_write_col[c].bank == BANK_BITS'(b));
      end
    end
  end

  // Steer columns to banks, register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_c2v_wr_bank_en <= '0;
      last_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      last_q <= generate_valid && last;
      release_q <= generate_valid && (phase == ring_write_slot.phases_m1) && (word == '0);
      for (int b = 0; b < BANKS; b++) begin
        logic enable;
        enable = 1'b0;
        for (int c = 0; c < DC_MAX; c++) enable = enable | column_bank[c][b];
        engine_c2v_wr_bank_en[b] <= generate_valid && enable;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (generate_valid) begin
      engine_c2v_wr_row <= ring_write_slot.row;
      frame_q <= ring_write_slot.frame;
      for (int b = 0; b < BANKS; b++) begin
        logic [G_BITS-1:0] row;
        couple_t [P-1:0] data;
        row  = '0;
        data = '0;
        for (int c = 0; c < DC_MAX; c++) begin
          if (column_bank[c][b]) begin
            row  = row | ring_write_col[c].row[G_BITS-1:0];
            data = data | ((phase == '0) ? rotated[c] : delayed[c]);
          end
        end
        engine_c2v_wr_addr[b] <= C2V_ADDR_BITS'(ring_write_slot.frame) * C2V_ADDR_BITS'(G * NM)
                              + C2V_ADDR_BITS'(row) * C2V_ADDR_BITS'(NM) + C2V_ADDR_BITS'(word);
        engine_c2v_wr_data[b] <= data;
      end
    end
  end

  // The last write lands at the end of this cycle
  assign write_ctrl_done = last_q;

  // A read issued from this cycle on meets every word of the slot already written, because
  // reads and writes both walk the words in order and the last phase is written from here
  assign write_ctrl_release = release_q;
  assign write_ctrl_release_frame = frame_q;

  // Pass the parity of every check
  assign write_ctrl_parity_valid = cnp_write_start;
  assign write_ctrl_parity_frame = ring_write_slot.frame;
  assign write_ctrl_parity_bad = |cnp_write_parity;

endmodule
