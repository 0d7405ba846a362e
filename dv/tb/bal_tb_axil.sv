// AXI4-Lite driver

interface bal_tb_axil_if (
    input logic clk
);

  logic        rst_n;
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  // Inputs are sampled here. Outputs are driven with nonblocking assignments right
  // after the edge, because Verilator loses clocking block outputs when the
  // simulation starts from random initial values.
  clocking cb @(posedge clk);
    default input #1step;
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp, irq;
  endclocking

  // Idle the master side
  task automatic idle();
    awvalid <= 0;
    awaddr  <= '0;
    awprot  <= '0;
    wvalid  <= 0;
    wdata   <= '0;
    wstrb   <= '0;
    bready  <= 0;
    arvalid <= 0;
    araddr  <= '0;
    arprot  <= '0;
    rready  <= 0;
  endtask

endinterface

package bal_tb_axil_pkg;
  import bal_tb_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  class bal_tb_axil;
    virtual bal_tb_axil_if vif;
    semaphore              write_lock;
    semaphore              read_lock;
    int unsigned           delay_pct;
    longint unsigned       writes;
    longint unsigned       reads;

    function new(virtual bal_tb_axil_if vif);
      this.vif = vif;
      write_lock = new(1);
      read_lock = new(1);
      delay_pct = 0;
    endfunction

    task automatic random_wait();
      while (chance(delay_pct)) @(vif.cb);
    endtask

    // Write with independent channels
    task automatic write_raw(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp);
      write_lock.get(1);
      @(vif.cb);
      fork
        begin
          random_wait();
          vif.awvalid <= 1;
          vif.awaddr  <= addr;
          vif.awprot  <= 3'($urandom);
          do @(vif.cb); while (!vif.cb.awready);
          vif.awvalid <= 0;
        end
        begin
          random_wait();
          vif.wvalid <= 1;
          vif.wdata  <= data;
          vif.wstrb  <= strb;
          do @(vif.cb); while (!vif.cb.wready);
          vif.wvalid <= 0;
        end
      join
      random_wait();
      vif.bready <= 1;
      do @(vif.cb); while (!vif.cb.bvalid);
      resp = vif.cb.bresp;
      vif.bready <= 0;
      writes++;
      write_lock.put(1);
    endtask

    task automatic read_raw(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      read_lock.get(1);
      @(vif.cb);
      random_wait();
      vif.arvalid <= 1;
      vif.araddr  <= addr;
      vif.arprot  <= 3'($urandom);
      do @(vif.cb); while (!vif.cb.arready);
      vif.arvalid <= 0;
      random_wait();
      vif.rready <= 1;
      do @(vif.cb); while (!vif.cb.rvalid);
      data = vif.cb.rdata;
      resp = vif.cb.rresp;
      vif.rready <= 0;
      reads++;
      read_lock.put(1);
    endtask

    // Register access that must succeed
    task automatic write(int addr, int data);
      logic [1:0] resp;
      write_raw(16'(addr), data, 4'hF, resp);
      if (resp != RESP_OKAY) fail($sformatf("register write 0x%04h = 0x%08h answered %0d", addr, data, resp));
    endtask

    task automatic read(int addr, output int data);
      logic [ 1:0] resp;
      logic [31:0] value;
      read_raw(16'(addr), value, resp);
      data = int'(value);
      if (resp != RESP_OKAY) fail($sformatf("register read 0x%04h answered %0d", addr, resp));
    endtask

    // Access with an expected response
    task automatic write_expect(int addr, int data, logic [1:0] expected);
      logic [1:0] resp;
      write_raw(16'(addr), data, 4'hF, resp);
      if (resp != expected)
        fail($sformatf("register write 0x%04h = 0x%08h answered %0d, expected %0d", addr, data, resp, expected));
    endtask

  endclass

endpackage
