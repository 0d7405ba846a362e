// Symbol LLR generator unit testbench

module bal_llr_gen_tb;
  import bal_pkg::*;
  import bal_model_dpi_pkg::*;

  parameter int NM = 16;
  parameter int SEED = 1;
  parameter int RANDOM_BEATS = 6000;

  localparam int SYMBOLS = 8;
  localparam int CLOCK_HALF = 5;

  class bal_llr_beat;
    int id;
    int bits[SYMBOLS][6];
    int expect_llr[SYMBOLS][DPI_STRIDE];
    int expect_sym[SYMBOLS][DPI_STRIDE];
    longint start_cycle;
  endclass

  logic clk;
  logic rst_n;
  logic in_valid;
  logic signed [SYMBOLS-1:0][GF_BITS-1:0][BIT_LLR_BITS-1:0] in_bit_llr;
  logic out_valid;
  couple_t [SYMBOLS-1:0][NM-1:0] out_message;

  bal_llr_gen #(
    .NM(NM)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_bit_llr(in_bit_llr),
    .out_valid(out_valid),
    .out_message(out_message)
  );

  longint cycle;
  int sent;
  int passed;
  int failed;
  int errors;
  int measured_latency;
  bal_llr_beat expected[$];

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Beat kinds
  localparam int KIND_RANDOM = 0;
  localparam int KIND_HARD = 1;
  localparam int KIND_TIES = 2;
  localparam int KIND_SATURATE = 3;
  localparam int KIND_ZERO = 4;
  localparam int KIND_MOST_NEGATIVE = 5;
  localparam int KIND_SMALL = 6;
  localparam int KINDS = 7;

  function automatic int magnitude_value(int negative, int magnitude);
    return negative ? -magnitude : magnitude;
  endfunction

  // Fill symbol s of a beat, pattern giving the signs of hard and tie kinds
  function automatic void fill_symbol(bal_llr_beat b, int s, int kind, int pattern);
    int level;
    level = $urandom_range(1, 31);
    for (int i = 0; i < 6; i++) begin
      case (kind)
        KIND_HARD: b.bits[s][i] = magnitude_value(pattern >> i & 1, level);
        KIND_TIES: b.bits[s][i] = magnitude_value(pattern >> i & 1, (i < 3) ? level : $urandom_range(1, 2) * level / 2);
        KIND_SATURATE: b.bits[s][i] = (pattern >> i & 1) ? -32 : $urandom_range(20, 31);
        KIND_ZERO: b.bits[s][i] = ($urandom_range(2) == 0) ? (int'($urandom_range(63)) - 32) : 0;
        KIND_MOST_NEGATIVE: b.bits[s][i] = ($urandom_range(1) == 0) ? -32 : (int'($urandom_range(63)) - 32);
        KIND_SMALL: b.bits[s][i] = (int'($urandom_range(6)) - 3);
        default: b.bits[s][i] = (int'($urandom_range(63)) - 32);
      endcase
    end
  endfunction

  function automatic void predict(bal_llr_beat b);
    int bits[6];
    int llr[DPI_STRIDE];
    int sym[DPI_STRIDE];
    for (int s = 0; s < SYMBOLS; s++) begin
      for (int i = 0; i < 6; i++) bits[i] = b.bits[s][i];
      bal_dpi_symbol_llr(NM, bits, llr, sym);
      for (int n = 0; n < NM; n++) begin
        b.expect_llr[s][n] = llr[n];
        b.expect_sym[s][n] = sym[n];
      end
    end
  endfunction

  task automatic drive_idle();
    @(negedge clk);
    in_valid = 1'b0;
    for (int s = 0; s < SYMBOLS; s++)
      for (int i = 0; i < 6; i++) in_bit_llr[s][i] = 6'($urandom);
  endtask

  task automatic drive_beat(bal_llr_beat b, bit release_reset = 1'b0);
    predict(b);
    @(negedge clk);
    if (release_reset) rst_n = 1'b1;
    in_valid = 1'b1;
    for (int s = 0; s < SYMBOLS; s++)
      for (int i = 0; i < 6; i++) in_bit_llr[s][i] = 6'(b.bits[s][i]);
    b.id = sent++;
    b.start_cycle = cycle;
    expected.push_back(b);
  endtask

  function automatic bal_llr_beat make_beat(int kind, int first_pattern);
    bal_llr_beat b;
    b = new();
    for (int s = 0; s < SYMBOLS; s++) fill_symbol(b, s, kind, (first_pattern + s) % 64);
    return b;
  endfunction

  function automatic void compare(bal_llr_beat b);
    int mismatches;
    int broken;
    mismatches = 0;
    broken = 0;
    for (int s = 0; s < SYMBOLS; s++) begin
      logic [63:0] seen;
      seen = '0;
      for (int n = 0; n < NM; n++) begin
        int llr;
        int sym;
        llr = int'(out_message[s][n].llr);
        sym = int'(out_message[s][n].sym);
        if (llr != b.expect_llr[s][n] || sym != b.expect_sym[s][n]) begin
          mismatches++;
          if (mismatches <= 4)
            $display("  beat %0d symbol %0d couple %0d: observed (%0d,%0d) expected (%0d,%0d), bit LLRs %p", b.id, s, n,
                     llr, sym, b.expect_llr[s][n], b.expect_sym[s][n], b.bits[s]);
        end
        if (n == 0 && llr != 0) broken++;
        if (n > 0 && llr < int'(out_message[s][n-1].llr)) broken++;
        if (n > 0 && llr == int'(out_message[s][n-1].llr) && sym < int'(out_message[s][n-1].sym)) broken++;
        if (seen[sym]) broken++;
        seen[sym] = 1'b1;
      end
    end
    if (broken != 0) $display("  beat %0d: %0d invariant violations", b.id, broken);
    if (mismatches == 0 && broken == 0) passed++;
    else failed++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (out_valid) error("out_valid asserted in reset");
      expected.delete();
    end else if (out_valid) begin
      if (expected.size() == 0) begin
        error("out_valid with no beat outstanding");
      end else begin
        bal_llr_beat b;
        int latency;
        b = expected.pop_front();
        latency = int'(cycle - b.start_cycle);
        if (measured_latency < 0) begin
          measured_latency = latency;
          $display("cycle %0d: measured latency %0d cycles, LATENCY %0d", cycle, latency, dut.LATENCY);
          if (latency != dut.LATENCY) error($sformatf("latency %0d differs from LATENCY %0d", latency, dut.LATENCY));
        end else if (latency != measured_latency) begin
          error($sformatf("beat %0d latency %0d, earlier %0d", b.id, latency, measured_latency));
        end
        compare(b);
      end
    end
  end

  task automatic wait_drained();
    int timeout;
    timeout = 0;
    while (expected.size() != 0 && timeout < 1000) begin
      drive_idle();
      timeout++;
    end
    if (expected.size() != 0) begin
      $display("  %0d beats never produced out_valid", expected.size());
      failed += expected.size();
      expected.delete();
    end
  endtask

  task automatic report(string phase);
    $display("cycle %0d: %s done, %0d beats sent, %0d passed, %0d failed, %0d errors", cycle, phase, sent, passed,
             failed, errors);
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    cycle = 0;
    sent = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    measured_latency = -1;
    in_valid = 1'b0;
    in_bit_llr = '0;
    $display("bal_llr_gen unit test: NM %0d, seed %0d", NM, seed);

    // Reset from power-up
    // The edge at time 1 makes sure every asynchronous reset sees it.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) drive_idle();
    rst_n = 1'b1;
    repeat (2) drive_idle();

    // Send every hard pattern in every kind, one beat a cycle
    for (int kind = 0; kind < KINDS; kind++)
      for (int pattern = 0; pattern < 64; pattern += SYMBOLS) drive_beat(make_beat(kind, pattern));
    wait_drained();
    report("hard patterns by kind");

    // Send random kinds with random gaps
    for (int i = 0; i < RANDOM_BEATS; i++) begin
      drive_beat(make_beat($urandom_range(KINDS - 1), $urandom_range(63)));
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 4)) drive_idle();
      if (i % 2000 == 1999) report($sformatf("random beat %0d", i + 1));
    end
    wait_drained();
    report("random");

    // Reset in mid-stream, then a beat in the first cycle after reset
    for (int r = 0; r < 10; r++) begin
      int delay;
      delay = $urandom_range(1, 12);
      fork
        forever drive_beat(make_beat($urandom_range(KINDS - 1), $urandom_range(63)));
        begin
          repeat (delay) @(posedge clk);
          #(CLOCK_HALF / 2);
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      in_valid = 1'b0;
      expected.delete();
      repeat (3) drive_idle();
      drive_beat(make_beat($urandom_range(KINDS - 1), $urandom_range(63)), 1'b1);
      for (int i = 0; i < 8; i++) drive_beat(make_beat($urandom_range(KINDS - 1), $urandom_range(63)));
      wait_drained();
    end
    report("reset in mid-stream");

    repeat (20) drive_idle();
    if (measured_latency < 0) error("latency never measured");
    $display("latency %0d cycles, one beat of %0d symbols a cycle", measured_latency, SYMBOLS);
    $display("%0d passed, %0d failed", passed, failed + errors);
    if (errors != 0 || failed != 0) begin
      $display("FAIL");
      $fatal(1, "bal_llr_gen unit test failed with %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
