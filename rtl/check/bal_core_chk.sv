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
    localparam int unsigned C2V_ADDR_BITS = $clog2(FRAMES * G * NM)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                addr_slot_valid,
    input logic                                read_busy,
    input logic [DC_MAX-1:0][BANKS-1:0]        read_hit,
    input logic [DC_MAX-1:0][P-1:0]            vnp_out_start,
    input logic [P-1:0]                        cnp_out_start,
    input logic                                align_cnp_start,
    input logic                                eng_c2v_rd_row,
    input logic [BANKS-1:0]                    eng_c2v_rd_bank_en,
    input logic [BANKS-1:0][C2V_ADDR_BITS-1:0] eng_c2v_rd_addr,
    input logic                                eng_c2v_wr_row,
    input logic [BANKS-1:0]                    eng_c2v_wr_bank_en,
    input logic [BANKS-1:0][C2V_ADDR_BITS-1:0] eng_c2v_wr_addr,
    input logic [DEC_BUF_BITS-1:0]             eng_dec_rd_buf,
    input logic [BANKS-1:0]                    eng_dec_rd_bank_en,
    input logic [DEC_BUF_BITS-1:0]             eng_dec_wr_buf,
    input logic [BANKS-1:0]                    eng_dec_wr_bank_en,
    input logic                                out_dec_rd_valid,
    input logic [DEC_BUF_BITS-1:0]             out_dec_rd_buf,
    input logic                                write_ctrl_done,
    input logic                                decide_ctrl_valid
);

  logic [SLOT_TAG_BITS:0] issued_q;
  logic [SLOT_TAG_BITS:0] checked_q;
  logic [SLOT_TAG_BITS:0] written_q;

  // A slot starts only when the previous one has finished reading
  assert property (@(posedge clk) disable iff (!rst_n) addr_slot_valid |-> !read_busy);

  // Each bank serves at most one column per cycle
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [DC_MAX-1:0] columns;
    for (genvar c = 0; c < DC_MAX; c++) begin : g_column
      assign columns[c] = read_hit[c][b];
    end
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(columns));

    // A read never meets a write of the same message word
    assert property (@(posedge clk) disable iff (!rst_n)
      !(eng_c2v_rd_bank_en[b] && eng_c2v_wr_bank_en[b] && eng_c2v_rd_row == eng_c2v_wr_row
        && eng_c2v_rd_addr[b] == eng_c2v_wr_addr[b]));
  end

  // All lanes of a column and all check nodes run in step
  for (genvar c = 0; c < DC_MAX; c++) begin : g_lanes
    assert property (@(posedge clk) disable iff (!rst_n) vnp_out_start[c] == '0 || vnp_out_start[c] == '1);
  end
  assert property (@(posedge clk) disable iff (!rst_n) cnp_out_start == '0 || cnp_out_start == '1);

  // Check nodes start at least one slot length apart
  assert property (@(posedge clk) disable iff (!rst_n)
    align_cnp_start |=> !align_cnp_start [* (NM + SLOT_EXTRA - 1)]);

  // The output writer never reads a buffer the engine is deciding into
  assert property (@(posedge clk) disable iff (!rst_n)
    !(out_dec_rd_valid && (|eng_dec_rd_bank_en) && out_dec_rd_buf == eng_dec_rd_buf));
  assert property (@(posedge clk) disable iff (!rst_n)
    !(out_dec_rd_valid && (|eng_dec_wr_bank_en) && out_dec_rd_buf == eng_dec_wr_buf));

  // Slots leave every stage in issue order and none is lost
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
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

endmodule

bind bal_core bal_core_chk #(
    .BUILD(BUILD)
) u_bal_core_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .addr_slot_valid   (addr_slot_valid),
    .read_busy         (read_busy),
    .read_hit          (u_read.hit_s0),
    .vnp_out_start     (vnp_out_start),
    .cnp_out_start     (cnp_out_start),
    .align_cnp_start   (align_cnp_start),
    .eng_c2v_rd_row    (eng_c2v_rd_row),
    .eng_c2v_rd_bank_en(eng_c2v_rd_bank_en),
    .eng_c2v_rd_addr   (eng_c2v_rd_addr),
    .eng_c2v_wr_row    (eng_c2v_wr_row),
    .eng_c2v_wr_bank_en(eng_c2v_wr_bank_en),
    .eng_c2v_wr_addr   (eng_c2v_wr_addr),
    .eng_dec_rd_buf    (eng_dec_rd_buf),
    .eng_dec_rd_bank_en(eng_dec_rd_bank_en),
    .eng_dec_wr_buf    (eng_dec_wr_buf),
    .eng_dec_wr_bank_en(eng_dec_wr_bank_en),
    .out_dec_rd_valid  (out_dec_rd_valid),
    .out_dec_rd_buf    (out_dec_rd_buf),
    .write_ctrl_done   (write_ctrl_done),
    .decide_ctrl_valid (decide_ctrl_valid)
);
