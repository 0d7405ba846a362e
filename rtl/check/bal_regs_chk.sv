// Register block checker

module bal_regs_chk
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_regs_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            live_q,
    input logic                                            s_axil_awvalid,
    input logic                                            s_axil_awready,
    input logic                                            s_axil_wvalid,
    input logic                                            s_axil_wready,
    input logic                                            s_axil_bvalid,
    input logic                                            s_axil_bready,
    input logic [                1:0]                      s_axil_bresp,
    input logic                                            s_axil_arready,
    input logic                                            s_axil_rvalid,
    input logic                                            s_axil_rready,
    input logic [ AXIL_DATA_BITS-1:0]                      s_axil_rdata,
    input logic [                1:0]                      s_axil_rresp,
    input logic                                            regs_job_table_abort_valid,
    input logic                                            job_table_regs_abort_ready,
    input logic [       TAG_BITS-1:0]                      regs_job_table_abort_tag,
    input logic                                            regs_code_wr_valid,
    input logic                                            regs_job_table_hold,
    input logic [          RINGS-1:0][RING_INDEX_BITS-1:0] fetch_regs_sq_head,
    input logic [          RINGS-1:0]                      regs_fetch_sq_reset,
    input logic                                            fetch_regs_error,
    input logic [RING_INDEX_BITS-1:0]                      cpl_regs_tail,
    input logic                                            regs_cpl_reset,
    input logic                                            cpl_regs_error,
    input logic                                            irq,
    input logic                                            wr_apply,
    input reg_e                                            wr_register,
    input logic [ RING_SIZE_BITS-1:0]                      cq_size_q,
    input logic [RING_INDEX_BITS-1:0]                      cq_head_q,
    input logic                                            cpl_regs_holding,
    input logic [RING_INDEX_BITS-1:0]                      cq_pending_q,
    input logic                                            cpl_condition_q
);

  logic                       cq_size_write;
  logic                       cq_head_write;
  logic [RING_INDEX_BITS-1:0] unacknowledged;

  assign cq_size_write  = wr_apply && (wr_register == REG_CQ_SIZE);
  assign cq_head_write  = wr_apply && (wr_register == REG_CQ_HEAD);
  assign unacknowledged = (cpl_regs_tail - cq_head_q) & ring_mask(cq_size_q);

  // Nothing accepted before live
  assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> !s_axil_awready && !s_axil_wready &&
                                                                   !s_axil_arready);

  // Address and data together
  assert property (@(posedge clk) disable iff (!rst_n) (s_axil_awvalid && s_axil_awready) ==
                                                       (s_axil_wvalid && s_axil_wready));

  // Responses hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10});

  // One transaction per direction
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready);
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // Abort tag holds until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_job_table_abort_valid && !job_table_regs_abort_ready |=> regs_job_table_abort_valid && $stable(
      regs_job_table_abort_tag
  ));

  // Slot writes under held acceptance
  assert property (@(posedge clk) disable iff (!rst_n) regs_code_wr_valid |-> regs_job_table_hold);

  // A CQ_SIZE write applies exactly when the writer resets its ring
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_size_write == (regs_cpl_reset && !cpl_regs_holding && (cq_head_q == cpl_regs_tail)));

  // CQ_HEAD and CQ_TAIL cleared at one edge
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_size_write |=> (cq_head_q == '0) && (cpl_regs_tail == '0));

  // No unacknowledged record appears on a CQ_SIZE write, for the count or the timer
  assert property (@(posedge clk) disable iff (!rst_n) cq_size_write |=> (cq_pending_q == '0) [* 2]);

  // The unacknowledged count grows by at most one record a cycle, except on a CQ_HEAD write
  assert property (@(posedge clk) disable iff (!rst_n)
    !cq_head_write |=> 32'(unacknowledged) <= 32'($past(
      unacknowledged
  )) + 32'd1);

  // Interrupt condition only with unacknowledged records
  assert property (@(posedge clk) disable iff (!rst_n) cq_pending_q == '0 |=> !cpl_condition_q);

  // Cover points
  for (genvar r = 0; r < RINGS; r++) begin : g_ring_cover
    submission_ring_wrap :
    cover property (@(posedge clk) disable iff (!rst_n) fetch_regs_sq_head[r] == '0 && $past(
        fetch_regs_sq_head[r]
    ) != '0 && !$past(
        regs_fetch_sq_reset[r]
    ));
  end
  completion_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_regs_tail == '0 && $past(
      cpl_regs_tail
  ) != '0 && !$past(
      regs_cpl_reset
  ));
  completion_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_regs_error);
  descriptor_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_regs_error && !$past(fetch_regs_error));
  register_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b10);
  register_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b10);
  interrupt :
  cover property (@(posedge clk) disable iff (!rst_n) irq && !$past(irq));

endmodule

bind bal_regs bal_regs_chk u_bal_regs_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .live_q                    (live_q),
    .s_axil_awvalid            (s_axil_awvalid),
    .s_axil_awready            (s_axil_awready),
    .s_axil_wvalid             (s_axil_wvalid),
    .s_axil_wready             (s_axil_wready),
    .s_axil_bvalid             (s_axil_bvalid),
    .s_axil_bready             (s_axil_bready),
    .s_axil_bresp              (s_axil_bresp),
    .s_axil_arready            (s_axil_arready),
    .s_axil_rvalid             (s_axil_rvalid),
    .s_axil_rready             (s_axil_rready),
    .s_axil_rdata              (s_axil_rdata),
    .s_axil_rresp              (s_axil_rresp),
    .regs_job_table_abort_valid(regs_job_table_abort_valid),
    .job_table_regs_abort_ready(job_table_regs_abort_ready),
    .regs_job_table_abort_tag  (regs_job_table_abort_tag),
    .regs_code_wr_valid        (regs_code_wr_valid),
    .regs_job_table_hold       (regs_job_table_hold),
    .fetch_regs_sq_head        (fetch_regs_sq_head),
    .regs_fetch_sq_reset       (regs_fetch_sq_reset),
    .fetch_regs_error          (fetch_regs_error),
    .cpl_regs_tail             (cpl_regs_tail),
    .regs_cpl_reset            (regs_cpl_reset),
    .cpl_regs_error            (cpl_regs_error),
    .irq                       (irq),
    .wr_apply                  (wr_apply),
    .wr_register               (wr_sel.id),
    .cq_size_q                 (cq_size_q),
    .cq_head_q                 (cq_head_q),
    .cpl_regs_holding          (cpl_regs_holding),
    .cq_pending_q              (cq_pending_q),
    .cpl_condition_q           (cpl_condition_q)
);
