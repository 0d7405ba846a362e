// Re-read response stage

module bal_recovery_response
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter  int unsigned ENTRIES            = RR_ENTRIES,
    localparam int unsigned RELEASE_COUNT_BITS = $clog2(RR_RELEASE_QUEUE + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            awake,
    input  logic   [     RR_EPOCH_BITS-1:0] regs_recovery_epoch,
    input  logic   [RELEASE_COUNT_BITS-1:0] release_count,
    input  logic                            rr_rsp_valid,
    output logic                            rr_rsp_ready,
    input  logic   [        RR_ID_BITS-1:0] rr_rsp_id,
    input  logic                            rr_rsp_error,
    input  logic   [     AXI_ADDR_BITS-1:0] rr_rsp_addr,
    input  logic   [           ENTRIES-1:0] entry_response_match,
    input  logic   [           ENTRIES-1:0] entry_zombie_match,
    output logic                            rsp_valid_q,
    output rr_id_t                          rsp_id_q,
    output logic                            rsp_error_q,
    output logic   [     AXI_ADDR_BITS-1:0] rsp_addr_q,
    output logic                            rsp_take,
    output logic                            rsp_stale,
    output logic                            rsp_zombie,
    output logic                            response_store,
    output logic                            response_stale
);

  // Register and match responses
  assign rr_rsp_ready = awake && (release_count < RELEASE_COUNT_BITS'(RR_RELEASE_QUEUE - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= rr_rsp_valid && rr_rsp_ready;
  end

  always_ff @(posedge clk) begin
    if (rr_rsp_valid && rr_rsp_ready) begin
      rsp_id_q    <= rr_rsp_id;
      rsp_error_q <= rr_rsp_error;
      rsp_addr_q  <= rr_rsp_addr;
    end
  end

  assign rsp_take = rsp_valid_q && (rsp_id_q.epoch == regs_recovery_epoch) && entry_response_match[rsp_id_q.entry];
  assign rsp_stale = rsp_valid_q && !rsp_take;
  assign rsp_zombie = rsp_stale && (rsp_id_q.epoch == regs_recovery_epoch) &&
                      entry_zombie_match[rsp_id_q.entry];

  // Store a good buffer address, or release it at once when stale
  assign response_store = rsp_take && !rsp_error_q;
  assign response_stale = rsp_stale && !rsp_error_q;

endmodule
