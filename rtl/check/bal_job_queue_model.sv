// Job queue model

module bal_job_queue_model
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push,
    input  logic [JOB_BITS-1:0] push_job,
    input  logic                pop,
    input  logic                head_valid,
    input  logic [JOB_BITS-1:0] head,
    output logic [    JOBS-1:0] member
);

  logic [          JOBS-1:0][JOB_BITS-1:0] job_q;
  logic [      JOB_BITS-1:0]               read_q;
  logic [      JOB_BITS-1:0]               write_q;
  logic [JOB_COUNT_BITS-1:0]               count_q;
  logic [          JOBS-1:0]               member_q;

  assign member = member_q;

  // Follow pushes and pops, a push after a pop of the same job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q   <= '0;
      write_q  <= '0;
      count_q  <= '0;
      member_q <= '0;
    end else begin
      count_q <= count_q + JOB_COUNT_BITS'(push) - JOB_COUNT_BITS'(pop);
      if (pop) begin
        read_q         <= read_q + 1'b1;
        member_q[head] <= 1'b0;
      end
      if (push) begin
        job_q[write_q]     <= push_job;
        write_q            <= write_q + 1'b1;
        member_q[push_job] <= 1'b1;
      end
    end
  end

  // Head is oldest job
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count_q != '0));
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head == job_q[read_q]);
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && !head_valid));

endmodule
