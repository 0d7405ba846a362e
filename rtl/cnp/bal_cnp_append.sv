// Sorted stream register

module bal_cnp_append
  import bal_pkg::*;
#(
    parameter  int unsigned NM     = 16,
    localparam int unsigned T      = NM + SLOT_EXTRA,
    localparam int unsigned T_BITS = $clog2(T)
) (
    input  logic                     clk,
    input  logic                     in_active,
    input  logic        [T_BITS-1:0] in_index,
    input  logic        [DC_MAX-1:0] in_certain_zero,
    input  couple_t     [DC_MAX-1:0] in_couple,
    output logic        [DC_MAX-1:0] out_certain_zero,
    output ecn_couple_t [DC_MAX-1:0] out_couple
);

  ecn_couple_t [DC_MAX-1:0] sorted_couple;
  logic        [DC_MAX-1:0] sorted_certain_zero_q;
  ecn_couple_t [DC_MAX-1:0] sorted_couple_q;

  // Append four invalid positions
  always_comb begin
    for (int p = 0; p < DC_MAX; p++) begin
      if (in_index >= T_BITS'(NM)) begin
        sorted_couple[p] = '{valid: 1'b0, llr: LLR_BITS'(LLR_MAX), sym: '0};
      end else begin
        sorted_couple[p] = '{valid: 1'b1, llr: in_couple[p].llr, sym: in_couple[p].sym};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_active) begin
      sorted_certain_zero_q <= in_certain_zero;
      sorted_couple_q       <= sorted_couple;
    end
  end

  assign out_certain_zero = sorted_certain_zero_q;
  assign out_couple       = sorted_couple_q;

endmodule
