// Pre-sort ranks and switch round-trip proof harness

module bal_cnp_presort_formal
  import bal_pkg::*;
#(
    parameter int unsigned KEY_WIDTH = LLR_BITS + 1,
    parameter int unsigned WIDTH     = 2
) (
    input logic                                     clk,
    input logic                                     in_valid,
    input logic [        DC_MAX-1:0][KEY_WIDTH-1:0] in_key,
    input logic [        DC_MAX-1:0][    WIDTH-1:0] lane_data,
    input logic [$clog2(DC_MAX)-1:0]                pick
);

  localparam int unsigned RANK_BITS = $clog2(DC_MAX);

  logic                             rst_n;
  logic [DC_MAX-1:0][RANK_BITS-1:0] out_rank;
  logic [DC_MAX-1:0][   DC_MAX-1:0] first;
  logic [DC_MAX-1:0][RANK_BITS-1:0] count;

  bal_cnp_presort #(
      .KEY_BITS(KEY_WIDTH)
  ) u_presort (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_key  (in_key),
      .out_rank(out_rank)
  );

  // The script cuts both, so they are free apart from the lemmas below.
  assign first = u_presort.first_q;
  assign count = u_presort.rank;

  // Reset in cycle 0 only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  logic valid_d1_q = 1'b0;
  logic valid_d2_q = 1'b0;

  always_ff @(posedge clk) begin
    valid_d1_q <= rst_n && in_valid;
    valid_d2_q <= rst_n && valid_d1_q;
  end

  // Pick and hold one input
  logic [RANK_BITS-1:0] pick_q;

  always_ff @(posedge clk) pick_q <= pick;

  always_comb begin
    if (started_q) assume (pick == pick_q);
  end

  // Select the picked input's signals
  logic [   DC_MAX-1:0] pick_onehot;
  logic [   DC_MAX-1:0] first_pick;
  logic [   DC_MAX-1:0] column_pick;
  logic [RANK_BITS-1:0] count_pick;
  logic [RANK_BITS-1:0] rank_pick;

  for (genvar k = 0; k < DC_MAX; k++) begin : g_onehot
    assign pick_onehot[k] = pick == k;
  end

  always_comb begin
    first_pick  = '0;
    column_pick = '0;
    count_pick  = '0;
    rank_pick   = '0;
    for (int k = 0; k < DC_MAX; k++) begin
      first_pick = first_pick | (first[k] & {DC_MAX{pick_onehot[k]}});
      count_pick = count_pick | (count[k] & {RANK_BITS{pick_onehot[k]}});
      rank_pick  = rank_pick | (out_rank[k] & {RANK_BITS{pick_onehot[k]}});
      for (int j = 0; j < DC_MAX; j++)
      column_pick[j] = column_pick[j] | (first[j][k] & pick_onehot[k]);
    end
  end

  // Record which inputs the loaded comparisons put ahead of the picked one
  logic [DC_MAX-1:0] ahead_pick_q;

  always_ff @(posedge clk) ahead_pick_q <= first_pick;

  // Relate the picked input
  logic [DC_MAX-1:0] order_fact;
  logic [DC_MAX-1:0] count_fact;
  logic [DC_MAX-1:0] rank_ok;

  for (genvar j = 0; j < DC_MAX; j++) begin : g_j
    logic ahead;
    logic behind;
    logic subset_ahead;
    logic subset_behind;

    assign ahead = first_pick[j];
    assign behind = column_pick[j];
    assign subset_ahead = (first[j] & ~first_pick) == '0 && first[j] != first_pick;
    assign subset_behind = (first_pick & ~first[j]) == '0 && first[j] != first_pick;

    // The order lemma for the pair: no input is ahead of itself, of two
    // inputs exactly one is ahead, and whatever is ahead of the one ahead is
    // ahead of the other as well
    assign order_fact[j] = pick_onehot[j] ? !ahead :
        !first[j][j] && (ahead != behind) && (!ahead || (first[j] & ~first_pick) == '0) &&
        (!behind || (first_pick & ~first[j]) == '0);

    // Pair count lemma
    assign count_fact[j] = (!subset_ahead || count[j] < count_pick) &&
                           (!subset_behind || count_pick < count[j]);

    // The ranks of the pair are distinct and follow the loaded comparisons
    assign rank_ok[j] = pick_onehot[j] ||
        ((out_rank[j] < rank_pick) == ahead_pick_q[j] && out_rank[j] != rank_pick);
  end

  // Take the count and order lemmas as facts for every pair that holds the
  // picked input. The count proof covers every input of the count tree and
  // the order proof every loaded comparison.
  always_comb begin
    if (pick < DC_MAX) begin
      assume ((&count_fact) && ((&first_pick) || count_pick < RANK_BITS'(DC_MAX)));
      if (valid_d1_q) assume (&order_fact);
    end
  end

  // Switch free lanes to sorted order and back with the ranks of the check
  logic [DC_MAX-1:0][WIDTH-1:0] sorted_data;
  logic [DC_MAX-1:0][WIDTH-1:0] returned_data;
  logic [ WIDTH-1:0]            lane_pick;
  logic [ WIDTH-1:0]            sorted_pick;
  logic [ WIDTH-1:0]            returned_pick;

  bal_cnp_switch #(
      .WIDTH    (WIDTH),
      .TO_SORTED(1'b1)
  ) u_input_switch (
      .in_rank (out_rank),
      .in_data (lane_data),
      .out_data(sorted_data)
  );

  bal_cnp_switch #(
      .WIDTH    (WIDTH),
      .TO_SORTED(1'b0)
  ) u_output_switch (
      .in_rank (out_rank),
      .in_data (sorted_data),
      .out_data(returned_data)
  );

  always_comb begin
    lane_pick     = '0;
    sorted_pick   = '0;
    returned_pick = '0;
    for (int k = 0; k < DC_MAX; k++) begin
      lane_pick     = lane_pick | (lane_data[k] & {WIDTH{pick_onehot[k]}});
      returned_pick = returned_pick | (returned_data[k] & {WIDTH{pick_onehot[k]}});
      sorted_pick   = sorted_pick | (sorted_data[k] & {WIDTH{rank_pick == RANK_BITS'(k)}});
    end
  end

  // Ranks of the picked input two cycles after its keys, and its round trip
  always_comb begin
    if (valid_d2_q && pick < DC_MAX) begin
      assert ((&rank_ok) && rank_pick < RANK_BITS'(DC_MAX));
      assert (sorted_pick == lane_pick);
      assert (returned_pick == lane_pick);
    end
  end

endmodule
