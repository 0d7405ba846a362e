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
    output logic [   RR_READ_BITS-1:0] next_read,
    output logic [    RR_GEN_BITS-1:0] next_generation,
    output logic [    NUMBER_BITS-1:0] next_number,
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
  logic  [RR_TIMEOUT_BITS-1:0] now_next_q;
  logic  [    NUMBER_BITS-1:0] number_q;
  logic  [     COUNT_BITS-1:0] count_q;
  logic                        push;
  item_t                       push_item;
  logic                        push_to_head;
  logic                        queue_push;
  logic                        queue_valid;
  item_t                       queue_head;
  logic                        queue_pop;
  logic                        head_valid_q;
  item_t                       head_q;
  logic                        expired_q;
  logic                        head_valid_next;
  item_t                       head_next;
  logic                        expired_next;
  logic                        pop;

  // Count the deadline time base, and the time of the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q      <= '0;
      now_next_q <= RR_TIMEOUT_BITS'(1);
    end else begin
      now_q      <= now_q + 1'b1;
      now_next_q <= now_next_q + 1'b1;
    end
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

  // Count the head and the queue behind it
  // The sequencer reserves a place before it loads a request, so a push
  // always finds room.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (push != pop) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
  end

  assign count = count_q;

  // Hold every item behind the head register
  assign push_to_head = push && (!head_valid_q || (pop && !queue_valid));
  assign queue_push   = push && !push_to_head;
  assign queue_pop    = pop && queue_valid;

  // verilator lint_off PINCONNECTEMPTY
  bal_fifo #(
      .WIDTH(ITEM_BITS),
      .DEPTH(RR_TIMEOUT_QUEUE - 1)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(),
      .push_data (push_item),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Load the next head and decide now whether it has expired by the next cycle
  // The head's fields then come straight from registers, and the deadline
  // compare is off the path from the head to the timeout. A pushed item's
  // deadline lies regs_recovery_timeout after this cycle.
  always_comb begin
    head_valid_next = head_valid_q;
    head_next       = head_q;
    expired_next    = !time_before(now_next_q, head_q.deadline);
    if (queue_pop) begin
      head_valid_next = 1'b1;
      head_next       = queue_head;
      expired_next    = !time_before(now_next_q, queue_head.deadline);
    end else if (push_to_head) begin
      head_valid_next = 1'b1;
      head_next       = push_item;
      expired_next    = !time_before(RR_TIMEOUT_BITS'(1), regs_recovery_timeout);
    end else if (pop) begin
      head_valid_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      expired_q    <= 1'b0;
    end else begin
      head_valid_q <= head_valid_next;
      head_q       <= head_next;
      expired_q    <= expired_next;
    end
  end

  // Hand the next head to the waiting entries, which keep their own copies
  assign head_entry      = head_q.entry;
  assign next_read       = head_next.read;
  assign next_generation = head_next.generation;
  assign next_number     = head_next.number;

  // Retire answered heads and time out expired ones. A response to the same
  // entry in this cycle goes first.
  assign fire            = head_valid_q && head_live && expired_q && !head_suppress;
  assign pop             = head_valid_q && (!head_live || fire);

  function automatic logic time_before(logic [RR_TIMEOUT_BITS-1:0] time_now,
                                       logic [RR_TIMEOUT_BITS-1:0] deadline);
    logic [RR_TIMEOUT_BITS-1:0] difference;
    difference = time_now - deadline;
    return difference[RR_TIMEOUT_BITS-1];
  endfunction

endmodule
