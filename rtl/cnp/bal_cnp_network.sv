// Forward-backward network of elementary check nodes

module bal_cnp_network
  import bal_pkg::*;
#(
    parameter int unsigned T       = 20,
    parameter int unsigned LATENCY = 27
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_start,
    input  logic        [DC_MAX-1:0] in_certain_zero,
    input  ecn_couple_t [DC_MAX-1:0] in_couple,
    output ecn_couple_t [DC_MAX-1:0] out_couple
);

  localparam int unsigned LAST = DC_MAX - 1;

  typedef enum logic [1:0] {
    ECN_FORWARD = 2'd0,
    ECN_BACKWARD = 2'd1,
    ECN_MERGE = 2'd2
  } ecn_kind_e;

  // Position with certain-zero flag
  typedef struct packed {
    logic        certain_zero;
    ecn_couple_t couple;
  } stream_t;

  localparam int unsigned STREAM_BITS = $bits(stream_t);
  localparam int unsigned COUPLE_BITS = $bits(ecn_couple_t);

  // Bubble rows (a) of the ECN at sorted position p
  function automatic int unsigned ecn_rows(ecn_kind_e kind, int unsigned p);
    case (kind)
      ECN_FORWARD: return (p <= 3) ? 2 : 1;
      ECN_BACKWARD: return (p <= 5) ? 2 : 1;
      default: return (p <= 6) ? 2 : 1;
    endcase
  endfunction

  // Bubble columns (b) of the ECN at sorted position p
  function automatic int unsigned ecn_cols(ecn_kind_e kind, int unsigned p);
    case (kind)
      ECN_FORWARD: return (p <= 10) ? 2 : 1;
      ECN_BACKWARD: return (p <= 12) ? 2 : 1;
      default: return (p <= 14) ? 2 : 1;
    endcase
  endfunction

  // Stream delay of an ECN, one cycle more than its bubble rows
  function automatic int unsigned ecn_delay(ecn_kind_e kind, int unsigned p);
    return ecn_rows(kind, p) + 1;
  endfunction

  // Times count cycles from the sorted inputs to position 0 of a stream.

  // Time of F_p
  function automatic int unsigned forward_time(int unsigned p);
    int unsigned time_sum;
    time_sum = 0;
    for (int unsigned q = 1; q <= p; q++) time_sum += ecn_delay(ECN_FORWARD, q);
    return time_sum;
  endfunction

  // Time of B_p
  function automatic int unsigned backward_time(int unsigned p);
    int unsigned time_sum;
    time_sum = 0;
    for (int unsigned q = p; q < LAST; q++) time_sum += ecn_delay(ECN_BACKWARD, q);
    return time_sum;
  endfunction

  // Merge input time at p
  function automatic int unsigned merge_time(int unsigned p);
    int unsigned forward_in;
    int unsigned backward_in;
    forward_in  = forward_time(p - 1);
    backward_in = backward_time(p + 1);
    return (forward_in > backward_in) ? forward_in : backward_in;
  endfunction

  // Time of V_p
  function automatic int unsigned out_time(int unsigned p);
    if (p == 0) return backward_time(1);
    if (p == LAST) return forward_time(LAST - 1);
    return merge_time(p) + ecn_delay(ECN_MERGE, p);
  endfunction

  // Common alignment time
  function automatic int unsigned latest_out_time();
    int unsigned latest;
    latest = 0;
    for (int unsigned p = 0; p < DC_MAX; p++) begin
      if (out_time(p) > latest) latest = out_time(p);
    end
    return latest;
  endfunction

  // The parent sizes its pipeline with LATENCY, so it must match the bubble table.
  if (LATENCY != latest_out_time()) begin : g_latency_mismatch
    $error("bal_cnp_network: LATENCY %0d, bubble table gives %0d", LATENCY, latest_out_time());
  end

  logic    [LATENCY:0] start_tap;
  stream_t             forward_stream [  LAST];
  stream_t             backward_stream[1:LAST];

  // Delay the start per ECN
  bal_cnp_start_line #(
      .LENGTH(LATENCY)
  ) u_start_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_start(in_start),
      .out_tap (start_tap)
  );

  // Feed the chain ends
  assign forward_stream[0]     = '{certain_zero: in_certain_zero[0], couple: in_couple[0]};
  assign backward_stream[LAST] = '{certain_zero: in_certain_zero[LAST], couple: in_couple[LAST]};

  for (genvar p = 1; p < LAST; p++) begin : g_position
    localparam int unsigned FORWARD_AT = forward_time(p - 1);
    localparam int unsigned BACKWARD_AT = backward_time(p + 1);
    localparam int unsigned MERGE_AT = merge_time(p);
    localparam int unsigned MERGE_DONE = MERGE_AT + ecn_delay(ECN_MERGE, p);
    localparam bit FORWARD_FIRST = (FORWARD_AT <= BACKWARD_AT);
    localparam int unsigned NEAR_AT = FORWARD_FIRST ? FORWARD_AT : BACKWARD_AT;
    localparam int unsigned FAR_AT = FORWARD_FIRST ? BACKWARD_AT : FORWARD_AT;

    stream_t     input_near;
    stream_t     input_far;
    stream_t     forward_input;
    stream_t     backward_input;
    stream_t     merge_a;
    stream_t     merge_b;
    logic        forward_certain_zero;
    ecn_couple_t forward_couple;
    logic        backward_certain_zero;
    ecn_couple_t backward_couple;
    ecn_couple_t merge_couple;
    // A merge result is never read as certain-zero, because a certain-zero
    // stream already carries the certain-zero message.
    /* verilator lint_off UNUSEDSIGNAL */
    logic        merge_certain_zero;
    /* verilator lint_on UNUSEDSIGNAL */

    // Align U_p with F_(p-1) and B_(p+1)
    bal_cnp_delay #(
        .WIDTH(STREAM_BITS),
        .DELAY(NEAR_AT)
    ) u_input_near (
        .clk     (clk),
        .in_data ({in_certain_zero[p], in_couple[p]}),
        .out_data(input_near)
    );

    bal_cnp_delay #(
        .WIDTH(STREAM_BITS),
        .DELAY(FAR_AT - NEAR_AT)
    ) u_input_far (
        .clk     (clk),
        .in_data (input_near),
        .out_data(input_far)
    );

    assign forward_input  = FORWARD_FIRST ? input_near : input_far;
    assign backward_input = FORWARD_FIRST ? input_far : input_near;

    // Forward F_p = ECN(F_(p-1), U_p)
    bal_ecn #(
        .T          (T),
        .BUBBLE_ROWS(ecn_rows(ECN_FORWARD, p)),
        .BUBBLE_COLS(ecn_cols(ECN_FORWARD, p))
    ) u_forward (
        .clk              (clk),
        .rst_n            (rst_n),
        .in_start         (start_tap[FORWARD_AT]),
        .in_a_certain_zero(forward_stream[p-1].certain_zero),
        .in_b_certain_zero(forward_input.certain_zero),
        .in_a_couple      (forward_stream[p-1].couple),
        .in_b_couple      (forward_input.couple),
        .out_certain_zero (forward_certain_zero),
        .out_couple       (forward_couple)
    );

    assign forward_stream[p] = '{certain_zero: forward_certain_zero, couple: forward_couple};

    // Backward B_p = ECN(B_(p+1), U_p)
    bal_ecn #(
        .T          (T),
        .BUBBLE_ROWS(ecn_rows(ECN_BACKWARD, p)),
        .BUBBLE_COLS(ecn_cols(ECN_BACKWARD, p))
    ) u_backward (
        .clk              (clk),
        .rst_n            (rst_n),
        .in_start         (start_tap[BACKWARD_AT]),
        .in_a_certain_zero(backward_stream[p+1].certain_zero),
        .in_b_certain_zero(backward_input.certain_zero),
        .in_a_couple      (backward_stream[p+1].couple),
        .in_b_couple      (backward_input.couple),
        .out_certain_zero (backward_certain_zero),
        .out_couple       (backward_couple)
    );

    assign backward_stream[p] = '{certain_zero: backward_certain_zero, couple: backward_couple};

    // Align F_(p-1) with B_(p+1)
    bal_cnp_delay #(
        .WIDTH(STREAM_BITS),
        .DELAY(MERGE_AT - FORWARD_AT)
    ) u_merge_a (
        .clk     (clk),
        .in_data (forward_stream[p-1]),
        .out_data(merge_a)
    );

    bal_cnp_delay #(
        .WIDTH(STREAM_BITS),
        .DELAY(MERGE_AT - BACKWARD_AT)
    ) u_merge_b (
        .clk     (clk),
        .in_data (backward_stream[p+1]),
        .out_data(merge_b)
    );

    // Merge V_p = ECN(F_(p-1), B_(p+1))
    bal_ecn #(
        .T          (T),
        .BUBBLE_ROWS(ecn_rows(ECN_MERGE, p)),
        .BUBBLE_COLS(ecn_cols(ECN_MERGE, p))
    ) u_merge (
        .clk              (clk),
        .rst_n            (rst_n),
        .in_start         (start_tap[MERGE_AT]),
        .in_a_certain_zero(merge_a.certain_zero),
        .in_b_certain_zero(merge_b.certain_zero),
        .in_a_couple      (merge_a.couple),
        .in_b_couple      (merge_b.couple),
        .out_certain_zero (merge_certain_zero),
        .out_couple       (merge_couple)
    );

    // Align V_p with the latest output
    bal_cnp_delay #(
        .WIDTH(COUPLE_BITS),
        .DELAY(LATENCY - MERGE_DONE)
    ) u_out (
        .clk     (clk),
        .in_data (merge_couple),
        .out_data(out_couple[p])
    );
  end

  // End outputs V_0 = B_1 and V_23 = F_22
  bal_cnp_delay #(
      .WIDTH(COUPLE_BITS),
      .DELAY(LATENCY - backward_time(1))
  ) u_out_first (
      .clk     (clk),
      .in_data (backward_stream[1].couple),
      .out_data(out_couple[0])
  );

  bal_cnp_delay #(
      .WIDTH(COUPLE_BITS),
      .DELAY(LATENCY - forward_time(LAST - 1))
  ) u_out_last (
      .clk     (clk),
      .in_data (forward_stream[LAST-1].couple),
      .out_data(out_couple[LAST])
  );

endmodule
