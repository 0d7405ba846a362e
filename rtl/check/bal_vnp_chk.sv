// Variable node lane checker

module bal_vnp_chk
  import bal_pkg::*;
#(
    parameter int unsigned NM = 16,
    parameter int unsigned LATENCY = NM + 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_start,
    input couple_t               in_intrinsic,
    input couple_t               in_c2v,
    input logic                  in_no_message,
    input logic                  in_known_zero,
    input logic                  out_start,
    input couple_t               out_couple,
    input logic    [GF_BITS-1:0] out_decision
);

  localparam int unsigned SLOT = NM + SLOT_EXTRA;
  localparam int unsigned GAP_BITS = $clog2(SLOT + 1);
  localparam int unsigned INDEX_BITS = $clog2(NM + 1);

  logic    [  GAP_BITS-1:0] since_start_q;
  logic    [     LATENCY:0] start_history_q;
  logic    [INDEX_BITS-1:0] out_index_q;
  logic    [  LLR_BITS-1:0] out_prev_llr_q;
  logic    [   GF_SIZE-1:0] out_seen_q;
  logic                     out_busy;
  logic    [INDEX_BITS-1:0] in_index_q;
  logic                     in_no_message_q;
  logic                     in_known_zero_q;
  couple_t                  in_prev_intrinsic_q;
  logic    [  LLR_BITS-1:0] in_prev_c2v_llr_q;
  logic    [   GF_SIZE-1:0] in_intrinsic_seen_q;
  logic    [   GF_SIZE-1:0] in_c2v_seen_q;
  logic                     in_busy;

  // Track starts and output positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q   <= GAP_BITS'(SLOT);
      start_history_q <= '0;
      out_index_q     <= INDEX_BITS'(NM);
      out_prev_llr_q  <= '0;
      out_seen_q      <= '0;
    end else begin
      if (in_start) since_start_q <= GAP_BITS'(1);
      else if (since_start_q != GAP_BITS'(SLOT)) since_start_q <= since_start_q + 1'b1;
      start_history_q <= {start_history_q[LATENCY-1:0], in_start};
      if (out_start) begin
        out_index_q    <= INDEX_BITS'(1);
        out_prev_llr_q <= out_couple.llr;
        out_seen_q     <= GF_SIZE'(1) << out_couple.sym;
      end else if (out_index_q != INDEX_BITS'(NM)) begin
        out_index_q    <= out_index_q + 1'b1;
        out_prev_llr_q <= out_couple.llr;
        out_seen_q     <= out_seen_q | (GF_SIZE'(1) << out_couple.sym);
      end
    end
  end

  assign out_busy = !out_start && (out_index_q != INDEX_BITS'(NM));

  // Track input positions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_index_q          <= INDEX_BITS'(NM);
      in_no_message_q     <= 1'b0;
      in_known_zero_q     <= 1'b0;
      in_prev_intrinsic_q <= '0;
      in_prev_c2v_llr_q   <= '0;
      in_intrinsic_seen_q <= '0;
      in_c2v_seen_q       <= '0;
    end else begin
      if (in_start) begin
        in_index_q          <= INDEX_BITS'(1);
        in_no_message_q     <= in_no_message;
        in_known_zero_q     <= in_known_zero;
        in_intrinsic_seen_q <= GF_SIZE'(1) << in_intrinsic.sym;
        in_c2v_seen_q       <= GF_SIZE'(1) << in_c2v.sym;
      end else if (in_index_q != INDEX_BITS'(NM)) begin
        in_index_q          <= in_index_q + 1'b1;
        in_intrinsic_seen_q <= in_intrinsic_seen_q | (GF_SIZE'(1) << in_intrinsic.sym);
        in_c2v_seen_q       <= in_c2v_seen_q | (GF_SIZE'(1) << in_c2v.sym);
      end
      in_prev_intrinsic_q <= in_intrinsic;
      in_prev_c2v_llr_q   <= in_c2v.llr;
    end
  end

  assign in_busy = !in_start && (in_index_q != INDEX_BITS'(NM));

  // The intrinsic is sorted by LLR then symbol, the check message by LLR only
  //
  // The lane keeps intrinsic couples in arrival order and orders check couples
  // by symbol only within equal LLRs, so its result is exact only for inputs
  // that follow these rules.
  assert property (@(posedge clk) disable iff (!rst_n)
      in_busy && !in_known_zero_q |-> {in_intrinsic.llr, in_intrinsic.sym} >
                                      {in_prev_intrinsic_q.llr, in_prev_intrinsic_q.sym});
  assert property (@(posedge clk) disable iff (!rst_n)
      in_busy && !in_known_zero_q |-> !in_intrinsic_seen_q[in_intrinsic.sym]);
  assert property (@(posedge clk) disable iff (!rst_n)
      in_busy && !in_known_zero_q && !in_no_message_q |-> in_c2v.llr >= in_prev_c2v_llr_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      in_busy && !in_known_zero_q && !in_no_message_q |-> !in_c2v_seen_q[in_c2v.sym]);

  // Minimum message spacing of T
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> since_start_q == GAP_BITS'(SLOT));

  // Fixed latency in both directions
  assert property (@(posedge clk) disable iff (!rst_n) start_history_q[LATENCY-1] |-> out_start);
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> start_history_q[LATENCY-1]);

  // Every message starts at 0 and its first symbol is the decision
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> out_couple.llr == '0);
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> out_decision == out_couple.sym);

  // Sorted with distinct symbols
  assert property (@(posedge clk) disable iff (!rst_n) out_busy |-> out_couple.llr >= out_prev_llr_q);
  assert property (@(posedge clk) disable iff (!rst_n) out_busy |-> !out_seen_q[out_couple.sym]);

endmodule

bind bal_vnp bal_vnp_chk #(
    .NM     (NM),
    .LATENCY(LATENCY)
) u_bal_vnp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_start     (in_start),
    .in_intrinsic (in_intrinsic),
    .in_c2v       (in_c2v),
    .in_no_message(in_no_message),
    .in_known_zero(in_known_zero),
    .out_start    (out_start),
    .out_couple   (out_couple),
    .out_decision (out_decision)
);
