// Check node processor of the large build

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

  bal_cnp #(
      .NM(build_nm(BUILD_LARGE))
  ) u_cnp (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_start       (in_start),
      .in_coef        (in_coef),
      .in_certain_zero(in_certain_zero),
      .in_couple      (in_couple),
      .out_start      (out_start),
      .out_couple     (out_couple),
      .out_parity     (out_parity)
  );

endmodule
