// AXI4 memory model

module bal_tb_axi_mem
  import bal_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [  3:0] m_axi_awid,
    input  logic [ 63:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic [  2:0] m_axi_awsize,
    input  logic [  1:0] m_axi_awburst,
    input  logic [  3:0] m_axi_awcache,
    input  logic [  2:0] m_axi_awprot,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    input  logic [255:0] m_axi_wdata,
    input  logic [ 31:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    output logic [  3:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp,
    input  logic         m_axi_arvalid,
    output logic         m_axi_arready,
    input  logic [  3:0] m_axi_arid,
    input  logic [ 63:0] m_axi_araddr,
    input  logic [  7:0] m_axi_arlen,
    input  logic [  2:0] m_axi_arsize,
    input  logic [  1:0] m_axi_arburst,
    input  logic [  3:0] m_axi_arcache,
    input  logic [  2:0] m_axi_arprot,
    output logic         m_axi_rvalid,
    input  logic         m_axi_rready,
    output logic [  3:0] m_axi_rid,
    output logic [255:0] m_axi_rdata,
    output logic [  1:0] m_axi_rresp,
    output logic         m_axi_rlast
);

  localparam int unsigned OUTSTANDING_MAX = 16;
  localparam int unsigned W_BUFFER_BEATS = 48;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    int unsigned serial;
    logic [3:0]  id;
    logic [63:0] addr;
    int          len;
    int          beat;
    longint      ready_cycle;
    bit          error;
  } read_burst_t;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] addr;
    int          len;
    int          beat;
    int          stage;
    longint      aw_cycle;
    longint      ready_cycle;
    bit          error;
  } write_burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } write_beat_t;

  read_burst_t  read_queue[$];
  write_burst_t write_wait[$];
  write_burst_t write_done[$];
  write_beat_t  write_beats[$];
  int unsigned  read_serial;
  int unsigned  read_current;
  int unsigned  write_current;
  logic [63:0]  read_beat_addr;
  bit           reset_seen;

  // Helpers
  function automatic longint unsigned burst_end(logic [63:0] addr, int len);
    return {addr[63:5], 5'd0} + 64'(32 * (len + 1));
  endfunction

  function automatic bit crosses_4k(logic [63:0] addr, logic [7:0] len);
    return ({1'b0, addr[11:5], 5'd0} + 13'(32 * (int'(len) + 1))) > 13'd4096;
  endfunction

  function automatic longint unsigned next_beat(read_burst_t burst);
    return {burst.addr[63:5], 5'd0} + 64'(32 * burst.beat);
  endfunction

  // Pick a random ready ID
  function automatic int pick_read();
    int heads[$];
    bit [15:0] seen;
    seen = '0;
    for (int i = 0; i < read_queue.size(); i++) begin
      if (!seen[read_queue[i].id]) begin
        seen[read_queue[i].id] = 1;
        if (read_queue[i].ready_cycle <= longint'(cycle) && !beat_held(next_beat(read_queue[i])))
          heads.push_back(i);
      end
    end
    if (heads.size() == 0) return -1;
    if (!mem_cfg.read_interleave) begin
      foreach (heads[k]) if (read_queue[heads[k]].beat > 0) return heads[k];
    end
    return heads[$urandom%heads.size()];
  endfunction

  function automatic int pick_write();
    int heads[$];
    bit [15:0] seen;
    seen = '0;
    for (int i = 0; i < write_done.size(); i++) begin
      if (!seen[write_done[i].id]) begin
        seen[write_done[i].id] = 1;
        if (write_done[i].ready_cycle <= longint'(cycle)) heads.push_back(i);
      end
    end
    if (heads.size() == 0) return -1;
    return heads[$urandom%heads.size()];
  endfunction

  function automatic int find_read(int unsigned serial);
    foreach (read_queue[i]) if (read_queue[i].serial == serial) return i;
    return -1;
  endfunction

  // Match buffered write beats to their bursts in address order
  function automatic void match_write_beats();
    while (write_wait.size() > 0 && write_beats.size() > 0) begin
      write_beat_t  beat;
      logic  [63:0] beat_addr;
      logic  [31:0] allowed;
      beat = write_beats.pop_front();
      beat_addr = {write_wait[0].addr[63:5], 5'd0} + 64'(32 * write_wait[0].beat);
      allowed = '1;
      if (write_wait[0].beat == 0) allowed = 32'hFFFF_FFFF << write_wait[0].addr[4:0];
      if (beat.last != (write_wait[0].beat == write_wait[0].len))
        fail($sformatf("WLAST %0d on beat %0d of a %0d-beat write burst to 0x%0h", beat.last, write_wait[0].beat,
                       write_wait[0].len + 1, write_wait[0].addr));
      if ((beat.strb & ~allowed) != 0)
        fail($sformatf("WSTRB 0x%08h below the start address 0x%0h", beat.strb, write_wait[0].addr));
      tb_mem_stage_beat(write_wait[0].stage, beat_addr, beat.data, beat.strb);
      write_wait[0].beat++;
      if (write_wait[0].beat > write_wait[0].len) begin
        write_burst_t done;
        done = write_wait.pop_front();
        done.ready_cycle = longint'(cycle) + longint'(between(mem_cfg.write_latency_min,
                                                                mem_cfg.write_latency_max)) +
            longint'(write_delay_of(done.addr, burst_end(done.addr, done.len)));
        write_done.push_back(done);
      end
    end
  endfunction

  // Channel behaviour
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (!reset_seen && (read_queue.size() != 0 || write_wait.size() != 0 || write_done.size() != 0))
        fail("reset asserted while AXI bursts were outstanding");
      reset_seen <= 1;
      foreach (write_wait[i]) void'(tb_mem_stage_close(write_wait[i].stage, 0, 0, 0));
      foreach (write_done[i]) void'(tb_mem_stage_close(write_done[i].stage, 0, 0, 0));
      read_queue.delete();
      write_wait.delete();
      write_done.delete();
      write_beats.delete();
      m_axi_arready <= 0;
      m_axi_awready <= 0;
      m_axi_wready <= 0;
      m_axi_rvalid <= 0;
      m_axi_bvalid <= 0;
      m_axi_rid <= '0;
      m_axi_rdata <= '0;
      m_axi_rresp <= '0;
      m_axi_rlast <= 0;
      m_axi_bid <= '0;
      m_axi_bresp <= '0;
    end else begin
      reset_seen <= 0;

      // Accept read addresses
      if (m_axi_arvalid && m_axi_arready) begin
        read_burst_t burst;
        if (read_queue.size() >= OUTSTANDING_MAX)
          fail($sformatf("more than %0d read bursts outstanding", OUTSTANDING_MAX));
        burst.serial = read_serial;
        burst.id = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.len = int'(m_axi_arlen);
        burst.beat = 0;
        burst.ready_cycle = longint'(cycle) + longint'(between(mem_cfg.read_latency_min,
                                                                 mem_cfg.read_latency_max));
        burst.error = range_hit(0, m_axi_araddr, burst_end(m_axi_araddr, int'(m_axi_arlen)));
        if (burst.error) begin
          read_errors_given++;
          cover_hit("axi read SLVERR");
        end
        for (int w = 0; w < WATCHES; w++)
          if (watch_hit(w, m_axi_araddr, burst_end(m_axi_araddr, int'(m_axi_arlen))) && watch_first_issue[w] < 0)
            watch_first_issue[w] = longint'(cycle);
        if (m_axi_araddr[4:0] != 0) cover_hit("axi read unaligned start");
        if (m_axi_arlen == 8'd15) cover_hit("axi read 16 beats");
        if (read_queue.size() >= 8) cover_hit("axi 8 or more reads outstanding");
        read_serial <= read_serial + 1;
        read_queue.push_back(burst);
      end

      // Accept write addresses
      if (m_axi_awvalid && m_axi_awready) begin
        write_burst_t burst;
        if (write_wait.size() + write_done.size() >= OUTSTANDING_MAX)
          fail($sformatf("more than %0d write bursts outstanding", OUTSTANDING_MAX));
        burst.id = m_axi_awid;
        burst.addr = m_axi_awaddr;
        burst.len = int'(m_axi_awlen);
        burst.beat = 0;
        burst.stage = tb_mem_stage_open();
        burst.aw_cycle = longint'(cycle);
        burst.ready_cycle = 0;
        burst.error = range_hit(1, m_axi_awaddr, burst_end(m_axi_awaddr, int'(m_axi_awlen)));
        if (burst.error) begin
          write_errors_given++;
          cover_hit("axi write SLVERR");
        end
        if (m_axi_awaddr[4:0] != 0) cover_hit("axi write unaligned start");
        if (m_axi_awlen == 8'd15) cover_hit("axi write 16 beats");
        if (write_wait.size() + write_done.size() >= 8) cover_hit("axi 8 or more writes outstanding");
        for (int w = 0; w < WATCHES; w++) begin
          if (write_watch_hit(w, m_axi_awaddr, burst_end(m_axi_awaddr, int'(m_axi_awlen)))) begin
            if (write_watch_first_issue[w] < 0) write_watch_first_issue[w] = longint'(cycle);
            write_watch_issued[w]++;
          end
        end
        tb_mem_write_issue(m_axi_awaddr, int'(m_axi_awlen));
        write_wait.push_back(burst);
      end

      // Accept write data
      if (m_axi_wvalid && m_axi_wready) begin
        write_beats.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
        if (m_axi_wstrb != '1) cover_hit("axi write partial strobes");
        if (write_wait.size() == 0) cover_hit("axi write data before its address");
      end
      match_write_beats();

      // Read data
      if (m_axi_rvalid && m_axi_rready) begin
        int index;
        index = find_read(read_current);
        if (m_axi_rresp == RESP_SLVERR) read_error_beats++;
        if (index >= 0) begin
          for (int w = 0; w < WATCHES; w++) begin
            if (watch_hit(w, read_queue[index].addr, burst_end(read_queue[index].addr, read_queue[index].len))) begin
              watch_last_beat[w] = longint'(cycle);
              watch_beats[w]++;
              if (m_axi_rresp == RESP_SLVERR && watch_first_error[w] < 0) watch_first_error[w] = longint'(cycle);
              if (read_queue[index].beat == read_queue[index].len) watch_done[w]++;
            end
          end
          read_queue[index].beat++;
          if (read_queue[index].beat > read_queue[index].len) read_queue.delete(index);
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        int index;
        m_axi_rvalid <= 0;
        index = chance(mem_cfg.r_valid_pct) ? pick_read() : -1;
        if (index >= 0) begin
          bit [255:0] data;
          read_burst_t burst;
          burst = read_queue[index];
          if (m_axi_rvalid && !m_axi_rlast && m_axi_rid != burst.id) cover_hit("axi read data interleaved");
          if (burst.error) tb_mem_corrupt_beat(data);
          else tb_mem_read_beat({burst.addr[63:5], 5'd0} + 64'(32 * burst.beat), data);
          read_current <= burst.serial;
          read_beat_addr <= {burst.addr[63:5], 5'd0} + 64'(32 * burst.beat);
          m_axi_rvalid <= 1;
          m_axi_rid <= burst.id;
          m_axi_rdata <= data;
          m_axi_rresp <= burst.error ? RESP_SLVERR : RESP_OKAY;
          m_axi_rlast <= (burst.beat == burst.len);
        end
      end

      // Write responses commit the data, so a record that passes its data is seen
      if (m_axi_bvalid && m_axi_bready) begin
        write_burst_t burst;
        burst = write_done[write_current];
        write_done.delete(write_current);
        for (int w = 0; w < WATCHES; w++) begin
          if (write_watch_hit(w, burst.addr, burst_end(burst.addr, burst.len))) begin
            write_watch_last_response[w] = longint'(cycle);
            if (burst.error && write_watch_first_error[w] < 0) write_watch_first_error[w] = longint'(cycle);
          end
        end
        if (tb_mem_stage_close(burst.stage, burst.error ? 0 : 1, burst.aw_cycle, longint'(cycle)) > 0)
          last_cq_b_cycle = cycle;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        int index;
        m_axi_bvalid <= 0;
        index = chance(mem_cfg.b_valid_pct) ? pick_write() : -1;
        if (index >= 0) begin
          write_current <= index;
          m_axi_bvalid <= 1;
          m_axi_bid <= write_done[index].id;
          m_axi_bresp <= write_done[index].error ? RESP_SLVERR : RESP_OKAY;
        end
      end

      // Next cycle's ready signals
      m_axi_arready <= chance(mem_cfg.ar_ready_pct);
      m_axi_awready <= chance(mem_cfg.aw_ready_pct);
      m_axi_wready <= chance(mem_cfg.w_ready_pct) && (write_beats.size() < W_BUFFER_BEATS);

      reads_outstanding = read_queue.size();
      reads_held = 0;
      foreach (read_queue[i]) if (beat_held(next_beat(read_queue[i]))) reads_held++;
      writes_outstanding = write_wait.size() + write_done.size();
      if (writes_outstanding > writes_outstanding_peak) writes_outstanding_peak = writes_outstanding;
    end
  end

  // Master protocol checks, skipping the first edge of a reset as the top does
  logic [1:0]  reset_release;
  int unsigned reset_edges;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_release <= '0;
    else if (reset_release != 2'd3) reset_release <= reset_release + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  always @(posedge clk) begin
    if ((!rst_n && reset_edges != 0) || (rst_n && reset_release != 2'd3)) begin
      if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid)
        fail("AXI master valid asserted during reset or the first cycles after it");
    end
    if (rst_n && m_axi_arvalid) begin
      if (m_axi_arlen > 8'd15) fail($sformatf("ARLEN %0d above 15", m_axi_arlen));
      if (m_axi_arsize != 3'd5 || m_axi_arburst != 2'b01)
        fail($sformatf("ARSIZE %0d ARBURST %0d", m_axi_arsize, m_axi_arburst));
      if (m_axi_arcache != 4'b0011 || m_axi_arprot != 3'b000)
        fail($sformatf("ARCACHE %b ARPROT %b", m_axi_arcache, m_axi_arprot));
      if (crosses_4k(m_axi_araddr, m_axi_arlen))
        fail($sformatf("read burst at 0x%0h with %0d beats crosses 4 KiB", m_axi_araddr, m_axi_arlen + 1));
    end
    if (rst_n && m_axi_awvalid) begin
      if (m_axi_awlen > 8'd15) fail($sformatf("AWLEN %0d above 15", m_axi_awlen));
      if (m_axi_awsize != 3'd5 || m_axi_awburst != 2'b01)
        fail($sformatf("AWSIZE %0d AWBURST %0d", m_axi_awsize, m_axi_awburst));
      if (m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000)
        fail($sformatf("AWCACHE %b AWPROT %b", m_axi_awcache, m_axi_awprot));
      if (crosses_4k(m_axi_awaddr, m_axi_awlen))
        fail($sformatf("write burst at 0x%0h with %0d beats crosses 4 KiB", m_axi_awaddr, m_axi_awlen + 1));
    end
  end

  // Source beats and first output write of the RECOVER job a test follows
  always @(posedge clk) begin
    if (rst_n && bal_tb_recover_pkg::follow_page >= 0) begin
      if (m_axi_rvalid && m_axi_rready && bal_tb_recover_pkg::follow_buffer_hit(
                                                                 longint'(read_beat_addr), longint'(read_beat_addr) + 32))
        bal_tb_recover_pkg::follow_source_beats.push_back(longint'(cycle));
      if (m_axi_awvalid && m_axi_awready && bal_tb_recover_pkg::follow_first_write < 0 &&
          longint'(m_axi_awaddr) < bal_tb_recover_pkg::follow_dst_hi &&
          bal_tb_recover_pkg::follow_dst_lo < longint'(burst_end(m_axi_awaddr, int'(m_axi_awlen))))
        bal_tb_recover_pkg::follow_first_write = longint'(cycle);
    end
  end

  property p_held(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_held :
  assert property (p_held(m_axi_arvalid, m_axi_arready, 512'({
      m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  })))
  else fail("AR valid dropped or payload changed before ARREADY");

  a_aw_held :
  assert property (p_held(m_axi_awvalid, m_axi_awready, 512'({
      m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  })))
  else fail("AW valid dropped or payload changed before AWREADY");

  a_w_held :
  assert property (p_held(m_axi_wvalid, m_axi_wready, 512'({m_axi_wdata, m_axi_wstrb, m_axi_wlast})))
  else fail("W valid dropped or payload changed before WREADY");

endmodule
