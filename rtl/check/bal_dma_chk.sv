// DMA checker

module bal_dma_chk
  import bal_pkg::*;
#(
    parameter int unsigned CLIENTS = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            halt,
    input logic                                            idle,
    input logic     [      CLIENTS-1:0]                    rd_req_valid,
    input logic     [      CLIENTS-1:0]                    rd_req_ready,
    input dma_req_t [      CLIENTS-1:0]                    rd_req,
    input logic     [      CLIENTS-1:0]                    rd_valid,
    input logic     [      CLIENTS-1:0]                    rd_ready,
    input logic     [      CLIENTS-1:0][AXI_DATA_BITS-1:0] rd_data,
    input logic     [      CLIENTS-1:0]                    rd_last,
    input logic     [      CLIENTS-1:0]                    rd_error,
    input logic     [      CLIENTS-1:0]                    wr_req_valid,
    input logic     [      CLIENTS-1:0]                    wr_req_ready,
    input dma_req_t [      CLIENTS-1:0]                    wr_req,
    input logic     [      CLIENTS-1:0]                    wr_valid,
    input logic     [      CLIENTS-1:0]                    wr_ready,
    input logic     [      CLIENTS-1:0][AXI_DATA_BITS-1:0] wr_data,
    input logic     [      CLIENTS-1:0]                    wr_last,
    input logic     [      CLIENTS-1:0]                    wr_done,
    input logic     [      CLIENTS-1:0]                    wr_error,
    input logic                                            m_axi_awvalid,
    input logic                                            m_axi_awready,
    input logic     [  AXI_ID_BITS-1:0]                    m_axi_awid,
    input logic     [AXI_ADDR_BITS-1:0]                    m_axi_awaddr,
    input logic     [              7:0]                    m_axi_awlen,
    input logic     [              2:0]                    m_axi_awsize,
    input logic     [              1:0]                    m_axi_awburst,
    input logic     [              3:0]                    m_axi_awcache,
    input logic     [              2:0]                    m_axi_awprot,
    input logic                                            m_axi_wvalid,
    input logic                                            m_axi_wready,
    input logic     [AXI_DATA_BITS-1:0]                    m_axi_wdata,
    input logic     [AXI_STRB_BITS-1:0]                    m_axi_wstrb,
    input logic                                            m_axi_wlast,
    input logic                                            m_axi_bvalid,
    input logic                                            m_axi_bready,
    input logic     [  AXI_ID_BITS-1:0]                    m_axi_bid,
    input logic                                            m_axi_arvalid,
    input logic                                            m_axi_arready,
    input logic     [  AXI_ID_BITS-1:0]                    m_axi_arid,
    input logic     [AXI_ADDR_BITS-1:0]                    m_axi_araddr,
    input logic     [              7:0]                    m_axi_arlen,
    input logic     [              2:0]                    m_axi_arsize,
    input logic     [              1:0]                    m_axi_arburst,
    input logic     [              3:0]                    m_axi_arcache,
    input logic     [              2:0]                    m_axi_arprot,
    input logic                                            m_axi_rvalid,
    input logic                                            m_axi_rready,
    input logic     [  AXI_ID_BITS-1:0]                    m_axi_rid,
    input logic                                            m_axi_rlast
);

  localparam int unsigned COUNT_BITS = 8;
  localparam int unsigned LEN_SLOTS = 32;
  localparam int unsigned LEN_SLOT_BITS = $clog2(LEN_SLOTS);
  localparam int unsigned PAGE_BEATS = 4096 / AXI_BEAT_BYTES;

  logic                                  ar_fire;
  logic                                  r_end;
  logic                                  aw_fire;
  logic                                  w_fire;
  logic                                  b_fire;
  logic [COUNT_BITS-1:0]                 rd_outstanding_q;
  logic [COUNT_BITS-1:0]                 wr_outstanding_q;
  logic [COUNT_BITS-1:0]                 aw_count_q;
  logic [COUNT_BITS-1:0]                 w_count_q;
  logic [COUNT_BITS-1:0]                 w_ahead;
  logic [           7:0]                 w_beat_q;
  logic [           7:0]                 aw_len_q         [LEN_SLOTS];
  logic [           7:0]                 w_expected_len;
  logic [           1:0]                 opening_q;

  logic [   CLIENTS-1:0][COUNT_BITS-1:0] rd_open_q;
  logic [   CLIENTS-1:0][COUNT_BITS-1:0] wr_open_q;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // Address and data hold
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // Bursts are short, aligned, incrementing and stay in one 4 KiB page
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (32'(m_axi_arlen) < AXI_BURST_BEATS_MAX) && (m_axi_arsize == 3'd5)
                      && (m_axi_arburst == 2'b01) && (m_axi_araddr[4:0] == '0)
                      && (32'(m_axi_araddr[11:5]) + 32'(m_axi_arlen) < PAGE_BEATS)
                      && (32'(m_axi_arid) < CLIENTS));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (32'(m_axi_awlen) < AXI_BURST_BEATS_MAX) && (m_axi_awsize == 3'd5)
                      && (m_axi_awburst == 2'b01) && (m_axi_awaddr[4:0] == '0)
                      && (32'(m_axi_awaddr[11:5]) + 32'(m_axi_awlen) < PAGE_BEATS)
                      && (32'(m_axi_awid) < CLIENTS));

  // Count outstanding bursts per direction
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding_q <= '0;
      wr_outstanding_q <= '0;
    end else begin
      rd_outstanding_q <= rd_outstanding_q + COUNT_BITS'(ar_fire) - COUNT_BITS'(r_end);
      wr_outstanding_q <= wr_outstanding_q + COUNT_BITS'(aw_fire) - COUNT_BITS'(b_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(rd_outstanding_q) <= AXI_OUTSTANDING);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wr_outstanding_q) <= AXI_OUTSTANDING);

  // Responses match outstanding IDs
  for (genvar id = 0; id < CLIENTS; id++) begin : g_id
    logic [COUNT_BITS-1:0] rd_id_outstanding_q;
    logic [COUNT_BITS-1:0] wr_id_outstanding_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_id_outstanding_q <= '0;
        wr_id_outstanding_q <= '0;
      end else begin
        rd_id_outstanding_q <= rd_id_outstanding_q
            + COUNT_BITS'(ar_fire && (m_axi_arid == AXI_ID_BITS'(id)))
            - COUNT_BITS'(r_end && (m_axi_rid == AXI_ID_BITS'(id)));
        wr_id_outstanding_q <= wr_id_outstanding_q
            + COUNT_BITS'(aw_fire && (m_axi_awid == AXI_ID_BITS'(id)))
            - COUNT_BITS'(b_fire && (m_axi_bid == AXI_ID_BITS'(id)));
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && (m_axi_rid == AXI_ID_BITS'(id)) |-> (rd_id_outstanding_q != '0));
    assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && (m_axi_bid == AXI_ID_BITS'(id)) |-> (wr_id_outstanding_q != '0));
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> (32'(m_axi_rid) < CLIENTS));
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> (32'(m_axi_bid) < CLIENTS));

  // Burst lengths in address order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      if (aw_fire) aw_count_q <= aw_count_q + 1'b1;
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
        if (m_axi_wlast) w_count_q <= w_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) aw_len_q[aw_count_q[LEN_SLOT_BITS-1:0]] <= m_axi_awlen;
  end

  // Send write data only for a taken or presented address
  assign w_ahead        = w_count_q - aw_count_q;
  assign w_expected_len = (w_ahead == '0) ? m_axi_awlen : aw_len_q[w_count_q[LEN_SLOT_BITS-1:0]];

  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> w_ahead[COUNT_BITS-1] || ((w_ahead == '0) && m_axi_awvalid));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> (m_axi_wlast == (w_beat_q == w_expected_len)));

  // Halt stops new addresses
  assert property (@(posedge clk) disable iff (!rst_n)
    halt && (!m_axi_arvalid || m_axi_arready) |=> !m_axi_arvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
    halt && (!m_axi_awvalid || m_axi_awready) |=> !m_axi_awvalid);

  // Accept nothing in reset or in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opening_q <= '1;
    end else begin
      opening_q <= {opening_q[0], 1'b0};
    end
  end

  // Skip the first edge
  logic first_edge_done;

  bal_first_edge u_first_edge (
      .clk (clk),
      .done(first_edge_done)
  );

  assert property (@(posedge clk)
    first_edge_done && opening_q[1] |-> (rd_req_ready == '0) && (wr_req_ready == '0) && (wr_ready == '0)
                               && !m_axi_rready && !m_axi_bready && (rd_valid == '0)
                               && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  // Client channels
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[client] && !rd_ready[client] |=> rd_valid[client]
          && $stable(
        {rd_data[client], rd_last[client], rd_error[client]}
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[client] && !rd_req_ready[client] |=> rd_req_valid[client]
          && $stable(
        rd_req[client]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid[client] && !wr_req_ready[client] |=> wr_req_valid[client]
          && $stable(
        wr_req[client]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[client] && !wr_ready[client] |=> wr_valid[client]
          && $stable(
        {wr_data[client], wr_last[client]}
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[client] |-> (rd_req[client].bytes != '0));
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid[client] |-> (wr_req[client].bytes != '0));

    // Track accepted requests until their last beat or done pulse
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_open_q[client] <= '0;
        wr_open_q[client] <= '0;
      end else begin
        rd_open_q[client] <= rd_open_q[client]
            + COUNT_BITS'(rd_req_valid[client] && rd_req_ready[client])
            - COUNT_BITS'(rd_valid[client] && rd_ready[client] && rd_last[client]);
        wr_open_q[client] <= wr_open_q[client]
            + COUNT_BITS'(wr_req_valid[client] && wr_req_ready[client])
            - COUNT_BITS'(wr_done[client]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[client] |-> (rd_open_q[client] != '0));
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_done[client] |-> (wr_open_q[client] != '0));
    assert property (@(posedge clk) disable iff (!rst_n) wr_error[client] |-> wr_done[client]);
    assert property (@(posedge clk) disable iff (!rst_n) rd_error[client] |-> rd_last[client]);
  end

  // Idle means nothing outstanding
  assert property (@(posedge clk) disable iff (!rst_n)
    idle == ((rd_outstanding_q == '0) && (wr_outstanding_q == '0) && !m_axi_arvalid
             && !m_axi_awvalid));
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !m_axi_wvalid);

  // Cover points
  all_reads_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(rd_outstanding_q) == AXI_OUTSTANDING);
  all_writes_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(wr_outstanding_q) == AXI_OUTSTANDING);
  read_error_to_client :
  cover property (@(posedge clk) disable iff (!rst_n) rd_error != '0);
  write_error_to_client :
  cover property (@(posedge clk) disable iff (!rst_n) wr_error != '0);
  halt_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) halt && !idle);

endmodule

bind bal_dma bal_dma_chk #(
    .CLIENTS(CLIENTS)
) u_bal_dma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .halt         (halt),
    .idle         (idle),
    .rd_req_valid (rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req       (rd_req),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_data      (rd_data),
    .rd_last      (rd_last),
    .rd_error     (rd_error),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req       (wr_req),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_data      (wr_data),
    .wr_last      (wr_last),
    .wr_done      (wr_done),
    .wr_error     (wr_error),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast)
);
