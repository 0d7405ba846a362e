// Re-read request stage

module bal_recovery_request
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter  int unsigned ENTRIES            = RR_ENTRIES,
    localparam int unsigned TIMEOUT_COUNT_BITS = $clog2(RR_TIMEOUT_QUEUE + 1)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 regs_recovery_halt,
    input  logic   [     RR_EPOCH_BITS-1:0]                      regs_recovery_epoch,
    input  logic   [         READS_MAX-1:0][ RR_THRESH_BITS-1:0] ladder_thresh,
    input  logic   [           ENTRIES-1:0]                      issue_entries,
    input  logic   [     RR_ENTRY_BITS-1:0]                      issue_pick,
    input  logic   [           ENTRIES-1:0][    RR_GEN_BITS-1:0] entry_generation,
    input  logic   [           ENTRIES-1:0][READ_COUNT_BITS-1:0] entry_next_read,
    input  logic   [           ENTRIES-1:0][    RR_DIE_BITS-1:0] entry_die,
    input  logic   [           ENTRIES-1:0][  RR_BLOCK_BITS-1:0] entry_block,
    input  logic   [           ENTRIES-1:0][   RR_PAGE_BITS-1:0] entry_page,
    input  logic   [TIMEOUT_COUNT_BITS-1:0]                      timeout_count,
    output logic                                                 req_load,
    output logic                                                 req_fire,
    output logic                                                 rr_req_valid,
    input  logic                                                 rr_req_ready,
    output rr_id_t                                               rr_req_id,
    output logic   [       RR_DIE_BITS-1:0]                      rr_req_die,
    output logic   [     RR_BLOCK_BITS-1:0]                      rr_req_block,
    output logic   [      RR_PAGE_BITS-1:0]                      rr_req_page,
    output logic   [    RR_THRESH_BITS-1:0]                      rr_req_threshold
);

  logic                         req_valid_q;
  rr_id_t                       req_id_q;
  logic   [    RR_DIE_BITS-1:0] req_die_q;
  logic   [  RR_BLOCK_BITS-1:0] req_block_q;
  logic   [   RR_PAGE_BITS-1:0] req_page_q;
  logic   [ RR_THRESH_BITS-1:0] req_threshold_q;
  logic   [READ_COUNT_BITS-1:0] issue_read;

  // Load the next request, one read of one entry a cycle
  assign issue_read = entry_next_read[issue_pick];
  assign req_fire = req_valid_q && rr_req_ready;
  // Keep a timeout queue place for the request in the output register
  assign req_load   = (issue_entries != '0) && !regs_recovery_halt && (!req_valid_q || rr_req_ready) &&
                      (timeout_count + TIMEOUT_COUNT_BITS'(req_valid_q) < TIMEOUT_COUNT_BITS'(RR_TIMEOUT_QUEUE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_id_q.epoch  <= regs_recovery_epoch;
      req_id_q.entry  <= issue_pick;
      req_id_q.read   <= issue_read;
      req_id_q.gen    <= entry_generation[issue_pick];
      req_die_q       <= entry_die[issue_pick];
      req_block_q     <= entry_block[issue_pick];
      req_page_q      <= entry_page[issue_pick];
      req_threshold_q <= ladder_thresh[issue_read];
    end
  end

  assign rr_req_valid     = req_valid_q;
  assign rr_req_id        = req_id_q;
  assign rr_req_die       = req_die_q;
  assign rr_req_block     = req_block_q;
  assign rr_req_page      = req_page_q;
  assign rr_req_threshold = req_threshold_q;

endmodule
