// Pre-sort switch checker

module bal_cnp_switch_chk
  import bal_pkg::*;
#(
    parameter int unsigned WIDTH = 14
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_active,
    input logic [DC_MAX-1:0][$clog2(DC_MAX)-1:0] in_rank,
    input logic [DC_MAX-1:0][         WIDTH-1:0] in_data,
    input logic [DC_MAX-1:0][         WIDTH-1:0] sorted_data
);

  localparam int unsigned RANK_BITS = $clog2(DC_MAX);

  logic [DC_MAX-1:0][WIDTH-1:0] returned_data;
  logic                         placed_ok;
  logic                         round_trip_ok;

  // Apply the output switch to what the input switch produced
  bal_cnp_switch #(
      .WIDTH    (WIDTH),
      .TO_SORTED(1'b0)
  ) u_round_trip (
      .in_rank (in_rank),
      .in_data (sorted_data),
      .out_data(returned_data)
  );

  // Input i at rank(i)
  function automatic logic is_placed(logic [DC_MAX-1:0][RANK_BITS-1:0] check_rank,
                                     logic [DC_MAX-1:0][WIDTH-1:0] check_in,
                                     logic [DC_MAX-1:0][WIDTH-1:0] check_sorted);
    logic ok;
    ok = 1'b1;
    for (int input_index = 0; input_index < DC_MAX; input_index++) begin
      if (check_rank[input_index] >= RANK_BITS'(DC_MAX) ||
          check_sorted[check_rank[input_index]] != check_in[input_index])
        ok = 1'b0;
    end
    return ok;
  endfunction

  // Evaluate the checks only while the switch is active, and let the
  // properties sample one bit each, because the simulator otherwise runs the
  // check function and copies the whole switch every cycle
  always_comb begin
    placed_ok     = 1'b1;
    round_trip_ok = 1'b1;
    if (in_active) begin
      placed_ok     = is_placed(in_rank, in_data, sorted_data);
      round_trip_ok = (returned_data == in_data);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_active |-> placed_ok);

  // Streams return to their inputs
  assert property (@(posedge clk) disable iff (!rst_n) in_active |-> round_trip_ok);

endmodule

bind bal_cnp bal_cnp_switch_chk #(
    .WIDTH($bits(entry_lane[0]))
) u_bal_cnp_switch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_active  (switch_active),
    .in_rank    (rank),
    .in_data    (entry_lane),
    .sorted_data(sorted_lane)
);
