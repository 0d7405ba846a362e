// Flash sequencer model on the re-read port

module bal_tb_flash
  import bal_tb_pkg::*;
#(
    parameter int unsigned BUFFER_BYTES = 1152
) (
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
    logic [15:0] id;
    longint      ready_cycle;
    bit          error;
  } read_request_t;

  read_request_t requests[$];
  int unsigned   error_pct;
  int unsigned   latency_max;
  longint        buffers_held;

  initial begin
    error_pct = 10;
    latency_max = 2000;
  end

  // Answer requests late, out of order, and sometimes with an error
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requests.delete();
      rr_req_ready <= 0;
      rr_rsp_valid <= 0;
      rr_rsp_id <= '0;
      rr_rsp_error <= 0;
      rr_rsp_addr <= '0;
      rr_rel_ready <= 0;
    end else begin
      if (rr_req_valid && rr_req_ready) begin
        if (flash_enabled == 0) fail($sformatf("re-read request id 0x%04h while no RECOVER job exists", rr_req_id));
        requests.push_back('{id: rr_req_id, ready_cycle: longint'(cycle) + longint'(between(1, latency_max)),
                             error: chance(error_pct)});
      end

      if (rr_rsp_valid && rr_rsp_ready) rr_rsp_valid <= 0;
      if (!rr_rsp_valid || rr_rsp_ready) begin
        int ready[$];
        foreach (requests[i]) if (requests[i].ready_cycle <= longint'(cycle)) ready.push_back(i);
        if (ready.size() > 0) begin
          int pick;
          pick = ready[$urandom%ready.size()];
          rr_rsp_valid <= 1;
          rr_rsp_id <= requests[pick].id;
          rr_rsp_error <= requests[pick].error;
          if (requests[pick].error) rr_rsp_addr <= 64'($urandom);
          else begin
            rr_rsp_addr <= tb_flash_buffer(BUFFER_BYTES);
            buffers_held++;
          end
          requests.delete(pick);
        end
      end

      if (rr_rel_valid && rr_rel_ready) begin
        if (tb_flash_release(rr_rel_addr) == 0)
          fail($sformatf("release of 0x%0h, which is not a held re-read buffer", rr_rel_addr));
        else buffers_held--;
      end
      rr_req_ready <= chance(60);
      rr_rel_ready <= chance(60);
    end
  end

  // Idle port while RECOVER is not supported
  always @(posedge clk) begin
    if (rst_n && flash_enabled == 0 && rr_req_valid) fail("rr_req_valid asserted although no RECOVER job exists");
    if (rst_n && flash_enabled == 0 && rr_rel_valid) fail("rr_rel_valid asserted although no buffer was handed out");
    if (!rst_n && (rr_req_valid || rr_rel_valid)) fail("re-read port valid during reset");
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) rr_req_valid && !rr_req_ready |=> rr_req_valid &&
                   $stable({rr_req_id, rr_req_die, rr_req_block, rr_req_page, rr_req_thresh}))
  else fail("re-read request dropped or changed before ready");

  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rr_rel_valid && !rr_rel_ready |=> rr_rel_valid &&
                   $stable(rr_rel_addr))
  else fail("buffer release dropped or changed before ready");

endmodule
