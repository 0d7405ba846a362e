// Variable node lane

module bal_vnp
  import bal_pkg::*;
#(
    parameter int unsigned NM = 16,
    localparam int unsigned LATENCY = NM + 3
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_start,
    input  couple_t                in_intrinsic,
    input  couple_t                in_c2v,
    input  logic                   in_no_message,
    input  logic                   in_known_zero,
    input  logic    [LLR_BITS-1:0] in_offset,
    output logic                   out_start,
    output couple_t                out_couple,
    output logic    [ GF_BITS-1:0] out_decision
);

  localparam int unsigned INDEX_BITS = $clog2(NM);
  localparam int unsigned PAIR_BITS = LLR_BITS + 1;
  localparam int unsigned KEY_BITS = LLR_BITS + 2;
  localparam logic [INDEX_BITS-1:0] LAST_INDEX = INDEX_BITS'(NM - 1);

  // Single-list couple
  typedef struct packed {
    logic                valid;
    logic [LLR_BITS-1:0] llr;
    logic [GF_BITS-1:0]  sym;
  } single_t;

  // Matched symbol with exact sum
  typedef struct packed {
    logic                 valid;
    logic [PAIR_BITS-1:0] sum;
    logic [GF_BITS-1:0]   sym;
  } pair_t;

  // Shared entry, intrinsic-only couples from the bottom and sums from the top
  typedef enum logic [1:0] {
    KIND_EMPTY,
    KIND_INTRINSIC,
    KIND_BOTH
  } kind_e;

  typedef struct packed {
    kind_e                kind;
    logic [PAIR_BITS-1:0] value;
    logic [GF_BITS-1:0]   sym;
  } shared_t;

  // Merge key, invalid heads last
  typedef struct packed {
    logic                invalid;
    logic [KEY_BITS-1:0] sum;
    logic [GF_BITS-1:0]  sym;
  } key_t;

  // Gather control
  logic                     gather_active_q;
  logic    [INDEX_BITS-1:0] gather_index_q;
  logic                     gather_enable;
  logic    [INDEX_BITS-1:0] gather_index;
  logic                     gather_last;
  logic                     gather_no_message_q;
  logic                     gather_known_zero_q;
  logic    [  LLR_BITS-1:0] gather_offset_q;
  logic                     gather_no_message;

  // Intrinsic-only and check-only lists
  single_t                  intrinsic_list_next       [  NM];
  single_t                  intrinsic_old             [NM+1];
  single_t                  intrinsic_packed          [  NM];
  logic    [        NM-1:0] intrinsic_hit;
  logic    [        NM-1:0] intrinsic_shift;
  logic    [        NM-1:0] intrinsic_free;
  single_t                  c2v_list_q                [  NM];
  single_t                  c2v_list_next             [  NM];
  single_t                  c2v_old                   [NM+1];
  single_t                  c2v_packed                [  NM];
  logic    [        NM-1:0] c2v_hit;
  logic    [        NM-1:0] c2v_shift;
  logic    [          NM:0] c2v_after_old;
  logic    [        NM-1:0] c2v_after;

  // Symbols found in both lists
  logic                     same_symbol;
  logic                     intrinsic_matched;
  logic                     c2v_matched;
  logic    [  LLR_BITS-1:0] intrinsic_partner_llr;
  logic    [  LLR_BITS-1:0] c2v_partner_llr;
  logic    [  LLR_BITS-1:0] intrinsic_addend;
  single_t                  intrinsic_new;
  single_t                  c2v_new;
  pair_t                    pair_intrinsic;
  pair_t                    pair_c2v;
  pair_t                    pair_intrinsic_q;
  pair_t                    pair_c2v_q;
  logic                     pair_active_q;
  logic                     pair_first_q;
  logic                     pair_last_q;
  logic                     pair_intrinsic_live;
  logic                     pair_c2v_live;

  // Sorted list of exact sums
  pair_t                    both_list_next            [  NM];
  pair_t                    both_old                  [  NM];
  logic    [        NM-1:0] above_low;
  logic    [        NM-1:0] above_high;
  logic                     intrinsic_before_c2v;
  pair_t                    low;
  pair_t                    high;

  // Joined intrinsic and sum array
  shared_t                  shared_list_q             [  NM];
  shared_t                  shared_list_next          [  NM];

  // Three-list merge
  logic                     merge_active_q;
  logic    [INDEX_BITS-1:0] merge_index_q;
  logic                     merge_first_q;
  logic                     merge_no_message_q;
  logic                     merge_known_zero_q;
  logic    [ PAIR_BITS-1:0] merge_intrinsic_default_q;
  logic    [ PAIR_BITS-1:0] merge_c2v_default_q;
  shared_t                  merge_shared_q            [  NM];
  shared_t                  merge_shared_pop          [  NM];
  single_t                  merge_c2v_q               [  NM];
  key_t                     key_intrinsic;
  key_t                     key_c2v;
  key_t                     key_both;
  logic                     pick_intrinsic;
  logic                     pick_c2v;
  logic                     pick_both;
  logic    [  KEY_BITS-1:0] pick_sum;
  logic    [   GF_BITS-1:0] pick_sym;

  // Normalize and output
  logic                     emit_valid_q;
  logic                     emit_first_q;
  logic    [INDEX_BITS-1:0] emit_index_q;
  logic    [  KEY_BITS-1:0] emit_sum_q;
  logic    [   GF_BITS-1:0] emit_sym_q;
  logic    [  KEY_BITS-1:0] emit_base_q;
  logic    [  KEY_BITS-1:0] emit_base;
  logic    [  KEY_BITS-1:0] emit_diff;
  couple_t                  emit_couple;
  logic                     out_start_q;
  couple_t                  out_couple_q;
  logic    [   GF_BITS-1:0] out_decision_q;

  // Count gather cycles
  assign gather_enable = in_start || gather_active_q;
  assign gather_index  = in_start ? '0 : gather_index_q;
  assign gather_last   = gather_enable && (gather_index == LAST_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_active_q <= 1'b0;
      gather_index_q  <= '0;
    end else if (gather_enable) begin
      gather_active_q <= !gather_last;
      gather_index_q  <= gather_index + 1'b1;
    end
  end

  // Capture message flags
  always_ff @(posedge clk) begin
    if (in_start) begin
      gather_no_message_q <= in_no_message;
      gather_known_zero_q <= in_known_zero;
      gather_offset_q     <= in_offset;
    end
  end

  assign gather_no_message = in_start ? in_no_message : gather_no_message_q;

  // Look up each new couple in the other list
  // A symbol matched once never arrives again, so the single-list entries are
  // the only ones that can match, and at most one of them does.
  always_comb begin
    intrinsic_partner_llr = '0;
    c2v_partner_llr       = '0;
    for (int k = 0; k < NM; k++) begin
      intrinsic_old[k].valid = (shared_list_q[k].kind == KIND_INTRINSIC) && !in_start;
      intrinsic_old[k].llr = shared_list_q[k].value[LLR_BITS-1:0];
      intrinsic_old[k].sym = shared_list_q[k].sym;
      c2v_old[k] = c2v_list_q[k];
      c2v_old[k].valid = c2v_list_q[k].valid && !in_start;
      intrinsic_hit[k] = gather_enable && !gather_no_message && intrinsic_old[k].valid &&
          (intrinsic_old[k].sym == in_c2v.sym);
      c2v_hit[k] = gather_enable && !gather_no_message && c2v_old[k].valid &&
          (c2v_old[k].sym == in_intrinsic.sym);
      if (intrinsic_hit[k]) intrinsic_partner_llr |= intrinsic_old[k].llr;
      if (c2v_hit[k]) c2v_partner_llr |= c2v_old[k].llr;
    end
    intrinsic_old[NM] = '0;
    c2v_old[NM]       = '0;
    same_symbol       = !gather_no_message && (in_intrinsic.sym == in_c2v.sym);
    intrinsic_matched = same_symbol || (|c2v_hit);
    c2v_matched       = same_symbol || (|intrinsic_hit);
    intrinsic_new     = '{valid: 1'b1, llr: in_intrinsic.llr, sym: in_intrinsic.sym};
    c2v_new           = '{valid: 1'b1, llr: in_c2v.llr, sym: in_c2v.sym};
  end

  // Form matched sums
  always_comb begin
    intrinsic_addend     = same_symbol ? in_c2v.llr : c2v_partner_llr;
    pair_intrinsic.valid = gather_enable && intrinsic_matched;
    pair_intrinsic.sum   = PAIR_BITS'(in_intrinsic.llr) + PAIR_BITS'(intrinsic_addend);
    pair_intrinsic.sym   = in_intrinsic.sym;
    pair_c2v.valid       = gather_enable && !same_symbol && (|intrinsic_hit);
    pair_c2v.sum         = PAIR_BITS'(intrinsic_partner_llr) + PAIR_BITS'(in_c2v.llr);
    pair_c2v.sym         = in_c2v.sym;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_active_q <= 1'b0;
      pair_first_q  <= 1'b0;
      pair_last_q   <= 1'b0;
    end else begin
      pair_active_q <= gather_enable;
      pair_first_q  <= in_start;
      pair_last_q   <= gather_last;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_enable) begin
      pair_intrinsic_q <= pair_intrinsic;
      pair_c2v_q       <= pair_c2v;
    end
  end

  // Remove a matched intrinsic couple and append an unmatched one
  always_comb begin
    intrinsic_shift = '0;
    for (int k = 0; k < NM; k++) begin
      for (int i = 0; i <= k; i++) intrinsic_shift[k] |= intrinsic_hit[i];
    end
    for (int k = 0; k < NM; k++)
    intrinsic_packed[k] = intrinsic_shift[k] ? intrinsic_old[k+1] : intrinsic_old[k];
    intrinsic_free[0] = !intrinsic_packed[0].valid;
    for (int k = 1; k < NM; k++)
    intrinsic_free[k] = !intrinsic_packed[k].valid && intrinsic_packed[k-1].valid;
    for (int k = 0; k < NM; k++)
    intrinsic_list_next[k] = (gather_enable && !intrinsic_matched && intrinsic_free[k]) ? intrinsic_new : intrinsic_packed[k];
  end

  // Remove a matched check couple and insert an unmatched one by symbol
  // The check message is sorted by LLR only, so an entry goes after the new
  // couple exactly when their LLRs are equal and its symbol is larger.
  always_comb begin
    for (int k = 0; k < NM; k++) begin
      c2v_after_old[k] = !c2v_old[k].valid ||
          ((c2v_old[k].llr == in_c2v.llr) && (c2v_old[k].sym > in_c2v.sym));
    end
    c2v_after_old[NM] = 1'b1;
    c2v_shift = '0;
    for (int k = 0; k < NM; k++) begin
      for (int i = 0; i <= k; i++) c2v_shift[k] |= c2v_hit[i];
    end
    for (int k = 0; k < NM; k++) begin
      c2v_packed[k] = c2v_shift[k] ? c2v_old[k+1] : c2v_old[k];
      c2v_after[k]  = c2v_shift[k] ? c2v_after_old[k+1] : c2v_after_old[k];
    end
    c2v_list_next[0] = (!c2v_matched && c2v_after[0]) ? c2v_new : c2v_packed[0];
    for (int k = 1; k < NM; k++) begin
      if (c2v_matched || !c2v_after[k]) c2v_list_next[k] = c2v_packed[k];
      else if (!c2v_after[k-1]) c2v_list_next[k] = c2v_new;
      else c2v_list_next[k] = c2v_packed[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (gather_enable) c2v_list_q <= c2v_list_next;
  end

  // Order the two new sums
  always_comb begin
    pair_intrinsic_live = pair_active_q && pair_intrinsic_q.valid;
    pair_c2v_live = pair_active_q && pair_c2v_q.valid;
    intrinsic_before_c2v = pair_intrinsic_live &&
        (!pair_c2v_live || ({pair_intrinsic_q.sum, pair_intrinsic_q.sym} < {pair_c2v_q.sum, pair_c2v_q.sym}));
    low = intrinsic_before_c2v ? pair_intrinsic_q : pair_c2v_q;
    low.valid = intrinsic_before_c2v ? pair_intrinsic_live : pair_c2v_live;
    high = intrinsic_before_c2v ? pair_c2v_q : pair_intrinsic_q;
    high.valid = intrinsic_before_c2v ? pair_c2v_live : pair_intrinsic_live;
    for (int k = 0; k < NM; k++) begin
      both_old[k].valid = (shared_list_q[NM-1-k].kind == KIND_BOTH) && !pair_first_q;
      both_old[k].sum = shared_list_q[NM-1-k].value;
      both_old[k].sym = shared_list_q[NM-1-k].sym;
      above_low[k] = low.valid &&
          (!both_old[k].valid || ({both_old[k].sum, both_old[k].sym} > {low.sum, low.sym}));
      above_high[k] = high.valid &&
          (!both_old[k].valid || ({both_old[k].sum, both_old[k].sym} > {high.sum, high.sym}));
    end
  end

  // Insert both sums
  always_comb begin
    both_list_next[0] = above_low[0] ? low : both_old[0];
    if (!above_high[0]) begin
      if (!above_low[1]) both_list_next[1] = both_old[1];
      else if (!above_low[0]) both_list_next[1] = low;
      else both_list_next[1] = both_old[0];
    end else begin
      both_list_next[1] = high;
    end
    for (int k = 2; k < NM; k++) begin
      if (!above_high[k-1]) begin
        if (!above_low[k]) both_list_next[k] = both_old[k];
        else if (!above_low[k-1]) both_list_next[k] = low;
        else both_list_next[k] = both_old[k-1];
      end else if (!above_high[k-2]) begin
        both_list_next[k] = high;
      end else begin
        both_list_next[k] = both_old[k-2];
      end
    end
  end

  // Join the two lists in one array
  //
  // Every intrinsic symbol is either unmatched or has its sum in the sorted
  // list, so the two never hold more than n_m entries together. The sums are
  // kept in reverse order from the top, where the merge pops them.
  always_comb begin
    for (int k = 0; k < NM; k++) begin
      if (intrinsic_list_next[k].valid) begin
        shared_list_next[k].kind  = KIND_INTRINSIC;
        shared_list_next[k].value = PAIR_BITS'(intrinsic_list_next[k].llr);
        shared_list_next[k].sym   = intrinsic_list_next[k].sym;
      end else begin
        shared_list_next[k].kind  = both_list_next[NM-1-k].valid ? KIND_BOTH : KIND_EMPTY;
        shared_list_next[k].value = both_list_next[NM-1-k].sum;
        shared_list_next[k].sym   = both_list_next[NM-1-k].sym;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gather_enable || pair_active_q) shared_list_q <= shared_list_next;
  end

  // Latch defaults for missing symbols
  // With no message the intrinsic passes unchanged, so its default is zero and
  // the check-only list is left empty.
  always_ff @(posedge clk) begin
    if (gather_last) begin
      merge_c2v_default_q       <= gather_no_message_q ? '0 : PAIR_BITS'(in_c2v.llr) + PAIR_BITS'(gather_offset_q);
      merge_intrinsic_default_q <= PAIR_BITS'(in_intrinsic.llr) + PAIR_BITS'(gather_offset_q);
    end
  end

  // Step the merge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_active_q <= 1'b0;
      merge_first_q  <= 1'b0;
      merge_index_q  <= '0;
    end else if (pair_last_q) begin
      merge_active_q <= 1'b1;
      merge_first_q  <= 1'b1;
      merge_index_q  <= '0;
    end else if (merge_active_q) begin
      merge_active_q <= (merge_index_q != LAST_INDEX);
      merge_first_q  <= 1'b0;
      merge_index_q  <= merge_index_q + 1'b1;
    end
  end

  // Compare the three list heads
  always_comb begin
    key_intrinsic.invalid = merge_shared_q[0].kind != KIND_INTRINSIC;
    key_intrinsic.sum     = KEY_BITS'(merge_shared_q[0].value) + KEY_BITS'(merge_c2v_default_q);
    key_intrinsic.sym     = merge_shared_q[0].sym;
    key_c2v.invalid       = !merge_c2v_q[0].valid;
    key_c2v.sum           = KEY_BITS'(merge_c2v_q[0].llr) + KEY_BITS'(merge_intrinsic_default_q);
    key_c2v.sym           = merge_c2v_q[0].sym;
    key_both.invalid      = merge_shared_q[NM-1].kind != KIND_BOTH;
    key_both.sum          = KEY_BITS'(merge_shared_q[NM-1].value);
    key_both.sym          = merge_shared_q[NM-1].sym;
    pick_intrinsic        = (key_intrinsic < key_c2v) && (key_intrinsic < key_both);
    pick_c2v              = !pick_intrinsic && (key_c2v < key_both);
    pick_both             = !pick_intrinsic && !pick_c2v;
    if (pick_intrinsic) {pick_sum, pick_sym} = {key_intrinsic.sum, key_intrinsic.sym};
    else if (pick_c2v) {pick_sum, pick_sym} = {key_c2v.sum, key_c2v.sym};
    else {pick_sum, pick_sym} = {key_both.sum, key_both.sym};
  end

  // Pop one head, intrinsic-only entries down and sums up
  always_comb begin
    merge_shared_pop = merge_shared_q;
    if (pick_intrinsic) begin
      for (int k = 0; k < NM - 1; k++) begin
        if (merge_shared_q[k].kind == KIND_INTRINSIC) begin
          if (merge_shared_q[k+1].kind == KIND_INTRINSIC) merge_shared_pop[k] = merge_shared_q[k+1];
          else merge_shared_pop[k].kind = KIND_EMPTY;
        end
      end
      if (merge_shared_q[NM-1].kind == KIND_INTRINSIC) merge_shared_pop[NM-1].kind = KIND_EMPTY;
    end
    if (pick_both) begin
      for (int k = 1; k < NM; k++) begin
        if (merge_shared_q[k].kind == KIND_BOTH) begin
          if (merge_shared_q[k-1].kind == KIND_BOTH) merge_shared_pop[k] = merge_shared_q[k-1];
          else merge_shared_pop[k].kind = KIND_EMPTY;
        end
      end
      if (merge_shared_q[0].kind == KIND_BOTH) merge_shared_pop[0].kind = KIND_EMPTY;
    end
  end

  // Load the lists at the end of gathering, then pop the smallest head
  always_ff @(posedge clk) begin
    if (pair_last_q) begin
      merge_no_message_q <= gather_no_message_q;
      merge_known_zero_q <= gather_known_zero_q;
      merge_shared_q     <= shared_list_next;
      for (int k = 0; k < NM; k++) begin
        merge_c2v_q[k]       <= c2v_list_q[k];
        merge_c2v_q[k].valid <= c2v_list_q[k].valid && !gather_no_message_q;
      end
    end else if (merge_active_q) begin
      merge_shared_q <= merge_shared_pop;
      for (int k = 0; k < NM - 1; k++) begin
        if (pick_c2v) merge_c2v_q[k] <= merge_c2v_q[k+1];
      end
      if (pick_c2v) merge_c2v_q[NM-1].valid <= 1'b0;
    end
  end

  // Register the chosen couple
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q <= 1'b0;
      emit_first_q <= 1'b0;
      emit_index_q <= '0;
    end else begin
      emit_valid_q <= merge_active_q;
      emit_first_q <= merge_active_q && merge_first_q;
      emit_index_q <= merge_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_active_q) begin
      emit_sum_q <= pick_sum;
      emit_sym_q <= pick_sym;
    end
  end

  // Normalize, then saturate
  always_comb begin
    if (merge_no_message_q) emit_base = '0;
    else if (emit_first_q) emit_base = emit_sum_q;
    else emit_base = emit_base_q;
    emit_diff = emit_sum_q - emit_base;
    if (merge_known_zero_q) begin
      emit_couple.llr = (emit_index_q == '0) ? '0 : LLR_BITS'(LLR_MAX);
      emit_couple.sym = GF_BITS'(emit_index_q);
    end else begin
      emit_couple.llr = (emit_diff > KEY_BITS'(LLR_MAX)) ? LLR_BITS'(LLR_MAX) : emit_diff[LLR_BITS-1:0];
      emit_couple.sym = emit_sym_q;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_valid_q && emit_first_q) emit_base_q <= emit_base;
  end

  // Drive the outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_start_q <= 1'b0;
    else out_start_q <= emit_valid_q && emit_first_q;
  end

  always_ff @(posedge clk) begin
    if (emit_valid_q) out_couple_q <= emit_couple;
    if (emit_valid_q && emit_first_q) out_decision_q <= emit_couple.sym;
  end

  assign out_start    = out_start_q;
  assign out_couple   = out_couple_q;
  assign out_decision = out_decision_q;

endmodule
