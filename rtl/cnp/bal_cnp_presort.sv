// Pre-sort ranks of the check inputs

module bal_cnp_presort
  import bal_pkg::*;
#(
    parameter int unsigned KEY_BITS = LLR_BITS + 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic [DC_MAX-1:0][      KEY_BITS-1:0] in_key,
    output logic [DC_MAX-1:0][$clog2(DC_MAX)-1:0] out_rank
);

  localparam int unsigned COUNT_BITS = $clog2(DC_MAX);

  logic [DC_MAX-1:0][    DC_MAX-1:0] first_q;
  logic                              count_valid_q;
  logic [DC_MAX-1:0][COUNT_BITS-1:0] rank_q;
  logic [DC_MAX-1:0][COUNT_BITS-1:0] rank;

  // Compare every pair, the lower index first on equal keys
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int k = 0; k < DC_MAX; k++) begin
        for (int j = 0; j < DC_MAX; j++) begin
          if (j < k) first_q[k][j] <= (in_key[j] <= in_key[k]);
          else if (j > k) first_q[k][j] <= (in_key[j] < in_key[k]);
          else first_q[k][j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_valid_q <= 1'b0;
    else count_valid_q <= in_valid;
  end

  // Count inputs ranked ahead
  for (genvar k = 0; k < DC_MAX; k++) begin : g_count
    bal_cnp_count u_count (
        .in_ahead (first_q[k]),
        .out_count(rank[k])
    );
  end

  always_ff @(posedge clk) begin
    if (count_valid_q) rank_q <= rank;
  end

  assign out_rank = rank_q;

endmodule
