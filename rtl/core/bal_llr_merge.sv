// Bitonic merge levels

module bal_llr_merge #(
    parameter int unsigned ELEMENT_BITS = 14,
    parameter int unsigned LIST = 16,
    parameter int unsigned FIRST_LEVEL = 0,
    parameter int unsigned LEVELS = 4
) (
    input  logic [ELEMENT_BITS-1:0] in_list [LIST-1:0],
    output logic [ELEMENT_BITS-1:0] out_list[LIST-1:0]
);

  // Exchange entries LIST >> (level + 1) apart, lower element first
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned STRIDE = LIST >> (FIRST_LEVEL + level + 1);

    logic [ELEMENT_BITS-1:0] level_in [LIST-1:0];
    logic [ELEMENT_BITS-1:0] level_out[LIST-1:0];

    if (level == 0) begin : g_first
      assign level_in = in_list;
    end else begin : g_next
      assign level_in = g_level[level-1].level_out;
    end

    for (genvar i = 0; i < LIST; i++) begin : g_entry
      if ((i & STRIDE) == 0) begin : g_exchange
        logic swap;
        assign swap = level_in[i] > level_in[i+STRIDE];
        assign level_out[i] = swap ? level_in[i+STRIDE] : level_in[i];
        assign level_out[i+STRIDE] = swap ? level_in[i] : level_in[i+STRIDE];
      end
    end
  end

  assign out_list = g_level[LEVELS-1].level_out;

endmodule
