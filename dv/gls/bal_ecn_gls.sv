// Elementary check node netlist shell

module bal_ecn
  import bal_pkg::*;
#(
    parameter int unsigned T           = 20,
    parameter int unsigned BUBBLE_ROWS = 1,
    parameter int unsigned BUBBLE_COLS = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_start,
    input  logic        in_a_certain_zero,
    input  logic        in_b_certain_zero,
    input  ecn_couple_t in_a_couple,
    input  ecn_couple_t in_b_couple,
    output logic        out_certain_zero,
    output ecn_couple_t out_couple
);

  // Pick the netlist of this bubble shape, each was synthesized at one T
  if (BUBBLE_ROWS == 2 && BUBBLE_COLS == 2) begin : g_2x2
    bal_ecn_2x2_netlist netlist (
        .clk(clk),
        .rst_n(rst_n),
        .in_start(in_start),
        .in_a_certain_zero(in_a_certain_zero),
        .in_b_certain_zero(in_b_certain_zero),
        .in_a_couple(in_a_couple),
        .in_b_couple(in_b_couple),
        .out_certain_zero(out_certain_zero),
        .out_couple(out_couple)
    );
  end else if (BUBBLE_ROWS == 1 && BUBBLE_COLS == 2) begin : g_1x2
    bal_ecn_1x2_netlist netlist (
        .clk(clk),
        .rst_n(rst_n),
        .in_start(in_start),
        .in_a_certain_zero(in_a_certain_zero),
        .in_b_certain_zero(in_b_certain_zero),
        .in_a_couple(in_a_couple),
        .in_b_couple(in_b_couple),
        .out_certain_zero(out_certain_zero),
        .out_couple(out_couple)
    );
  end else if (BUBBLE_ROWS == 1 && BUBBLE_COLS == 1) begin : g_1x1
    bal_ecn_1x1_netlist netlist (
        .clk(clk),
        .rst_n(rst_n),
        .in_start(in_start),
        .in_a_certain_zero(in_a_certain_zero),
        .in_b_certain_zero(in_b_certain_zero),
        .in_a_couple(in_a_couple),
        .in_b_couple(in_b_couple),
        .out_certain_zero(out_certain_zero),
        .out_couple(out_couple)
    );
  end else begin : g_unknown
    $error("bal_ecn: no netlist of shape %0d x %0d", BUBBLE_ROWS, BUBBLE_COLS);
  end

endmodule
