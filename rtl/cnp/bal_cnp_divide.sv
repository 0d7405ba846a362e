// Check node output division

module bal_cnp_divide
  import bal_pkg::*;
#(
    parameter  int unsigned NM      = 16,
    localparam int unsigned NM_BITS = $clog2(NM)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               read_active,
    input  logic    [NM_BITS-1:0]              read_index,
    input  couple_t [ DC_MAX-1:0]              in_couple,
    input  logic    [ DC_MAX-1:0][GF_BITS-1:0] in_inverse,
    input  logic    [GF_BITS-1:0]              in_parity,
    output logic                               out_start,
    output couple_t [ DC_MAX-1:0]              out_couple,
    output logic    [GF_BITS-1:0]              out_parity
);

  logic                  out_start_q;
  couple_t [ DC_MAX-1:0] out_couple_q;
  logic    [GF_BITS-1:0] out_parity_q;

  // Divide by the edge coefficient
  always_ff @(posedge clk) begin
    if (read_active) begin
      for (int k = 0; k < DC_MAX; k++) begin
        out_couple_q[k].llr <= in_couple[k].llr;
        out_couple_q[k].sym <= gf_mul(in_couple[k].sym, in_inverse[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_active && read_index == '0) out_parity_q <= in_parity;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_start_q <= 1'b0;
    else out_start_q <= read_active && (read_index == '0);
  end

  assign out_start  = out_start_q;
  assign out_couple = out_couple_q;
  assign out_parity = out_parity_q;

endmodule
