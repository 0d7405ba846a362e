// Synchronous FIFO

module bal_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1);

  logic [     DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [  PTR_BITS-1:0]            read_ptr_q;
  logic [  PTR_BITS-1:0]            write_ptr_q;
  logic [COUNT_BITS-1:0]            count_q;
  logic                             push_fire;
  logic                             pop_fire;

  assign push_ready = (count_q != COUNT_BITS'(DEPTH));
  assign pop_valid  = (count_q != '0);
  assign pop_data   = storage_q[read_ptr_q];
  assign count      = count_q;
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // Store pushed words
  always_ff @(posedge clk) begin
    if (push_fire) storage_q[write_ptr_q] <= push_data;
  end

  // Advance pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push_fire) begin
        write_ptr_q <= (write_ptr_q == PTR_BITS'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == PTR_BITS'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

endmodule
