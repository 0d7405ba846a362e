// Variable node lane unit testbench

module bal_vnp_tb;
  import bal_pkg::*;
  import bal_model_dpi_pkg::*;

  parameter int NM = 16;
  parameter int SEED = 1;
  parameter int RANDOM_MESSAGES = 4000;

  localparam int T = NM + SLOT_EXTRA;
  localparam int CLOCK_HALF = 5;

  // Stimulus styles
  localparam int STYLE_RANDOM = 0;
  localparam int STYLE_CHANNEL = 1;
  localparam int STYLE_NO_MESSAGE = 2;
  localparam int STYLE_KNOWN_ZERO = 3;
  localparam int STYLE_SATURATING = 4;
  localparam int STYLE_TIES = 5;
  localparam int STYLE_SAME_SYMBOLS = 6;
  localparam int STYLE_DISJOINT = 7;
  localparam int STYLE_PADDED = 8;
  localparam int STYLE_FLAT = 9;
  localparam int STYLE_OFFSET_EDGE = 10;
  localparam int STYLES = 11;

  class bal_vnp_message;
    int id;
    string name;
    int intrinsic_llr[DPI_STRIDE];
    int intrinsic_sym[DPI_STRIDE];
    int c2v_llr[DPI_STRIDE];
    int c2v_sym[DPI_STRIDE];
    int no_message;
    int known_zero;
    int offset;
    int expect_llr[DPI_STRIDE];
    int expect_sym[DPI_STRIDE];
    int expect_decision;
    longint start_cycle;
  endclass

  logic clk;
  logic rst_n;
  logic in_start;
  couple_t in_intrinsic;
  couple_t in_c2v;
  logic in_no_message;
  logic in_known_zero;
  logic [LLR_BITS-1:0] in_offset;
  logic out_start;
  couple_t out_couple;
  logic [GF_BITS-1:0] out_decision;

  bal_vnp #(
    .NM(NM)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .in_start(in_start),
    .in_intrinsic(in_intrinsic),
    .in_c2v(in_c2v),
    .in_no_message(in_no_message),
    .in_known_zero(in_known_zero),
    .in_offset(in_offset),
    .out_start(out_start),
    .out_couple(out_couple),
    .out_decision(out_decision)
  );

  longint cycle;
  int sent;
  int passed;
  int failed;
  int errors;
  int measured_latency;
  bal_vnp_message expected[$];

  // Case counts
  localparam int CASE_INTRINSIC_TIES = 0;
  localparam int CASE_C2V_TIES_BY_SELECTION = 1;
  localparam int CASE_RESULT_TIES = 2;
  localparam int CASE_SATURATED = 3;
  localparam int CASE_OFFSET_ZERO = 4;
  localparam int CASE_OFFSET_MAX = 5;
  localparam int CASE_NO_MESSAGE = 6;
  localparam int CASE_KNOWN_ZERO = 7;
  localparam int CASE_EXACT_T = 8;
  localparam int CASE_GAP = 9;
  localparam int CASE_RESET_IN_FLIGHT = 10;
  localparam int CASES = 11;
  int case_count[CASES];
  string case_name[CASES] = '{
      "intrinsic ties",
      "C2V ties out of symbol order",
      "ties in the result",
      "result saturated at 63",
      "offset 0",
      "offset 63",
      "no message",
      "known zero",
      "start exactly T after the previous",
      "start after a gap",
      "reset with a message in flight"
  };
  int previous_gap;

  bit collecting;
  int collect_index;
  bal_vnp_message current;
  int observed_llr[DPI_STRIDE];
  int observed_sym[DPI_STRIDE];
  int observed_decision;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Fill a valid message, step bounding the LLR increments
  function automatic void fill(ref int llr[DPI_STRIDE], ref int sym[DPI_STRIDE], input int step, input int low_symbols);
    logic [63:0] used;
    int value;
    used = '0;
    value = 0;
    for (int n = 0; n < NM; n++) begin
      do sym[n] = low_symbols ? $urandom_range(NM + 3) : $urandom_range(63); while (used[sym[n]]);
      used[sym[n]] = 1'b1;
      if (n > 0) value += $urandom_range(step);
      if (value > 63) value = 63;
      llr[n] = value;
    end
  endfunction

  // Order equal LLRs by symbol, as the symbol LLR generator does
  function automatic void order_ties(ref int llr[DPI_STRIDE], ref int sym[DPI_STRIDE]);
    int swap;
    for (int pass = 0; pass < NM; pass++)
      for (int n = 1; n < NM - pass; n++)
        if (llr[n] == llr[n-1] && sym[n] < sym[n-1]) begin
          swap = sym[n];
          sym[n] = sym[n-1];
          sym[n-1] = swap;
        end
  endfunction

  // Fill a flat message, the first couple at 0 and every later one at one LLR
  function automatic void fill_flat(ref int llr[DPI_STRIDE], ref int sym[DPI_STRIDE]);
    int value;
    logic [63:0] used;
    case ($urandom_range(2))
      0: value = 0;
      1: value = 63;
      default: value = $urandom_range(63);
    endcase
    used = '0;
    for (int n = 0; n < NM; n++) begin
      do sym[n] = $urandom_range(63); while (used[sym[n]]);
      used[sym[n]] = 1'b1;
      llr[n] = (n == 0) ? 0 : value;
    end
  endfunction

  function automatic void fill_junk(ref int llr[DPI_STRIDE], ref int sym[DPI_STRIDE]);
    for (int n = 0; n < NM; n++) begin
      llr[n] = $urandom_range(63);
      sym[n] = $urandom_range(63);
    end
  endfunction

  function automatic bal_vnp_message make_message(int style);
    bal_vnp_message m;
    int bits[6];
    logic [63:0] used;
    m = new();
    m.name = $sformatf("style %0d", style);
    m.no_message = 0;
    m.known_zero = 0;
    case ($urandom_range(7))
      0, 1: m.offset = 63;
      2: m.offset = 0;
      default: m.offset = $urandom_range(63);
    endcase
    fill(m.intrinsic_llr, m.intrinsic_sym, 8, 0);
    fill(m.c2v_llr, m.c2v_sym, 8, 0);
    case (style)
      STYLE_CHANNEL: begin
        for (int i = 0; i < 6; i++) bits[i] = $urandom_range(63);
        bal_dpi_symbol_llr(NM, bits, m.intrinsic_llr, m.intrinsic_sym);
        fill(m.c2v_llr, m.c2v_sym, 4, 0);
      end
      STYLE_NO_MESSAGE: begin
        m.no_message = 1;
        fill_junk(m.c2v_llr, m.c2v_sym);
      end
      STYLE_KNOWN_ZERO: begin
        m.known_zero = 1;
        m.no_message = $urandom_range(1);
        fill_junk(m.intrinsic_llr, m.intrinsic_sym);
        fill_junk(m.c2v_llr, m.c2v_sym);
      end
      STYLE_SATURATING: begin
        fill(m.intrinsic_llr, m.intrinsic_sym, 30, 0);
        fill(m.c2v_llr, m.c2v_sym, 30, 0);
        m.offset = 40 + $urandom_range(23);
      end
      STYLE_TIES: begin
        fill(m.intrinsic_llr, m.intrinsic_sym, 1, 1);
        fill(m.c2v_llr, m.c2v_sym, 1, 1);
        m.offset = $urandom_range(2);
      end
      STYLE_SAME_SYMBOLS: begin
        fill(m.intrinsic_llr, m.intrinsic_sym, 6, 0);
        for (int n = 0; n < NM; n++) m.c2v_sym[n] = m.intrinsic_sym[(n * 5 + 3) % NM];
      end
      STYLE_DISJOINT: begin
        used = '0;
        for (int n = 0; n < NM; n++) used[m.intrinsic_sym[n]] = 1'b1;
        for (int n = 0; n < NM; n++) begin
          do m.c2v_sym[n] = $urandom_range(63); while (used[m.c2v_sym[n]]);
          used[m.c2v_sym[n]] = 1'b1;
        end
      end
      STYLE_PADDED: begin
        for (int n = NM / 2; n < NM; n++) m.c2v_llr[n] = 63;
      end
      STYLE_FLAT: begin
        fill_flat(m.intrinsic_llr, m.intrinsic_sym);
        fill_flat(m.c2v_llr, m.c2v_sym);
        if ($urandom_range(1) == 0) for (int n = 0; n < NM; n++) m.c2v_sym[n] = m.intrinsic_sym[NM-1-n];
      end
      STYLE_OFFSET_EDGE: begin
        m.offset = ($urandom_range(1) == 0) ? 0 : 63;
        if ($urandom_range(1) == 0) fill(m.c2v_llr, m.c2v_sym, 2, 1);
      end
      default: ;
    endcase
    if (!m.known_zero) order_ties(m.intrinsic_llr, m.intrinsic_sym);
    return m;
  endfunction

  function automatic void predict(bal_vnp_message m);
    int decision;
    bal_dpi_vnp(NM, m.intrinsic_llr, m.intrinsic_sym, m.c2v_llr, m.c2v_sym, m.no_message, m.offset, m.known_zero,
                m.expect_llr, m.expect_sym, decision);
    m.expect_decision = decision;
  endfunction

  // Count reached cases
  function automatic void tally(bal_vnp_message m);
    bit merged;
    merged = !m.no_message && !m.known_zero;
    if (m.no_message && !m.known_zero) case_count[CASE_NO_MESSAGE]++;
    if (m.known_zero) case_count[CASE_KNOWN_ZERO]++;
    if (!merged) return;
    if (m.offset == 0) case_count[CASE_OFFSET_ZERO]++;
    if (m.offset == 63) case_count[CASE_OFFSET_MAX]++;
    for (int n = 1; n < NM; n++) begin
      if (m.intrinsic_llr[n] == m.intrinsic_llr[n-1]) begin
        case_count[CASE_INTRINSIC_TIES]++;
        break;
      end
    end
    for (int n = 1; n < NM; n++) begin
      if (m.c2v_llr[n] == m.c2v_llr[n-1] && m.c2v_sym[n] < m.c2v_sym[n-1]) begin
        case_count[CASE_C2V_TIES_BY_SELECTION]++;
        break;
      end
    end
    for (int n = 1; n < NM; n++) begin
      if (m.expect_llr[n] == m.expect_llr[n-1] && m.expect_llr[n] != 63) begin
        case_count[CASE_RESULT_TIES]++;
        break;
      end
    end
    for (int n = 1; n < NM; n++) begin
      if (m.expect_llr[n] == 63) begin
        case_count[CASE_SATURATED]++;
        break;
      end
    end
  endfunction

  task automatic drive_idle();
    @(negedge clk);
    in_start = 1'b0;
    in_intrinsic = couple_t'(12'($urandom));
    in_c2v = couple_t'(12'($urandom));
    in_no_message = 1'($urandom);
    in_known_zero = 1'($urandom);
    in_offset = 6'($urandom);
  endtask

  task automatic drive_message(bal_vnp_message m, int gap, bit release_reset = 1'b0);
    predict(m);
    tally(m);
    if (previous_gap == 0) case_count[CASE_EXACT_T]++;
    else if (previous_gap > 0) case_count[CASE_GAP]++;
    previous_gap = gap;
    for (int n = 0; n < NM; n++) begin
      @(negedge clk);
      if (release_reset) rst_n = 1'b1;
      in_start = (n == 0);
      in_intrinsic.llr = 6'(m.intrinsic_llr[n]);
      in_intrinsic.sym = 6'(m.intrinsic_sym[n]);
      in_c2v.llr = 6'(m.c2v_llr[n]);
      in_c2v.sym = 6'(m.c2v_sym[n]);
      in_no_message = (n == 0) ? m.no_message[0] : 1'($urandom);
      in_known_zero = (n == 0) ? m.known_zero[0] : 1'($urandom);
      in_offset = (n == 0) ? 6'(m.offset) : 6'($urandom);
      if (n == 0) begin
        m.id = sent++;
        m.start_cycle = cycle;
        expected.push_back(m);
      end
    end
    repeat (T - NM + gap) drive_idle();
  endtask

  function automatic void capture(int n);
    observed_llr[n] = int'(out_couple.llr);
    observed_sym[n] = int'(out_couple.sym);
  endfunction

  function automatic void compare(bal_vnp_message m);
    int mismatches;
    int broken;
    logic [63:0] seen;
    mismatches = 0;
    broken = 0;
    seen = '0;
    for (int n = 0; n < NM; n++) begin
      if (observed_llr[n] != m.expect_llr[n] || observed_sym[n] != m.expect_sym[n]) begin
        mismatches++;
        if (mismatches <= 4)
          $display("  message %0d (%s, offset %0d, no_message %0d, known_zero %0d) couple %0d: observed (%0d,%0d) expected (%0d,%0d)",
                   m.id, m.name, m.offset, m.no_message, m.known_zero, n, observed_llr[n], observed_sym[n],
                   m.expect_llr[n], m.expect_sym[n]);
      end
      if (n == 0 && observed_llr[n] != 0) broken++;
      if (n > 0 && observed_llr[n] < observed_llr[n-1]) broken++;
      if (seen[observed_sym[n]]) broken++;
      seen[observed_sym[n]] = 1'b1;
    end
    if (observed_decision != m.expect_decision) begin
      mismatches++;
      $display("  message %0d (%s): decision %0d expected %0d", m.id, m.name, observed_decision, m.expect_decision);
    end
    if (observed_decision != observed_sym[0]) broken++;
    if (broken != 0) $display("  message %0d: %0d invariant violations", m.id, broken);
    if (mismatches == 0 && broken == 0) passed++;
    else failed++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (out_start) error("out_start asserted in reset");
      collecting <= 1'b0;
      expected.delete();
    end else if (out_start) begin
      if (collecting) error("out_start inside a message");
      if (expected.size() == 0) begin
        error("out_start with no message outstanding");
      end else begin
        int latency;
        current = expected.pop_front();
        latency = int'(cycle - current.start_cycle);
        if (measured_latency < 0) begin
          measured_latency = latency;
          $display("cycle %0d: measured latency %0d cycles, LATENCY %0d", cycle, latency, dut.LATENCY);
          if (latency != dut.LATENCY) error($sformatf("latency %0d differs from LATENCY %0d", latency, dut.LATENCY));
        end else if (latency != measured_latency) begin
          error($sformatf("message %0d latency %0d, earlier %0d", current.id, latency, measured_latency));
        end
        observed_decision = int'(out_decision);
        capture(0);
        collecting <= 1'b1;
        collect_index <= 1;
      end
    end else if (collecting) begin
      capture(collect_index);
      if (collect_index == NM - 1) begin
        collecting <= 1'b0;
        compare(current);
      end else begin
        collect_index <= collect_index + 1;
      end
    end
  end

  task automatic wait_drained();
    int timeout;
    timeout = 0;
    while ((expected.size() != 0 || collecting) && timeout < 1000) begin
      drive_idle();
      timeout++;
    end
    previous_gap = -1;
    if (expected.size() != 0) begin
      $display("  %0d messages never produced out_start", expected.size());
      failed += expected.size();
      expected.delete();
    end
  endtask

  // Reset in mid-message, then a message in the first cycle after reset
  task automatic reset_during_message(int delay);
    fork
      begin
        drive_message(make_message($urandom_range(STYLES - 1)), 0);
        forever drive_idle();
      end
      begin
        repeat (delay) @(posedge clk);
        #(CLOCK_HALF / 2);
        if (expected.size() != 0 || collecting) case_count[CASE_RESET_IN_FLIGHT]++;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    in_start = 1'b0;
    expected.delete();
    previous_gap = -1;
    repeat (3) drive_idle();
    if (out_start) error("out_start asserted in reset");
    drive_message(make_message($urandom_range(STYLES - 1)), 0, 1'b1);
    wait_drained();
  endtask

  task automatic report(string phase);
    $display("cycle %0d: %s done, %0d messages sent, %0d passed, %0d failed, %0d errors", cycle, phase, sent, passed,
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
    previous_gap = -1;
    foreach (case_count[i]) case_count[i] = 0;
    collecting = 1'b0;
    in_start = 1'b0;
    in_intrinsic = '0;
    in_c2v = '0;
    in_no_message = 1'b0;
    in_known_zero = 1'b0;
    in_offset = '0;
    $display("bal_vnp unit test: NM %0d, T %0d, seed %0d", NM, T, seed);

    // Reset from power-up
    // The edge at time 1 makes sure every asynchronous reset sees it.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) drive_idle();
    rst_n = 1'b1;
    repeat (2) drive_idle();

    // Run the directed styles back to back
    for (int style = 0; style < STYLES; style++)
      for (int i = 0; i < 40; i++) drive_message(make_message(style), 0);
    wait_drained();
    report("directed styles");

    // Run a random mix with random gaps
    for (int i = 0; i < RANDOM_MESSAGES; i++) begin
      drive_message(make_message($urandom_range(STYLES - 1)), ($urandom_range(1) == 0) ? 0 : $urandom_range(2 * T));
      if (i % 1000 == 999) report($sformatf("random message %0d", i + 1));
    end
    wait_drained();
    report("random gaps");

    // Reset at many points
    for (int i = 0; i < 24; i++) reset_during_message(1 + $urandom_range(2 * NM + 4));
    report("reset in mid-message");

    repeat (20) drive_idle();
    if (measured_latency < 0) error("latency never measured");
    foreach (case_count[i]) begin
      $display("case %-36s %0d messages", case_name[i], case_count[i]);
      if (case_count[i] == 0) error($sformatf("case never reached: %s", case_name[i]));
    end
    $display("latency %0d cycles", measured_latency);
    $display("%0d passed, %0d failed", passed, failed + errors);
    if (errors != 0 || failed != 0) begin
      $display("FAIL");
      $fatal(1, "bal_vnp unit test failed with %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
