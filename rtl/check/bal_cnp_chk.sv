// Check node processor checker

module bal_cnp_chk
  import bal_pkg::*;
#(
    parameter int unsigned NM            = 16,
    parameter int unsigned LATENCY       = 73,
    parameter int unsigned CONTEXT_DEPTH = 4,
    parameter int unsigned RANK_DELAY    = 54
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     in_start,
    input logic    [DC_MAX-1:0][       GF_BITS-1:0] in_coef,
    input logic                                     out_start,
    input couple_t [DC_MAX-1:0]                     out_couple,
    input logic                                     context_push_valid,
    input logic    [DC_MAX-1:0][$clog2(DC_MAX)-1:0] context_push_rank,
    input logic                                     read_first,
    input logic    [DC_MAX-1:0][$clog2(DC_MAX)-1:0] context_pop_rank
);

  localparam int unsigned T = NM + SLOT_EXTRA;
  localparam int unsigned SINCE_BITS = $clog2(T + 1);
  localparam int unsigned NM_BITS = $clog2(NM + 1);

  logic    [                LATENCY-1:0]              start_line_q;
  logic    [             SINCE_BITS-1:0]              since_start_q;
  logic    [            CONTEXT_DEPTH:0][ DC_MAX-1:0] checked_q;
  logic    [$clog2(CONTEXT_DEPTH+1)-1:0]              checked_count_q;
  logic    [                 DC_MAX-1:0]              checked;
  logic    [                 DC_MAX-1:0]              out_checked_q;
  logic                                               out_active_q;
  logic    [                NM_BITS-1:0]              out_position_q;
  logic                                               out_active;
  logic    [                NM_BITS-1:0]              out_position;
  couple_t [                 DC_MAX-1:0]              last_couple_q;
  logic    [                 DC_MAX-1:0][GF_SIZE-1:0] seen_q;
  logic    [                 DC_MAX-1:0]              first_bad;
  logic    [                 DC_MAX-1:0]              order_bad;
  logic    [                 DC_MAX-1:0]              repeat_bad;
  logic                                               rank_permutation;

  // Minimum check spacing of T
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_start_q <= '1;
    else if (in_start) since_start_q <= '0;
    else if (since_start_q != '1) since_start_q <= since_start_q + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    in_start |-> (since_start_q >= SINCE_BITS'(T - 1)));

  // Fixed result latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_line_q <= '0;
    else start_line_q <= {start_line_q[LATENCY-2:0], in_start};
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_start == start_line_q[LATENCY-1]);

  // Queue which outputs to check, those with a nonzero coefficient
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) checked[k] = (in_coef[k] != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_count_q <= '0;
    end else begin
      case ({
        in_start, out_start
      })
        2'b10:   checked_count_q <= checked_count_q + 1'b1;
        2'b01:   checked_count_q <= checked_count_q - 1'b1;
        default: checked_count_q <= checked_count_q;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (out_start) begin
      for (int i = 0; i < CONTEXT_DEPTH; i++) checked_q[i] <= checked_q[i+1];
    end
    if (in_start) begin
      checked_q[checked_count_q-(out_start?1 : 0)] <= checked;
    end
  end

  // Follow each result's couples
  assign out_active   = out_start || out_active_q;
  assign out_position = out_start ? '0 : out_position_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q   <= 1'b0;
      out_position_q <= '0;
    end else if (out_active) begin
      out_active_q   <= (out_position != NM_BITS'(NM - 1));
      out_position_q <= out_position + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_start) out_checked_q <= checked_q[0];
  end

  always_ff @(posedge clk) begin
    if (out_active) begin
      last_couple_q <= out_couple;
      for (int k = 0; k < DC_MAX; k++) begin
        if (out_start) seen_q[k] <= GF_SIZE'(1) << out_couple[k].sym;
        else seen_q[k] <= seen_q[k] | (GF_SIZE'(1) << out_couple[k].sym);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < DC_MAX; k++) begin
      first_bad[k] = out_start && checked_q[0][k] && (out_couple[k].llr != '0);
      order_bad[k]  = out_active && !out_start && out_checked_q[k]
                      && (out_couple[k].llr < last_couple_q[k].llr);
      repeat_bad[k] = out_active && !out_start && out_checked_q[k] && seen_q[k][out_couple[k].sym];
    end
  end

  // Every message leaving starts at 0, is sorted and has distinct symbols
  assert property (@(posedge clk) disable iff (!rst_n) first_bad == '0);
  assert property (@(posedge clk) disable iff (!rst_n) order_bad == '0);
  assert property (@(posedge clk) disable iff (!rst_n) repeat_bad == '0);

  // The ranks are a permutation, so the output switch inverts the input switch
  // Count the hits only on a push, the one cycle that the property reads
  always_comb begin
    int unsigned hits;
    rank_permutation = 1'b1;
    hits = 0;
    if (context_push_valid) begin
      for (int p = 0; p < DC_MAX; p++) begin
        hits = 0;
        for (int k = 0; k < DC_MAX; k++) begin
          if (context_push_rank[k] == $clog2(DC_MAX)'(p)) hits++;
        end
        if (hits != 1) rank_permutation = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) context_push_valid |-> rank_permutation);

  // The output switch gets the ranks that the input switch used
  // Keep the stages unpacked, so a shift moves whole words
  logic [DC_MAX-1:0][$clog2(DC_MAX)-1:0] rank_line_q   [RANK_DELAY];
  logic                                  rank_returned;

  always_ff @(posedge clk) begin
    rank_line_q[0] <= context_push_rank;
    for (int i = 1; i < RANK_DELAY; i++) rank_line_q[i] <= rank_line_q[i-1];
  end

  assign rank_returned = (context_pop_rank == rank_line_q[RANK_DELAY-1]);

  assert property (@(posedge clk) disable iff (!rst_n) read_first |-> rank_returned);

endmodule

bind bal_cnp bal_cnp_chk #(
    .NM           (NM),
    .LATENCY      (LATENCY),
    .CONTEXT_DEPTH(CONTEXT_DEPTH),
    .RANK_DELAY   (READ_AT - SWITCH_AT)
) u_bal_cnp_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_start          (in_start),
    .in_coef           (in_coef),
    .out_start         (out_start),
    .out_couple        (out_couple),
    .context_push_valid(start_tap[SWITCH_AT]),
    .context_push_rank (rank),
    .read_first        (read_active && read_index == '0),
    .context_pop_rank  (context_rank)
);
