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
    input logic                                                       select_active,
    input logic        [            $clog2(T+2)-1:0]                  select_index,
    input logic        [            $clog2(T+2)-1:0]                  port_index,
    input logic        [BUBBLE_ROWS+BUBBLE_COLS-1:0][$clog2(T+2)-1:0] line_index_q,
    input logic        [BUBBLE_ROWS+BUBBLE_COLS-1:0]                  chosen,
    input ecn_couple_t                                                out_couple
);

  localparam int unsigned LINES = BUBBLE_ROWS + BUBBLE_COLS;
  localparam int unsigned INDEX_BITS = $clog2(T + 2);

  logic                  out_active_q;
  logic [INDEX_BITS-1:0] out_position_q;
  logic [  LLR_BITS-1:0] last_llr_q;
  logic [   GF_SIZE-1:0] seen_q;
  logic [  INDEX_BITS:0] since_start_q;
  logic                  out_first;
  logic                  out_later;
  logic [     LINES-1:0] read_ahead;
  logic [     LINES-1:0] exhausted_chosen;

  // Track output positions, one cycle behind the selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active_q   <= 1'b0;
      out_position_q <= '0;
    end else begin
      out_active_q   <= select_active;
      out_position_q <= select_index;
    end
  end

  assign out_first = out_active_q && (out_position_q == '0);
  assign out_later = out_active_q && (out_position_q != '0);

  always_ff @(posedge clk) begin
    if (out_active_q) begin
      last_llr_q <= out_couple.llr;
      if (out_first) seen_q <= out_couple.valid ? (GF_SIZE'(1) << out_couple.sym) : '0;
      else if (out_couple.valid) seen_q <= seen_q | (GF_SIZE'(1) << out_couple.sym);
    end
  end

  // Position 0 is valid with LLR 0
  assert property (@(posedge clk) disable iff (!rst_n)
    out_first |-> (out_couple.valid && out_couple.llr == '0));

  // Sorted output
  assert property (@(posedge clk) disable iff (!rst_n)
    out_later |-> (out_couple.llr >= last_llr_q));

  // Valid symbols distinct
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_later && out_couple.valid) |-> !seen_q[out_couple.sym]);

  // Every line head lies in data already arrived, and an exhausted line is never taken
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      read_ahead[l] = (line_index_q[l] < INDEX_BITS'(T)) && (line_index_q[l] > port_index);
      exhausted_chosen[l] = chosen[l] && (line_index_q[l] >= INDEX_BITS'(T));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (select_active && select_index != '0) |-> (read_ahead == '0));

  assert property (@(posedge clk) disable iff (!rst_n)
    (select_active && select_index != '0) |-> (exhausted_chosen == '0));

  // Streams start at least T cycles apart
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
    .select_active(select_active),
    .select_index (select_index),
    .port_index   (port_index),
    .line_index_q (line_index_q),
    .chosen       (chosen),
    .out_couple   (out_couple)
);
