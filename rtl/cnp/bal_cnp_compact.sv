// Output compaction and padding of one stream

module bal_cnp_compact
  import bal_pkg::*;
#(
    parameter int unsigned NM = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_active,
    input  logic        in_first,
    input  ecn_couple_t in_couple,
    input  logic        rd_active,
    output couple_t     out_couple
);

  // A stream holds SLOT_EXTRA invalid positions ahead of its cut, so couple k
  // is read with position k + SLOT_EXTRA and no more than SLOT_EXTRA kept
  // couples ever wait.
  localparam int unsigned DEPTH = SLOT_EXTRA;
  localparam int unsigned FILL_BITS = $clog2(DEPTH + 1);
  localparam int unsigned CUT_MISSES = SLOT_EXTRA + 1;
  localparam int unsigned MISS_BITS = $clog2(CUT_MISSES + 1);
  localparam int unsigned INDEX_BITS = $clog2(NM);

  couple_t [     DEPTH-1:0] queue_q;
  logic    [ FILL_BITS-1:0] fill_q;
  logic    [ MISS_BITS-1:0] misses_q;
  logic    [        NM-1:0] present_q;
  logic    [ FILL_BITS-1:0] fill;
  logic    [ MISS_BITS-1:0] misses;
  logic    [        NM-1:0] present;
  logic                     cut;
  logic                     take;
  logic                     head_valid;
  logic                     pop;
  logic                     pad;
  logic                     store;
  logic    [ FILL_BITS-1:0] store_index;
  logic    [INDEX_BITS-1:0] pad_sym;
  couple_t                  in_kept;
  logic    [ FILL_BITS-1:0] fill_next;
  logic    [ MISS_BITS-1:0] misses_next;
  logic    [        NM-1:0] present_next;

  // Start every check empty
  assign fill        = in_first ? '0 : fill_q;
  assign misses      = in_first ? '0 : misses_q;
  assign present     = in_first ? '0 : present_q;

  // Keep valid positions up to the cut
  assign cut         = (misses == MISS_BITS'(CUT_MISSES));
  assign take        = in_couple.valid && !cut;
  assign in_kept     = '{llr: in_couple.llr, sym: in_couple.sym};

  // Read the oldest kept couple, the arriving one, or padding after the cut
  assign head_valid  = (fill != '0);
  assign pop         = rd_active && head_valid;
  assign pad         = rd_active && !head_valid && !take;
  assign store       = take && !(rd_active && !head_valid);
  assign store_index = pop ? fill - 1'b1 : fill;

  // Find smallest absent symbol
  always_comb begin
    pad_sym = '0;
    for (int s = NM - 1; s >= 0; s--) begin
      if (!present[s]) pad_sym = INDEX_BITS'(s);
    end
  end

  always_comb begin
    if (head_valid) out_couple = queue_q[0];
    else if (take) out_couple = in_kept;
    else out_couple = '{llr: LLR_BITS'(LLR_MAX), sym: GF_BITS'(pad_sym)};
  end

  // Count kept and invalid positions
  assign fill_next   = fill + FILL_BITS'(store) - FILL_BITS'(pop);
  assign misses_next = misses + MISS_BITS'(!in_couple.valid && !cut);

  // Only symbols below NM can be padding, because fewer than NM are kept then.
  always_comb begin
    present_next = present;
    if (take && in_couple.sym < GF_BITS'(NM)) present_next[in_couple.sym[INDEX_BITS-1:0]] = 1'b1;
    if (pad) present_next[pad_sym] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q    <= '0;
      misses_q  <= '0;
      present_q <= '0;
    end else if (in_active) begin
      fill_q    <= fill_next;
      misses_q  <= misses_next;
      present_q <= present_next;
    end
  end

  // Shift and append the queue
  always_ff @(posedge clk) begin
    if (in_active) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (store && store_index == FILL_BITS'(i)) queue_q[i] <= in_kept;
        else if (pop && i < DEPTH - 1) queue_q[i] <= queue_q[i+1];
      end
    end
  end

endmodule
