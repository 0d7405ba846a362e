// Check node entry stage

module bal_cnp_entry
  import bal_pkg::*;
#(
    parameter  int unsigned NM       = 16,
    localparam int unsigned NM_BITS  = $clog2(NM),
    localparam int unsigned KEY_BITS = LLR_BITS + 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_start,
    input  logic    [ DC_MAX-1:0][ GF_BITS-1:0] in_coef,
    input  logic    [ DC_MAX-1:0]               in_certain_zero,
    input  couple_t [ DC_MAX-1:0]               in_couple,
    input  logic                                in_active,
    input  logic    [NM_BITS-1:0]               in_index,
    output logic    [ DC_MAX-1:0][ GF_BITS-1:0] out_coef,
    output logic    [ DC_MAX-1:0]               out_certain_zero,
    output logic    [ DC_MAX-1:0][KEY_BITS-1:0] out_key,
    output couple_t [ DC_MAX-1:0]               out_couple,
    output logic    [GF_BITS-1:0]               out_parity
);

  localparam logic [KEY_BITS-1:0] KEY_CERTAIN_ZERO = KEY_BITS'(LLR_MAX + 1);

  logic    [ DC_MAX-1:0][GF_BITS-1:0] coef_q;
  logic    [ DC_MAX-1:0]              certain_zero_q;
  logic    [ DC_MAX-1:0][GF_BITS-1:0] coef_now;
  logic    [ DC_MAX-1:0]              certain_zero_now;
  couple_t [ DC_MAX-1:0]              weighted;
  couple_t [ DC_MAX-1:0]              weighted_q;
  couple_t [ DC_MAX-1:0]              weighted_d1_q;
  couple_t [ DC_MAX-1:0]              weighted_d2_q;
  logic    [GF_BITS-1:0]              parity;
  logic    [GF_BITS-1:0]              parity_q;

  // Capture coefficients and flags, which are valid with in_start only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_q         <= '0;
      certain_zero_q <= '0;
    end else if (in_start) begin
      coef_q         <= in_coef;
      certain_zero_q <= in_certain_zero;
    end
  end

  assign coef_now         = in_start ? in_coef : coef_q;
  assign certain_zero_now = in_start ? in_certain_zero : certain_zero_q;

  // Weight couples, substitute certain zeros
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) begin
      if (certain_zero_now[k]) begin
        weighted[k].llr = (in_index == '0) ? '0 : LLR_BITS'(LLR_MAX);
        weighted[k].sym = GF_BITS'(in_index);
      end else begin
        weighted[k].llr = in_couple[k].llr;
        weighted[k].sym = gf_mul(in_couple[k].sym, coef_now[k]);
      end
    end
  end

  // Sum the weighted symbols into the parity
  always_comb begin
    parity = '0;
    for (int k = 0; k < DC_MAX; k++) begin
      if (!certain_zero_now[k]) parity = parity ^ weighted[k].sym;
    end
  end

  always_ff @(posedge clk) begin
    if (in_start) parity_q <= parity;
  end

  // Hold couples for the ranks
  always_ff @(posedge clk) begin
    if (in_active) weighted_q <= weighted;
    weighted_d1_q <= weighted_q;
    weighted_d2_q <= weighted_d1_q;
  end

  // Key the pre-sort on the second LLR, certain-zero inputs last
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) begin
      out_key[k] = certain_zero_q[k] ? KEY_CERTAIN_ZERO : KEY_BITS'(in_couple[k].llr);
    end
  end

  assign out_coef         = coef_q;
  assign out_certain_zero = certain_zero_q;
  assign out_couple       = weighted_d2_q;
  assign out_parity       = parity_q;

endmodule
