// Pre-sort switch

module bal_cnp_switch
  import bal_pkg::*;
#(
    parameter int unsigned WIDTH     = 14,
    parameter bit          TO_SORTED = 1'b1
) (
    input  logic [DC_MAX-1:0][$clog2(DC_MAX)-1:0] in_rank,
    input  logic [DC_MAX-1:0][         WIDTH-1:0] in_data,
    output logic [DC_MAX-1:0][         WIDTH-1:0] out_data
);

  localparam int unsigned RANK_BITS = $clog2(DC_MAX);

  if (TO_SORTED) begin : g_to_sorted
    // Gather input k at position rank(k). The ranks are a permutation, so an
    // AND-OR tree replaces a priority chain.
    always_comb begin
      for (int p = 0; p < DC_MAX; p++) begin
        out_data[p] = '0;
        for (int k = 0; k < DC_MAX; k++) begin
          if (in_rank[k] == RANK_BITS'(p)) out_data[p] = out_data[p] | in_data[k];
        end
      end
    end
  end else begin : g_to_input
    // Select position rank(k)
    always_comb begin
      for (int k = 0; k < DC_MAX; k++) out_data[k] = in_data[in_rank[k]];
    end
  end

endmodule
