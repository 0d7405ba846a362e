// Count of inputs ranked ahead

module bal_cnp_count
  import bal_pkg::*;
(
    input  logic [        DC_MAX-1:0] in_ahead,
    output logic [$clog2(DC_MAX)-1:0] out_count
);

  localparam int unsigned COUNT_BITS = $clog2(DC_MAX);

  logic [DC_MAX/2-1:0][1:0] pair_sum;
  logic [DC_MAX/4-1:0][2:0] quad_sum;
  logic [DC_MAX/8-1:0][3:0] octet_sum;

  // Add the flags in a tree
  always_comb begin
    for (int i = 0; i < DC_MAX / 2; i++) begin
      pair_sum[i] = {1'b0, in_ahead[2*i]} + {1'b0, in_ahead[2*i+1]};
    end
    for (int i = 0; i < DC_MAX / 4; i++) begin
      quad_sum[i] = {1'b0, pair_sum[2*i]} + {1'b0, pair_sum[2*i+1]};
    end
    for (int i = 0; i < DC_MAX / 8; i++) begin
      octet_sum[i] = {1'b0, quad_sum[2*i]} + {1'b0, quad_sum[2*i+1]};
    end
    out_count = '0;
    for (int i = 0; i < DC_MAX / 8; i++) out_count = out_count + COUNT_BITS'(octet_sum[i]);
  end

endmodule
