// DMA write engine

module bal_dma_wr
  import bal_pkg::*;
  import bal_dma_pkg::*;
#(
    parameter int unsigned CLIENTS = 4,
    parameter int unsigned BUFFER_BEATS = 32
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            live,
    input  logic                                            halt,
    output logic                                            idle,
    input  logic     [      CLIENTS-1:0]                    wr_req_valid,
    output logic     [      CLIENTS-1:0]                    wr_req_ready,
    input  dma_req_t [      CLIENTS-1:0]                    wr_req,
    input  logic     [      CLIENTS-1:0]                    wr_valid,
    output logic     [      CLIENTS-1:0]                    wr_ready,
    input  logic     [      CLIENTS-1:0][AXI_DATA_BITS-1:0] wr_data,
    output logic     [      CLIENTS-1:0]                    wr_done,
    output logic     [      CLIENTS-1:0]                    wr_error,
    output logic                                            m_axi_awvalid,
    input  logic                                            m_axi_awready,
    output logic     [  AXI_ID_BITS-1:0]                    m_axi_awid,
    output logic     [AXI_ADDR_BITS-1:0]                    m_axi_awaddr,
    output logic     [              7:0]                    m_axi_awlen,
    output logic                                            m_axi_wvalid,
    input  logic                                            m_axi_wready,
    output logic     [AXI_DATA_BITS-1:0]                    m_axi_wdata,
    output logic     [AXI_STRB_BITS-1:0]                    m_axi_wstrb,
    output logic                                            m_axi_wlast,
    input  logic                                            m_axi_bvalid,
    output logic                                            m_axi_bready,
    input  logic     [  AXI_ID_BITS-1:0]                    m_axi_bid,
    input  logic     [              1:0]                    m_axi_bresp
);

  localparam int unsigned WORD_BITS = AXI_STRB_BITS + AXI_DATA_BITS;
  localparam int unsigned ORDER_COUNT_BITS = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_BITS = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic                     last;
    logic [AXI_STRB_BITS-1:0] strobe;
    logic [AXI_DATA_BITS-1:0] data;
  } w_word_t;

  logic          [         CLIENTS-1:0]                   burst_valid;
  dma_burst_t    [         CLIENTS-1:0]                   burst;
  logic          [         CLIENTS-1:0]                   burst_request;
  logic          [         CLIENTS-1:0]                   burst_grant;
  logic          [         CLIENTS-1:0]                   read_enable;
  logic          [         CLIENTS-1:0][   WORD_BITS-1:0] read_word;
  logic          [         CLIENTS-1:0]                   resp_valid;

  logic                                                   issue_ok;
  logic          [OUTSTANDING_BITS-1:0]                   outstanding_q;
  logic                                                   burst_done;
  dma_burst_t                                             granted;
  dma_wr_order_t                                          order_push;

  logic                                                   aw_valid_q;
  logic          [     AXI_ID_BITS-1:0]                   aw_id_q;
  dma_burst_t                                             aw_burst_q;

  logic                                                   order_push_ready;
  logic                                                   order_valid;
  logic                                                   order_pop;
  dma_wr_order_t                                          order_head;

  logic          [  BURST_LEN_BITS-1:0]                   w_beat_q;
  logic                                                   w_read;
  logic                                                   w_read_last;
  logic                                                   w_valid_s1_q;
  logic                                                   w_last_s1_q;
  logic          [     AXI_ID_BITS-1:0]                   w_client_s1_q;
  w_word_t                                                w_push;
  w_word_t                                                w_pop;

  // Outstanding and output credits guarantee room, so these flags go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   w_push_ready;
  logic          [ORDER_COUNT_BITS-1:0]                   order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  OUT_COUNT_BITS-1:0]                   w_count;
  logic                                                   w_room;

  logic                                                   b_valid_q;
  logic          [     AXI_ID_BITS-1:0]                   b_id_q;
  logic                                                   b_error_q;

  logic          [         CLIENTS-1:0][PENDING_BITS-1:0] pending_q;

  // Realign and buffer per client
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assign resp_valid[client] = b_valid_q && (b_id_q == AXI_ID_BITS'(client));

    bal_dma_wr_align #(
        .BUFFER_BEATS(BUFFER_BEATS)
    ) u_align (
        .clk        (clk),
        .rst_n      (rst_n),
        .live       (live),
        .req_valid  (wr_req_valid[client]),
        .req_ready  (wr_req_ready[client]),
        .req        (wr_req[client]),
        .data_valid (wr_valid[client]),
        .data_ready (wr_ready[client]),
        .data       (wr_data[client]),
        .burst_valid(burst_valid[client]),
        .burst      (burst[client]),
        .burst_grant(burst_grant[client]),
        .read_enable(read_enable[client]),
        .read_word  (read_word[client]),
        .resp_valid (resp_valid[client]),
        .resp_error (b_error_q),
        .done       (wr_done[client]),
        .done_error (wr_error[client])
    );

    assign read_enable[client] = w_read && (order_head.client == AXI_ID_BITS'(client));

    // Track accepted requests
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[client] <= '0;
      end else begin
        pending_q[client] <= pending_q[client]
            + PENDING_BITS'(wr_req_valid[client] && wr_req_ready[client])
            - PENDING_BITS'(wr_done[client]);
      end
    end

  end

  // Grant one fully buffered burst a cycle
  assign issue_ok      = !halt && (outstanding_q < OUTSTANDING_BITS'(AXI_OUTSTANDING))
                         && (!aw_valid_q || m_axi_awready) && order_push_ready;
  assign burst_request = burst_valid & {CLIENTS{issue_ok}};

  bal_dma_arbiter #(
      .PORTS(CLIENTS)
  ) u_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(burst_request),
      .grant  (burst_grant)
  );

  always_comb begin
    granted           = '0;
    order_push.client = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (burst_grant[client]) begin
        granted           = granted | burst[client];
        order_push.client = order_push.client | AXI_ID_BITS'(client);
      end
    end
    order_push.len = granted.len;
  end

  // Hold the address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_burst_q <= '0;
    end else if (burst_grant != '0) begin
      aw_valid_q <= 1'b1;
      aw_id_q    <= order_push.client;
      aw_burst_q <= granted;
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_awid    = aw_id_q;
  assign m_axi_awaddr  = {aw_burst_q.beat_addr, {BYTE_OFFSET_BITS{1'b0}}};
  assign m_axi_awlen   = 8'(aw_burst_q.len);

  // Queue granted bursts for the W channel in address order
  bal_fifo #(
      .WIDTH($bits(dma_wr_order_t)),
      .DEPTH(AXI_OUTSTANDING)
  ) u_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_grant != '0),
      .push_ready(order_push_ready),
      .push_data (order_push),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (order_count)
  );

  // Read one buffered beat a cycle while the W FIFO has room
  assign w_room      = ((OUT_COUNT_BITS + 1)'(w_count) + (OUT_COUNT_BITS + 1)'(w_valid_s1_q))
                       < (OUT_COUNT_BITS + 1)'(OUT_DEPTH);
  assign w_read = order_valid && w_room;
  assign w_read_last = (w_beat_q == order_head.len);
  assign order_pop = w_read && w_read_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q      <= '0;
      w_valid_s1_q  <= 1'b0;
      w_last_s1_q   <= 1'b0;
      w_client_s1_q <= '0;
    end else begin
      w_valid_s1_q <= w_read;
      if (w_read) begin
        w_beat_q      <= w_read_last ? '0 : w_beat_q + 1'b1;
        w_last_s1_q   <= w_read_last;
        w_client_s1_q <= order_head.client;
      end
    end
  end

  always_comb begin
    w_push = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (w_client_s1_q == AXI_ID_BITS'(client)) begin
        {w_push.strobe, w_push.data} = read_word[client];
      end
    end
    w_push.last = w_last_s1_q;
  end

  bal_fifo #(
      .WIDTH($bits(w_word_t)),
      .DEPTH(OUT_DEPTH)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_valid_s1_q),
      .push_ready(w_push_ready),
      .push_data (w_push),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_pop),
      .count     (w_count)
  );

  // Qualify strobes and last with valid so that they are known after reset
  assign m_axi_wdata = w_pop.data;
  assign m_axi_wstrb = m_axi_wvalid ? w_pop.strobe : '0;
  assign m_axi_wlast = m_axi_wvalid && w_pop.last;

  // Count outstanding bursts
  assign burst_done  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if ((burst_grant != '0) != burst_done) begin
      outstanding_q <= burst_done ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  // Register and route B responses
  assign m_axi_bready = live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= burst_done;
      if (burst_done) begin
        b_id_q    <= m_axi_bid;
        b_error_q <= (m_axi_bresp != 2'b00);
      end
    end
  end

  assign idle = (outstanding_q == '0) && !aw_valid_q;

endmodule
