// AXI4 DMA master

module bal_dma
  import bal_pkg::*;
#(
    parameter int unsigned CLIENTS = 4,
    parameter int unsigned RD_BUFFER_BEATS = 64,
    parameter int unsigned WR_BUFFER_BEATS = 32
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            halt,
    output logic                                            idle,
    input  logic     [      CLIENTS-1:0]                    rd_req_valid,
    output logic     [      CLIENTS-1:0]                    rd_req_ready,
    input  dma_req_t [      CLIENTS-1:0]                    rd_req,
    output logic     [      CLIENTS-1:0]                    rd_valid,
    input  logic     [      CLIENTS-1:0]                    rd_ready,
    output logic     [      CLIENTS-1:0][AXI_DATA_BITS-1:0] rd_data,
    output logic     [      CLIENTS-1:0]                    rd_last,
    output logic     [      CLIENTS-1:0]                    rd_error,
    input  logic     [      CLIENTS-1:0]                    wr_req_valid,
    output logic     [      CLIENTS-1:0]                    wr_req_ready,
    input  dma_req_t [      CLIENTS-1:0]                    wr_req,
    input  logic     [      CLIENTS-1:0]                    wr_valid,
    output logic     [      CLIENTS-1:0]                    wr_ready,
    input  logic     [      CLIENTS-1:0][AXI_DATA_BITS-1:0] wr_data,
    // Beats are counted from the request, so wr_last is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [      CLIENTS-1:0]                    wr_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [      CLIENTS-1:0]                    wr_done,
    output logic     [      CLIENTS-1:0]                    wr_error,
    output logic                                            m_axi_awvalid,
    input  logic                                            m_axi_awready,
    output logic     [  AXI_ID_BITS-1:0]                    m_axi_awid,
    output logic     [AXI_ADDR_BITS-1:0]                    m_axi_awaddr,
    output logic     [              7:0]                    m_axi_awlen,
    output logic     [              2:0]                    m_axi_awsize,
    output logic     [              1:0]                    m_axi_awburst,
    output logic     [              3:0]                    m_axi_awcache,
    output logic     [              2:0]                    m_axi_awprot,
    output logic                                            m_axi_wvalid,
    input  logic                                            m_axi_wready,
    output logic     [AXI_DATA_BITS-1:0]                    m_axi_wdata,
    output logic     [AXI_STRB_BITS-1:0]                    m_axi_wstrb,
    output logic                                            m_axi_wlast,
    input  logic                                            m_axi_bvalid,
    output logic                                            m_axi_bready,
    input  logic     [  AXI_ID_BITS-1:0]                    m_axi_bid,
    input  logic     [              1:0]                    m_axi_bresp,
    output logic                                            m_axi_arvalid,
    input  logic                                            m_axi_arready,
    output logic     [  AXI_ID_BITS-1:0]                    m_axi_arid,
    output logic     [AXI_ADDR_BITS-1:0]                    m_axi_araddr,
    output logic     [              7:0]                    m_axi_arlen,
    output logic     [              2:0]                    m_axi_arsize,
    output logic     [              1:0]                    m_axi_arburst,
    output logic     [              3:0]                    m_axi_arcache,
    output logic     [              2:0]                    m_axi_arprot,
    input  logic                                            m_axi_rvalid,
    output logic                                            m_axi_rready,
    input  logic     [  AXI_ID_BITS-1:0]                    m_axi_rid,
    input  logic     [AXI_DATA_BITS-1:0]                    m_axi_rdata,
    input  logic     [              1:0]                    m_axi_rresp,
    input  logic                                            m_axi_rlast
);

  localparam logic [2:0] AXI_SIZE_32_BYTES = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  logic [1:0] live_q;
  logic       live;
  logic       rd_idle;
  logic       wr_idle;

  // Open the ports on the second cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= {live_q[0], 1'b1};
    end
  end

  assign live = live_q[1];

  // Read engine
  bal_dma_rd #(
      .CLIENTS     (CLIENTS),
      .BUFFER_BEATS(RD_BUFFER_BEATS)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .halt         (halt),
      .idle         (rd_idle),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_last      (rd_last),
      .rd_error     (rd_error),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Write engine
  bal_dma_wr #(
      .CLIENTS     (CLIENTS),
      .BUFFER_BEATS(WR_BUFFER_BEATS)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .halt         (halt),
      .idle         (wr_idle),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_done      (wr_done),
      .wr_error     (wr_error),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // Tie off burst attributes
  assign m_axi_arsize = AXI_SIZE_32_BYTES;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;
  assign m_axi_awsize = AXI_SIZE_32_BYTES;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;

  assign idle = rd_idle && wr_idle;

endmodule
