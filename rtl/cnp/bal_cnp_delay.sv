// Stream delay line

module bal_cnp_delay #(
    parameter int unsigned WIDTH = 14,
    parameter int unsigned DELAY = 1
) (
    // A zero delay leaves the clock unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DELAY == 0) begin : g_wire
    assign out_data = in_data;
  end else begin : g_line
    // Keep the stages unpacked, so a shift moves whole words
    logic [WIDTH-1:0] line_q[DELAY];

    // Shift every cycle, so the delay holds through gaps between checks
    always_ff @(posedge clk) begin
      line_q[0] <= in_data;
      for (int i = 1; i < DELAY; i++) line_q[i] <= line_q[i-1];
    end

    assign out_data = line_q[DELAY-1];
  end

endmodule
