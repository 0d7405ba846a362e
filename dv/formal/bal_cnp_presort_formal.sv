// Pre-sort proof harness

module bal_cnp_presort_formal
  import bal_pkg::*;
#(
    parameter int unsigned LLR_WIDTH = LLR_BITS
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 in_valid,
    input logic [DC_MAX-1:0][LLR_WIDTH-1:0]     in_llr,
    input logic [DC_MAX-1:0]                    in_cz
);

  localparam int unsigned KEY_WIDTH = LLR_WIDTH + 1;
  localparam int unsigned RANK_BITS = $clog2(DC_MAX);
  localparam logic [KEY_WIDTH-1:0] KEY_CZ = KEY_WIDTH'(2 ** LLR_WIDTH);

  logic [DC_MAX-1:0][KEY_WIDTH-1:0] key;
  logic [DC_MAX-1:0][RANK_BITS-1:0] out_rank;

  // Form keys as the check node does, certain zeros above every LLR
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) key[k] = in_cz[k] ? KEY_CZ : KEY_WIDTH'(in_llr[k]);
  end

  bal_cnp_presort #(
      .KEY_BITS(KEY_WIDTH)
  ) u_presort (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_key  (key),
      .out_rank(out_rank)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb assume (rst_n == started_q);

  // Follow the keys of the check in each stage
  logic                             compare_loaded_q = 1'b0;
  logic                             rank_loaded_q = 1'b0;
  logic [DC_MAX-1:0][KEY_WIDTH-1:0] compare_key_q;
  logic [DC_MAX-1:0][KEY_WIDTH-1:0] rank_key_q;
  logic [DC_MAX-1:0]                compare_cz_q;
  logic [DC_MAX-1:0]                rank_cz_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      compare_loaded_q <= 1'b1;
      compare_key_q    <= key;
      compare_cz_q     <= in_cz;
    end
    if (u_presort.count_valid_q) begin
      rank_loaded_q <= compare_loaded_q;
      rank_key_q    <= compare_key_q;
      rank_cz_q     <= compare_cz_q;
    end
  end

  // Ranks are distinct positions below DC_MAX
  function automatic logic is_permutation(logic [DC_MAX-1:0][RANK_BITS-1:0] rank);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < DC_MAX; k++) begin
      if (rank[k] >= RANK_BITS'(DC_MAX)) ok = 1'b0;
      for (int j = 0; j < k; j++) begin
        if (rank[j] == rank[k]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // A lower key, or an equal key at a lower index, gets the lower rank
  function automatic logic is_ordered(logic [DC_MAX-1:0][RANK_BITS-1:0] rank,
                                      logic [DC_MAX-1:0][KEY_WIDTH-1:0] order_key);
    logic ok;
    logic ahead;
    ok = 1'b1;
    for (int k = 0; k < DC_MAX; k++) begin
      for (int j = 0; j < DC_MAX; j++) begin
        ahead = (order_key[j] < order_key[k]) || (order_key[j] == order_key[k] && j < k);
        if (j != k && (rank[j] < rank[k]) != ahead) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Certain-zero inputs rank behind every other input
  function automatic logic is_cz_last(logic [DC_MAX-1:0][RANK_BITS-1:0] rank, logic [DC_MAX-1:0] cz);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < DC_MAX; k++) begin
      for (int j = 0; j < DC_MAX; j++) begin
        if (cz[k] && !cz[j] && !(rank[j] < rank[k])) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Check the count stage and the output register
  always_comb begin
    if (compare_loaded_q) begin
      assert (is_permutation(u_presort.rank));
      assert (is_ordered(u_presort.rank, compare_key_q));
      assert (is_cz_last(u_presort.rank, compare_cz_q));
    end
    if (rank_loaded_q) begin
      assert (is_permutation(out_rank));
      assert (is_ordered(out_rank, rank_key_q));
      assert (is_cz_last(out_rank, rank_cz_q));
    end
  end

endmodule
