// Check phase counter

module bal_cnp_phase #(
    parameter int unsigned LENGTH = 20
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_start,
    output logic                      out_active,
    output logic [$clog2(LENGTH)-1:0] out_index,
    output logic                      out_last
);

  localparam int unsigned INDEX_BITS = $clog2(LENGTH);

  logic                  active_q;
  logic [INDEX_BITS-1:0] index_q;

  assign out_active = in_start || active_q;
  assign out_index  = in_start ? '0 : index_q;
  assign out_last   = out_active && (out_index == INDEX_BITS'(LENGTH - 1));

  // Run LENGTH cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      index_q  <= '0;
    end else if (out_active) begin
      active_q <= !out_last;
      index_q  <= out_index + 1'b1;
    end
  end

endmodule
