// DMA unit testbench

module bal_dma_tb;

  import bal_pkg::*;

  parameter int unsigned CLIENTS = 4;

  localparam int unsigned BEAT_BYTES = AXI_BEAT_BYTES;
  localparam int unsigned MAX_IDS = 1 << AXI_ID_BITS;
  localparam longint unsigned REGION_BYTES = 64'h10_0000;
  localparam longint unsigned PAGE_BYTES = 64'h1000;
  localparam int unsigned RANGES_PER_REGION = 2;
  localparam int unsigned PRINT_LIMIT = 20;
  localparam int unsigned SIZE_MIXED = 0;
  localparam int unsigned SIZE_STREAM = 1;
  localparam real THROUGHPUT_TARGET = 0.9;

  typedef struct {
    longint unsigned addr;
    int unsigned     bytes;
    bit              error;
    int unsigned     beat;
  } rd_expect_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     bytes;
    int unsigned     seed;
    bit              error;
  } wr_item_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     bytes;
  } buffer_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_cycle;
  } slave_read_t;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     id;
  } slave_aw_t;

  typedef struct {
    logic [AXI_DATA_BITS-1:0] data;
    logic [AXI_STRB_BITS-1:0] strobe;
    logic                     last;
  } slave_w_t;

  typedef struct {
    bit              error;
    longint unsigned ready_cycle;
  } slave_b_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;

  // DUT ports
  logic                                            clk;
  logic                                            rst_n;
  logic                                            halt;
  logic                                            idle;
  logic     [      CLIENTS-1:0]                    rd_req_valid;
  logic     [      CLIENTS-1:0]                    rd_req_ready;
  dma_req_t [      CLIENTS-1:0]                    rd_req;
  logic     [      CLIENTS-1:0]                    rd_valid;
  logic     [      CLIENTS-1:0]                    rd_ready;
  logic     [      CLIENTS-1:0][AXI_DATA_BITS-1:0] rd_data;
  logic     [      CLIENTS-1:0]                    rd_last;
  logic     [      CLIENTS-1:0]                    rd_error;
  logic     [      CLIENTS-1:0]                    wr_req_valid;
  logic     [      CLIENTS-1:0]                    wr_req_ready;
  dma_req_t [      CLIENTS-1:0]                    wr_req;
  logic     [      CLIENTS-1:0]                    wr_valid;
  logic     [      CLIENTS-1:0]                    wr_ready;
  logic     [      CLIENTS-1:0][AXI_DATA_BITS-1:0] wr_data;
  logic     [      CLIENTS-1:0]                    wr_last;
  logic     [      CLIENTS-1:0]                    wr_done;
  logic     [      CLIENTS-1:0]                    wr_error;
  logic                                            m_axi_awvalid;
  logic                                            m_axi_awready;
  logic     [  AXI_ID_BITS-1:0]                    m_axi_awid;
  logic     [AXI_ADDR_BITS-1:0]                    m_axi_awaddr;
  logic     [              7:0]                    m_axi_awlen;
  logic     [              2:0]                    m_axi_awsize;
  logic     [              1:0]                    m_axi_awburst;
  logic     [              3:0]                    m_axi_awcache;
  logic     [              2:0]                    m_axi_awprot;
  logic                                            m_axi_wvalid;
  logic                                            m_axi_wready;
  logic     [AXI_DATA_BITS-1:0]                    m_axi_wdata;
  logic     [AXI_STRB_BITS-1:0]                    m_axi_wstrb;
  logic                                            m_axi_wlast;
  logic                                            m_axi_bvalid;
  logic                                            m_axi_bready;
  logic     [  AXI_ID_BITS-1:0]                    m_axi_bid;
  logic     [              1:0]                    m_axi_bresp;
  logic                                            m_axi_arvalid;
  logic                                            m_axi_arready;
  logic     [  AXI_ID_BITS-1:0]                    m_axi_arid;
  logic     [AXI_ADDR_BITS-1:0]                    m_axi_araddr;
  logic     [              7:0]                    m_axi_arlen;
  logic     [              2:0]                    m_axi_arsize;
  logic     [              1:0]                    m_axi_arburst;
  logic     [              3:0]                    m_axi_arcache;
  logic     [              2:0]                    m_axi_arprot;
  logic                                            m_axi_rvalid;
  logic                                            m_axi_rready;
  logic     [  AXI_ID_BITS-1:0]                    m_axi_rid;
  logic     [AXI_DATA_BITS-1:0]                    m_axi_rdata;
  logic     [              1:0]                    m_axi_rresp;
  logic                                            m_axi_rlast;

  bal_dma #(
      .CLIENTS(CLIENTS)
  ) u_dut (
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
      .m_axi_bresp  (m_axi_bresp),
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
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Memory model and expected image
  byte unsigned                        mem                  [longint unsigned];
  byte unsigned                        expect_mem           [longint unsigned];
  range_t                              error_ranges         [      $];

  // Slave state
  slave_read_t                         ar_queue             [MAX_IDS]          [$];
  slave_aw_t                           aw_queue             [      $];
  slave_w_t                            w_queue              [      $];
  slave_b_t                            b_queue              [MAX_IDS]          [$];
  bit                                  r_hold;
  bit                                  b_hold;
  int unsigned                         r_hold_id;
  int unsigned                         b_hold_id;
  int unsigned                         slave_rd_outstanding;
  int unsigned                         slave_wr_outstanding;

  // Client state
  rd_expect_t                          rd_expect            [CLIENTS]          [$];
  wr_item_t                            wr_send              [CLIENTS]          [$];
  wr_item_t                            wr_expect            [CLIENTS]          [$];
  buffer_t                             rd_directed          [CLIENTS]          [$];
  buffer_t                             wr_directed          [CLIENTS]          [$];
  wr_item_t                            wr_offered           [CLIENTS];
  int unsigned                         wr_beat              [CLIENTS];
  int unsigned                         rd_budget            [CLIENTS];
  int unsigned                         wr_budget            [CLIENTS];
  int unsigned                         seed_counter;

  // Knobs
  int unsigned                         ar_ready_pct;
  int unsigned                         r_valid_pct;
  int unsigned                         aw_ready_pct;
  int unsigned                         w_ready_pct;
  int unsigned                         b_valid_pct;
  int unsigned                         latency_min;
  int unsigned                         latency_max;
  int unsigned                         rd_ready_pct;
  int unsigned                         wr_valid_pct;
  int unsigned                         req_pct;
  int unsigned                         size_mode;
  int unsigned                         stream_clients;
  int                                  stalled_client;

  // Transfers at the coming edge
  bit                                  fire_rd_req          [CLIENTS];
  bit                                  fire_wr_req          [CLIENTS];
  bit                                  fire_wr              [CLIENTS];
  bit                                  fire_rd              [CLIENTS];
  logic            [AXI_DATA_BITS-1:0] cap_rd_data          [CLIENTS];
  logic                                cap_rd_last          [CLIENTS];
  logic                                cap_rd_error         [CLIENTS];
  bit                                  fire_ar;
  bit                                  fire_r;
  bit                                  fire_aw;
  bit                                  fire_w;
  bit                                  fire_b;
  slave_aw_t                           cap_ar;
  slave_aw_t                           cap_aw;
  slave_w_t                            cap_w;

  // Reset control
  int unsigned                         reset_left;
  int unsigned                         since_reset;

  // Statistics
  longint unsigned                     cycle;
  longint unsigned                     checks;
  longint unsigned                     errors;
  longint unsigned                     ar_bursts;
  longint unsigned                     aw_bursts;
  longint unsigned                     r_beats;
  longint unsigned                     w_beats;
  longint unsigned                     first_r_cycle;
  longint unsigned                     last_r_cycle;
  longint unsigned                     first_w_cycle;
  longint unsigned                     last_w_cycle;
  longint unsigned                     rd_requests_done;
  longint unsigned                     wr_requests_done;
  longint unsigned                     rd_errors_seen;
  longint unsigned                     wr_errors_seen;
  int unsigned                         tests_passed;
  int unsigned                         tests_failed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Record one check
  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= PRINT_LIMIT) $display("[%0d] ERROR: %s", cycle, message);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Give the initial memory contents of an address
  function automatic byte unsigned pattern(longint unsigned addr);
    longint unsigned mixed;
    mixed = addr * 64'h9E37_79B9_7F4A_7C15;
    mixed = mixed ^ (mixed >> 29);
    return mixed[7:0] ^ mixed[47:40];
  endfunction

  function automatic byte unsigned mem_byte(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return pattern(addr);
  endfunction

  function automatic byte unsigned write_byte(int unsigned seed, int unsigned index);
    return pattern({seed, index});
  endfunction

  function automatic bit error_hit(longint unsigned lo, longint unsigned hi);
    foreach (error_ranges[i]) begin
      if (lo <= error_ranges[i].hi && error_ranges[i].lo <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned beat_floor(longint unsigned addr);
    return addr & ~longint'(BEAT_BYTES - 1);
  endfunction

  function automatic longint unsigned region_base(int unsigned client, bit is_write);
    if (is_write) return 64'hFFFF_FF00_0000_0000 + longint'(client) * 64'h1000_0000;
    return 64'h0000_0004_0000_0000 + longint'(client) * 64'h1000_0000;
  endfunction

  function automatic int unsigned client_beats(int unsigned bytes);
    return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // Pick a random buffer
  function automatic buffer_t choose_buffer(int unsigned client, bit is_write);
    buffer_t         buffer;
    longint unsigned base;
    longint unsigned offset;
    int unsigned     kind;
    range_t          target;
    base = region_base(client, is_write);
    kind = $urandom_range(99, 0);
    if (size_mode == SIZE_STREAM) begin
      buffer.bytes = 4096;
      offset = longint'($urandom_range(200, 0)) * PAGE_BYTES + longint'($urandom_range(31, 0));
    end else if (kind < 12) begin
      buffer.bytes = 1;
      offset       = longint'($urandom_range(900000, 0));
    end else if (kind < 30) begin
      buffer.bytes = $urandom_range(64, 1);
      offset       = longint'($urandom_range(900000, 0));
    end else if (kind < 40) begin
      buffer.bytes = 512;
      offset       = longint'($urandom_range(1700, 0)) * 512;
    end else if (kind < 55) begin
      buffer.bytes = $urandom_range(1200, 2);
      offset = longint'($urandom_range(200, 1)) * PAGE_BYTES -
          longint'($urandom_range(buffer.bytes - 1, 1));
    end else if (kind < 85) begin
      buffer.bytes = $urandom_range(3000, 65);
      offset       = longint'($urandom_range(900000, 0));
    end else if (kind < 90) begin
      buffer.bytes = $urandom_range(12000, 3000);
      offset       = longint'($urandom_range(900000, 0));
    end else begin
      target       = error_ranges[(is_write ? CLIENTS : 0) * RANGES_PER_REGION
                                  + client * RANGES_PER_REGION
                                  + $urandom_range(RANGES_PER_REGION-1, 0)];
      buffer.bytes = $urandom_range(300, 1);
      offset = target.lo - base - longint'($urandom_range(200, 0));
    end
    buffer.addr = base + offset;
    return buffer;
  endfunction

  // Mark bytes of an unfinished write as either old or new
  function automatic void forgive_write(wr_item_t item);
    for (int unsigned index = 0; index < item.bytes; index++) begin
      longint unsigned addr;
      addr = item.addr + longint'(index);
      if (mem.exists(addr)) expect_mem[addr] = mem[addr];
      else if (expect_mem.exists(addr)) expect_mem.delete(addr);
    end
  endfunction

  // Drop transactions on reset
  function automatic void enter_reset();
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      foreach (wr_expect[client][i]) forgive_write(wr_expect[client][i]);
      rd_expect[client].delete();
      wr_expect[client].delete();
      wr_send[client].delete();
      wr_beat[client]  = 0;
      wr_valid[client] = 1'b0;
    end
    for (int unsigned id = 0; id < MAX_IDS; id++) begin
      ar_queue[id].delete();
      b_queue[id].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    r_hold               = 1'b0;
    b_hold               = 1'b0;
    m_axi_rvalid         = 1'b0;
    m_axi_bvalid         = 1'b0;
    slave_rd_outstanding = 0;
    slave_wr_outstanding = 0;
  endfunction

  // Check one read beat
  function automatic void check_read_beat(int unsigned client);
    rd_expect_t  expected;
    int unsigned beats;
    bit          data_ok;
    check(rd_expect[client].size() > 0, $sformatf(
          "client %0d read beat with no open request", client));
    if (rd_expect[client].size() == 0) return;
    expected = rd_expect[client][0];
    beats    = client_beats(expected.bytes);
    data_ok  = 1'b1;
    if (!expected.error) begin
      for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
        int unsigned  index;
        byte unsigned want;
        index = expected.beat * BEAT_BYTES + lane;
        want  = (index < expected.bytes) ? mem_byte(expected.addr + longint'(index)) : 8'h00;
        if (cap_rd_data[client][8*lane+:8] != want) data_ok = 1'b0;
      end
    end
    check(data_ok, $sformatf(
          "client %0d read data, addr %h bytes %0d beat %0d",
          client,
          expected.addr,
          expected.bytes,
          expected.beat
          ));
    check(cap_rd_last[client] == (expected.beat == beats - 1), $sformatf(
          "client %0d read last, addr %h bytes %0d beat %0d",
          client,
          expected.addr,
          expected.bytes,
          expected.beat
          ));
    if (expected.beat == beats - 1) begin
      check(cap_rd_error[client] == expected.error, $sformatf(
            "client %0d read error flag %0b, addr %h bytes %0d",
            client,
            cap_rd_error[client],
            expected.addr,
            expected.bytes
            ));
      rd_errors_seen += longint'(cap_rd_error[client]);
      rd_requests_done++;
      void'(rd_expect[client].pop_front());
    end else begin
      rd_expect[client][0].beat++;
    end
  endfunction

  // Apply complete write bursts
  function automatic void slave_apply_writes();
    while (aw_queue.size() > 0 && w_queue.size() > aw_queue[0].len) begin
      slave_aw_t burst;
      slave_b_t  response;
      burst = aw_queue.pop_front();
      for (int unsigned beat = 0; beat <= burst.len; beat++) begin
        slave_w_t w;
        w = w_queue.pop_front();
        check(w.last == (beat == burst.len), $sformatf("wlast on beat %0d of %0d", beat, burst.len
              ));
        for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
          if (w.strobe[lane]) begin
            mem[burst.addr+longint'(beat*BEAT_BYTES+lane)] = w.data[8*lane+:8];
          end
        end
      end
      response.error =
          error_hit(burst.addr, burst.addr + longint'((burst.len + 1) * BEAT_BYTES) - 1);
      response.ready_cycle = cycle + longint'($urandom_range(latency_max, latency_min));
      b_queue[burst.id].push_back(response);
    end
  endfunction

  function automatic void check_burst(string kind, slave_aw_t burst);
    check(burst.len < AXI_BURST_BEATS_MAX, $sformatf("%s burst of %0d beats", kind, burst.len + 1));
    check((burst.addr % PAGE_BYTES) + longint'((burst.len + 1) * BEAT_BYTES) <= PAGE_BYTES,
          $sformatf("%s burst at %h crosses 4 KiB", kind, burst.addr));
    check(burst.id < CLIENTS, $sformatf("%s ID %0d", kind, burst.id));
  endfunction

  // Act on the last edge's transfers
  function automatic void take_transfers();
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (fire_rd_req[client]) begin
        rd_expect_t expected;
        expected.addr = rd_req[client].addr;
        expected.bytes = int'(rd_req[client].bytes);
        expected.error = error_hit(
            beat_floor(
                expected.addr
            ),
            beat_floor(
                expected.addr + longint'(expected.bytes) - 1) + BEAT_BYTES - 1
        );
        expected.beat = 0;
        rd_expect[client].push_back(expected);
        rd_req_valid[client] = 1'b0;
      end
      if (fire_wr_req[client]) begin
        wr_item_t item;
        item = wr_offered[client];
        for (int unsigned index = 0; index < item.bytes; index++) begin
          expect_mem[item.addr+longint'(index)] = write_byte(item.seed, index);
        end
        wr_expect[client].push_back(item);
        wr_send[client].push_back(item);
        wr_req_valid[client] = 1'b0;
      end
      if (fire_wr[client]) begin
        wr_valid[client] = 1'b0;
        if (wr_beat[client] == client_beats(wr_send[client][0].bytes) - 1) begin
          wr_beat[client] = 0;
          void'(wr_send[client].pop_front());
        end else begin
          wr_beat[client]++;
        end
      end
      if (fire_rd[client]) check_read_beat(client);
      if (wr_done[client]) begin
        check(wr_expect[client].size() > 0, $sformatf("client %0d done with no open write", client
              ));
        if (wr_expect[client].size() > 0) begin
          check(wr_error[client] == wr_expect[client][0].error, $sformatf(
                "client %0d write error flag %0b, addr %h bytes %0d",
                client,
                wr_error[client],
                wr_expect[client][0].addr,
                wr_expect[client][0].bytes
                ));
          wr_errors_seen += longint'(wr_error[client]);
          wr_requests_done++;
          void'(wr_expect[client].pop_front());
        end
      end
    end

    if (fire_ar) begin
      slave_read_t burst;
      check_burst("read", cap_ar);
      burst.addr        = cap_ar.addr;
      burst.len         = cap_ar.len;
      burst.beat        = 0;
      burst.ready_cycle = cycle + longint'($urandom_range(latency_max, latency_min));
      ar_queue[cap_ar.id%MAX_IDS].push_back(burst);
      slave_rd_outstanding++;
      check(slave_rd_outstanding <= AXI_OUTSTANDING, "more than 16 reads outstanding");
      ar_bursts++;
    end
    if (fire_r) begin
      r_hold = 1'b0;
      r_beats++;
      if (first_r_cycle == 0) first_r_cycle = cycle;
      last_r_cycle = cycle;
      if (ar_queue[r_hold_id][0].beat == ar_queue[r_hold_id][0].len) begin
        void'(ar_queue[r_hold_id].pop_front());
        slave_rd_outstanding--;
      end else begin
        ar_queue[r_hold_id][0].beat++;
      end
    end
    if (fire_aw) begin
      check_burst("write", cap_aw);
      aw_queue.push_back(cap_aw);
      slave_wr_outstanding++;
      check(slave_wr_outstanding <= AXI_OUTSTANDING, "more than 16 writes outstanding");
      aw_bursts++;
    end
    if (fire_w) begin
      w_queue.push_back(cap_w);
      w_beats++;
      if (first_w_cycle == 0) first_w_cycle = cycle;
      last_w_cycle = cycle;
    end
    if (fire_b) begin
      b_hold = 1'b0;
      void'(b_queue[b_hold_id].pop_front());
      slave_wr_outstanding--;
    end
    slave_apply_writes();
  endfunction

  // Drive clients and slave
  function automatic void drive_inputs();
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      bit active;
      active = (size_mode != SIZE_STREAM) || (client < stream_clients);

      // Offer read requests, always while in reset
      if (!rd_req_valid[client] && ((rd_budget[client] > 0 && active && chance(
              req_pct
          )) || !rst_n)) begin
        buffer_t buffer;
        if (rd_directed[client].size() > 0) buffer = rd_directed[client].pop_front();
        else buffer = choose_buffer(client, 1'b0);
        rd_req[client].addr  = buffer.addr;
        rd_req[client].bytes = DMA_BYTES_BITS'(buffer.bytes);
        rd_req_valid[client] = 1'b1;
        if (rd_budget[client] > 0) rd_budget[client]--;
      end
      rd_ready[client] = chance(rd_ready_pct) && (int'(client) != stalled_client);

      // Offer write requests
      if (!wr_req_valid[client] && wr_send[client].size() < 4
          && ((wr_budget[client] > 0 && active && chance(
              req_pct
          )) || !rst_n)) begin
        buffer_t buffer;
        if (wr_directed[client].size() > 0) buffer = wr_directed[client].pop_front();
        else buffer = choose_buffer(client, 1'b1);
        seed_counter++;
        wr_offered[client].addr = buffer.addr;
        wr_offered[client].bytes = buffer.bytes;
        wr_offered[client].seed = seed_counter;
        wr_offered[client].error = error_hit(
            beat_floor(
                buffer.addr
            ),
            beat_floor(
                buffer.addr + longint'(buffer.bytes) - 1) + BEAT_BYTES - 1
        );
        wr_req[client].addr = buffer.addr;
        wr_req[client].bytes = DMA_BYTES_BITS'(buffer.bytes);
        wr_req_valid[client] = 1'b1;
        if (wr_budget[client] > 0) wr_budget[client]--;
      end

      // Supply write data, random past the end of the buffer
      if (!wr_valid[client] && wr_send[client].size() > 0 && chance(
              wr_valid_pct
          ) && (int'(client) != stalled_client)) begin
        wr_item_t item;
        item = wr_send[client][0];
        for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
          int unsigned index;
          index = wr_beat[client] * BEAT_BYTES + lane;
          wr_data[client][8*lane+:8] = (index < item.bytes) ? write_byte(item.seed, index) :
              8'($urandom);
        end
        wr_last[client]  = (wr_beat[client] == client_beats(item.bytes) - 1);
        wr_valid[client] = 1'b1;
      end
    end

    // Drive slave address and data ready
    m_axi_arready = chance(ar_ready_pct);
    m_axi_awready = chance(aw_ready_pct);
    m_axi_wready  = chance(w_ready_pct);

    // Return read beats
    if (!r_hold) begin
      int unsigned candidates[$];
      m_axi_rvalid = 1'b0;
      for (int unsigned id = 0; id < MAX_IDS; id++) begin
        if (ar_queue[id].size() > 0 && ar_queue[id][0].ready_cycle <= cycle)
          candidates.push_back(id);
      end
      if (candidates.size() > 0 && chance(r_valid_pct)) begin
        slave_read_t     burst;
        longint unsigned addr;
        r_hold_id = candidates[$urandom_range(candidates.size()-1, 0)];
        burst     = ar_queue[r_hold_id][0];
        addr      = burst.addr + longint'(burst.beat * BEAT_BYTES);
        for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
          m_axi_rdata[8*lane+:8] = mem_byte(addr + longint'(lane));
        end
        m_axi_rid    = AXI_ID_BITS'(r_hold_id);
        m_axi_rresp  = error_hit(addr, addr + BEAT_BYTES - 1) ? 2'b10 : 2'b00;
        m_axi_rlast  = (burst.beat == burst.len);
        m_axi_rvalid = 1'b1;
        r_hold       = 1'b1;
      end
    end

    // Return write responses
    if (!b_hold) begin
      int unsigned candidates[$];
      m_axi_bvalid = 1'b0;
      for (int unsigned id = 0; id < MAX_IDS; id++) begin
        if (b_queue[id].size() > 0 && b_queue[id][0].ready_cycle <= cycle) candidates.push_back(id);
      end
      if (candidates.size() > 0 && chance(b_valid_pct)) begin
        b_hold_id    = candidates[$urandom_range(candidates.size()-1, 0)];
        m_axi_bid    = AXI_ID_BITS'(b_hold_id);
        m_axi_bresp  = b_queue[b_hold_id][0].error ? 2'b10 : 2'b00;
        m_axi_bvalid = 1'b1;
        b_hold       = 1'b1;
      end
    end
  endfunction

  // Capture the coming transfers
  function automatic void sample_transfers();
    bit open;
    open = rst_n;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      fire_rd_req[client]  = open && rd_req_valid[client] && rd_req_ready[client];
      fire_wr_req[client]  = open && wr_req_valid[client] && wr_req_ready[client];
      fire_wr[client]      = open && wr_valid[client] && wr_ready[client];
      fire_rd[client]      = open && rd_valid[client] && rd_ready[client];
      cap_rd_data[client]  = rd_data[client];
      cap_rd_last[client]  = rd_last[client];
      cap_rd_error[client] = rd_error[client];
      if (since_reset <= 1) begin
        check(!fire_rd_req[client] && !fire_wr_req[client] && !fire_wr[client], $sformatf(
              "client %0d transfer in the first cycle after reset", client));
      end
    end
    fire_ar      = open && m_axi_arvalid && m_axi_arready;
    cap_ar.addr  = m_axi_araddr;
    cap_ar.len   = int'(m_axi_arlen);
    cap_ar.id    = int'(m_axi_arid);
    fire_r       = open && m_axi_rvalid && m_axi_rready;
    fire_aw      = open && m_axi_awvalid && m_axi_awready;
    cap_aw.addr  = m_axi_awaddr;
    cap_aw.len   = int'(m_axi_awlen);
    cap_aw.id    = int'(m_axi_awid);
    fire_w       = open && m_axi_wvalid && m_axi_wready;
    cap_w.data   = m_axi_wdata;
    cap_w.strobe = m_axi_wstrb;
    cap_w.last   = m_axi_wlast;
    fire_b       = open && m_axi_bvalid && m_axi_bready;
    if (rst_n && since_reset >= 2) begin
      check(m_axi_rready && m_axi_bready, "rready or bready dropped");
    end
  endfunction

  // Step on falling edges
  always @(negedge clk) begin
    cycle++;
    if (rst_n) take_transfers();
    if (reset_left > 0) begin
      if (rst_n) enter_reset();
      rst_n = 1'b0;
      reset_left--;
      since_reset = 0;
    end else if (!rst_n) begin
      rst_n = 1'b1;
    end else begin
      since_reset++;
    end
    drive_inputs();
    sample_transfers();
  end

  function automatic bit drained();
    if (!idle) return 1'b0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (rd_budget[client] != 0 || wr_budget[client] != 0) return 1'b0;
      if (rd_req_valid[client] || wr_req_valid[client]) return 1'b0;
      if (rd_expect[client].size() != 0 || wr_expect[client].size() != 0) return 1'b0;
      if (wr_send[client].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drained(int unsigned max_cycles);
    int unsigned waited;
    waited = 0;
    while (!drained() && waited < max_cycles) begin
      @(negedge clk);
      waited++;
    end
    check(drained(), $sformatf("traffic did not drain within %0d cycles", max_cycles));
    for (int unsigned id = 0; id < MAX_IDS; id++) begin
      check(ar_queue[id].size() == 0 && b_queue[id].size() == 0,
            "slave still holds bursts at idle");
    end
    check(aw_queue.size() == 0 && w_queue.size() == 0, "slave holds write data at idle");
  endtask

  // Compare the written image
  task automatic compare_image(string name);
    longint unsigned bad;
    bad = 0;
    foreach (mem[addr]) begin
      if (!expect_mem.exists(addr) || expect_mem[addr] != mem[addr]) bad++;
    end
    foreach (expect_mem[addr]) begin
      if (!mem.exists(addr)) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d bytes differ from the expected image", name, bad));
    $display("[%0d]   %s: image of %0d bytes compared, %0d differ", cycle, name, expect_mem.size(),
             bad);
  endtask

  task automatic set_knobs(bit stress);
    if (stress) begin
      ar_ready_pct = $urandom_range(100, 30);
      r_valid_pct  = $urandom_range(100, 40);
      aw_ready_pct = $urandom_range(100, 30);
      w_ready_pct  = $urandom_range(100, 30);
      b_valid_pct  = $urandom_range(100, 30);
      latency_min  = $urandom_range(8, 1);
      latency_max  = latency_min + $urandom_range(80, 0);
      rd_ready_pct = $urandom_range(100, 20);
      wr_valid_pct = $urandom_range(100, 20);
      req_pct      = $urandom_range(100, 10);
    end else begin
      ar_ready_pct = 100;
      r_valid_pct  = 100;
      aw_ready_pct = 100;
      w_ready_pct  = 100;
      b_valid_pct  = 100;
      latency_min  = 20;
      latency_max  = 40;
      rd_ready_pct = 100;
      wr_valid_pct = 100;
      req_pct      = 100;
    end
    $display(
        "[%0d]   knobs: ar %0d r %0d aw %0d w %0d b %0d latency %0d-%0d client rd %0d wr %0d req %0d",
        cycle, ar_ready_pct, r_valid_pct, aw_ready_pct, w_ready_pct, b_valid_pct, latency_min,
        latency_max, rd_ready_pct, wr_valid_pct, req_pct);
  endtask

  task automatic set_budget(int unsigned reads, int unsigned writes);
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      rd_budget[client] = reads;
      wr_budget[client] = writes;
    end
  endtask

  task automatic finish_test(string name, longint unsigned errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("[%0d] PASS %s (%0d checks so far)", cycle, name, checks);
    end else begin
      tests_failed++;
      $display("[%0d] FAIL %s (%0d errors)", cycle, name, errors - errors_before);
    end
  endtask

  // Directed corner sizes and offsets
  int unsigned corner_sizes  [11] = '{31, 32, 33, 63, 64, 65, 511, 512, 513, 4096, 4097};
  int unsigned corner_offsets[ 5] = '{0, 1, 17, 31, 32 * 15 + 5};

  // Directed corner buffers
  task automatic test_directed();
    longint unsigned errors_before;
    errors_before = errors;
    $display("[%0d] TEST directed corners", cycle);
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      for (int unsigned pass = 0; pass < 2; pass++) begin
        longint unsigned base;
        buffer_t         buffer;
        base = region_base(client, pass == 1) + 64'h8_0000;
        for (int unsigned offset = 0; offset < BEAT_BYTES; offset++) begin
          buffer.addr  = base + longint'(offset * 97);
          buffer.bytes = 1;
          if (pass == 0) rd_directed[client].push_back(buffer);
          else wr_directed[client].push_back(buffer);
        end
        foreach (corner_sizes[i]) begin
          foreach (corner_offsets[j]) begin
            buffer.addr  = base + 64'h1_0000 + longint'(i * 64'h2000) + longint'(corner_offsets[j]);
            buffer.bytes = corner_sizes[i];
            if (pass == 0) rd_directed[client].push_back(buffer);
            else wr_directed[client].push_back(buffer);
          end
        end
        buffer.addr  = base + 64'h3_0000 + 7;
        buffer.bytes = 65535;
        if (pass == 0) rd_directed[client].push_back(buffer);
        else wr_directed[client].push_back(buffer);
        buffer.addr  = base + 64'h5_0000 - 1;
        buffer.bytes = 2;
        if (pass == 0) rd_directed[client].push_back(buffer);
        else wr_directed[client].push_back(buffer);
      end
      rd_budget[client] = rd_directed[client].size();
      wr_budget[client] = wr_directed[client].size();
    end
    set_knobs(1'b1);
    wait_drained(400000);
    compare_image("directed");
    finish_test("directed corners", errors_before);
  endtask

  task automatic test_random(int unsigned rounds, int unsigned requests);
    longint unsigned errors_before;
    errors_before = errors;
    $display("[%0d] TEST random traffic, %0d rounds of %0d requests per client and direction",
             cycle, rounds, requests);
    for (int unsigned round = 0; round < rounds; round++) begin
      set_knobs(1'b1);
      set_budget(requests, requests);
      wait_drained(600000);
      $display("[%0d]   round %0d: %0d reads and %0d writes finished, %0d and %0d with errors",
               cycle, round, rd_requests_done, wr_requests_done, rd_errors_seen, wr_errors_seen);
    end
    compare_image("random");
    check(rd_errors_seen > 0 && wr_errors_seen > 0, "error responses were never exercised");
    finish_test("random traffic", errors_before);
  endtask

  // Random traffic with halt pulses
  task automatic test_halt_pulses(int unsigned requests);
    longint unsigned errors_before;
    int unsigned     waited;
    errors_before = errors;
    $display("[%0d] TEST halt pulses under traffic", cycle);
    set_knobs(1'b1);
    set_budget(requests, requests);
    waited = 0;
    while (!drained() && waited < 600000) begin
      repeat ($urandom_range(300, 20)) @(negedge clk);
      halt = 1'b1;
      repeat ($urandom_range(200, 1)) @(negedge clk);
      halt = 1'b0;
      waited += 500;
    end
    wait_drained(600000);
    compare_image("halt pulses");
    finish_test("halt pulses", errors_before);
  endtask

  // Halt holds new bursts
  task automatic test_halt_hold();
    longint unsigned errors_before;
    longint unsigned ar_at_halt;
    longint unsigned aw_at_halt;
    longint unsigned rd_done_at_halt;
    longint unsigned wr_done_at_halt;
    errors_before = errors;
    $display("[%0d] TEST halt holds requests", cycle);
    set_knobs(1'b1);
    set_budget(40, 40);
    repeat (400) @(negedge clk);
    halt = 1'b1;
    while (m_axi_arvalid || m_axi_awvalid) @(negedge clk);
    repeat (2) @(negedge clk);
    ar_at_halt = ar_bursts;
    aw_at_halt = aw_bursts;
    repeat (3000) @(negedge clk);
    check(ar_bursts == ar_at_halt && aw_bursts == aw_at_halt, "bursts issued during halt");
    check(slave_rd_outstanding == 0 && slave_wr_outstanding == 0,
          "issued bursts did not complete during halt");
    check(idle, "not idle once the bursts issued before halt completed");
    rd_done_at_halt = rd_requests_done;
    wr_done_at_halt = wr_requests_done;
    repeat (200) @(negedge clk);
    check(rd_requests_done == rd_done_at_halt && wr_requests_done == wr_done_at_halt,
          "requests finished while halted");
    $display("[%0d]   halted with %0d reads and %0d writes open", cycle, open_reads(),
             open_writes());
    halt = 1'b0;
    wait_drained(600000);
    check(idle, "not idle after halt released and traffic drained");
    compare_image("halt hold");
    finish_test("halt hold", errors_before);
  endtask

  function automatic int unsigned open_reads();
    int unsigned total;
    total = 0;
    for (int unsigned client = 0; client < CLIENTS; client++) total += rd_expect[client].size();
    return total;
  endfunction

  function automatic int unsigned open_writes();
    int unsigned total;
    total = 0;
    for (int unsigned client = 0; client < CLIENTS; client++) total += wr_expect[client].size();
    return total;
  endfunction

  // A client that stops taking or giving data holds up nobody else
  task automatic test_stalled_client();
    longint unsigned errors_before;
    int unsigned     waited;
    bit              others_done;
    errors_before = errors;
    $display("[%0d] TEST stalled client", cycle);
    set_knobs(1'b1);
    size_mode      = SIZE_STREAM;
    stream_clients = CLIENTS;
    stalled_client = 0;
    set_budget(12, 12);
    waited = 0;
    others_done = 1'b0;
    while (!others_done && waited < 200000) begin
      @(negedge clk);
      waited++;
      others_done = 1'b1;
      for (int unsigned client = 1; client < CLIENTS; client++) begin
        if (rd_budget[client] != 0 || wr_budget[client] != 0 || rd_expect[client].size() != 0
            || wr_expect[client].size() != 0 || rd_req_valid[client] || wr_req_valid[client]) begin
          others_done = 1'b0;
        end
      end
    end
    check(others_done, "other clients did not finish while client 0 was stalled");
    check(rd_expect[0].size() > 0 && wr_expect[0].size() > 0, "stalled client had nothing open");
    $display("[%0d]   others finished in %0d cycles, client 0 holds %0d reads and %0d writes",
             cycle, waited, rd_expect[0].size(), wr_expect[0].size());
    stalled_client = -1;
    wait_drained(600000);
    size_mode = SIZE_MIXED;
    compare_image("stalled client");
    finish_test("stalled client", errors_before);
  endtask

  // Reset in the middle of traffic
  task automatic test_reset(int unsigned resets);
    longint unsigned errors_before;
    errors_before = errors;
    $display("[%0d] TEST reset under traffic", cycle);
    for (int unsigned round = 0; round < resets; round++) begin
      set_knobs(1'b1);
      set_budget(60, 60);
      repeat ($urandom_range(3000, 100)) @(negedge clk);
      $display("[%0d]   reset %0d with %0d reads and %0d writes open", cycle, round, open_reads(),
               open_writes());
      for (int unsigned client = 0; client < CLIENTS; client++) begin
        rd_budget[client] = 0;
        wr_budget[client] = 0;
      end
      reset_left = $urandom_range(4, 1);
      @(negedge clk);
      while (!rst_n) @(negedge clk);
      set_budget(30, 30);
      wait_drained(600000);
      compare_image($sformatf("reset %0d", round));
    end
    finish_test("reset under traffic", errors_before);
  endtask

  // Streaming bus use
  task automatic test_throughput(bit reads, bit writes, int unsigned clients,
                                 int unsigned requests);
    longint unsigned errors_before;
    real             read_rate;
    real             write_rate;
    string           name;
    errors_before = errors;
    if (reads && writes) name = "read and write";
    else if (writes) name = "write";
    else name = "read";
    name = $sformatf("%s throughput, %0d of %0d clients streaming", name, clients, CLIENTS);
    $display("[%0d] TEST %s", cycle, name);
    set_knobs(1'b0);
    size_mode      = SIZE_STREAM;
    stream_clients = clients;
    first_r_cycle  = 0;
    first_w_cycle  = 0;
    r_beats        = 0;
    w_beats        = 0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      rd_budget[client] = (reads && client < clients) ? requests : 0;
      wr_budget[client] = (writes && client < clients) ? requests : 0;
    end
    wait_drained(600000);
    if (reads) begin
      read_rate = real'(r_beats) / real'(last_r_cycle - first_r_cycle + 1);
      $display("[%0d]   R channel: %0d beats, %.4f beats per cycle", cycle, r_beats, read_rate);
      if (clients > 1) begin
        check(read_rate >= THROUGHPUT_TARGET, $sformatf(
              "%s: read %.3f below %.2f beats per cycle", name, read_rate, THROUGHPUT_TARGET));
      end
    end
    if (writes) begin
      write_rate = real'(w_beats) / real'(last_w_cycle - first_w_cycle + 1);
      $display("[%0d]   W channel: %0d beats, %.4f beats per cycle", cycle, w_beats, write_rate);
      if (clients > 1) begin
        check(write_rate >= THROUGHPUT_TARGET, $sformatf(
              "%s: write %.3f below %.2f beats per cycle", name, write_rate, THROUGHPUT_TARGET));
      end
      compare_image(name);
    end
    size_mode = SIZE_MIXED;
    finish_test(name, errors_before);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("[0] DMA unit test, %0d clients, seed %0d", CLIENTS, seed);

    // Draw the error ranges
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned client = 0; client < CLIENTS; client++) begin
        for (int unsigned index = 0; index < RANGES_PER_REGION; index++) begin
          range_t range;
          range.lo = region_base(client, pass == 1) + 64'h1_0000 +
              longint'($urandom_range(800000, 0));
          range.hi = range.lo + longint'($urandom_range(96, 1)) - 1;
          error_ranges.push_back(range);
        end
      end
    end

    rst_n          = 1'b0;
    halt           = 1'b0;
    rd_req_valid   = '0;
    rd_req         = '0;
    rd_ready       = '0;
    wr_req_valid   = '0;
    wr_req         = '0;
    wr_valid       = '0;
    wr_data        = '0;
    wr_last        = '0;
    m_axi_awready  = 1'b0;
    m_axi_wready   = 1'b0;
    m_axi_bvalid   = 1'b0;
    m_axi_bid      = '0;
    m_axi_bresp    = '0;
    m_axi_arready  = 1'b0;
    m_axi_rvalid   = 1'b0;
    m_axi_rid      = '0;
    m_axi_rdata    = '0;
    m_axi_rresp    = '0;
    m_axi_rlast    = 1'b0;
    size_mode      = SIZE_MIXED;
    stalled_client = -1;
    set_knobs(1'b1);
    set_budget(0, 0);
    reset_left = 3;

    repeat (8) @(negedge clk);
    test_directed();
    test_random(3, 80);
    test_halt_pulses(80);
    test_halt_hold();
    test_stalled_client();
    test_reset(4);
    test_throughput(1'b1, 1'b0, CLIENTS, 32);
    test_throughput(1'b0, 1'b1, CLIENTS, 32);
    test_throughput(1'b1, 1'b1, CLIENTS, 32);
    test_throughput(1'b1, 1'b0, 2, 32);
    test_throughput(1'b0, 1'b1, 2, 32);
    test_throughput(1'b1, 1'b0, 1, 48);
    test_throughput(1'b0, 1'b1, 1, 48);

    $display("[%0d] %0d checks, %0d errors, %0d read and %0d write requests finished", cycle,
             checks, errors, rd_requests_done, wr_requests_done);
    $display("RESULT: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "DMA unit test failed");
    $finish;
  end

endmodule
