// Recovery buffer release

module bal_recovery_release
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter  int unsigned ENTRIES    = RR_ENTRIES,
    localparam int unsigned COUNT_BITS = $clog2(RR_RELEASE_QUEUE + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        response_store,
    input  logic                                        response_stale,
    input  logic [RR_ENTRY_BITS-1:0]                    response_entry,
    input  logic [ RR_READ_BITS-1:0]                    response_read,
    input  logic [AXI_ADDR_BITS-1:0]                    response_addr,
    input  logic                                        source_valid,
    input  logic [RR_ENTRY_BITS-1:0]                    source_entry,
    output logic [    READS_MAX-1:0][AXI_ADDR_BITS-1:0] source,
    input  logic                                        end_valid,
    input  logic [RR_ENTRY_BITS-1:0]                    end_entry,
    output logic                                        release_load,
    output logic [RR_ENTRY_BITS-1:0]                    release_entry,
    input  logic [    READS_MAX-1:0]                    release_held,
    output logic [   COUNT_BITS-1:0]                    count,
    output logic                                        rr_release_valid,
    input  logic                                        rr_release_ready,
    output logic [AXI_ADDR_BITS-1:0]                    rr_release_addr
);

  localparam int unsigned ENTRY_BITS = $clog2(ENTRIES);

  logic [    READS_MAX-1:0][AXI_ADDR_BITS-1:0] bank_read_data;
  logic                                        bank_read;
  logic [RR_ENTRY_BITS-1:0]                    bank_read_entry;
  logic                                        release_start;
  logic                                        release_load_q;
  logic [RR_ENTRY_BITS-1:0]                    release_entry_q;
  logic [    READS_MAX-1:0]                    release_mask_q;
  logic [    READS_MAX-1:0][AXI_ADDR_BITS-1:0] release_addr_q;
  logic [ RR_READ_BITS-1:0]                    release_read;
  logic                                        release_engine_push;
  logic                                        queue_push;
  logic [AXI_ADDR_BITS-1:0]                    queue_addr;
  logic                                        queue_ready;

  // Store buffer addresses
  assign bank_read       = source_valid || release_start;
  assign bank_read_entry = source_valid ? source_entry : end_entry;

  for (genvar r = 0; r < READS_MAX; r++) begin : g_bank
    bal_ram_1r1w #(
        .WIDTH(AXI_ADDR_BITS),
        .DEPTH(ENTRIES)
    ) u_bank (
        .clk         (clk),
        .write_enable(response_store && (response_read == RR_READ_BITS'(r))),
        .write_addr  (ENTRY_BITS'(response_entry)),
        .write_data  (response_addr),
        .read_enable (bank_read),
        .read_addr   (ENTRY_BITS'(bank_read_entry)),
        .read_data   (bank_read_data[r])
    );
  end

  assign source        = bank_read_data;

  // Release the buffers of ended entries, one entry at a time
  assign release_start = !source_valid && end_valid && !release_load_q && (release_mask_q == '0);

  always_comb begin
    release_read = '0;
    for (int r = READS_MAX - 1; r >= 0; r--) begin
      if (release_mask_q[r]) release_read = RR_READ_BITS'(r);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_load_q  <= 1'b0;
      release_entry_q <= '0;
      release_mask_q  <= '0;
    end else begin
      release_load_q <= release_start;
      if (release_start) release_entry_q <= end_entry;
      if (release_load_q) begin
        release_mask_q <= release_held;
      end else if (release_engine_push && queue_ready) begin
        release_mask_q[release_read] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_load_q) release_addr_q <= bank_read_data;
  end

  assign release_load        = release_load_q;
  assign release_entry       = release_entry_q;

  // Release stale buffers first, held buffers fill the other cycles
  assign release_engine_push = (release_mask_q != '0) && !response_stale;
  assign queue_push          = response_stale || release_engine_push;
  assign queue_addr          = response_stale ? response_addr : release_addr_q[release_read];

  bal_fifo #(
      .WIDTH(AXI_ADDR_BITS),
      .DEPTH(RR_RELEASE_QUEUE)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_ready),
      .push_data (queue_addr),
      .pop_valid (rr_release_valid),
      .pop_ready (rr_release_ready),
      .pop_data  (rr_release_addr),
      .count     (count)
  );

endmodule
