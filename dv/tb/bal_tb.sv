// Subsystem testbench

`timescale 1ps / 1ps

module bal_tb;
  import bal_pkg::*;
  import bal_tb_pkg::*;
  import bal_tb_tests_pkg::*;
  import bal_tb_recover_tests_pkg::*;

`ifdef BAL_TB_SMALL
  localparam build_e BUILD = BUILD_SMALL;
`else
  localparam build_e BUILD = BUILD_LARGE;
`endif

  // 2.778 ns period, 360 MHz
  localparam int unsigned HALF_PERIOD_PS = 1389;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ERROR_LIMIT = 200;
  localparam int unsigned RESET_QUIET_CYCLES = 3;

  logic         clk;

  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;

  logic         rr_req_valid;
  logic         rr_req_ready;
  logic [ 15:0] rr_req_id;
  logic [  7:0] rr_req_die;
  logic [ 15:0] rr_req_block;
  logic [ 15:0] rr_req_page;
  logic [  7:0] rr_req_thresh;
  logic         rr_rsp_valid;
  logic         rr_rsp_ready;
  logic [ 15:0] rr_rsp_id;
  logic         rr_rsp_error;
  logic [ 63:0] rr_rsp_addr;
  logic         rr_rel_valid;
  logic         rr_rel_ready;
  logic [ 63:0] rr_rel_addr;

  bal_tb_axil_if axil (.clk(clk));

  // Device under test
  bal_top #(
      .BUILD(BUILD)
  ) dut (
      .clk           (clk),
      .rst_n         (axil.rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .rr_req_valid  (rr_req_valid),
      .rr_req_ready  (rr_req_ready),
      .rr_req_id     (rr_req_id),
      .rr_req_die    (rr_req_die),
      .rr_req_block  (rr_req_block),
      .rr_req_page   (rr_req_page),
      .rr_req_thresh (rr_req_thresh),
      .rr_rsp_valid  (rr_rsp_valid),
      .rr_rsp_ready  (rr_rsp_ready),
      .rr_rsp_id     (rr_rsp_id),
      .rr_rsp_error  (rr_rsp_error),
      .rr_rsp_addr   (rr_rsp_addr),
      .rr_rel_valid  (rr_rel_valid),
      .rr_rel_ready  (rr_rel_ready),
      .rr_rel_addr   (rr_rel_addr),
      .irq           (axil.irq)
  );

  // Memory and flash models
  bal_tb_axi_mem memory (
      .clk          (clk),
      .rst_n        (axil.rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  bal_tb_flash flash (
      .clk          (clk),
      .rst_n        (axil.rst_n),
      .rr_req_valid (rr_req_valid),
      .rr_req_ready (rr_req_ready),
      .rr_req_id    (rr_req_id),
      .rr_req_die   (rr_req_die),
      .rr_req_block (rr_req_block),
      .rr_req_page  (rr_req_page),
      .rr_req_thresh(rr_req_thresh),
      .rr_rsp_valid (rr_rsp_valid),
      .rr_rsp_ready (rr_rsp_ready),
      .rr_rsp_id    (rr_rsp_id),
      .rr_rsp_error (rr_rsp_error),
      .rr_rsp_addr  (rr_rsp_addr),
      .rr_rel_valid (rr_rel_valid),
      .rr_rel_ready (rr_rel_ready),
      .rr_rel_addr  (rr_rel_addr)
  );

  // Clock and cycle count
  initial begin
    clk = 0;
    forever #(HALF_PERIOD_PS) clk = ~clk;
  end

  // Start high and fall, so the asynchronous reset acts before the first edge
  initial begin
    axil.rst_n = 1;
    #(HALF_PERIOD_PS / 4);
    axil.rst_n = 0;
  end

  always @(negedge clk) cycle++;

  // Cycles with both cores busy
  always @(negedge clk) begin
    if (axil.rst_n && core_busy_now[0] && core_busy_now[1]) both_busy_cycles++;
  end

  // No port accepts a transfer or shows a valid output in reset and just after it
  int unsigned since_reset;
  int unsigned reset_edges;

  always @(posedge clk or negedge axil.rst_n) begin
    if (!axil.rst_n) since_reset <= 0;
    else if (since_reset < RESET_QUIET_CYCLES) since_reset <= since_reset + 1;
  end

  // Skip the first edge of a reset, because flops that start from random values
  // at power-on only see the asynchronous reset on that edge in simulation
  always @(posedge clk) begin
    if (!axil.rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  always @(posedge clk) begin
    if (!axil.rst_n || since_reset < RESET_QUIET_CYCLES) begin
      if (axil.rst_n || reset_edges != 0) begin
        if (axil.awready || axil.wready || axil.arready) fail("AXI4-Lite ready asserted during reset");
        if (axil.bvalid || axil.rvalid) fail("AXI4-Lite response valid during reset");
        if (m_axi_bready || m_axi_rready) fail("AXI4 response ready asserted during reset");
        if (rr_rsp_ready || rr_req_valid || rr_rel_valid) fail("re-read port active during reset");
        if (axil.irq) fail("irq asserted during reset");
      end
    end else if (flash_enabled == 0 && !rr_rsp_ready) begin
      fail("rr_rsp_ready low although responses are always dropped");
    end
  end

  // Register handshakes hold payload
  a_axil_b_held :
  assert property (@(posedge clk) disable iff (!axil.rst_n) axil.bvalid && !axil.bready |=> axil.bvalid &&
                   $stable(axil.bresp))
  else fail("AXI4-Lite B dropped or changed before BREADY");

  a_axil_r_held :
  assert property (@(posedge clk) disable iff (!axil.rst_n) axil.rvalid && !axil.rready |=> axil.rvalid &&
                   $stable({axil.rdata, axil.rresp}))
  else fail("AXI4-Lite R dropped or changed before RREADY");

  // Watchdog and error limit
  string        test_name;
  bal_tb_tests  env;
  bal_tb_recover recover_env;

  always @(posedge clk) begin
    if (cycle - progress_cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog: no progress for %0d cycles", WATCHDOG_CYCLES));
      finish_test();
    end
    if (tb_errors() > ERROR_LIMIT) begin
      $display("stopping after %0d errors", tb_errors());
      $fflush();
      finish_test();
    end
  end

  task automatic finish_test();
    int errors;
    string coverage_file;
    env.bound_report();
    errors = tb_errors();
    $display("[%0d] %0d AXI4-Lite writes, %0d reads", cycle, env.axil.writes, env.axil.reads);
    $fflush();
    foreach (cover_count[name]) $display("cover %-40s %0d", name, cover_count[name]);

    // Save coverage before final blocks
    if ($value$plusargs("COVERAGE_FILE=%s", coverage_file)) tb_coverage_save(coverage_file);
    if (errors == 0) begin
      $display("TEST %s PASSED (%s build, %0d cycles)", test_name, BUILD == BUILD_LARGE ? "large" : "small", cycle);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors, %0d cycles)", test_name, errors, cycle);
      $fatal(1, "test failed");
    end
  endtask

  initial begin : main
    int    seed;
    string cases_dir;
    bit    known;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_decode_hard";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    $display("TEST %s starting, seed %0d, %s build", test_name, seed, BUILD == BUILD_LARGE ? "large" : "small");

    // Run past failing design checkers to see the end-to-end result, for diagnosis only
    if ($test$plusargs("NO_DESIGN_ASSERT")) begin
      $assertoff(0, dut);
      $display("note: design assertions are off, this run cannot pass");
      $fflush();
      fail("design assertions were switched off");
    end

    tb_init(BUILD == BUILD_LARGE ? 1 : 0, seed);
    mem_fast();
    clear_errors();
    flash_enabled = 0;
    axil.idle();
    recover_env = new(axil, BUILD == BUILD_LARGE, cases_dir);
    env = recover_env;
    env.define_llr_tables();

    // Power-on reset
    repeat (10) @(negedge clk);
    axil.rst_n = 1;
    fork
      env.completion_loop();
      env.bound_loop();
    join_none

    env.run(test_name, known);
    if (!known) recover_env.run_recover(test_name, known);
    if (!known) fail($sformatf("unknown test %s", test_name));
    finish_test();
  end

endmodule

// Decoder core probe

module bal_tb_core_probe
  import bal_pkg::*;
#(
    parameter int unsigned CORE_ID = 0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            job_valid,
    input logic            job_ready,
    input core_job_t       job,
    input logic            busy,
    input logic            iter_valid,
    input logic      [5:0] iterations
);
  import bal_tb_pkg::*;

  // Count holds, dispatches and frames
  always @(posedge clk) begin
    core_busy_now[CORE_ID] = rst_n && busy;
    if (rst_n) begin
      if (busy) core_busy_cycles[CORE_ID]++;
      if (job_valid && job_ready) begin
        core_jobs_taken[CORE_ID]++;
        tb_job_dispatched(longint'(job.dst), CORE_ID, longint'(cycle));
      end
      if (iter_valid) begin
        if (core_frames[CORE_ID] < FRAME_LOG) begin
          core_frame_cycle[CORE_ID][core_frames[CORE_ID]] = cycle;
          core_frame_iterations[CORE_ID][core_frames[CORE_ID]] = iterations;
        end
        core_frames[CORE_ID]++;
        core_iterations[CORE_ID] += iterations;
      end
    end
  end

endmodule

bind bal_core bal_tb_core_probe #(
    .CORE_ID(CORE_ID)
) tb_core_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .job_valid (scheduler_core_job_valid),
    .job_ready (scheduler_core_job_ready),
    .job       (scheduler_core_job),
    .busy      (core_stats_busy),
    .iter_valid(core_stats_iter_valid),
    .iterations(core_stats_iterations)
);
