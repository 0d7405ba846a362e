// Check context queue

module bal_cnp_context
  import bal_pkg::*;
#(
    parameter  int unsigned DEPTH     = 4,
    localparam int unsigned RANK_BITS = $clog2(DC_MAX)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              push_valid,
    input  logic [ DC_MAX-1:0][RANK_BITS-1:0] push_rank,
    input  logic [ DC_MAX-1:0][  GF_BITS-1:0] push_coef,
    input  logic [GF_BITS-1:0]                push_parity,
    input  logic                              pop_ready,
    output logic [ DC_MAX-1:0][RANK_BITS-1:0] pop_rank,
    output logic [ DC_MAX-1:0][  GF_BITS-1:0] pop_inverse,
    output logic [GF_BITS-1:0]                pop_parity
);

  // Inverse of every field element
  function automatic logic [GF_SIZE-1:0][GF_BITS-1:0] inverse_lookup();
    logic [GF_SIZE-1:0][GF_BITS-1:0] inverse;
    for (int a = 0; a < GF_SIZE; a++) inverse[a] = gf_inv(GF_BITS'(a));
    return inverse;
  endfunction

  // Read the inverses from a constant table, so the simulation does not run
  // the gf_inv chain of every input in every cycle. Both give the same function.
  localparam logic [GF_SIZE-1:0][GF_BITS-1:0] GF_INVERSE = inverse_lookup();

  typedef struct packed {
    logic [DC_MAX-1:0][RANK_BITS-1:0] rank;
    logic [DC_MAX-1:0][GF_BITS-1:0]   inverse;
    logic [GF_BITS-1:0]               parity;
  } context_t;

  // The queue status and count are read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           push_ready;
  logic                           pop_valid;
  logic     [$clog2(DEPTH+1)-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */
  context_t                       context_push;
  context_t                       context_head;

  // Queue each check's context
  always_comb begin
    context_push.rank   = push_rank;
    context_push.parity = push_parity;
    for (int k = 0; k < DC_MAX; k++) context_push.inverse[k] = GF_INVERSE[push_coef[k]];
  end

  bal_fifo #(
      .WIDTH($bits(context_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (context_push),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (context_head),
      .count     (count)
  );

  assign pop_rank    = context_head.rank;
  assign pop_inverse = context_head.inverse;
  assign pop_parity  = context_head.parity;

endmodule
