// DMA read engine

module bal_dma_rd
  import bal_pkg::*;
  import bal_dma_pkg::*;
#(
    parameter int unsigned CLIENTS = 4,
    parameter int unsigned BUFFER_BEATS = 64
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            live,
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
    output logic                                            m_axi_arvalid,
    input  logic                                            m_axi_arready,
    output logic     [  AXI_ID_BITS-1:0]                    m_axi_arid,
    output logic     [AXI_ADDR_BITS-1:0]                    m_axi_araddr,
    output logic     [              7:0]                    m_axi_arlen,
    input  logic                                            m_axi_rvalid,
    output logic                                            m_axi_rready,
    input  logic     [  AXI_ID_BITS-1:0]                    m_axi_rid,
    input  logic     [AXI_DATA_BITS-1:0]                    m_axi_rdata,
    input  logic     [              1:0]                    m_axi_rresp,
    input  logic                                            m_axi_rlast
);

  logic         [         CLIENTS-1:0]                   plan_valid;
  logic         [         CLIENTS-1:0]                   plan_ready;
  dma_rd_plan_t [         CLIENTS-1:0]                   plan;
  logic         [         CLIENTS-1:0]                   burst_valid;
  dma_burst_t   [         CLIENTS-1:0]                   burst;
  logic         [         CLIENTS-1:0]                   burst_request;
  logic         [         CLIENTS-1:0]                   burst_grant;
  logic         [         CLIENTS-1:0]                   beat_valid;
  logic         [         CLIENTS-1:0]                   beat_taken;

  logic                                                  issue_ok;
  logic         [OUTSTANDING_BITS-1:0]                   outstanding_q;
  logic                                                  burst_done;
  dma_burst_t                                            granted;

  logic                                                  ar_valid_q;
  logic         [     AXI_ID_BITS-1:0]                   ar_id_q;
  dma_burst_t                                            ar_burst_q;

  logic                                                  r_valid_q;
  logic         [     AXI_ID_BITS-1:0]                   r_id_q;
  logic         [   AXI_DATA_BITS-1:0]                   r_data_q;
  logic                                                  r_error_q;

  logic         [         CLIENTS-1:0][PENDING_BITS-1:0] pending_q;

  // Per-client read paths
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    bal_dma_rd_split #(
        .BUFFER_BEATS(BUFFER_BEATS)
    ) u_split (
        .clk        (clk),
        .rst_n      (rst_n),
        .live       (live),
        .req_valid  (rd_req_valid[client]),
        .req_ready  (rd_req_ready[client]),
        .req        (rd_req[client]),
        .plan_valid (plan_valid[client]),
        .plan_ready (plan_ready[client]),
        .plan       (plan[client]),
        .burst_valid(burst_valid[client]),
        .burst      (burst[client]),
        .burst_grant(burst_grant[client]),
        .beat_taken (beat_taken[client])
    );

    assign beat_valid[client] = r_valid_q && (r_id_q == AXI_ID_BITS'(client));

    bal_dma_rd_align #(
        .BUFFER_BEATS(BUFFER_BEATS)
    ) u_align (
        .clk       (clk),
        .rst_n     (rst_n),
        .plan_valid(plan_valid[client]),
        .plan_ready(plan_ready[client]),
        .plan      (plan[client]),
        .beat_valid(beat_valid[client]),
        .beat_data (r_data_q),
        .beat_error(r_error_q),
        .beat_taken(beat_taken[client]),
        .rd_valid  (rd_valid[client]),
        .rd_ready  (rd_ready[client]),
        .rd_data   (rd_data[client]),
        .rd_last   (rd_last[client]),
        .rd_error  (rd_error[client])
    );

    // Track accepted requests
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[client] <= '0;
      end else begin
        pending_q[client] <= pending_q[client]
            + PENDING_BITS'(rd_req_valid[client] && rd_req_ready[client])
            - PENDING_BITS'(rd_valid[client] && rd_ready[client] && rd_last[client]);
      end
    end

  end

  // Grant one burst a cycle while the address slot frees up
  assign issue_ok      = !halt && (outstanding_q < OUTSTANDING_BITS'(AXI_OUTSTANDING))
                         && (!ar_valid_q || m_axi_arready);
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
    granted = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (burst_grant[client]) granted = granted | burst[client];
    end
  end

  // Hold the address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_burst_q <= '0;
    end else if (burst_grant != '0) begin
      ar_valid_q <= 1'b1;
      ar_burst_q <= granted;
      for (int client = 0; client < CLIENTS; client++) begin
        if (burst_grant[client]) ar_id_q <= AXI_ID_BITS'(client);
      end
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_araddr  = {ar_burst_q.beat_addr, {BYTE_OFFSET_BITS{1'b0}}};
  assign m_axi_arlen   = 8'(ar_burst_q.len);

  // Count outstanding bursts
  assign burst_done = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if ((burst_grant != '0) != burst_done) begin
      outstanding_q <= burst_done ? outstanding_q - 1'b1 : outstanding_q + 1'b1;
    end
  end

  // Register the R channel, which never stalls because every beat has buffer space
  assign m_axi_rready = live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_error_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
      if (m_axi_rvalid && m_axi_rready) begin
        r_id_q    <= m_axi_rid;
        r_error_q <= (m_axi_rresp != 2'b00);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) r_data_q <= m_axi_rdata;
  end

  assign idle = (outstanding_q == '0) && !ar_valid_q;

endmodule
