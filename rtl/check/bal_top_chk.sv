// Top-level port checker

module bal_top_chk
  import bal_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_axil_awvalid,
    input logic                      s_axil_awready,
    input logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input logic                      s_axil_wvalid,
    input logic                      s_axil_wready,
    input logic [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input logic [               3:0] s_axil_wstrb,
    input logic                      s_axil_bvalid,
    input logic                      s_axil_bready,
    input logic [               1:0] s_axil_bresp,
    input logic                      s_axil_arvalid,
    input logic                      s_axil_arready,
    input logic [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input logic                      s_axil_rvalid,
    input logic                      s_axil_rready,
    input logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic [               1:0] s_axil_rresp,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [   AXI_ID_BITS-1:0] m_axi_awid,
    input logic [ AXI_ADDR_BITS-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [ AXI_DATA_BITS-1:0] m_axi_wdata,
    input logic [ AXI_STRB_BITS-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [   AXI_ID_BITS-1:0] m_axi_bid,
    input logic [               1:0] m_axi_bresp,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [   AXI_ID_BITS-1:0] m_axi_arid,
    input logic [ AXI_ADDR_BITS-1:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic [   AXI_ID_BITS-1:0] m_axi_rid,
    input logic [ AXI_DATA_BITS-1:0] m_axi_rdata,
    input logic [               1:0] m_axi_rresp,
    input logic                      m_axi_rlast,
    input logic                      rr_req_valid,
    input logic                      rr_rsp_ready,
    input logic                      rr_rel_valid
);

  localparam int unsigned CLOSED_CYCLES = 3;

  logic [1:0] since_reset_q;

  // Count cycles after reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset_q <= '0;
    else if (since_reset_q != 2'(CLOSED_CYCLES)) since_reset_q <= since_reset_q + 1'b1;
  end

  // No port takes or offers a transfer in the cycles after reset
  assert property (@(posedge clk) disable iff (!rst_n) (since_reset_q != 2'(CLOSED_CYCLES)) |->
    !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
    !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready &&
    !rr_req_valid && !rr_rsp_ready && !rr_rel_valid);

  // Every valid holds with a stable payload until its transfer
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bid
  ) && $stable(
      m_axi_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ));

  // Bursts within interface limits
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'(AXI_BURST_BEATS_MAX));
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'(AXI_BURST_BEATS_MAX));

  // Cover points
  read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b10);
  write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && m_axi_bready && m_axi_bresp == 2'b10);
  read_data_interleaved :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready && !m_axi_rlast ##1 m_axi_rvalid && m_axi_rid != $past(
      m_axi_rid
  ));
  reread_request :
  cover property (@(posedge clk) disable iff (!rst_n) rr_req_valid);

endmodule

bind bal_top bal_top_chk u_bal_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .rr_req_valid  (rr_req_valid),
    .rr_rsp_ready  (rr_rsp_ready),
    .rr_rel_valid  (rr_rel_valid)
);
