// DMA byte funnel shifter

module bal_dma_funnel
  import bal_pkg::*;
  import bal_dma_pkg::*;
#(
    parameter int unsigned SIDE_BITS = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [   AXI_DATA_BITS-1:0] in_low,
    input  logic [   AXI_DATA_BITS-1:0] in_high,
    input  logic [BYTE_OFFSET_BITS-1:0] in_shift,
    input  logic [   AXI_STRB_BITS-1:0] in_keep,
    input  logic [       SIDE_BITS-1:0] in_side,
    output logic                        out_valid,
    output logic [   AXI_DATA_BITS-1:0] out_data,
    output logic [       SIDE_BITS-1:0] out_side
);

  localparam int unsigned COARSE_STEP_BITS = 64;
  localparam int unsigned COARSE_BITS = AXI_DATA_BITS + 7 * 8;
  localparam int unsigned FINE_BITS = $clog2(COARSE_STEP_BITS / 8);

  logic [2*AXI_DATA_BITS-1:0] pair;
  logic [    COARSE_BITS-1:0] coarse;
  logic                       valid_s1_q;
  logic [    COARSE_BITS-1:0] coarse_s1_q;
  logic [      FINE_BITS-1:0] fine_s1_q;
  logic [  AXI_STRB_BITS-1:0] keep_s1_q;
  logic [      SIDE_BITS-1:0] side_s1_q;
  logic [  AXI_DATA_BITS-1:0] fine;
  logic [  AXI_DATA_BITS-1:0] keep_bits;
  logic                       valid_s2_q;

  // Shift by whole 8-byte steps
  assign pair   = {in_high, in_low};
  assign coarse = pair[COARSE_STEP_BITS*in_shift[BYTE_OFFSET_BITS-1:FINE_BITS]+:COARSE_BITS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= in_valid;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      coarse_s1_q <= coarse;
      fine_s1_q   <= in_shift[FINE_BITS-1:0];
      keep_s1_q   <= in_keep;
      side_s1_q   <= in_side;
    end
  end

  // Shift by single bytes and clear dropped bytes
  assign fine = coarse_s1_q[8*fine_s1_q+:AXI_DATA_BITS];

  always_comb begin
    for (int lane = 0; lane < AXI_STRB_BITS; lane++) begin
      keep_bits[8*lane+:8] = {8{keep_s1_q[lane]}};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      out_data <= fine & keep_bits;
      out_side <= side_s1_q;
    end
  end

  assign out_valid = valid_s2_q;

endmodule
