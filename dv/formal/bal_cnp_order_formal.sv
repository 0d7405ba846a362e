// Pre-sort comparison order proof harness

module bal_cnp_order_formal
  import bal_pkg::*;
#(
    parameter int unsigned LLR_WIDTH = LLR_BITS
) (
    input logic                                     clk,
    input logic                                     in_valid,
    input logic [        DC_MAX-1:0][LLR_WIDTH-1:0] check_llr,
    input logic [        DC_MAX-1:0]                check_certain_zero,
    input logic [$clog2(DC_MAX)-1:0]                first_index,
    input logic [$clog2(DC_MAX)-1:0]                middle_index,
    input logic [$clog2(DC_MAX)-1:0]                last_index
);

  localparam int unsigned KEY_WIDTH = LLR_WIDTH + 1;
  localparam logic [KEY_WIDTH-1:0] KEY_CERTAIN_ZERO = KEY_WIDTH'(2 ** LLR_WIDTH);

  logic                             rst_n;
  logic [DC_MAX-1:0][KEY_WIDTH-1:0] key;
  logic [DC_MAX-1:0][   DC_MAX-1:0] order;
  logic                             indices_valid;
  logic                             middle_after_first;
  logic                             last_after_middle;
  logic                             last_after_first;
  logic                             first_after_middle;

  // Form keys as the check node does, certain zeros above every LLR
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) key[k] = check_certain_zero[k] ? KEY_CERTAIN_ZERO : KEY_WIDTH'(check_llr[k]);
  end

  bal_cnp_presort #(
      .KEY_BITS(KEY_WIDTH)
  ) u_presort (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_key  (key),
      .out_rank()
  );

  // Reset in cycle 0 only
  logic started_q = 1'b0;
  logic valid_d1_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q  <= 1'b1;
    valid_d1_q <= rst_n && in_valid;
  end

  assign rst_n = started_q;

  // Keep the compared keys
  logic [DC_MAX-1:0][KEY_WIDTH-1:0] key_d1_q;

  always_ff @(posedge clk) key_d1_q <= key;

  // Input j is ahead of input k by ascending (key, index)
  function automatic logic reference_ahead(logic [DC_MAX-1:0][KEY_WIDTH-1:0] order_key, int unsigned j,
                                           int unsigned k);
    return (order_key[j] < order_key[k]) || (order_key[j] == order_key[k] && j < k);
  endfunction

  always_comb begin
    for (int k = 0; k < DC_MAX; k++) begin
      for (int j = 0; j < DC_MAX; j++) order[k][j] = reference_ahead(key_d1_q, j, k);
    end
  end

  // Pick three inputs freely, so the order proof covers every triple
  assign indices_valid = first_index < DC_MAX && middle_index < DC_MAX && last_index < DC_MAX;
  assign middle_after_first = reference_ahead(key_d1_q, first_index, middle_index);
  assign first_after_middle = reference_ahead(key_d1_q, middle_index, first_index);
  assign last_after_middle = reference_ahead(key_d1_q, middle_index, last_index);
  assign last_after_first = reference_ahead(key_d1_q, first_index, last_index);

  // The comparisons hold the (key, index) order, a strict total order
  always_comb begin
    if (valid_d1_q) begin
      assert (u_presort.first_q == order);
      if (indices_valid) begin
        assert (!reference_ahead(key_d1_q, first_index, first_index));
        if (first_index != middle_index) assert (middle_after_first != first_after_middle);
        if (middle_after_first && last_after_middle) assert (last_after_first);
      end
    end
  end

endmodule
