// Check node processor

module bal_cnp
  import bal_pkg::*;
#(
    parameter int unsigned NM = 16
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_start,
    input  logic    [ DC_MAX-1:0][GF_BITS-1:0] in_coef,
    input  logic    [ DC_MAX-1:0]              in_certain_zero,
    input  couple_t [ DC_MAX-1:0]              in_couple,
    output logic                               out_start,
    output couple_t [ DC_MAX-1:0]              out_couple,
    output logic    [GF_BITS-1:0]              out_parity
);

  localparam int unsigned T = NM + SLOT_EXTRA;
  localparam int unsigned RANK_BITS = $clog2(DC_MAX);
  localparam int unsigned KEY_BITS = LLR_BITS + 1;
  localparam logic [KEY_BITS-1:0] KEY_CERTAIN_ZERO = KEY_BITS'(LLR_MAX + 1);

  // Fixed by the bubble table, which both builds share. The network checks
  // this value at elaboration.
  localparam int unsigned NETWORK_LATENCY = 49;

  // Entry stages weight, compare, count and switch, numbered from 0
  localparam int unsigned SWITCH_AT = 3;
  localparam int unsigned NETWORK_AT = SWITCH_AT + 1;
  localparam int unsigned COMPACT_AT = NETWORK_AT + NETWORK_LATENCY;
  localparam int unsigned READ_AT = COMPACT_AT + SLOT_EXTRA;
  localparam int unsigned LATENCY = READ_AT + 1;

  // A check's context lives from the switch to its last output couple
  localparam int unsigned CONTEXT_SPAN = READ_AT + NM - 1 - SWITCH_AT;
  localparam int unsigned CONTEXT_DEPTH = CONTEXT_SPAN / T + 1;

  localparam int unsigned NM_BITS = $clog2(NM);
  localparam int unsigned T_BITS = $clog2(T);

  // Inverse of every field element
  function automatic logic [GF_SIZE-1:0][GF_BITS-1:0] inverse_lookup();
    logic [GF_SIZE-1:0][GF_BITS-1:0] inverse;
    for (int a = 0; a < GF_SIZE; a++) inverse[a] = gf_inv(GF_BITS'(a));
    return inverse;
  endfunction

  // Read the inverses from a constant table, so the simulation does not run
  // the gf_inv chain of every input in every cycle. Both give the same function.
  localparam logic [GF_SIZE-1:0][GF_BITS-1:0] GF_INVERSE = inverse_lookup();

  // Input switch lane
  typedef struct packed {
    logic    certain_zero;
    couple_t couple;
  } lane_t;

  typedef struct packed {
    logic [DC_MAX-1:0][RANK_BITS-1:0] rank;
    logic [DC_MAX-1:0][GF_BITS-1:0]   inverse;
    logic [GF_BITS-1:0]               parity;
  } context_t;

  logic        [                LATENCY-1:0]                start_q;
  logic        [                  LATENCY:0]                start_tap;
  logic        [                 DC_MAX-1:0][  GF_BITS-1:0] coef_q;
  logic        [                 DC_MAX-1:0]                certain_zero_q;
  logic        [                 DC_MAX-1:0][  GF_BITS-1:0] coef_now;
  logic        [                 DC_MAX-1:0]                certain_zero_now;
  logic                                                     entry_active;
  logic        [                NM_BITS-1:0]                entry_index;
  // The compaction phase is read only by the testbench, and the queue status
  // and count only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                 T_BITS-1:0]                compact_index;
  logic                                                     compact_last;
  logic                                                     context_push_ready;
  logic                                                     context_pop_valid;
  logic        [$clog2(CONTEXT_DEPTH+1)-1:0]                context_count;
  /* verilator lint_on UNUSEDSIGNAL */
  couple_t     [                 DC_MAX-1:0]                weighted;
  couple_t     [                 DC_MAX-1:0]                weighted_q;
  couple_t     [                 DC_MAX-1:0]                weighted_d1_q;
  couple_t     [                 DC_MAX-1:0]                weighted_d2_q;
  logic        [                GF_BITS-1:0]                parity;
  logic        [                GF_BITS-1:0]                parity_q;
  logic        [                 DC_MAX-1:0][ KEY_BITS-1:0] key;
  logic        [                 DC_MAX-1:0][RANK_BITS-1:0] rank;
  logic                                                     switch_active;
  logic        [                 T_BITS-1:0]                switch_index;
  lane_t       [                 DC_MAX-1:0]                entry_lane;
  lane_t       [                 DC_MAX-1:0]                sorted_lane;
  logic        [                 DC_MAX-1:0]                sorted_certain_zero;
  ecn_couple_t [                 DC_MAX-1:0]                sorted_couple;
  logic        [                 DC_MAX-1:0]                sorted_certain_zero_q;
  ecn_couple_t [                 DC_MAX-1:0]                sorted_couple_q;
  ecn_couple_t [                 DC_MAX-1:0]                network_couple;
  logic                                                     compact_active;
  logic                                                     read_active;
  logic        [                NM_BITS-1:0]                read_index;
  logic                                                     read_last;
  couple_t     [                 DC_MAX-1:0]                compact_couple;
  couple_t     [                 DC_MAX-1:0]                returned_couple;
  context_t                                                 context_push;
  context_t                                                 context_head;
  logic                                                     out_start_q;
  couple_t     [                 DC_MAX-1:0]                out_couple_q;
  logic        [                GF_BITS-1:0]                out_parity_q;

  // Delay the start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= '0;
    else start_q <= {start_q[LATENCY-2:0], in_start};
  end

  assign start_tap = {start_q, in_start};

  // Capture coefficients and flags, which are valid with in_start only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_q         <= '0;
      certain_zero_q <= '0;
    end else if (in_start) begin
      coef_q         <= in_coef;
      certain_zero_q <= in_certain_zero;
    end
  end

  assign coef_now         = in_start ? in_coef : coef_q;
  assign certain_zero_now = in_start ? in_certain_zero : certain_zero_q;

  // Leave open the last-position flags that no step needs
  // verilator lint_off PINCONNECTEMPTY
  bal_cnp_phase #(
      .LENGTH(NM)
  ) u_entry_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_start  (in_start),
      .out_active(entry_active),
      .out_index (entry_index),
      .out_last  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Weight couples, substitute certain zeros
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) begin
      if (certain_zero_now[k]) begin
        weighted[k].llr = (entry_index == '0) ? '0 : LLR_BITS'(LLR_MAX);
        weighted[k].sym = GF_BITS'(entry_index);
      end else begin
        weighted[k].llr = in_couple[k].llr;
        weighted[k].sym = gf_mul(in_couple[k].sym, coef_now[k]);
      end
    end
  end

  // Sum the weighted symbols into the parity
  always_comb begin
    parity = '0;
    for (int k = 0; k < DC_MAX; k++) begin
      if (!certain_zero_now[k]) parity = parity ^ weighted[k].sym;
    end
  end

  always_ff @(posedge clk) begin
    if (in_start) parity_q <= parity;
  end

  // Hold couples for the ranks
  always_ff @(posedge clk) begin
    if (entry_active) weighted_q <= weighted;
    weighted_d1_q <= weighted_q;
    weighted_d2_q <= weighted_d1_q;
  end

  // Pre-sort on the second LLR, certain-zero inputs last
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) begin
      key[k] = certain_zero_q[k] ? KEY_CERTAIN_ZERO : KEY_BITS'(in_couple[k].llr);
    end
  end

  bal_cnp_presort #(
      .KEY_BITS(KEY_BITS)
  ) u_presort (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(start_tap[1]),
      .in_key  (key),
      .out_rank(rank)
  );

  // verilator lint_off PINCONNECTEMPTY
  bal_cnp_phase #(
      .LENGTH(T)
  ) u_switch_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_start  (start_tap[SWITCH_AT]),
      .out_active(switch_active),
      .out_index (switch_index),
      .out_last  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Switch pi(p) to position p
  always_comb begin
    for (int k = 0; k < DC_MAX; k++) begin
      entry_lane[k] = '{certain_zero: certain_zero_q[k], couple: weighted_d2_q[k]};
    end
  end

  bal_cnp_switch #(
      .WIDTH    ($bits(lane_t)),
      .TO_SORTED(1'b1)
  ) u_input_switch (
      .in_rank (rank),
      .in_data (entry_lane),
      .out_data(sorted_lane)
  );

  // Append four invalid positions
  always_comb begin
    for (int p = 0; p < DC_MAX; p++) begin
      sorted_certain_zero[p] = sorted_lane[p].certain_zero;
      if (switch_index >= T_BITS'(NM)) begin
        sorted_couple[p] = '{valid: 1'b0, llr: LLR_BITS'(LLR_MAX), sym: '0};
      end else begin
        sorted_couple[p] = '{
            valid: 1'b1,
            llr: sorted_lane[p].couple.llr,
            sym: sorted_lane[p].couple.sym
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (switch_active) begin
      sorted_certain_zero_q <= sorted_certain_zero;
      sorted_couple_q       <= sorted_couple;
    end
  end

  bal_cnp_network #(
      .T      (T),
      .LATENCY(NETWORK_LATENCY)
  ) u_network (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_start       (start_tap[NETWORK_AT]),
      .in_certain_zero(sorted_certain_zero_q),
      .in_couple      (sorted_couple_q),
      .out_couple     (network_couple)
  );

  bal_cnp_phase #(
      .LENGTH(T)
  ) u_compact_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_start  (start_tap[COMPACT_AT]),
      .out_active(compact_active),
      .out_index (compact_index),
      .out_last  (compact_last)
  );

  bal_cnp_phase #(
      .LENGTH(NM)
  ) u_read_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_start  (start_tap[READ_AT]),
      .out_active(read_active),
      .out_index (read_index),
      .out_last  (read_last)
  );

  // Compact and pad outputs
  for (genvar p = 0; p < DC_MAX; p++) begin : g_compact
    bal_cnp_compact #(
        .NM(NM)
    ) u_compact (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_active (compact_active),
        .in_first  (start_tap[COMPACT_AT]),
        .in_couple (network_couple[p]),
        .rd_active (read_active),
        .out_couple(compact_couple[p])
    );
  end

  // Queue each check's context
  always_comb begin
    context_push.rank   = rank;
    context_push.parity = parity_q;
    for (int k = 0; k < DC_MAX; k++) context_push.inverse[k] = GF_INVERSE[coef_q[k]];
  end

  bal_fifo #(
      .WIDTH($bits(context_t)),
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(start_tap[SWITCH_AT]),
      .push_ready(context_push_ready),
      .push_data (context_push),
      .pop_valid (context_pop_valid),
      .pop_ready (read_last),
      .pop_data  (context_head),
      .count     (context_count)
  );

  // Switch back and divide
  bal_cnp_switch #(
      .WIDTH    ($bits(couple_t)),
      .TO_SORTED(1'b0)
  ) u_output_switch (
      .in_rank (context_head.rank),
      .in_data (compact_couple),
      .out_data(returned_couple)
  );

  always_ff @(posedge clk) begin
    if (read_active) begin
      for (int k = 0; k < DC_MAX; k++) begin
        out_couple_q[k].llr <= returned_couple[k].llr;
        out_couple_q[k].sym <= gf_mul(returned_couple[k].sym, context_head.inverse[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_active && read_index == '0) out_parity_q <= context_head.parity;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_start_q <= 1'b0;
    else out_start_q <= read_active && (read_index == '0);
  end

  assign out_start  = out_start_q;
  assign out_couple = out_couple_q;
  assign out_parity = out_parity_q;

endmodule
