// Output compaction and padding of one stream

module bal_cnp_compact
  import bal_pkg::*;
#(
    parameter int unsigned NM = 16
) (
    input  logic                         clk,
    input  logic                         in_active,
    input  logic                         in_first,
    input  logic                         in_last,
    input  ecn_couple_t                  in_couple,
    input  logic                         rd_active,
    input  logic        [$clog2(NM)-1:0] rd_index,
    output couple_t                      out_couple
);

  localparam int unsigned INDEX_BITS = $clog2(NM);
  localparam int unsigned COUNT_BITS = $clog2(NM + 1);

  couple_t [        NM-1:0] keep_q;
  logic    [COUNT_BITS-1:0] count_q;
  logic    [        NM-1:0] present_q;
  logic    [COUNT_BITS-1:0] count;
  logic    [        NM-1:0] present;
  logic                     take;
  logic    [COUNT_BITS-1:0] count_next;
  logic    [        NM-1:0] present_next;
  logic    [COUNT_BITS-1:0] rd_count_q;
  logic    [        NM-1:0] rd_present_q;
  logic                     rd_pad;
  logic    [INDEX_BITS-1:0] pad_sym;

  // Keep the first NM valid positions
  assign count   = in_first ? '0 : count_q;
  assign present = in_first ? '0 : present_q;
  assign take    = in_couple.valid && (count != COUNT_BITS'(NM));

  assign count_next = count + COUNT_BITS'(take);

  // Only symbols below NM can be padding, because fewer than NM are present then
  always_comb begin
    present_next = present;
    if (in_couple.valid && in_couple.sym < GF_BITS'(NM)) begin
      present_next[in_couple.sym[INDEX_BITS-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_active) begin
      count_q   <= count_next;
      present_q <= present_next;
      for (int n = 0; n < NM; n++) begin
        if (take && count == COUNT_BITS'(n)) begin
          keep_q[n] <= '{llr: in_couple.llr, sym: in_couple.sym};
        end
      end
    end
  end

  // Hand the totals to the read side on the last position
  always_ff @(posedge clk) begin
    if (in_active && in_last) begin
      rd_count_q <= count_next;
    end
  end

  // Find the smallest symbol not yet present
  always_comb begin
    pad_sym = '0;
    for (int s = NM - 1; s >= 0; s--) begin
      if (!rd_present_q[s]) pad_sym = INDEX_BITS'(s);
    end
  end

  // Couple 0 is read before the totals arrive and is never padding
  assign rd_pad = (rd_index != '0) && (COUNT_BITS'(rd_index) >= rd_count_q);

  always_ff @(posedge clk) begin
    if (in_active && in_last) begin
      rd_present_q <= present_next;
    end else if (rd_active && rd_pad) begin
      rd_present_q[pad_sym] <= 1'b1;
    end
  end

  always_comb begin
    if (rd_pad) out_couple = '{llr: LLR_BITS'(LLR_MAX), sym: GF_BITS'(pad_sym)};
    else out_couple = keep_q[rd_index];
  end

endmodule
