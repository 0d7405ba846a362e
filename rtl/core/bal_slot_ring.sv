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
    output logic [SLOT_TAG_BITS-1:0]            ring_issue_tag,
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
  slot_t     [SLOT_TAGS-1:0]                         slot_q;
  slot_col_t [SLOT_TAGS-1:0][DC_MAX-1:0]             col_q;
  logic      [SLOT_TAGS-1:0][DC_MAX-1:0][P-1:0]      known_zero_q;
  logic      [SLOT_TAGS-1:0][DC_MAX-1:0][GF_BITS-1:0] coef_q;
  logic      [SLOT_TAG_BITS-1:0]                     issue_tag_q;

  // Allocate tags in issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_tag_q <= '0;
    end else if (addr_ring_valid) begin
      issue_tag_q <= issue_tag_q + 1'b1;
    end
  end

  // Store the slot context
  always_ff @(posedge clk) begin
    if (addr_ring_valid) begin
      slot_q[issue_tag_q] <= addr_ring_slot;
      col_q[issue_tag_q] <= addr_ring_col;
      known_zero_q[issue_tag_q] <= addr_ring_known_zero;
      coef_q[issue_tag_q] <= addr_ring_coef;
    end
  end

  assign ring_issue_tag = issue_tag_q;

  assign ring_read_slot = slot_q[read_ring_tag];
  assign ring_read_col = col_q[read_ring_tag];
  assign ring_read_known_zero = known_zero_q[read_ring_tag];

  assign ring_decide_slot = slot_q[decide_ring_tag];
  assign ring_decide_col = col_q[decide_ring_tag];

  assign ring_align_slot = slot_q[align_ring_tag];
  assign ring_align_col = col_q[align_ring_tag];
  assign ring_align_known_zero = known_zero_q[align_ring_tag];
  assign ring_align_coef = coef_q[align_ring_tag];

  assign ring_write_slot = slot_q[write_ring_tag];
  assign ring_write_col = col_q[write_ring_tag];

endmodule
