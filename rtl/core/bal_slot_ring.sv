// Slot context ring

module bal_slot_ring
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                addr_ring_valid,
    input  slot_t                               addr_ring_slot,
    input  slot_col_t [DC_MAX-1:0]              addr_ring_col,
    input  logic [DC_MAX-1:0][P-1:0]            addr_ring_known_zero,
    input  logic [DC_MAX-1:0][GF_BITS-1:0]      addr_ring_coef,
    input  logic [SLOT_TAG_BITS-1:0]            read_ring_tag,
    output slot_t                               ring_read_slot,
    output slot_col_t [DC_MAX-1:0]              ring_read_col,
    output logic [DC_MAX-1:0][P-1:0]            ring_read_known_zero,
    input  logic [SLOT_TAG_BITS-1:0]            decide_ring_tag,
    output slot_t                               ring_decide_slot,
    output slot_col_t [DC_MAX-1:0]              ring_decide_col,
    input  logic [SLOT_TAG_BITS-1:0]            align_ring_tag,
    output slot_t                               ring_align_slot,
    output slot_col_t [DC_MAX-1:0]              ring_align_col,
    output logic [DC_MAX-1:0][P-1:0]            ring_align_known_zero,
    output logic [DC_MAX-1:0][GF_BITS-1:0]      ring_align_coef,
    input  logic [SLOT_TAG_BITS-1:0]            write_ring_tag,
    output slot_t                               ring_write_slot,
    output slot_col_t [DC_MAX-1:0]              ring_write_col
);

  // Each field is its own small array, below the flop-array limit
  slot_t     [SLOT_TAGS-1:0]                         slots;
  slot_col_t [SLOT_TAGS-1:0][DC_MAX-1:0]             cols;
  logic      [SLOT_TAGS-1:0][DC_MAX-1:0][P-1:0]      known_zeros;
  logic      [SLOT_TAGS-1:0][DC_MAX-1:0][GF_BITS-1:0] coefs;
  logic      [SLOT_TAG_BITS-1:0]                     issue_tag_q;

  // Allocate tags in issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_tag_q <= '0;
    end else if (addr_ring_valid) begin
      issue_tag_q <= issue_tag_q + 1'b1;
    end
  end

  // Store the slot context, each tag on its own decoded enable
  for (genvar t = 0; t < SLOT_TAGS; t++) begin : g_tag

    slot_t                             tag_slot_q;
    slot_col_t [DC_MAX-1:0]            tag_col_q;
    logic      [DC_MAX-1:0][P-1:0]     tag_known_zero_q;
    logic      [DC_MAX-1:0][GF_BITS-1:0] tag_coef_q;

    always_ff @(posedge clk) begin
      if (addr_ring_valid && (issue_tag_q == SLOT_TAG_BITS'(t))) begin
        tag_slot_q <= addr_ring_slot;
        tag_col_q <= addr_ring_col;
        tag_known_zero_q <= addr_ring_known_zero;
        tag_coef_q <= addr_ring_coef;
      end
    end

    assign slots[t] = tag_slot_q;
    assign cols[t] = tag_col_q;
    assign known_zeros[t] = tag_known_zero_q;
    assign coefs[t] = tag_coef_q;

  end

  assign ring_read_slot = slots[read_ring_tag];
  assign ring_read_col = cols[read_ring_tag];
  assign ring_read_known_zero = known_zeros[read_ring_tag];

  assign ring_decide_slot = slots[decide_ring_tag];
  assign ring_decide_col = cols[decide_ring_tag];

  assign ring_align_slot = slots[align_ring_tag];
  assign ring_align_col = cols[align_ring_tag];
  assign ring_align_known_zero = known_zeros[align_ring_tag];
  assign ring_align_coef = coefs[align_ring_tag];

  assign ring_write_slot = slots[write_ring_tag];
  assign ring_write_col = cols[write_ring_tag];

endmodule
