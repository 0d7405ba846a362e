// Check node processor ports for linting the large top

module bal_cnp_large
  import bal_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_start,
    input  logic    [ DC_MAX-1:0][GF_BITS-1:0] in_coef,
    input  logic    [ DC_MAX-1:0]              in_certain_zero,
    input  couple_t [ DC_MAX-1:0]              in_couple,
    output logic                               out_start,
    output couple_t [ DC_MAX-1:0]              out_couple,
    output logic    [GF_BITS-1:0]              out_parity
);

  // Drive every output from every input, so no port reads as unused
  logic parity;

  assign parity     = ^{clk, rst_n, in_start, in_coef, in_certain_zero, in_couple};
  assign out_start  = parity;
  assign out_couple = {$bits(out_couple) {parity}};
  assign out_parity = {GF_BITS{parity}};

endmodule
