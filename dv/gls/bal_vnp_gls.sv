// Variable node lane netlist shell

module bal_vnp
  import bal_pkg::*;
#(
    parameter int unsigned NM = 16,
    localparam int unsigned LATENCY = NM + 3
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_start,
    input  couple_t                in_intrinsic,
    input  couple_t                in_c2v,
    input  logic                   in_no_message,
    input  logic                   in_known_zero,
    input  logic    [LLR_BITS-1:0] in_offset,
    output logic                   out_start,
    output couple_t                out_couple,
    output logic    [ GF_BITS-1:0] out_decision
);

  // Carry the lane's latency, which the bench reads from its instance
  bal_vnp_netlist netlist (
      .clk(clk),
      .rst_n(rst_n),
      .in_start(in_start),
      .in_intrinsic(in_intrinsic),
      .in_c2v(in_c2v),
      .in_no_message(in_no_message),
      .in_known_zero(in_known_zero),
      .in_offset(in_offset),
      .out_start(out_start),
      .out_couple(out_couple),
      .out_decision(out_decision)
  );

endmodule
