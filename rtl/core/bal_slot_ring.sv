// Slot context ring

module bal_slot_ring
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int unsigned TAGS = SLOT_TAGS,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned RING_TAG_BITS = $clog2(TAGS)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       addr_ring_valid,
    input  slot_t                                      addr_ring_slot,
    input  slot_col_t [       DC_MAX-1:0]              addr_ring_column,
    input  logic      [       DC_MAX-1:0][      P-1:0] addr_ring_known_zero,
    input  logic      [       DC_MAX-1:0][GF_BITS-1:0] addr_ring_coefficient,
    input  logic      [RING_TAG_BITS-1:0]              read_ring_tag,
    output slot_t                                      ring_read_slot,
    output slot_col_t [       DC_MAX-1:0]              ring_read_column,
    output logic      [       DC_MAX-1:0][      P-1:0] ring_read_known_zero,
    input  logic      [RING_TAG_BITS-1:0]              decide_ring_tag,
    output slot_t                                      ring_decide_slot,
    output slot_col_t [       DC_MAX-1:0]              ring_decide_column,
    input  logic      [RING_TAG_BITS-1:0]              align_ring_tag,
    output slot_t                                      ring_align_slot,
    output slot_col_t [       DC_MAX-1:0]              ring_align_column,
    output logic      [       DC_MAX-1:0][      P-1:0] ring_align_known_zero,
    output logic      [       DC_MAX-1:0][GF_BITS-1:0] ring_align_coefficient,
    input  logic      [RING_TAG_BITS-1:0]              write_ring_tag,
    output slot_t                                      ring_write_slot,
    output slot_col_t [       DC_MAX-1:0]              ring_write_column
);

  // Each field is its own small array, below the flop-array limit
  slot_t     [         TAGS-1:0]                          slots;
  slot_col_t [         TAGS-1:0][DC_MAX-1:0]              columns;
  logic      [         TAGS-1:0][DC_MAX-1:0][      P-1:0] known_zeros;
  logic      [         TAGS-1:0][DC_MAX-1:0][GF_BITS-1:0] coefficients;
  logic      [RING_TAG_BITS-1:0]                          issue_tag_q;

  // Allocate tags in issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_tag_q <= '0;
    end else if (addr_ring_valid) begin
      issue_tag_q <= issue_tag_q + 1'b1;
    end
  end

  // Store the slot context, each tag on its own decoded enable
  for (genvar t = 0; t < TAGS; t++) begin : g_tag

    slot_t                               tag_slot_q;
    slot_col_t [DC_MAX-1:0]              tag_column_q;
    logic      [DC_MAX-1:0][      P-1:0] tag_known_zero_q;
    logic      [DC_MAX-1:0][GF_BITS-1:0] tag_coefficient_q;

    always_ff @(posedge clk) begin
      if (addr_ring_valid && (issue_tag_q == RING_TAG_BITS'(t))) begin
        tag_slot_q        <= addr_ring_slot;
        tag_column_q      <= addr_ring_column;
        tag_known_zero_q  <= addr_ring_known_zero;
        tag_coefficient_q <= addr_ring_coefficient;
      end
    end

    assign slots[t]        = tag_slot_q;
    assign columns[t]      = tag_column_q;
    assign known_zeros[t]  = tag_known_zero_q;
    assign coefficients[t] = tag_coefficient_q;

  end

  assign ring_read_slot         = slots[read_ring_tag];
  assign ring_read_column       = columns[read_ring_tag];
  assign ring_read_known_zero   = known_zeros[read_ring_tag];

  assign ring_decide_slot       = slots[decide_ring_tag];
  assign ring_decide_column     = columns[decide_ring_tag];

  assign ring_align_slot        = slots[align_ring_tag];
  assign ring_align_column      = columns[align_ring_tag];
  assign ring_align_known_zero  = known_zeros[align_ring_tag];
  assign ring_align_coefficient = coefficients[align_ring_tag];

  assign ring_write_slot        = slots[write_ring_tag];
  assign ring_write_column      = columns[write_ring_tag];

endmodule
