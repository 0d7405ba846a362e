// Elementary check node checker

module bal_ecn_chk
  import bal_pkg::*;
#(
    parameter int unsigned T           = 20,
    parameter int unsigned BUBBLE_ROWS = 1,
    parameter int unsigned BUBBLE_COLS = 1
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       in_start,
    input logic                                                       arrive_active,
    input logic        [            $clog2(T+2)-1:0]                  arrive_index,
    input logic        [BUBBLE_ROWS+BUBBLE_COLS-1:0][$clog2(T+2)-1:0] line_index_q,
    input logic        [BUBBLE_ROWS+BUBBLE_COLS-1:0]                  first_pick,
    input logic        [BUBBLE_ROWS+BUBBLE_COLS-1:0]                  second_pick,
    input logic                                                       select_first,
    input logic                                                       select_second,
    input logic                                                       emit_active,
    input logic                                                       emit_start,
    input ecn_couple_t                                                out_couple
);

  localparam int unsigned LINES = BUBBLE_ROWS + BUBBLE_COLS;
  localparam int unsigned INDEX_BITS = $clog2(T + 2);

  typedef logic [INDEX_BITS-1:0] index_t;

  logic                    out_active_q;
  logic                    out_first_q;
  logic   [  LLR_BITS-1:0] last_llr_q;
  logic   [   GF_SIZE-1:0] seen_q;
  logic   [  INDEX_BITS:0] since_start_q;
  logic                    out_first;
  logic                    out_later;
  logic                    step_valid_q;
  index_t [     LINES-1:0] line_index_last_q;
  logic   [INDEX_BITS+1:0] step_total;
  logic   [     LINES-1:0] line_unready;
  logic   [     LINES-1:0] first_bad;
  logic   [     LINES-1:0] second_bad;

  // Track output positions, one cycle behind the emission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q <= 1'b0;
      out_first_q  <= 1'b0;
    end else begin
      out_active_q <= emit_active;
      out_first_q  <= emit_start;
    end
  end

  assign out_first = out_active_q && out_first_q;
  assign out_later = out_active_q && !out_first_q;

  always_ff @(posedge clk) begin
    if (out_active_q) begin
      last_llr_q <= out_couple.llr;
      if (out_first) seen_q <= out_couple.valid ? (GF_SIZE'(1) << out_couple.sym) : '0;
      else if (out_couple.valid) seen_q <= seen_q | (GF_SIZE'(1) << out_couple.sym);
    end
  end

  // Position 0 valid at LLR 0
  assert property (@(posedge clk) disable iff (!rst_n)
    out_first |-> (out_couple.valid && out_couple.llr == '0));

  // Sorted output
  assert property (@(posedge clk) disable iff (!rst_n)
    out_later |-> (out_couple.llr >= last_llr_q));

  // Valid symbols distinct
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_later && out_couple.valid) |-> !seen_q[out_couple.sym]);

  // Selections only while the inputs arrive, the second after the first
  assert property (@(posedge clk) disable iff (!rst_n)
    select_first |-> (arrive_active && arrive_index >= INDEX_BITS'(BUBBLE_ROWS)));

  assert property (@(posedge clk) disable iff (!rst_n) select_second |-> select_first);

  assert property (@(posedge clk) disable iff (!rst_n) select_first |-> $onehot(first_pick));

  assert property (@(posedge clk) disable iff (!rst_n) select_second |-> $onehot(second_pick));

  // A selection needs every line with cells ready, and takes a cell that exists
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      line_unready[l] = (line_index_q[l] < index_t'(T)) && (line_index_q[l] > arrive_index);
      first_bad[l] = first_pick[l] && (line_index_q[l] >= index_t'(T));
      second_bad[l]   = second_pick[l] &&
          (((line_index_q[l] + index_t'(first_pick[l])) >= index_t'(T)) ||
           ((line_index_q[l] + index_t'(first_pick[l])) > arrive_index));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    select_first |-> (line_unready == '0 && first_bad == '0));

  assert property (@(posedge clk) disable iff (!rst_n) select_second |-> (second_bad == '0));

  // At most two selections a cycle, seen as the total advance of the lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_valid_q <= 1'b0;
    else step_valid_q <= !in_start;
  end

  always_ff @(posedge clk) begin
    line_index_last_q <= line_index_q;
  end

  always_comb begin
    step_total = '0;
    for (int l = 0; l < LINES; l++) begin
      step_total = step_total + (INDEX_BITS + 2)'(line_index_q[l] - line_index_last_q[l]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid_q |-> (step_total <= (INDEX_BITS + 2)'(2)));

  // Minimum stream spacing of T
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_start_q <= '1;
    else if (in_start) since_start_q <= '0;
    else if (since_start_q != '1) since_start_q <= since_start_q + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    in_start |-> (since_start_q >= (INDEX_BITS + 1)'(T - 1)));

endmodule

bind bal_ecn bal_ecn_chk #(
    .T          (T),
    .BUBBLE_ROWS(BUBBLE_ROWS),
    .BUBBLE_COLS(BUBBLE_COLS)
) u_bal_ecn_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_start     (in_start),
    .arrive_active(arrive_active),
    .arrive_index (arrive_index),
    .line_index_q (line_index_q),
    .first_pick   (first_pick),
    .second_pick  (second_pick),
    .select_first (select_first),
    .select_second(select_second),
    .emit_active  (emit_active),
    .emit_start   (emit_start),
    .out_couple   (out_couple)
);
