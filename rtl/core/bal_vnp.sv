// Variable node lane

module bal_vnp
  import bal_pkg::*;
#(
    parameter int unsigned NM = 16,
    localparam int unsigned LATENCY = 2 * NM + 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_start,
    input  couple_t             in_intrinsic,
    input  couple_t             in_c2v,
    input  logic                in_no_message,
    input  logic                in_known_zero,
    input  logic [LLR_BITS-1:0] in_offset,
    output logic                out_start,
    output couple_t             out_couple,
    output logic [GF_BITS-1:0]  out_decision
);

  localparam int unsigned INDEX_BITS = $clog2(NM);
  localparam int unsigned DEFAULT_BITS = LLR_BITS + 1;
  localparam int unsigned SUM_BITS_FULL = LLR_BITS + 2;
  localparam logic [INDEX_BITS-1:0] LAST_INDEX = INDEX_BITS'(NM - 1);

  typedef struct packed {
    logic                     valid;
    logic [SUM_BITS_FULL-1:0] sum;
    logic [GF_BITS-1:0]       sym;
  } entry_t;

  // Gather state
  logic                    gather_active_q;
  logic [INDEX_BITS-1:0]   gather_index_q;
  logic                    gather_enable;
  logic [INDEX_BITS-1:0]   gather_index;
  logic                    gather_last;
  logic                    gather_no_message_q;
  logic                    gather_known_zero_q;
  logic [LLR_BITS-1:0]     gather_offset_q;

  // Gathered lists
  logic [NM-1:0][GF_BITS-1:0]  intr_sym_q;
  logic [NM-1:0][LLR_BITS-1:0] intr_llr_q;
  logic [NM-1:0]               intr_match_q;
  logic [NM-1:0][LLR_BITS-1:0] intr_partner_q;
  logic [NM-1:0][GF_BITS-1:0]  c2v_sym_q;
  logic [NM-1:0][LLR_BITS-1:0] c2v_llr_q;
  logic [NM-1:0]               c2v_dup_q;

  // Lookup results
  logic [NM-1:0]       older;
  logic [NM-1:0]       intr_hit;
  logic [NM-1:0]       c2v_hit;
  logic                same_symbol;
  logic [LLR_BITS-1:0] partner_llr;

  // Merge state
  logic                    sum_active_q;
  logic [INDEX_BITS-1:0]   sum_index_q;
  logic                    merge_no_message_q;
  logic                    merge_known_zero_q;
  logic [DEFAULT_BITS-1:0] merge_c2v_default_q;
  logic [DEFAULT_BITS-1:0] merge_intr_default_q;
  entry_t                  cand_a;
  entry_t                  cand_b;
  entry_t                  cand_a_q;
  entry_t                  cand_b_q;
  logic                    cand_valid_q;
  logic                    cand_first_q;
  logic                    cand_last_q;

  // Sorted list and insertion
  entry_t [NM-1:0] list_q;
  entry_t [NM-1:0] list_next;
  entry_t [NM-1:0] list_old;
  logic   [NM-1:0] old_valid;
  logic   [NM-1:0] above_a;
  logic   [NM-1:0] above_b;
  logic   [NM-1:0] above_low;
  logic   [NM-1:0] above_high;
  logic            a_before_b;
  entry_t          low;
  entry_t          high;

  // Output state
  logic                     emit_active_q;
  logic [INDEX_BITS-1:0]    emit_index_q;
  entry_t [NM-1:0]          emit_list_q;
  logic [SUM_BITS_FULL-1:0] emit_base_q;
  logic                     emit_known_zero_q;
  logic [SUM_BITS_FULL-1:0] emit_diff;
  couple_t                  emit_couple;
  logic                     out_start_q;
  couple_t                  out_couple_q;
  logic [GF_BITS-1:0]       out_decision_q;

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

  // Look up the new couples in the other list
  always_comb begin
    partner_llr = '0;
    for (int j = 0; j < NM; j++) begin
      older[j]    = (INDEX_BITS'(j) < gather_index);
      intr_hit[j] = older[j] && (intr_sym_q[j] == in_c2v.sym);
      c2v_hit[j]  = older[j] && (c2v_sym_q[j] == in_intrinsic.sym);
      if (c2v_hit[j]) partner_llr |= c2v_llr_q[j];
    end
    same_symbol = (in_intrinsic.sym == in_c2v.sym);
  end

  // Store couples and mark matches
  always_ff @(posedge clk) begin
    for (int j = 0; j < NM; j++) begin
      if (gather_enable && (gather_index == INDEX_BITS'(j))) begin
        intr_sym_q[j]     <= in_intrinsic.sym;
        intr_llr_q[j]     <= in_intrinsic.llr;
        intr_match_q[j]   <= same_symbol || (|c2v_hit);
        intr_partner_q[j] <= same_symbol ? in_c2v.llr : partner_llr;
        c2v_sym_q[j]      <= in_c2v.sym;
        c2v_llr_q[j]      <= in_c2v.llr;
        c2v_dup_q[j]      <= same_symbol || (|intr_hit);
      end else if (gather_enable) begin
        if (intr_hit[j]) begin
          intr_match_q[j]   <= 1'b1;
          intr_partner_q[j] <= in_c2v.llr;
        end
        if (c2v_hit[j]) c2v_dup_q[j] <= 1'b1;
      end
    end
  end

  // Latch defaults for missing symbols
  always_ff @(posedge clk) begin
    if (gather_last) begin
      merge_no_message_q   <= gather_no_message_q;
      merge_known_zero_q   <= gather_known_zero_q;
      merge_c2v_default_q  <= DEFAULT_BITS'(in_c2v.llr) + DEFAULT_BITS'(gather_offset_q);
      merge_intr_default_q <= DEFAULT_BITS'(in_intrinsic.llr) + DEFAULT_BITS'(gather_offset_q);
    end
  end

  // Walk the gathered lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_active_q <= 1'b0;
      sum_index_q  <= '0;
    end else if (gather_last) begin
      sum_active_q <= 1'b1;
      sum_index_q  <= '0;
    end else if (sum_active_q) begin
      sum_active_q <= (sum_index_q != LAST_INDEX);
      sum_index_q  <= sum_index_q + 1'b1;
    end
  end

  // Form the two candidate sums
  always_comb begin
    logic [DEFAULT_BITS-1:0] addend;
    if (merge_no_message_q) addend = '0;
    else if (intr_match_q[sum_index_q]) addend = DEFAULT_BITS'(intr_partner_q[sum_index_q]);
    else addend = merge_c2v_default_q;
    cand_a.valid = 1'b1;
    cand_a.sum   = SUM_BITS_FULL'(intr_llr_q[sum_index_q]) + SUM_BITS_FULL'(addend);
    cand_a.sym   = intr_sym_q[sum_index_q];
    cand_b.valid = !merge_no_message_q && !c2v_dup_q[sum_index_q];
    cand_b.sum   = SUM_BITS_FULL'(c2v_llr_q[sum_index_q]) + SUM_BITS_FULL'(merge_intr_default_q);
    cand_b.sym   = c2v_sym_q[sum_index_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      cand_first_q <= 1'b0;
      cand_last_q  <= 1'b0;
    end else begin
      cand_valid_q <= sum_active_q;
      cand_first_q <= sum_active_q && (sum_index_q == '0);
      cand_last_q  <= sum_active_q && (sum_index_q == LAST_INDEX);
    end
  end

  always_ff @(posedge clk) begin
    if (sum_active_q) begin
      cand_a_q <= cand_a;
      cand_b_q <= cand_b;
    end
  end

  // Compare both candidates with every list entry
  always_comb begin
    a_before_b = !cand_b_q.valid || ({cand_a_q.sum, cand_a_q.sym} < {cand_b_q.sum, cand_b_q.sym});
    for (int j = 0; j < NM; j++) begin
      old_valid[j] = list_q[j].valid && !cand_first_q;
      list_old[j]  = list_q[j];
      list_old[j].valid = old_valid[j];
      if (merge_no_message_q) above_a[j] = !old_valid[j];
      else above_a[j] = !old_valid[j] || ({list_q[j].sum, list_q[j].sym} > {cand_a_q.sum, cand_a_q.sym});
      above_b[j] = cand_b_q.valid && (!old_valid[j] ||
                                      ({list_q[j].sum, list_q[j].sym} > {cand_b_q.sum, cand_b_q.sym}));
    end
    low        = a_before_b ? cand_a_q : cand_b_q;
    high       = a_before_b ? cand_b_q : cand_a_q;
    above_low  = a_before_b ? above_a : above_b;
    above_high = a_before_b ? above_b : above_a;
  end

  // Insert the lower and the higher candidate
  always_comb begin
    for (int j = 0; j < NM; j++) begin
      if (j == 0) begin
        list_next[j] = above_low[0] ? low : list_old[0];
      end else if (!above_high[j-1]) begin
        if (!above_low[j]) list_next[j] = list_old[j];
        else if (!above_low[j-1]) list_next[j] = low;
        else list_next[j] = list_old[j-1];
      end else if ((j == 1) || !above_high[j-2]) begin
        list_next[j] = high;
      end else begin
        list_next[j] = list_old[j-2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid_q && !cand_last_q) list_q <= list_next;
  end

  // Hand the final list to the output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_active_q <= 1'b0;
      emit_index_q  <= '0;
    end else if (cand_valid_q && cand_last_q) begin
      emit_active_q <= 1'b1;
      emit_index_q  <= '0;
    end else if (emit_active_q) begin
      emit_active_q <= (emit_index_q != LAST_INDEX);
      emit_index_q  <= emit_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid_q && cand_last_q) begin
      emit_list_q       <= list_next;
      emit_base_q       <= list_next[0].sum;
      emit_known_zero_q <= merge_known_zero_q;
      out_decision_q    <= merge_known_zero_q ? '0 : list_next[0].sym;
    end else if (emit_active_q) begin
      for (int j = 0; j < NM - 1; j++) emit_list_q[j] <= emit_list_q[j+1];
    end
  end

  // Normalize and saturate one couple a cycle
  always_comb begin
    emit_diff = emit_list_q[0].sum - emit_base_q;
    if (emit_known_zero_q) begin
      emit_couple.llr = (emit_index_q == '0) ? '0 : LLR_BITS'(LLR_MAX);
      emit_couple.sym = GF_BITS'(emit_index_q);
    end else begin
      emit_couple.llr = (emit_diff > SUM_BITS_FULL'(LLR_MAX)) ? LLR_BITS'(LLR_MAX) : emit_diff[LLR_BITS-1:0];
      emit_couple.sym = emit_list_q[0].sym;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_start_q <= 1'b0;
    else out_start_q <= emit_active_q && (emit_index_q == '0);
  end

  always_ff @(posedge clk) begin
    if (emit_active_q) out_couple_q <= emit_couple;
  end

  assign out_start    = out_start_q;
  assign out_couple   = out_couple_q;
  assign out_decision = out_decision_q;

endmodule
