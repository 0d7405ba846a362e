// Check node processor unit testbench

module bal_cnp_tb;
  import bal_pkg::*;
  import bal_model_dpi_pkg::*;

  parameter int NM = 16;
  parameter int SEED = 1;
  parameter int RANDOM_CHECKS = 1500;

  localparam int T = NM + SLOT_EXTRA;
  localparam int INPUTS = DC_MAX;
  localparam int CLOCK_HALF = 5;

  // Stimulus styles
  localparam int STYLE_RANDOM = 0;
  localparam int STYLE_TIES = 1;
  localparam int STYLE_SATURATED = 2;
  localparam int STYLE_STEEP = 3;
  localparam int STYLE_FLAT = 4;
  localparam int STYLE_SECOND_TIE = 5;
  localparam int STYLE_PADDING = 6;
  localparam int STYLE_IDENTICAL = 7;
  localparam int STYLE_TWO_LIVE = 8;
  localparam int STYLES = 9;

  class bal_cnp_check;
    int id;
    int style;
    string name;
    int in_llr[DPI_MESSAGES];
    int in_sym[DPI_MESSAGES];
    int coef[INPUTS];
    int certain_zero[INPUTS];
    int expect_llr[DPI_MESSAGES];
    int expect_sym[DPI_MESSAGES];
    int expect_parity;
    longint start_cycle;
  endclass

  logic clk;
  logic rst_n;
  logic in_start;
  logic [INPUTS-1:0][GF_BITS-1:0] in_coef;
  logic [INPUTS-1:0] in_certain_zero;
  couple_t [INPUTS-1:0] in_couple;
  logic out_start;
  couple_t [INPUTS-1:0] out_couple;
  logic [GF_BITS-1:0] out_parity;

  bal_cnp #(
    .NM(NM)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .in_start(in_start),
    .in_coef(in_coef),
    .in_certain_zero(in_certain_zero),
    .in_couple(in_couple),
    .out_start(out_start),
    .out_couple(out_couple),
    .out_parity(out_parity)
  );

  longint cycle;
  int checks_sent;
  int checks_passed;
  int checks_failed;
  int errors;
  int measured_latency;
  int padded_couples;
  bal_cnp_check expected[$];

  // Cut coverage, read from the network outputs ahead of compaction
  int stream_misses[INPUTS];
  int streams_seen;
  int streams_cut;
  int checks_with_cut;
  int cut_kept_histogram[NM];
  bit cut_seen_in_check;

  // Collection of one result
  bit collecting;
  int collect_index;
  bal_cnp_check current;
  int observed_llr[DPI_MESSAGES];
  int observed_sym[DPI_MESSAGES];
  longint first_result_cycle;
  longint last_result_cycle;
  int results_seen;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Fill a random valid message
  function automatic void fill_message(bal_cnp_check c, int k, int style, int second);
    logic [63:0] used;
    int llr;
    int sym;
    used = '0;
    llr = 0;
    for (int n = 0; n < NM; n++) begin
      do sym = $urandom_range(63); while (used[sym]);
      used[sym] = 1'b1;
      if (n > 0) begin
        case (style)
          STYLE_TIES: llr += $urandom_range(1);
          STYLE_SATURATED: llr = ($urandom_range(3) == 0) ? llr : 63;
          STYLE_STEEP: llr += $urandom_range(30);
          STYLE_FLAT: llr = 0;
          default: llr += $urandom_range(8);
        endcase
        if (n == 1 && second >= 0) llr = second;
        if (llr > 63) llr = 63;
      end
      c.in_llr[k*DPI_STRIDE+n] = llr;
      c.in_sym[k*DPI_STRIDE+n] = sym;
    end
  endfunction

  // Fill a certain-zero input with arbitrary couples
  function automatic void fill_junk(bal_cnp_check c, int k);
    for (int n = 0; n < NM; n++) begin
      c.in_llr[k*DPI_STRIDE+n] = $urandom_range(63);
      c.in_sym[k*DPI_STRIDE+n] = $urandom_range(63);
    end
  endfunction

  function automatic bal_cnp_check make_check(int style, int dc, int certain_zero_inside);
    bal_cnp_check c;
    int second;
    int shared_llr[DPI_STRIDE];
    int shared_sym[DPI_STRIDE];
    logic [15:0] used;
    int live_a;
    int live_b;

    c = new();
    c.style = style;
    c.name = $sformatf("style %0d dc %0d", style, dc);
    for (int k = 0; k < INPUTS; k++) begin
      c.coef[k] = $urandom_range(1, 63);
      c.certain_zero[k] = (k >= dc || (certain_zero_inside != 0 && $urandom_range(5) == 0)) ? 1 : 0;
    end

    // Draw the shared message of the identical and padding styles
    used = '0;
    shared_llr[0] = 0;
    for (int n = 0; n < NM; n++) begin
      if (style == STYLE_PADDING) begin
        do shared_sym[n] = $urandom_range(15); while (used[shared_sym[n]]);
        used[shared_sym[n]] = 1'b1;
        shared_sym[n] = 4 * shared_sym[n];
      end else begin
        shared_sym[n] = n == 0 ? $urandom_range(63) : (shared_sym[n-1] + 1 + $urandom_range(2)) % 64;
      end
      if (n > 0) shared_llr[n] = shared_llr[n-1] + $urandom_range(3);
      if (shared_llr[n] > 63) shared_llr[n] = 63;
    end
    if (style == STYLE_IDENTICAL) begin
      // Keep symbols distinct
      used = '0;
      for (int n = 0; n < NM; n++) shared_sym[n] = (shared_sym[0] + 3 * n) % 64;
    end

    second = $urandom_range(1, 20);
    live_a = $urandom_range(INPUTS - 1);
    do live_b = $urandom_range(INPUTS - 1); while (live_b == live_a);

    for (int k = 0; k < INPUTS; k++) begin
      case (style)
        STYLE_SECOND_TIE: fill_message(c, k, STYLE_RANDOM, ($urandom_range(3) == 0) ? second + 1 : second);
        STYLE_PADDING: begin
          for (int n = 0; n < NM; n++) begin
            c.in_llr[k*DPI_STRIDE+n] = shared_llr[n];
            c.in_sym[k*DPI_STRIDE+n] = int'(gf_mul(6'(shared_sym[n]), gf_inv(6'(c.coef[k]))));
          end
        end
        STYLE_IDENTICAL: begin
          for (int n = 0; n < NM; n++) begin
            c.in_llr[k*DPI_STRIDE+n] = shared_llr[n];
            c.in_sym[k*DPI_STRIDE+n] = shared_sym[n];
          end
        end
        STYLE_TWO_LIVE: begin
          fill_message(c, k, $urandom_range(3), -1);
          c.certain_zero[k] = (k == live_a || k == live_b) ? 0 : 1;
        end
        default: fill_message(c, k, style, -1);
      endcase
      if (c.certain_zero[k] != 0 && $urandom_range(1) == 0) fill_junk(c, k);
    end
    return c;
  endfunction

  // Predict the result and check the inputs
  function automatic void predict(bal_cnp_check c);
    int parity;
    bal_dpi_cnp(NM, c.in_llr, c.in_sym, c.coef, c.certain_zero, c.expect_llr, c.expect_sym, parity);
    c.expect_parity = parity;
  endfunction

  task automatic drive_idle();
    @(negedge clk);
    in_start = 1'b0;
    in_certain_zero = 24'($urandom);
    for (int k = 0; k < INPUTS; k++) begin
      in_coef[k] = 6'($urandom);
      in_couple[k] = couple_t'(12'($urandom));
    end
  endtask

  // Drive one check
  // The model result is queued when in_start is presented.
  task automatic drive_check(bal_cnp_check c, int gap);
    predict(c);
    for (int n = 0; n < NM; n++) begin
      @(negedge clk);
      in_start = (n == 0);
      for (int k = 0; k < INPUTS; k++) begin
        in_coef[k] = (n == 0) ? 6'(c.coef[k]) : 6'($urandom);
        in_certain_zero[k] = (n == 0) ? c.certain_zero[k][0] : 1'($urandom);
        in_couple[k].llr = 6'(c.in_llr[k*DPI_STRIDE+n]);
        in_couple[k].sym = 6'(c.in_sym[k*DPI_STRIDE+n]);
      end
      if (n == 0) begin
        c.id = checks_sent++;
        c.start_cycle = cycle;
        expected.push_back(c);
      end
    end
    repeat (T - NM + gap) drive_idle();
  endtask

  // Count invalid positions of every V_p and tally the streams that are cut
  always @(posedge clk) begin
    if (rst_n && dut.compact_active) begin
      int check_cut;
      check_cut = 0;
      for (int p = 0; p < INPUTS; p++) begin
        int misses;
        misses = dut.start_tap[dut.COMPACT_AT] ? 0 : stream_misses[p];
        if (!dut.network_couple[p].valid) begin
          misses++;
          if (misses == T - NM + 1) begin
            streams_cut++;
            check_cut = 1;
            cut_kept_histogram[int'(dut.compact_index)-(T-NM)]++;
          end
        end
        stream_misses[p] = misses;
      end
      if (dut.compact_last) streams_seen += INPUTS;
      if (check_cut != 0 && !cut_seen_in_check) checks_with_cut++;
      cut_seen_in_check = dut.compact_last ? 1'b0 : (cut_seen_in_check || check_cut != 0);
    end
  end

  // Collect and compare results
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (out_start) error("out_start asserted in reset");
      collecting <= 1'b0;
      expected.delete();
    end else begin
      if (out_start) begin
        if (collecting) error("out_start inside a result");
        if (expected.size() == 0) begin
          error("out_start with no check outstanding");
        end else begin
          int latency;
          current = expected.pop_front();
          latency = int'(cycle - current.start_cycle);
          if (measured_latency < 0) begin
            measured_latency = latency;
            $display("cycle %0d: measured latency %0d cycles, LATENCY %0d", cycle, latency, dut.LATENCY);
            if (latency != dut.LATENCY) error($sformatf("latency %0d differs from LATENCY %0d", latency, dut.LATENCY));
          end else if (latency != measured_latency) begin
            error($sformatf("check %0d latency %0d, earlier %0d", current.id, latency, measured_latency));
          end
          if (out_parity != 6'(current.expect_parity))
            error($sformatf("check %0d parity %0d expected %0d", current.id, out_parity, current.expect_parity));
          capture(0);
          if (results_seen == 0) first_result_cycle = cycle;
          last_result_cycle = cycle;
          results_seen++;
          if (NM == 1) compare(current);
          else begin
            collecting <= 1'b1;
            collect_index <= 1;
          end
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
  end

  function automatic void capture(int n);
    for (int k = 0; k < INPUTS; k++) begin
      observed_llr[k*DPI_STRIDE+n] = int'(out_couple[k].llr);
      observed_sym[k*DPI_STRIDE+n] = int'(out_couple[k].sym);
    end
  endfunction

  // Compare against the model, then check the invariants on their own
  function automatic void compare(bal_cnp_check c);
    int mismatches;
    int broken;
    mismatches = 0;
    broken = 0;
    for (int k = 0; k < INPUTS; k++) begin
      logic [63:0] seen;
      seen = '0;
      for (int n = 0; n < NM; n++) begin
        int index;
        index = k * DPI_STRIDE + n;
        if (observed_llr[index] != c.expect_llr[index] || observed_sym[index] != c.expect_sym[index]) begin
          mismatches++;
          if (mismatches <= 4)
            $display("  check %0d (%s) output %0d couple %0d: observed (%0d,%0d) expected (%0d,%0d)", c.id,
                     c.name, k, n, observed_llr[index], observed_sym[index], c.expect_llr[index],
                     c.expect_sym[index]);
        end

        // Padding symbols are the only ones outside the multiples of 4 in this style
        if (c.style == STYLE_PADDING && c.certain_zero[k] == 0 && gf_mul(6'(observed_sym[index]), 6'(c.coef[k])) % 4 != 0)
          padded_couples++;
        if (n == 0 && observed_llr[index] != 0) broken++;
        if (n > 0 && observed_llr[index] < observed_llr[index-1]) broken++;
        if (seen[observed_sym[index]]) broken++;
        seen[observed_sym[index]] = 1'b1;
      end
    end
    if (broken != 0) $display("  check %0d: %0d message invariant violations", c.id, broken);
    if (mismatches != 0) $display("  check %0d (%s): %0d couples differ", c.id, c.name, mismatches);
    if (mismatches == 0 && broken == 0) checks_passed++;
    else checks_failed++;
  endfunction

  task automatic wait_drained();
    int timeout;
    timeout = 0;
    while ((expected.size() != 0 || collecting) && timeout < 1000) begin
      drive_idle();
      timeout++;
    end
    if (expected.size() != 0) begin
      $display("  %0d checks never produced out_start", expected.size());
      checks_failed += expected.size();
      expected.delete();
    end
  endtask

  // Reset in mid-check, then a check in the first cycle after reset
  task automatic reset_during_check(int style, int delay);
    bal_cnp_check aborted;
    bal_cnp_check next;
    aborted = make_check(style, 24, 0);
    next = make_check($urandom_range(STYLES - 1), 12 + 4 * $urandom_range(3), 1);
    fork
      begin
        drive_check(aborted, 0);
        forever drive_idle();
      end
      begin
        repeat (delay) @(posedge clk);
        #(CLOCK_HALF / 2);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    in_start = 1'b0;
    expected.delete();
    repeat (3) drive_idle();
    if (out_start) error("out_start asserted in reset");
    @(negedge clk);
    rst_n = 1'b1;
    predict(next);
    in_start = 1'b1;
    for (int k = 0; k < INPUTS; k++) begin
      in_coef[k] = 6'(next.coef[k]);
      in_certain_zero[k] = next.certain_zero[k][0];
      in_couple[k].llr = 6'(next.in_llr[k*DPI_STRIDE]);
      in_couple[k].sym = 6'(next.in_sym[k*DPI_STRIDE]);
    end
    next.id = checks_sent++;
    next.start_cycle = cycle;
    expected.push_back(next);
    for (int n = 1; n < NM; n++) begin
      @(negedge clk);
      in_start = 1'b0;
      for (int k = 0; k < INPUTS; k++) begin
        in_couple[k].llr = 6'(next.in_llr[k*DPI_STRIDE+n]);
        in_couple[k].sym = 6'(next.in_sym[k*DPI_STRIDE+n]);
      end
    end
    repeat (T - NM) drive_idle();
    wait_drained();
  endtask

  task automatic report(string phase);
    $display("cycle %0d: %s done, %0d checks sent, %0d passed, %0d failed, %0d errors", cycle, phase, checks_sent,
             checks_passed, checks_failed, errors);
  endtask

  initial begin
    int seed;
    int gap;
    int back_to_back;
    longint phase_start;
    real throughput;

    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    cycle = 0;
    checks_sent = 0;
    checks_passed = 0;
    checks_failed = 0;
    errors = 0;
    measured_latency = -1;
    padded_couples = 0;
    streams_seen = 0;
    streams_cut = 0;
    checks_with_cut = 0;
    cut_seen_in_check = 1'b0;
    foreach (cut_kept_histogram[n]) cut_kept_histogram[n] = 0;
    collecting = 1'b0;
    results_seen = 0;
    in_start = 1'b0;
    in_coef = '0;
    in_certain_zero = '0;
    in_couple = '0;
    $display("bal_cnp unit test: NM %0d, T %0d, seed %0d", NM, T, seed);

    // Reset from power-up
    // The edge at time 1 makes sure every asynchronous reset sees it.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) drive_idle();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) drive_idle();

    // Run the directed styles at every dc
    for (int dc = 12; dc <= 24; dc += 4) begin
      for (int style = 0; style < STYLES; style++) begin
        for (int repeat_count = 0; repeat_count < 4; repeat_count++) begin
          drive_check(make_check(style, dc, 0), 0);
          drive_check(make_check(style, dc, 1), 0);
        end
      end
    end
    wait_drained();
    report("directed styles");

    // Run a random mix with random gaps
    for (int i = 0; i < RANDOM_CHECKS; i++) begin
      gap = ($urandom_range(1) == 0) ? 0 : $urandom_range(2 * T);
      drive_check(make_check($urandom_range(STYLES - 1), 12 + 4 * $urandom_range(3), $urandom_range(1)), gap);
      if (i % 500 == 499) report($sformatf("random check %0d", i + 1));
    end
    wait_drained();
    report("random gaps");

    // Measure back-to-back throughput
    back_to_back = 200;
    results_seen = 0;
    phase_start = cycle;
    for (int i = 0; i < back_to_back; i++)
      drive_check(make_check($urandom_range(STYLES - 1), 24, $urandom_range(1)), 0);
    wait_drained();
    if (results_seen > 1) begin
      throughput = real'(results_seen - 1) / real'(last_result_cycle - first_result_cycle);
      $display("throughput %0.4f checks per cycle over %0d checks (one per %0.2f cycles, T = %0d)", throughput,
               results_seen, 1.0 / throughput, T);
      if (last_result_cycle - first_result_cycle != (longint'(results_seen) - 1) * longint'(T))
        error("back-to-back results not one every T cycles");
    end else begin
      error("no results in the throughput phase");
    end
    report("back to back");

    // Reset at many points
    for (int i = 0; i < 12; i++) reset_during_check($urandom_range(STYLES - 1), 1 + $urandom_range(NM + 80));
    report("reset in mid-check");

    repeat (20) drive_idle();
    if (measured_latency < 0) error("latency never measured");
    if (padded_couples == 0) error("no padded couple seen");
    $display("padded couples seen: %0d", padded_couples);
    $display("streams cut: %0d of %0d V_p streams, in %0d checks", streams_cut, streams_seen, checks_with_cut);
    for (int n = 0; n < NM; n++) begin
      if (cut_kept_histogram[n] != 0) $display("  cut after %0d kept couples: %0d streams", n, cut_kept_histogram[n]);
    end
    if (streams_cut == 0) error("no stream reached its cut");
    $display("latency %0d cycles, throughput one check per %0d cycles", measured_latency, T);
    $display("%0d passed, %0d failed", checks_passed, checks_failed + errors);
    if (errors != 0 || checks_failed != 0) begin
      $display("FAIL");
      $fatal(1, "bal_cnp unit test failed with %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
