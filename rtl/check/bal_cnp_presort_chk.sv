// Pre-sort checker

module bal_cnp_presort_chk
  import bal_pkg::*;
#(
    parameter int unsigned KEY_BITS = LLR_BITS + 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic [DC_MAX-1:0][      KEY_BITS-1:0] in_key,
    input logic [DC_MAX-1:0][        DC_MAX-1:0] first_q,
    input logic [DC_MAX-1:0][$clog2(DC_MAX)-1:0] rank,
    input logic [DC_MAX-1:0][$clog2(DC_MAX)-1:0] out_rank
);

  localparam int unsigned RANK_BITS = $clog2(DC_MAX);

  typedef logic [DC_MAX-1:0][RANK_BITS-1:0] ranks_t;
  typedef logic [DC_MAX-1:0][KEY_BITS-1:0] keys_t;
  typedef logic [DC_MAX-1:0][DC_MAX-1:0] order_t;

  logic  order_check_q;
  logic  rank_check_q;
  keys_t key_q;
  keys_t key_d2_q;
  logic  order_ok;
  logic  strict_ok;
  logic  monotone_ok;
  logic  rank_ok;
  logic  key_tie;

  // Input j is ahead of input k by ascending (key, index)
  function automatic order_t key_order(keys_t check_key);
    order_t ahead;
    for (int row = 0; row < DC_MAX; row++) begin
      for (int col = 0; col < DC_MAX; col++) begin
        ahead[row][col] = (check_key[col] < check_key[row]) || (check_key[col] == check_key[row] && col < row);
      end
    end
    return ahead;
  endfunction

  // Distinct ranks below DC_MAX
  function automatic logic is_permutation(ranks_t check_rank);
    logic ok;
    ok = 1'b1;
    for (int high = 0; high < DC_MAX; high++) begin
      if (check_rank[high] >= RANK_BITS'(DC_MAX)) ok = 1'b0;
      for (int low = 0; low < high; low++) begin
        if (check_rank[low] == check_rank[high]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // One input ranks ahead of another exactly when its key is lower, or equal at a lower index
  function automatic logic is_ordered(ranks_t check_rank, keys_t check_key);
    logic   ok;
    order_t ahead;
    ok    = 1'b1;
    ahead = key_order(check_key);
    for (int high = 0; high < DC_MAX; high++) begin
      for (int low = 0; low < DC_MAX; low++) begin
        if (low != high && (check_rank[low] < check_rank[high]) != ahead[high][low]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // A row that is a proper subset of another counts fewer, and a row with a clear flag stays below DC_MAX
  function automatic logic counts_monotone(order_t check_first, ranks_t check_count);
    logic ok;
    ok = 1'b1;
    for (int high = 0; high < DC_MAX; high++) begin
      if (!(&check_first[high]) && check_count[high] >= RANK_BITS'(DC_MAX)) ok = 1'b0;
      for (int low = 0; low < DC_MAX; low++) begin
        if ((check_first[low] & ~check_first[high]) == '0 && check_first[low] != check_first[high] &&
            check_count[low] >= check_count[high])
          ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // No input is ahead of itself, of two inputs exactly one is ahead, and ahead is transitive
  function automatic logic is_strict_total(order_t check_first);
    logic ok;
    ok = 1'b1;
    for (int first = 0; first < DC_MAX; first++) begin
      if (check_first[first][first]) ok = 1'b0;
      for (int second = 0; second < DC_MAX; second++) begin
        if (first != second && check_first[second][first] == check_first[first][second]) ok = 1'b0;
        for (int third = 0; third < DC_MAX; third++) begin
          if (check_first[second][first] && check_first[third][second] && !check_first[third][first])
            ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Two inputs share a key below the certain-zero key, which has the top bit set
  function automatic logic has_tie(keys_t check_key);
    logic tie;
    tie = 1'b0;
    for (int high = 0; high < DC_MAX; high++) begin
      for (int low = 0; low < high; low++) begin
        if (check_key[low] == check_key[high] && !check_key[high][KEY_BITS-1]) tie = 1'b1;
      end
    end
    return tie;
  endfunction

  // Delay the keys and their valid flag to the comparisons and the ranks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_check_q <= 1'b0;
      rank_check_q  <= 1'b0;
    end else begin
      order_check_q <= in_valid;
      rank_check_q  <= order_check_q;
    end
  end

  always_ff @(posedge clk) begin
    key_q    <= in_key;
    key_d2_q <= key_q;
  end

  // Evaluate each check function only in the cycle that its property reads,
  // because evaluated every cycle they cost more simulation time than the
  // pre-sort itself. The comparisons change only in the cycle after in_valid.
  always_comb begin
    order_ok    = 1'b1;
    strict_ok   = 1'b1;
    monotone_ok = 1'b1;
    rank_ok     = 1'b1;
    key_tie     = 1'b0;
    if (order_check_q) begin
      order_ok    = (first_q == key_order(key_q));
      strict_ok   = is_strict_total(first_q);
      monotone_ok = counts_monotone(first_q, rank);
    end
    if (rank_check_q) rank_ok = is_permutation(out_rank) && is_ordered(out_rank, key_d2_q);
    if (in_valid) key_tie = has_tie(in_key);
  end

  // Comparisons of a check hold its (key, index) order one cycle after its keys
  assert property (@(posedge clk) disable iff (!rst_n) order_check_q |-> order_ok);

  assert property (@(posedge clk) disable iff (!rst_n) order_check_q |-> strict_ok);

  // The count tree is monotone in the set of inputs ahead
  assert property (@(posedge clk) disable iff (!rst_n) monotone_ok);

  // Ranks of a check leave two cycles after its keys
  assert property (@(posedge clk) disable iff (!rst_n) rank_check_q |-> rank_ok);

  // Cover points
  second_llr_tie :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && key_tie);

endmodule

bind bal_cnp_presort bal_cnp_presort_chk #(
    .KEY_BITS(KEY_BITS)
) u_bal_cnp_presort_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_key  (in_key),
    .first_q (first_q),
    .rank    (rank),
    .out_rank(out_rank)
);
