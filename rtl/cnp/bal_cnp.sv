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

  // Input switch lane
  typedef struct packed {
    logic    certain_zero;
    couple_t couple;
  } lane_t;

  logic        [  LATENCY:0]                start_tap;
  // The compaction phase is read only by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ T_BITS-1:0]                compact_index;
  logic                                     compact_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     entry_active;
  logic        [NM_BITS-1:0]                entry_index;
  logic        [ DC_MAX-1:0][  GF_BITS-1:0] entry_coef;
  logic        [ DC_MAX-1:0]                entry_certain_zero;
  couple_t     [ DC_MAX-1:0]                entry_couple;
  logic        [GF_BITS-1:0]                entry_parity;
  logic        [ DC_MAX-1:0][ KEY_BITS-1:0] key;
  logic        [ DC_MAX-1:0][RANK_BITS-1:0] rank;
  logic                                     switch_active;
  logic        [ T_BITS-1:0]                switch_index;
  lane_t       [ DC_MAX-1:0]                entry_lane;
  lane_t       [ DC_MAX-1:0]                sorted_lane;
  logic        [ DC_MAX-1:0]                sorted_certain_zero;
  couple_t     [ DC_MAX-1:0]                sorted_couple;
  logic        [ DC_MAX-1:0]                appended_certain_zero;
  ecn_couple_t [ DC_MAX-1:0]                appended_couple;
  ecn_couple_t [ DC_MAX-1:0]                network_couple;
  logic                                     compact_active;
  logic                                     read_active;
  logic        [NM_BITS-1:0]                read_index;
  logic                                     read_last;
  couple_t     [ DC_MAX-1:0]                compact_couple;
  couple_t     [ DC_MAX-1:0]                returned_couple;
  logic        [ DC_MAX-1:0][RANK_BITS-1:0] context_rank;
  logic        [ DC_MAX-1:0][  GF_BITS-1:0] context_inverse;
  logic        [GF_BITS-1:0]                context_parity;

  bal_cnp_start_line #(
      .LENGTH(LATENCY)
  ) u_start_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_start(in_start),
      .out_tap (start_tap)
  );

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

  bal_cnp_entry #(
      .NM(NM)
  ) u_entry (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_start        (in_start),
      .in_coef         (in_coef),
      .in_certain_zero (in_certain_zero),
      .in_couple       (in_couple),
      .in_active       (entry_active),
      .in_index        (entry_index),
      .out_coef        (entry_coef),
      .out_certain_zero(entry_certain_zero),
      .out_key         (key),
      .out_couple      (entry_couple),
      .out_parity      (entry_parity)
  );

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
      entry_lane[k] = '{certain_zero: entry_certain_zero[k], couple: entry_couple[k]};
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

  always_comb begin
    for (int p = 0; p < DC_MAX; p++) begin
      sorted_certain_zero[p] = sorted_lane[p].certain_zero;
      sorted_couple[p]       = sorted_lane[p].couple;
    end
  end

  bal_cnp_append #(
      .NM(NM)
  ) u_append (
      .clk             (clk),
      .in_active       (switch_active),
      .in_index        (switch_index),
      .in_certain_zero (sorted_certain_zero),
      .in_couple       (sorted_couple),
      .out_certain_zero(appended_certain_zero),
      .out_couple      (appended_couple)
  );

  bal_cnp_network #(
      .T      (T),
      .LATENCY(NETWORK_LATENCY)
  ) u_network (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_start       (start_tap[NETWORK_AT]),
      .in_certain_zero(appended_certain_zero),
      .in_couple      (appended_couple),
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

  bal_cnp_context #(
      .DEPTH(CONTEXT_DEPTH)
  ) u_context (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (start_tap[SWITCH_AT]),
      .push_rank  (rank),
      .push_coef  (entry_coef),
      .push_parity(entry_parity),
      .pop_ready  (read_last),
      .pop_rank   (context_rank),
      .pop_inverse(context_inverse),
      .pop_parity (context_parity)
  );

  // Switch back and divide
  bal_cnp_switch #(
      .WIDTH    ($bits(couple_t)),
      .TO_SORTED(1'b0)
  ) u_output_switch (
      .in_rank (context_rank),
      .in_data (compact_couple),
      .out_data(returned_couple)
  );

  bal_cnp_divide #(
      .NM(NM)
  ) u_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_active(read_active),
      .read_index (read_index),
      .in_couple  (returned_couple),
      .in_inverse (context_inverse),
      .in_parity  (context_parity),
      .out_start  (out_start),
      .out_couple (out_couple),
      .out_parity (out_parity)
  );

endmodule
