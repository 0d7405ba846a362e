// Variable node column ports for linting the small top

module bal_vnp_column_small
  import bal_pkg::*;
#(
    localparam int unsigned LANES = build_cnps(BUILD_SMALL)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_start,
    input  couple_t [   LANES-1:0]              in_intrinsic,
    input  couple_t [   LANES-1:0]              in_c2v,
    input  logic                                in_no_message,
    input  logic    [   LANES-1:0]              in_known_zero,
    input  logic    [LLR_BITS-1:0]              in_offset,
    output logic    [   LANES-1:0]              out_start,
    output couple_t [   LANES-1:0]              out_couple,
    output logic    [   LANES-1:0][GF_BITS-1:0] out_decision
);

  // Drive every output from every input, so no port reads as unused
  logic parity;

  assign parity = ^{clk, rst_n, in_start, in_intrinsic, in_c2v, in_no_message, in_known_zero, in_offset};
  assign out_start = {LANES{parity}};
  assign out_couple = {$bits(out_couple) {parity}};
  assign out_decision = {$bits(out_decision) {parity}};

endmodule
