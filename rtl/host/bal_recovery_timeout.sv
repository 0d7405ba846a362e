// Recovery timeout queue

module bal_recovery_timeout
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter  int unsigned NUMBER_BITS = $clog2(2 * RR_TIMEOUT_QUEUE),
    localparam int unsigned COUNT_BITS  = $clog2(RR_TIMEOUT_QUEUE + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [RR_TIMEOUT_BITS-1:0] regs_recovery_timeout,
    input  logic                       req_fire,
    input  logic [  RR_ENTRY_BITS-1:0] req_entry,
    input  logic [   RR_READ_BITS-1:0] req_read,
    input  logic [    RR_GEN_BITS-1:0] req_generation,
    output logic [    NUMBER_BITS-1:0] number,
    output logic [     COUNT_BITS-1:0] count,
    output logic [  RR_ENTRY_BITS-1:0] head_entry,
    output logic [   RR_READ_BITS-1:0] head_read,
    output logic [    RR_GEN_BITS-1:0] head_generation,
    output logic [    NUMBER_BITS-1:0] head_number,
    input  logic                       head_live,
    input  logic                       head_suppress,
    output logic                       fire
);

  localparam int unsigned ITEM_BITS = RR_TIMEOUT_BITS + RR_ENTRY_BITS + RR_READ_BITS + RR_GEN_BITS + NUMBER_BITS;

  // Request waiting for its timeout
  typedef struct packed {
    logic [RR_TIMEOUT_BITS-1:0] deadline;
    logic [RR_ENTRY_BITS-1:0]   entry;
    logic [RR_READ_BITS-1:0]    read;
    logic [RR_GEN_BITS-1:0]     generation;
    logic [NUMBER_BITS-1:0]     number;
  } item_t;

  logic  [RR_TIMEOUT_BITS-1:0] now_q;
  logic  [    NUMBER_BITS-1:0] number_q;
  logic                        head_valid;
  logic                        push;
  item_t                       push_item;
  item_t                       head;
  logic                        expired;
  logic                        pop;

  // Count the deadline time base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // Queue requests by deadline
  assign push                 = req_fire && (regs_recovery_timeout != '0);
  assign push_item.deadline   = now_q + regs_recovery_timeout;
  assign push_item.entry      = req_entry;
  assign push_item.read       = req_read;
  assign push_item.generation = req_generation;
  assign push_item.number     = number_q;

  // Number the queued requests, and each entry remembers the last number of each read. A queue
  // item counts only while it is the last of its entry and read, because after 16 takes of an entry
  // an item left behind a slow head would otherwise match a new request with the same generation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) number_q <= '0;
    else if (push) number_q <= number_q + 1'b1;
  end

  assign number = number_q;

  // The sequencer reserves a queue place before it loads a request, so a push
  // always finds room and push_ready is left open
  // verilator lint_off PINCONNECTEMPTY
  bal_fifo #(
      .WIDTH(ITEM_BITS),
      .DEPTH(RR_TIMEOUT_QUEUE)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(),
      .push_data (push_item),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head),
      .count     (count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign head_entry      = head.entry;
  assign head_read       = head.read;
  assign head_generation = head.generation;
  assign head_number     = head.number;

  // Retire answered heads and time out expired ones. A response to the same
  // entry in this cycle goes first.
  assign expired         = !now_q_before(head.deadline);
  assign fire            = head_valid && head_live && expired && !head_suppress;
  assign pop             = head_valid && (!head_live || fire);

  function automatic logic now_q_before(logic [RR_TIMEOUT_BITS-1:0] deadline);
    logic [RR_TIMEOUT_BITS-1:0] difference;
    difference = now_q - deadline;
    return difference[RR_TIMEOUT_BITS-1];
  endfunction

endmodule
