// Decoder core checker

module bal_core_chk
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned NM = build_nm(BUILD),
    localparam int unsigned G = BANK_DEPTH_SYMBOLS / P,
    localparam int unsigned G_BITS = $clog2(G),
    localparam int unsigned C2V_WORDS = FRAMES * G * NM,
    localparam int unsigned C2V_ADDR_BITS = $clog2(FRAMES * G * NM)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            scheduler_core_job_valid,
    input logic                                            scheduler_core_job_ready,
    input logic                                            ctrl_addr_req_valid,
    input logic                                            ctrl_addr_req_frame,
    input logic      [   SLOT_BITS-1:0]                    ctrl_addr_req_slot,
    input logic      [      Z_BITS-1:0]                    ctrl_addr_req_z,
    input logic      [SYM_IDX_BITS-1:0]                    ctrl_addr_req_shortening,
    input logic                                            addr_slot_valid,
    input logic                                            addr_slot_frame,
    input logic                                            addr_slot_row,
    input logic      [     DC_BITS-1:0]                    addr_slot_dc,
    input slot_col_t [      DC_MAX-1:0]                    addr_slot_col,
    input logic      [      DC_MAX-1:0][            P-1:0] addr_slot_known_zero,
    input logic                                            read_busy,
    input logic      [      DC_MAX-1:0][        BANKS-1:0] read_hit,
    input logic      [      DC_MAX-1:0][            P-1:0] vnp_out_start,
    input logic      [           P-1:0]                    cnp_out_start,
    input logic                                            align_cnp_start,
    input logic                                            align_running,
    input logic                                            write_running,
    input logic                                            engine_c2v_rd_row,
    input logic      [       BANKS-1:0]                    engine_c2v_rd_bank_en,
    input logic      [       BANKS-1:0][C2V_ADDR_BITS-1:0] engine_c2v_rd_addr,
    input logic                                            engine_c2v_wr_row,
    input logic      [       BANKS-1:0]                    engine_c2v_wr_bank_en,
    input logic      [       BANKS-1:0][C2V_ADDR_BITS-1:0] engine_c2v_wr_addr,
    input logic      [DEC_BUF_BITS-1:0]                    engine_dec_rd_buf,
    input logic      [       BANKS-1:0]                    engine_dec_rd_bank_en,
    input logic      [DEC_BUF_BITS-1:0]                    engine_dec_wr_buf,
    input logic      [       BANKS-1:0]                    engine_dec_wr_bank_en,
    input logic                                            out_dec_rd_valid,
    input logic      [DEC_BUF_BITS-1:0]                    out_dec_rd_buf,
    input logic                                            write_ctrl_done,
    input logic                                            decide_ctrl_valid
);

  localparam int unsigned ADDR_LATENCY = 5;
  localparam int unsigned LANE_BITS = $clog2(P);

  // Request fields that the known-zero check needs when the slot leaves the address generator
  typedef struct packed {
    logic                    valid;
    logic                    frame;
    logic [SLOT_BITS-1:0]    slot;
    logic [Z_BITS-1:0]       z;
    logic [SYM_IDX_BITS-1:0] shortening;
  } addr_tag_t;

  addr_tag_t [ADDR_LATENCY-1:0]                   addr_tag_q;
  addr_tag_t                                      slot_tag;
  logic      [      FRAMES-1:0][SYM_IDX_BITS-1:0] row_known_zero_q;
  logic      [SYM_IDX_BITS-1:0]                   slot_known_zero;
  logic      [SYM_IDX_BITS-1:0]                   row_known_zero;
  logic                                           row_last;

  logic      [ SLOT_TAG_BITS:0]                   issued_q;

  // Message words that an issued slot has yet to write, by memory row and bank
  logic                                           pending_q        [2][BANKS][C2V_WORDS];
  logic      [ SLOT_TAG_BITS:0]                   checked_q;
  logic      [ SLOT_TAG_BITS:0]                   written_q;

  // Hold ready until a job is taken. A buffer or the loader is taken only by an
  // accepted job, so a core that drops ready under no offer has lost a resource.
  assert property (@(posedge clk) disable iff (!rst_n)
    scheduler_core_job_ready && !scheduler_core_job_valid |=> scheduler_core_job_ready);

  // A slot starts only when the previous one has finished reading
  assert property (@(posedge clk) disable iff (!rst_n) addr_slot_valid |-> !read_busy);

  // One column per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [DC_MAX-1:0] columns;
    for (genvar c = 0; c < DC_MAX; c++) begin : g_column
      assign columns[c] = read_hit[c][b];
    end
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(columns));

    // A read never meets a write of the same message word
    assert property (@(posedge clk) disable iff (!rst_n)
      !(engine_c2v_rd_bank_en[b] && engine_c2v_wr_bank_en[b] && engine_c2v_rd_row == engine_c2v_wr_row
        && engine_c2v_rd_addr[b] == engine_c2v_wr_addr[b]));
  end

  // All lanes of a column and all check nodes run in step
  for (genvar c = 0; c < DC_MAX; c++) begin : g_lanes
    assert property (@(posedge clk) disable iff (!rst_n) vnp_out_start[c] == '0 || vnp_out_start[c] == '1);
  end
  assert property (@(posedge clk) disable iff (!rst_n) cnp_out_start == '0 || cnp_out_start == '1);

  // Check node start spacing
  assert property (@(posedge clk) disable iff (!rst_n)
    align_cnp_start |=> !align_cnp_start [* (NM + SLOT_EXTRA - 1)]);

  // The output writer never reads a buffer the engine is deciding into
  assert property (@(posedge clk) disable iff (!rst_n)
    !(out_dec_rd_valid && (|engine_dec_rd_bank_en) && out_dec_rd_buf == engine_dec_rd_buf));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(out_dec_rd_valid && (|engine_dec_wr_bank_en) && out_dec_rd_buf == engine_dec_wr_buf));

  // Delay requests to generator output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_tag_q <= '0;
    end else begin
      addr_tag_q[0] <= '{
          valid: ctrl_addr_req_valid,
          frame: ctrl_addr_req_frame,
          slot: ctrl_addr_req_slot,
          z: ctrl_addr_req_z,
          shortening: ctrl_addr_req_shortening
      };
      for (int s = 1; s < ADDR_LATENCY; s++) addr_tag_q[s] <= addr_tag_q[s-1];
    end
  end

  assign slot_tag = addr_tag_q[ADDR_LATENCY-1];

  // Count known-zero lanes per row
  always_comb begin
    slot_known_zero = '0;
    for (int c = 0; c < DC_MAX; c++) begin
      for (int l = 0; l < P; l++) slot_known_zero += SYM_IDX_BITS'(addr_slot_known_zero[c][l]);
    end
  end

  assign row_known_zero = ((slot_tag.slot == '0) ? '0 : row_known_zero_q[slot_tag.frame]) + slot_known_zero;
  assign row_last = (7'(slot_tag.slot) + 7'd1 == 7'(slot_tag.z >> LANE_BITS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_known_zero_q <= '0;
    else if (addr_slot_valid) row_known_zero_q[slot_tag.frame] <= row_known_zero;
  end

  // Columns below dc are marked used and the others leave the address generator parked
  for (genvar c = 0; c < DC_MAX; c++) begin : g_parked
    assert property (@(posedge clk) disable iff (!rst_n)
      addr_slot_valid |-> ((c < int'(addr_slot_dc)) ? addr_slot_col[c].used : (addr_slot_col[c] == SLOT_COL_UNUSED)));
  end

  // Fixed address generator latency
  assert property (@(posedge clk) disable iff (!rst_n) addr_slot_valid == slot_tag.valid);

  // A row reads every symbol once, so its slots flag exactly the S shortened symbols
  assert property (@(posedge clk) disable iff (!rst_n)
    addr_slot_valid && row_last |-> row_known_zero == slot_tag.shortening);

  // Mark every word of an issued slot pending until its write. A new slot's mark wins over a
  // write in the same cycle, because that write belongs to an earlier slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) begin
        for (int b = 0; b < BANKS; b++) begin
          for (int a = 0; a < C2V_WORDS; a++) pending_q[r][b][a] <= 1'b0;
        end
      end
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (engine_c2v_wr_bank_en[b] && (32'(engine_c2v_wr_addr[b]) < C2V_WORDS)) begin
          pending_q[engine_c2v_wr_row][b][engine_c2v_wr_addr[b]] <= 1'b0;
        end
      end
      if (addr_slot_valid) begin
        for (int c = 0; c < DC_MAX; c++) begin
          if (addr_slot_col[c].used && (32'(addr_slot_col[c].bank) < BANKS)) begin
            for (int w = 0; w < NM; w++) begin
              pending_q[addr_slot_row][addr_slot_col[c].bank]
                       [32'(addr_slot_frame) * G * NM + 32'(addr_slot_col[c].row[G_BITS-1:0]) * NM + w] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // A layered read sees every message of its frame's previous row, so it never reads a word
  // whose write is still pending
  for (genvar b = 0; b < BANKS; b++) begin : g_pending
    assert property (@(posedge clk) disable iff (!rst_n)
      engine_c2v_rd_bank_en[b] |-> (32'(engine_c2v_rd_addr[b]) < C2V_WORDS)
                                && !pending_q[engine_c2v_rd_row][b][engine_c2v_rd_addr[b]]);
  end

  // Slots leave every stage in issue order and none is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q  <= '0;
      checked_q <= '0;
      written_q <= '0;
    end else begin
      if (addr_slot_valid) issued_q <= issued_q + 1'b1;
      if (cnp_out_start[0]) checked_q <= checked_q + 1'b1;
      if (write_ctrl_done) written_q <= written_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (issued_q - written_q) <= (SLOT_TAG_BITS + 1)'(SLOT_TAGS));
  assert property (@(posedge clk) disable iff (!rst_n) (checked_q - written_q) <= (issued_q - written_q));
  assert property (@(posedge clk) disable iff (!rst_n) decide_ctrl_valid |-> issued_q != written_q);

  // Start align and write slots only when idle
  // Both stages compute their delay reads a cycle ahead from their own
  // counters, which holds only while no slot starts during a running one.
  assert property (@(posedge clk) disable iff (!rst_n) vnp_out_start[0][0] |-> !align_running);
  assert property (@(posedge clk) disable iff (!rst_n) cnp_out_start[0] |-> !write_running);

endmodule

bind bal_core bal_core_chk #(
    .BUILD(BUILD)
) u_bal_core_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .scheduler_core_job_valid(scheduler_core_job_valid),
    .scheduler_core_job_ready(scheduler_core_job_ready),
    .ctrl_addr_req_valid     (ctrl_addr_req_valid),
    .ctrl_addr_req_frame     (ctrl_addr_req.frame),
    .ctrl_addr_req_slot      (ctrl_addr_req.slot),
    .ctrl_addr_req_z         (ctrl_addr_req.z),
    .ctrl_addr_req_shortening(ctrl_addr_req.shortening),
    .addr_slot_valid         (addr_slot_valid),
    .addr_slot_frame         (addr_slot.frame),
    .addr_slot_row           (addr_slot.row),
    .addr_slot_dc            (addr_slot.dc),
    .addr_slot_col           (addr_slot_col),
    .addr_slot_known_zero    (addr_slot_known_zero),
    .read_busy               (read_busy),
    .read_hit                (u_read.hit_s0),
    .vnp_out_start           (vnp_out_start),
    .cnp_out_start           (cnp_out_start),
    .align_cnp_start         (align_cnp_start),
    .align_running           (u_align.running_q),
    .write_running           (u_write.running_q),
    .engine_c2v_rd_row       (engine_c2v_rd_row),
    .engine_c2v_rd_bank_en   (engine_c2v_rd_bank_en),
    .engine_c2v_rd_addr      (engine_c2v_rd_addr),
    .engine_c2v_wr_row       (engine_c2v_wr_row),
    .engine_c2v_wr_bank_en   (engine_c2v_wr_bank_en),
    .engine_c2v_wr_addr      (engine_c2v_wr_addr),
    .engine_dec_rd_buf       (engine_dec_rd_buf),
    .engine_dec_rd_bank_en   (engine_dec_rd_bank_en),
    .engine_dec_wr_buf       (engine_dec_wr_buf),
    .engine_dec_wr_bank_en   (engine_dec_wr_bank_en),
    .out_dec_rd_valid        (out_dec_rd_valid),
    .out_dec_rd_buf          (out_dec_rd_buf),
    .write_ctrl_done         (write_ctrl_done),
    .decide_ctrl_valid       (decide_ctrl_valid)
);
