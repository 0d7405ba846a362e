// Flash sequencer model on the re-read port

module bal_tb_flash
  import bal_tb_pkg::*;
  import bal_tb_recover_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        rr_req_valid,
    output logic        rr_req_ready,
    input  logic [15:0] rr_req_id,
    input  logic [ 7:0] rr_req_die,
    input  logic [15:0] rr_req_block,
    input  logic [15:0] rr_req_page,
    input  logic [ 7:0] rr_req_thresh,
    output logic        rr_rsp_valid,
    input  logic        rr_rsp_ready,
    output logic [15:0] rr_rsp_id,
    output logic        rr_rsp_error,
    output logic [63:0] rr_rsp_addr,
    input  logic        rr_rel_valid,
    output logic        rr_rel_ready,
    input  logic [63:0] rr_rel_addr
);

  typedef struct {
    int          request;
    logic [15:0] id;
    longint      ready_cycle;
    longint      delay;
  } read_request_t;

  localparam int unsigned RR_ID_READ_SHIFT = 4;

  read_request_t requests[$];

  // Pick a request whose answer is due and not held, or -1
  function automatic int pick_response();
    int ready[$];
    foreach (requests[i])
      if (!flash_hold && requests[i].ready_cycle <= longint'(cycle) && !tb_rr_request_held(requests[i].request))
        ready.push_back(i);
    if (ready.size() == 0) return -1;
    return flash_in_order ? ready[0] : ready[$urandom%ready.size()];
  endfunction

  initial begin
    rr_req_ready = 0;
    rr_rsp_valid = 0;
    rr_rsp_id = '0;
    rr_rsp_error = 0;
    rr_rsp_addr = '0;
    rr_rel_ready = 0;
  end

  bit buffer_wait;
  int presented_page;

  // Publish the answer and port limits and any held answer for the ladder bound
  always @(posedge clk) begin
    longint longest;
    bit     held;
    longest = longint'(flash_latency_max);
    held = flash_hold || buffer_wait;
    foreach (requests[i]) begin
      if (requests[i].delay > longest) longest = requests[i].delay;
      if (tb_rr_request_held(requests[i].request)) held = 1;
    end
    flash_answer_limit = int'(longest);
    flash_port_limit = 1 + 1600 / ((flash_req_ready_pct < flash_release_ready_pct ? flash_req_ready_pct :
                                    flash_release_ready_pct) + 1);
    flash_stalled = held;
  end

  // The sequencer is outside the subsystem, so rst_n leaves its queue and a
  // presented response in place, and they reach the subsystem after the reset
  always @(posedge clk) begin
    if (rst_n && rr_req_valid && rr_req_ready) begin
      int request;
      int error;
      int delay;
      if (flash_enabled == 0) fail($sformatf("re-read request id 0x%04h while no RECOVER job exists", rr_req_id));
      request = tb_rr_request(int'(rr_req_id), int'(rr_req_die), int'(rr_req_block), int'(rr_req_page),
                              int'(rr_req_thresh), int'(chance(flash_error_pct)), error, delay);
      requests.push_back('{request: request, id: rr_req_id,
                           ready_cycle: longint'(cycle) + longint'(between(flash_latency_min, flash_latency_max)) +
                           longint'(delay), delay: longint'(flash_latency_max) + longint'(delay)});
      flash_requests++;
      if (requests.size() > flash_queue_peak) flash_queue_peak = requests.size();
    end

    // One response at a time
    if (rst_n && rr_rsp_valid && rr_rsp_ready) begin
      if (rr_rsp_error) flash_errors++;
      else tb_rr_delivered(longint'(rr_rsp_addr));
      flash_responses++;
      rr_rsp_valid <= 0;
    end
    buffer_wait = 0;
    if (!rr_rsp_valid || (rst_n && rr_rsp_ready)) begin
      int pick;
      longint addr;
      pick = pick_response();
      if (pick >= 0) begin
        if (tb_rr_answer(requests[pick].request, addr) != 0) begin
          rr_rsp_valid <= 1;
          rr_rsp_id <= requests[pick].id;
          rr_rsp_error <= tb_rr_request_error(requests[pick].request) != 0;
          rr_rsp_addr <= 64'(addr);
          presented_page <= tb_rr_request_page(requests[pick].request);
          if (pick != 0) cover_hit("re-read answered out of order");

          // Arm the failing read's buffer before the subsystem can take it
          if (flash_fail_page >= 0 && !tb_rr_request_error(requests[pick].request) &&
              tb_rr_request_page(requests[pick].request) == flash_fail_page &&
              int'(requests[pick].id[RR_ID_READ_SHIFT+:3]) == flash_fail_read) begin
            set_read_error(0, longint'(addr), longint'(flash_fail_bytes));
            if (flash_fail_hold) hold_reads(longint'(addr), longint'(flash_fail_bytes));
            flash_fail_addr = addr;
            cover_hit("re-read buffer answering SLVERR");
          end
          requests.delete(pick);
        end else begin
          cover_hit("re-read waits for a free buffer");
          buffer_wait = 1;
        end
      end
    end

    // Return released buffers
    if (rst_n && rr_rel_valid && rr_rel_ready) begin
      if (tb_rr_release(longint'(rr_rel_addr)) == 0)
        fail($sformatf("release of 0x%0h, which is not a buffer the subsystem holds", rr_rel_addr));
      flash_releases++;
    end
    rr_req_ready <= chance(flash_req_ready_pct);
    rr_rel_ready <= chance(flash_release_ready_pct);
  end

  // Follow one page's requests and responses at the port
  bit request_waiting;

  always @(posedge clk) begin
    if (rst_n && follow_page >= 0) begin
      if (rr_req_valid && !request_waiting && rr_req_die == 8'(tb_page_die(follow_page)) &&
          rr_req_block == 16'(tb_page_block(follow_page)) && rr_req_page == 16'(tb_page_page(follow_page))) begin
        follow_offer_cycles.push_back(longint'(cycle));
        follow_offer_reads.push_back(int'(rr_req_id[RR_ID_READ_SHIFT+:3]));
      end
      if (rr_req_valid && rr_req_ready && rr_req_die == 8'(tb_page_die(follow_page)) &&
          rr_req_block == 16'(tb_page_block(follow_page)) && rr_req_page == 16'(tb_page_page(follow_page))) begin
        follow_accept_cycles.push_back(longint'(cycle));
        follow_accept_reads.push_back(int'(rr_req_id[RR_ID_READ_SHIFT+:3]));
      end
      if (rr_rsp_valid && rr_rsp_ready && presented_page == follow_page) begin
        follow_response_cycles.push_back(longint'(cycle));
        follow_response_reads.push_back(int'(rr_rsp_id[RR_ID_READ_SHIFT+:3]));
        if (!rr_rsp_error) follow_buffers.push_back(longint'(rr_rsp_addr));
      end
    end
    request_waiting <= rst_n && rr_req_valid && !rr_req_ready;
  end

  // Idle port without RECOVER jobs
  always @(posedge clk) begin
    if (rst_n && flash_enabled == 0 && rr_req_valid) fail("rr_req_valid asserted although no RECOVER job exists");
    if (rst_n && flash_enabled == 0 && rr_rel_valid) fail("rr_rel_valid asserted although no buffer was handed out");
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) rr_req_valid && !rr_req_ready |=> rr_req_valid &&
                   $stable({rr_req_id, rr_req_die, rr_req_block, rr_req_page, rr_req_thresh}))
  else fail("re-read request dropped or changed before ready");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rel_valid && !rr_rel_ready |=> rr_rel_valid &&
                   $stable(rr_rel_addr))
  else fail("buffer release dropped or changed before ready");

endmodule
