// UDP flop ordering bench

`timescale 1ns / 1ps

module bal_udp_order_tb;

  localparam int unsigned CYCLES = 1000;

  logic clk = 1'b0;
  logic first_d = 1'b0;

  // Drive set and reset from signals, as a netlist does. Tied to constants,
  // they let Verilator treat the cell as a plain edge-triggered flop.
  logic rst_n = 1'b0;
  logic set_n = 1'b1;

  logic first_qn;
  logic second_d;
  logic second_qn;
  logic first_qn_before;
  int unsigned mismatches = 0;
  int unsigned compared = 0;

  DFFASRHQNx1_ASAP7_75t_R first (
      .QN(first_qn),
      .D(first_d),
      .RESETN(rst_n),
      .SETN(set_n),
      .CLK(clk)
  );

  assign second_d = ~first_qn;

  DFFASRHQNx1_ASAP7_75t_R second (
      .QN(second_qn),
      .D(second_d),
      .RESETN(rst_n),
      .SETN(set_n),
      .CLK(clk)
  );

  always #5 clk = ~clk;

  // Compare the second flop with the first one cycle earlier
  // The inverter cancels the cell's inverted output, so the second flop must
  // show exactly what the first one held before the edge.
  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == 2) rst_n = 1'b1;
      if (cycle >= 4) begin
        compared++;
        if (second_qn !== first_qn_before) mismatches++;
      end
      first_qn_before = first_qn;
      first_d = ~first_d;
    end
    $display("udp order: %0d cycles compared, %0d mismatches", compared, mismatches);
    $finish;
  end

endmodule
