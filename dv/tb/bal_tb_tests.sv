// Top-level tests

package bal_tb_tests_pkg;
  import bal_tb_pkg::*;
  import bal_tb_axil_pkg::*;
  import bal_tb_env_pkg::*;

  class bal_tb_tests extends bal_tb_env;
    bit expect_codeword;
    bit stat_counting;
    int stat_cores;
    int stat_histogram[CORES_MAX][64];
    bit short_form;
    int watch_tag;
    int watch_count;
    longint released_cycle;
    record_t watch_record;
    longint watch_record_cycle;
    int overlap_tag;
    int overlap_old;
    int overlap_writer;
    longint overlap_frame;
    int overlap_count;
    int overlap_outcome;
    int overlap_met;
    int overlap_mixed;
    record_t overlap_record;

    localparam int OVERLAP_OLD = 1;
    localparam int OVERLAP_NEW = 2;
    localparam int OVERLAP_MIXED = 3;

    function new(virtual bal_tb_axil_if vif, bit is_large, string cases_dir);
      super.new(vif, is_large, cases_dir);
      short_form = $test$plusargs("SHORT");
      watch_tag = -1;
      overlap_tag = -1;
    endfunction

    // Pick a count by form (+SHORT for the short form that continuous integration runs)
    function automatic int count_of(int full, int short_count);
      return short_form ? short_count : full;
    endfunction

    // Run one test by name, clearing known for an unknown name
    task automatic run(string name, output bit known);
      known = 1;
      load_codes();
      case (name)
        "smoke_decode_hard": test_smoke_decode_hard();
        "decode_hard_random": test_decode_hard_random();
        "codeword": test_codeword();
        "unaligned": test_unaligned();
        "backpressure": test_backpressure();
        "slverr_read": test_slverr_data(0);
        "slverr_write": test_slverr_data(1);
        "slverr_desc": test_slverr_desc();
        "slverr_cpl": test_slverr_cpl();
        "abort_queued": test_abort_queued();
        "abort_decode": test_abort_decode();
        "abort_full_ring": test_abort_full_ring();
        "abort_slverr_decode": test_abort_slverr_decode();
        "abort_slverr_encode": test_abort_slverr_encode();
        "abort_load_overlap": test_abort_load_overlap();
        "tag_reuse": test_tag_reuse();
        "slot_busy": test_slot_busy();
        "reset_traffic": test_reset_traffic();
        "invalid_desc": test_invalid_desc();
        "encode": test_encode();
        "encode_decode": test_encode_decode();
        "irq_coalesce": test_irq_coalesce();
        "throughput_hard": test_throughput_hard();
        "decode_hard_nominal": test_decode_hard_nominal();
        "dual_core": test_dual_core();
        "mixed_dc": test_mixed_dc();
        "parity_errors": test_parity_errors();
        "shortened_errors": test_shortened_errors();
        "iteration_time": test_iteration_time();
        "fer_rtl": test_fer_rtl();
        "stats": test_stats();
        "write_meets_read": test_write_meets_read();
        "slverr_output": test_slverr_output();
        "slverr_encode_output": test_slverr_encode_output();
        "halt_bursts": test_halt_bursts();
        "abort_finish_sweep": test_abort_finish_sweep();
        "abort_error_meet": test_abort_error_meet();
        "units_finish_together": test_units_finish_together();
        default: known = 0;
      endcase
    endtask

    // ------------------------------------------------------------------
    // Helpers

    virtual function void process_record(record_t record);
      if (overlap_tag >= 0 && record.tag == overlap_tag && !overlap_choose(record)) begin
        overlap_drop(record);
        return;
      end
      if (record.tag == watch_tag) begin
        watch_record = record;
        watch_record_cycle = longint'(cycle);
        watch_count++;
      end
      if (expect_codeword && (record.status != STATUS_OK || record.iterations != 1 || record.corrected != 0 ||
                              record.zero_to_one != 0 || record.one_to_zero != 0))
        fail($sformatf("codeword tag 0x%04h: status %0d iterations %0d corrected %0d counts %0d %0d", record.tag,
                       record.status, record.iterations, record.corrected, record.zero_to_one,
                       record.one_to_zero));
      super.process_record(record);

      // Count results per histogram bin
      if (stat_counting && record.status <= STATUS_UNCORRECTABLE) begin
        int core;
        core = tb_job_core(last_handle);
        if (core < 0 || core >= stat_cores)
          fail($sformatf("tag 0x%04h: a decode result from core %0d", record.tag, core));
        else stat_histogram[core][record.status == STATUS_UNCORRECTABLE ? 0 : record.iterations]++;
      end
    endfunction

    task automatic start(setup_t cfg, int codes[$]);
      setup(cfg, codes);
    endtask

    // Wait for output, bounded
    task automatic wait_data(int handle, int limit = 200000);
      for (int i = 0; i < limit; i++) begin
        if (tb_job_data_ready(handle) != 0 && tb_job_pending(handle) == 0) return;
        @(vif.cb);
      end
      fail($sformatf("the output of job %0d never landed", handle));
    endtask

    task automatic wait_source_read(int handle, longint bytes, int limit = 200000);
      for (int i = 0; i < limit; i++) begin
        if (tb_job_src_read(handle) >= bytes) return;
        @(vif.cb);
      end
      fail($sformatf("job %0d never read %0d source bytes", handle, bytes));
    endtask

    function automatic int make_decode(int code, int errors, int src_align, int dst_align);
      return tb_job_decode(code, slot_of(code), errors, src_align, dst_align);
    endfunction

    task automatic submit_job(int ring, int handle, int code, bit encode, int accept, bit doorbell = 1);
      submit(ring, handle, tb_const(encode ? "OP_ENCODE" : "OP_DECODE_HARD"), slot_of(code), new_tag(), accept,
             doorbell);
    endtask

    // Frame beyond the iteration limit
    function automatic int make_hopeless(int code, int dst_align);
      int handle;
      for (int attempt = 0; attempt < 8; attempt++) begin
        handle = make_decode(code, 8 * tb_code_frame_bytes(code) / 16, 32, dst_align);
        if (tb_job_expect_status(handle) == STATUS_UNCORRECTABLE) return handle;
      end
      fail("could not draw an uncorrectable frame");
      return handle;
    endfunction

    task automatic wait_irq(bit level, int limit, string what);
      for (int i = 0; i < limit; i++) begin
        if (vif.cb.irq == level) return;
        @(vif.cb);
      end
      fail($sformatf("irq did not go %0d within %0d cycles (%s)", level, limit, what));
    endtask

    task automatic expect_irq_stays(bit level, int cycles, string what);
      for (int i = 0; i < cycles; i++) begin
        @(vif.cb);
        if (vif.cb.irq != level) begin
          fail($sformatf("irq went %0d (%s)", !level, what));
          return;
        end
      end
    endtask

    task automatic expect_reg(string name, int mask, int expected, input int index = 0);
      int value;
      reg_read(name, value, index);
      if ((value & mask) != expected)
        fail($sformatf("%s(%0d) reads 0x%08h, expected 0x%08h under mask 0x%08h", name, index, value, expected,
                       mask));
    endtask

    // ------------------------------------------------------------------
    // Decode tests

    task automatic test_smoke_decode_hard();
      int codes[$];
      int handle;
      mem_fast();
      codes = '{nominal};
      start(default_setup(), codes);
      submit_decode(nominal, 0, 6, 32, 32, handle);
      finish_phase("smoke");
      if (status_count[STATUS_OK] != 1) fail("the smoke job did not complete OK");
      check_quiet();
    endtask

    task automatic test_decode_hard_random();
      int codes[$];
      int handle;
      int count;
      setup_t cfg;
      mem_random();
      cfg = default_setup();
      foreach (cfg.sq_weight[r]) cfg.sq_weight[r] = 1 + $urandom % 8;
      slot_set(codes);
      start(cfg, codes);
      count = count_of(is_large ? 96 : 48, 16);
      for (int i = 0; i < count; i++) begin
        int code;
        code = codes[$urandom%codes.size()];
        submit_decode(code, $urandom % RINGS, random_errors(code, 2), random_align(), random_align(), handle, 0,
                      ($urandom % 3) != 0);
        if (i % 16 == 15) $display("[%0d] %0d jobs submitted", cycle, i + 1);
      end
      for (int r = 0; r < RINGS; r++) ring_doorbell(r);
      finish_phase("random decode");
      $display("[%0d] OK %0d, UNCORRECTABLE %0d", cycle, status_count[STATUS_OK],
               status_count[STATUS_UNCORRECTABLE]);
      $fflush();
      check_quiet();
    endtask

    task automatic test_codeword();
      int codes[$];
      int handle;
      mem_random();
      slot_set(codes);
      start(default_setup(), codes);
      expect_codeword = 1;
      for (int i = 0; i < 2 * codes.size(); i++)
        submit_decode(codes[i%codes.size()], i % RINGS, 0, random_align(), random_align(), handle);
      finish_phase("codewords");
      expect_codeword = 0;
      check_quiet();
    endtask

    task automatic test_unaligned();
      int codes[$];
      int handle;
      mem_random();
      slot_set(codes);
      start(default_setup(), codes);
      for (int i = 0; i < count_of(32, 12); i++) begin
        int code;
        code = codes[$urandom%codes.size()];
        if (i % 3 == 2) submit_encode(code, i % RINGS, 1, 1, handle);
        else submit_decode(code, i % RINGS, random_errors(code, 1), 1, 1, handle);
      end
      finish_phase("byte-aligned buffers");
      check_quiet();
    endtask

    task automatic test_backpressure();
      int codes[$];
      int handle;
      mem_slow();
      axil.delay_pct = 40;
      slot_set(codes);
      start(default_setup(), codes);
      for (int i = 0; i < count_of(28, 12); i++) begin
        int code;
        code = codes[$urandom%codes.size()];
        if (i % 4 == 3) submit_encode(code, $urandom % RINGS, random_align(), random_align(), handle);
        else submit_decode(code, $urandom % RINGS, random_errors(code, 2), random_align(), random_align(), handle);
      end
      finish_phase("heavy backpressure");
      axil.delay_pct = 0;
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Error tests

    // SLVERR on chosen jobs' data
    task automatic test_slverr_data(bit on_write);
      int codes[$];
      int handles[$];
      int job_codes[$];
      bit victim[$];
      int given;
      mem_random();
      clear_errors();
      slot_set(codes);
      start(default_setup(), codes);

      // Draw jobs, then arm errors on three of them before submission
      for (int i = 0; i < 12; i++) begin
        int code;
        code = codes[$urandom%codes.size()];
        job_codes.push_back(code);
        handles.push_back(i % 4 == 1 ? tb_job_encode(code, slot_of(code), random_align(), random_align()) :
                                       make_decode(code, random_errors(code, 1), random_align(), random_align()));
        victim.push_back(i == 1 || i == 4 || i == 10);
      end
      given = 0;
      foreach (handles[i]) begin
        if (!victim[i]) continue;
        if (on_write) set_write_error(given, tb_job_dst(handles[i]), tb_job_dst_bytes(handles[i]));
        else set_read_error(given, tb_job_src(handles[i]), tb_job_src_bytes(handles[i]));
        given++;
      end
      read_errors_given = 0;
      write_errors_given = 0;
      foreach (handles[i])
        submit_job(i % RINGS, handles[i], job_codes[i], i % 4 == 1, victim[i] ? (1 << STATUS_AXI_ERROR) : 0);
      finish_phase(on_write ? "write errors" : "read errors");
      if ((on_write ? write_errors_given : read_errors_given) == 0) fail("no SLVERR was given");
      if (status_count[STATUS_AXI_ERROR] != 3)
        fail($sformatf("%0d AXI_ERROR records, expected 3", status_count[STATUS_AXI_ERROR]));

      // Later jobs run normally
      clear_errors();
      for (int i = 0; i < 12; i++) begin
        int code;
        int handle;
        code = codes[$urandom%codes.size()];
        if (i % 3 == 0) submit_encode(code, i % RINGS, random_align(), random_align(), handle);
        else submit_decode(code, i % RINGS, random_errors(code, 1), random_align(), random_align(), handle);
      end
      finish_phase("after errors");
      check_quiet();
    endtask

    task automatic test_slverr_desc();
      int codes[$];
      int handle;
      int stopped_ring;
      mem_random();
      clear_errors();
      slot_set(codes);
      start(default_setup(), codes);
      stopped_ring = 1;

      // Fetches from ring 1 fail, the other rings keep running
      set_read_error(0, sq_base[stopped_ring], 64 * 8);
      read_errors_given = 0;
      for (int i = 0; i < 5; i++) submit_decode(nominal, stopped_ring, random_errors(nominal, 1), 32, 32, handle);
      for (int i = 0; i < 8; i++) submit_decode(codes[i%codes.size()], (i % 2) * 2, 4, random_align(), 32, handle);
      poll("STATUS", 1 << (tb_const("STATUS_SQ_STOPPED_SHIFT") + stopped_ring),
           1 << (tb_const("STATUS_SQ_STOPPED_SHIFT") + stopped_ring), 4000);
      wait_outstanding(5);
      if (read_errors_given == 0) fail("no descriptor fetch error was given");
      expect_reg("SQ_ERROR", tb_const("SQ_ERROR_STOPPED"), tb_const("SQ_ERROR_STOPPED"), stopped_ring);
      expect_reg("SQ_HEAD", 16'hFFFF, 0, stopped_ring);
      expect_reg("ERR_STATUS", tb_const("ERR_FETCH"), tb_const("ERR_FETCH"));
      expect_reg("IRQ_STATUS", tb_const("IRQ_ERR"), tb_const("IRQ_ERR"));
      wait_irq(1, 8, "fetch error");
      wait_cycles(500);
      if (outstanding != 5) fail($sformatf("%0d jobs outstanding while the ring is stopped, expected 5", outstanding));

      // Cleared cause, ring still stopped
      clear_errors();
      reg_write("ERR_STATUS", tb_const("ERR_FETCH"));
      expect_reg("ERR_STATUS", tb_const("ERR_FETCH"), 0);
      wait_irq(0, 8, "error cleared");
      wait_cycles(300);
      expect_reg("SQ_ERROR", tb_const("SQ_ERROR_STOPPED"), tb_const("SQ_ERROR_STOPPED"), stopped_ring);
      if (outstanding != 5) fail("the stopped ring ran before its restart");

      // Restart at HEAD
      reg_write("SQ_ERROR", tb_const("SQ_ERROR_RESTART"), stopped_ring);
      finish_phase("ring restarted");
      expect_reg("SQ_ERROR", tb_const("SQ_ERROR_STOPPED"), 0, stopped_ring);
      expect_reg("SQ_HEAD", 16'hFFFF, sq_tail[stopped_ring], stopped_ring);
      for (int i = 0; i < 4; i++) submit_decode(nominal, stopped_ring, 4, 1, 1, handle);
      finish_phase("after restart");
      check_quiet();
    endtask

    task automatic test_slverr_cpl();
      int codes[$];
      int handle;
      int first;
      mem_random();
      clear_errors();
      slot_set(codes);
      start(default_setup(), codes);

      for (int round = 0; round < 2; round++) begin
        int entry;
        int tail;

        // Fail the next record write
        entry = cq_head;
        set_write_error(0, cq_base + 16 * entry, 16);
        write_errors_given = 0;
        submit_decode(nominal, 0, 5, random_align(), random_align(), first);
        poll("STATUS", tb_const("STATUS_CQ_STALLED"), tb_const("STATUS_CQ_STALLED"), 4000);
        if (tb_job_data_ready(first) == 0) fail("the record's write failed before its data had landed");
        expect_reg("CQ_ERROR", tb_const("CQ_ERROR_STALLED"), tb_const("CQ_ERROR_STALLED"));
        expect_reg("ERR_STATUS", tb_const("ERR_CPL"), tb_const("ERR_CPL"));
        expect_reg("CQ_TAIL", 16'hFFFF, entry);
        wait_irq(1, 8, "completion write error");
        if (write_errors_given == 0) fail("no completion write error was given");

        // Records wait for the writer
        for (int i = 0; i < 3; i++) submit_decode(codes[i%codes.size()], i % RINGS, 3, 32, 32, handle);
        wait_cycles(3000);
        if (outstanding != 4) fail($sformatf("%0d jobs outstanding during the stall, expected 4", outstanding));
        if (records_seen != round * 4) fail("a record appeared while the writer was stopped");
        reg_read("CQ_TAIL", tail);
        if (tail != entry) fail($sformatf("CQ_TAIL moved to %0d during the stall", tail));

        // Retry writes the held record once, then the rest follow
        clear_errors();
        reg_write("ERR_STATUS", tb_const("ERR_CPL"));
        reg_write("CQ_ERROR", tb_const("CQ_ERROR_RETRY"));
        finish_phase($sformatf("retry %0d", round));
        expect_reg("CQ_ERROR", tb_const("CQ_ERROR_STALLED"), 0);
        expect_reg("STATUS", tb_const("STATUS_CQ_STALLED"), 0);
      end
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Abort tests

    task automatic test_abort_queued();
      int codes[$];
      int handles[$];
      longint abort_done[$];
      int queued;
      int total;
      int taken;
      setup_t cfg;
      mem_fast();
      mem_cfg.read_latency_min = 2500;
      mem_cfg.read_latency_max = 3000;
      slot_set(codes);

      // Fetch in bursts of eight. At weight 1 each descriptor is a burst of its
      // own, one read latency apart, and two cores take the jobs as they come.
      cfg = default_setup();
      cfg.sq_weight[0] = 8;
      start(cfg, codes);

      // Cores hold at most four jobs each, so the last ones must wait.
      total = is_large ? 14 : 10;
      queued = 4;
      for (int i = 0; i < total; i++) handles.push_back(make_decode(nominal, 6, 32, 32));
      for (int i = 0; i < total; i++)
        submit_job(0, handles[i], nominal, 0, i >= total - queued ? (1 << STATUS_ABORTED) : 0, i == total - 1);
      poll("SQ_HEAD", 16'hFFFF, total, 8000, 0);

      // Abort waiting jobs and a free tag
      for (int i = total - queued; i < total; i++) begin
        reg_write("ABORT", next_tag - (total - 1 - i));
        abort_done.push_back(longint'(cycle));
      end
      reg_write("ABORT", 16'hFFFF);
      for (int i = 0; i < 5000 && status_count[STATUS_ABORTED] < queued; i++) @(vif.cb);
      if (status_count[STATUS_ABORTED] != queued)
        fail($sformatf("%0d ABORTED records 5000 cycles after the aborts, expected %0d",
                       status_count[STATUS_ABORTED], queued));

      // A job that no core had taken when its abort was answered was waiting,
      // so it must read nothing and never reach a core
      taken = 0;
      for (int i = 0; i < total; i++) if (tb_job_core(handles[i]) >= 0) taken++;
      $display("[%0d] %0d of %0d jobs had reached the core when the aborts were written", cycle, taken, total);
      for (int i = total - queued; i < total; i++) begin
        longint dispatched;
        dispatched = tb_job_dispatch_cycle(handles[i]);
        if (dispatched > abort_done[i-(total-queued)])
          fail($sformatf("job %0d reached core %0d at cycle %0d, after its abort was answered at cycle %0d", i,
                         tb_job_core(handles[i]), dispatched, abort_done[i-(total-queued)]));
        else if (dispatched < 0 && tb_job_src_read(handles[i]) != 0)
          fail($sformatf("aborted waiting job %0d read %0d source bytes", i, tb_job_src_read(handles[i])));
        else if (dispatched >= 0) cover_hit("abort of a job that a core had taken");
        else cover_hit("abort of a waiting job");
      end
      finish_phase("queued aborts");
      mem_fast();
      for (int i = 0; i < 4; i++) begin
        int handle;
        submit_decode(nominal, i % RINGS, 5, random_align(), random_align(), handle);
      end
      finish_phase("after aborts");
      check_quiet();
    endtask

    task automatic test_abort_decode();
      int codes[$];
      int long_code;
      int handle;
      int tag;
      mem_fast();
      slot_set(codes, SLOTS - 1);
      long_code = tb_code_derive(nominal, 0, 63, -1, -1);
      codes.push_back(long_code);
      start(default_setup(), codes);

      // Abort while decoding
      for (int round = 0; round < count_of(3, 1); round++) begin
        handle = make_hopeless(long_code, 32);
        submit_job(round % RINGS, handle, long_code, 0, 1 << STATUS_ABORTED);
        tag = next_tag;
        wait_source_read(handle, tb_job_src_bytes(handle));
        wait_cycles(300 + $urandom % 600);
        reg_write("ABORT", tag);
        finish_phase("abort while decoding");
        for (int i = 0; i < 4; i++) submit_decode(codes[$urandom%codes.size()], i % RINGS, 5, 1, 1, handle);
        finish_phase("after decode abort");
      end

      // Abort while loading, under slow reads
      for (int round = 0; round < count_of(3, 1); round++) begin
        mem_fast();
        mem_cfg.read_latency_min = 200;
        mem_cfg.read_latency_max = 600;
        mem_cfg.r_valid_pct = 30;
        handle = make_decode(nominal, 6, 1, 32);
        submit_job(0, handle, nominal, 0, 1 << STATUS_ABORTED);
        tag = next_tag;
        wait_source_read(handle, 1);
        wait_cycles($urandom % 40);
        reg_write("ABORT", tag);
        mem_fast();
        finish_phase("abort while loading");
        for (int i = 0; i < 6; i++) submit_decode(nominal, i % RINGS, 5, random_align(), random_align(), handle);
        finish_phase("after load abort");
      end

      // Abort while encoding
      for (int round = 0; round < count_of(3, 1); round++) begin
        mem_cfg.read_latency_min = 200;
        mem_cfg.read_latency_max = 600;
        mem_cfg.r_valid_pct = 30;
        handle = tb_job_encode(nominal, slot_of(nominal), 1, 1);
        submit_job(1, handle, nominal, 1, 1 << STATUS_ABORTED);
        tag = next_tag;
        wait_source_read(handle, 1);
        wait_cycles($urandom % 40);
        reg_write("ABORT", tag);
        mem_fast();
        finish_phase("abort while encoding");
        for (int i = 0; i < 4; i++) submit_encode(codes[i%codes.size()], i % RINGS, 1, 1, handle);
        finish_phase("after encode abort");
      end
      check_quiet();
    endtask

    task automatic test_abort_full_ring();
      int codes[$];
      int handles[$];
      int tags[$];
      int long_code;
      int late;
      setup_t cfg;
      mem_fast();
      slot_set(codes, SLOTS - 1);
      long_code = tb_code_derive(nominal, 0, 63, -1, -1);
      codes.push_back(long_code);
      cfg = default_setup();
      cfg.cq_log = 2;
      start(cfg, codes);
      cq_auto_ack = 0;

      // Fill the completion ring and let the other jobs finish behind it
      for (int i = 0; i < 8; i++) begin
        int handle;
        submit_decode(codes[i%codes.size()], i % RINGS, 4, random_align(), random_align(), handle);
        handles.push_back(handle);
        tags.push_back(next_tag);
      end
      foreach (handles[i]) wait_data(handles[i]);
      wait_cycles(400);
      if (records_seen != 3) fail($sformatf("%0d records in a ring that holds 3", records_seen));

      // Aborts of finished jobs are ignored, and a job decoding behind them is aborted
      foreach (tags[i]) reg_write("ABORT", tags[i]);
      late = make_hopeless(long_code, 32);
      submit_job(0, late, long_code, 0, 1 << STATUS_ABORTED);
      wait_source_read(late, tb_job_src_bytes(late));
      wait_cycles(300);
      reg_write("ABORT", next_tag);
      wait_cycles(200);

      // Hand the entries back
      cq_auto_ack = 1;
      while (outstanding > 0) begin
        reg_write("CQ_HEAD", cq_head);
        wait_cycles(50);
      end
      finish_phase("full ring");
      if (status_count[STATUS_ABORTED] != 1)
        fail($sformatf("%0d ABORTED records, expected 1", status_count[STATUS_ABORTED]));
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // An abort and a load read error meeting in a core

    // Bring the abort of a job in a core and an SLVERR on its frame load
    // together in one order, with the job's load read data at lo held or
    // about to be held. With abort_first the data was held from before the
    // first erroring burst, so the abort is answered before any SLVERR beat.
    // Otherwise the data is held as soon as the first SLVERR beat has been
    // handed over, so the abort comes while the rest of the load is still
    // outstanding. A later job is submitted while the load is held, so it can
    // queue behind the drained beats on the same core.
    task automatic abort_meets_read_error(int handle, int tag, bit abort_first, longint lo, int bytes, int ring,
                                          output int follower, output int core);
      for (int i = 0; i < 200000; i++) begin
        if (abort_first ? read_errors_given > 0 : read_error_beats > 0) break;
        @(vif.cb);
      end
      if (!abort_first) hold_reads(lo, bytes);
      if (read_errors_given == 0) fail($sformatf("tag 0x%04h: no read of its frame load was answered SLVERR", tag));
      $display("[%0d] tag 0x%04h: %0d erroring bursts issued, %0d SLVERR beats handed over, read data held", cycle, tag,
               read_errors_given, read_error_beats);
      $fflush();

      // Let the loader issue what it can, then check the job is still loading
      wait_cycles(32);
      core = tb_job_core(handle);
      if (core < 0) fail($sformatf("tag 0x%04h: its load reads were issued, but no core took it", tag));
      if (reads_held == 0) fail($sformatf("tag 0x%04h: no read of its load is outstanding before the abort", tag));
      if (abort_first && read_error_beats != 0)
        fail($sformatf("tag 0x%04h: an SLVERR beat was handed over before the abort", tag));
      reg_write("ABORT", tag);
      $display("[%0d] tag 0x%04h: abort answered with %0d SLVERR beats handed over and %0d bursts held", cycle, tag,
               read_error_beats, reads_held);
      $fflush();

      // A job completes only after its issued reads have drained
      submit_decode(nominal, ring, 5, random_align(), random_align(), follower);
      wait_cycles(400);
      if (tb_job_record_addr(handle) >= 0)
        fail($sformatf("tag 0x%04h: record written while reads of its load were still held", tag));
      if (reads_held == 0) fail($sformatf("tag 0x%04h: the held reads drained while held", tag));
      release_reads();
      released_cycle = longint'(cycle);
    endtask

    // Whether the job submitted during the hold ran on the aborted job's core
    function automatic bit follower_on_core(int follower, int core);
      longint dispatched;
      dispatched = tb_job_dispatch_cycle(follower);
      $display("[%0d] later job: core %0d, taken at cycle %0d, held reads released at cycle %0d", cycle,
               tb_job_core(follower), dispatched, released_cycle);
      $fflush();
      if (tb_job_core(follower) != core) return 0;
      cover_hit(dispatched < released_cycle ? "job taken by a core while an aborted load was held" :
                                              "job taken by a core after an aborted load drained");
      return 1;
    endfunction

    // The record of a job whose load failed, field by field
    function automatic void expect_axi_error_record(int tag, int ring, int rung);
      record_t r;
      r = watch_record;
      if (watch_count != 1) begin
        fail($sformatf("tag 0x%04h: %0d records, expected 1", tag, watch_count));
        return;
      end
      if (r.status != STATUS_AXI_ERROR)
        fail($sformatf("tag 0x%04h: status %0d, expected AXI_ERROR (%0d) after an error response to a load read",
                       tag, r.status, STATUS_AXI_ERROR));
      if (r.invalid || r.iterations != 0 || r.corrected != 0 || r.zero_to_one != 0 || r.one_to_zero != 0)
        fail($sformatf("tag 0x%04h: INVALID %0d, iterations %0d, corrected %0d, counts %0d %0d, expected all 0", tag,
                       r.invalid, r.iterations, r.corrected, r.zero_to_one, r.one_to_zero));
      if (r.rung != rung) fail($sformatf("tag 0x%04h: RUNG %0d, expected %0d", tag, r.rung, rung));
      if (r.ring != ring) fail($sformatf("tag 0x%04h: RING %0d, expected %0d", tag, r.ring, ring));
    endfunction

    // Decode jobs until one has run on the core, each held to the model
    task automatic decode_on_core(int core, int ring, string label);
      for (int round = 0; round < 4; round++) begin
        int handles[$];
        for (int i = 0; i < (is_large ? 2 : 1); i++) begin
          int handle;
          submit_decode(nominal, ring, 5, random_align(), random_align(), handle);
          handles.push_back(handle);
        end
        finish_phase(label);
        foreach (handles[i]) if (tb_job_core(handles[i]) == core) return;
      end
      fail($sformatf("no later job reached core %0d", core));
    endtask

    task automatic test_abort_slverr_decode();
      int codes[$];
      mem_fast();
      clear_errors();
      release_reads();
      codes = '{nominal};
      start(default_setup(), codes);

      for (int round = 0; round < count_of(2, 1); round++) begin
        for (int order = 0; order < 2; order++) begin
          bit abort_first;
          int victim;
          int follower;
          int core;
          int ring;
          longint src;
          int bytes;
          abort_first = order == 0;
          ring = (2 * round + order) % RINGS;

          // Every read of the frame answers SLVERR
          victim = make_decode(nominal, 6, round == 0 ? 32 : 1, random_align());
          src = tb_job_src(victim);
          bytes = tb_job_src_bytes(victim);
          clear_errors();
          set_read_error(0, src, bytes);
          if (abort_first) hold_reads(src, bytes);
          read_errors_given = 0;
          read_error_beats = 0;
          submit_job(ring, victim, nominal, 0, 1 << STATUS_AXI_ERROR);
          watch_tag = next_tag;
          watch_count = 0;
          $display("[%0d] DECODE_HARD tag 0x%04h: %s", cycle, watch_tag,
                   abort_first ? "abort, then SLVERR" : "SLVERR, then abort");
          $fflush();
          abort_meets_read_error(victim, watch_tag, abort_first, src, bytes, ring, follower, core);
          finish_phase(abort_first ? "abort before the read error" : "read error before the abort");
          if (read_error_beats == 0) fail("no SLVERR beat was handed over");
          expect_axi_error_record(watch_tag, ring, 0);
          watch_tag = -1;

          // The next job on the same core sees none of the drained beats
          clear_errors();
          if (!follower_on_core(follower, core)) decode_on_core(core, ring, "after the drained load");
        end
      end
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // An abort and an input read error meeting in the encoder

    // Every read of the encoder's source answers SLVERR, and the abort comes
    // at one of three points of the source read: before any SLVERR beat, with
    // the reads held from the start; after a whole burst was answered SLVERR
    // and before the last source beat, with the rest held; or after the last
    // source beat, with the record held back by a stopped completion writer
    // so that the abort still finds the job. An error response decides the
    // status over the abort, so every order must end AXI_ERROR.
    localparam int ENCODE_ABORT_FIRST = 0;
    localparam int ENCODE_ABORT_MID = 1;
    localparam int ENCODE_ABORT_LAST = 2;

    task automatic encode_abort_meets_error(int order, int ring, int dst_align);
      int handle;
      int tag;
      int stalled;
      int beats;
      longint src;
      longint last_beat;
      longint abort_response;
      int bytes;
      string label;
      handle = tb_job_encode(nominal, slot_of(nominal), 32, dst_align);
      src = tb_job_src(handle);
      bytes = tb_job_src_bytes(handle);
      beats = int'(((src + longint'(bytes) + 31) >> 5) - (src >> 5));
      case (order)
        ENCODE_ABORT_FIRST: label = "abort before the first SLVERR beat";
        ENCODE_ABORT_MID: label = "abort between an SLVERR burst and the last source beat";
        default: label = "abort after the last source beat";
      endcase
      clear_errors();

      // Hold the next record in a stopped completion writer
      if (order == ENCODE_ABORT_LAST) begin
        set_write_error(0, cq_base + 16 * cq_head, 16);
        write_errors_given = 0;
        submit_decode(nominal, ring, 3, 32, 32, stalled);
        poll("STATUS", tb_const("STATUS_CQ_STALLED"), tb_const("STATUS_CQ_STALLED"), 8000);
      end

      // Submit the job with its source failing
      set_read_error(0, src, bytes);
      watch_reads(0, src, bytes);
      if (order == ENCODE_ABORT_FIRST) hold_reads(src, bytes);
      read_errors_given = 0;
      read_error_beats = 0;
      submit_job(ring, handle, nominal, 1, 1 << STATUS_AXI_ERROR);
      tag = next_tag;
      watch_tag = tag;
      watch_count = 0;
      $display("[%0d] ENCODE tag 0x%04h: %s, %0d source beats", cycle, tag, label, beats);
      $fflush();

      // Bring the source read to the chosen point
      for (int i = 0; i < 200000; i++) begin
        if (order == ENCODE_ABORT_FIRST && read_errors_given > 0) break;
        if (order == ENCODE_ABORT_MID && watch_done[0] > 0) break;
        if (order == ENCODE_ABORT_LAST && read_error_beats >= beats && reads_outstanding == 0) break;
        @(vif.cb);
      end
      if (order == ENCODE_ABORT_MID) hold_reads(src, bytes);
      last_beat = watch_last_beat[0];
      if (read_errors_given == 0) fail($sformatf("tag 0x%04h: no read of its source was answered SLVERR", tag));
      if (order == ENCODE_ABORT_MID && watch_done[0] == 0)
        fail($sformatf("tag 0x%04h: no read burst of its source was answered in full", tag));
      if (order == ENCODE_ABORT_LAST && read_error_beats < beats)
        fail($sformatf("tag 0x%04h: %0d of %0d source beats answered", tag, read_error_beats, beats));
      wait_cycles(order == ENCODE_ABORT_MID ? 400 : 32);
      if (order == ENCODE_ABORT_FIRST && read_error_beats != 0)
        fail($sformatf("tag 0x%04h: an SLVERR beat was handed over before the abort", tag));
      if (order != ENCODE_ABORT_LAST && reads_held == 0)
        fail($sformatf("tag 0x%04h: no read of its source is outstanding before the abort", tag));
      if (order == ENCODE_ABORT_LAST && watch_last_beat[0] != last_beat)
        fail($sformatf("tag 0x%04h: a source beat came after the last one", tag));
      if (tb_job_record_addr(handle) >= 0) fail($sformatf("tag 0x%04h: record written before the abort", tag));
      reg_write("ABORT", tag);
      abort_response = longint'(cycle);
      $display("[%0d] tag 0x%04h: abort answered with %0d SLVERR beats and %0d whole bursts handed over, %0d bursts held, latest source beat at %0d",
               cycle, tag, read_error_beats, watch_done[0], reads_held, watch_last_beat[0]);
      $fflush();

      // The job completes only after its issued reads have drained
      if (order != ENCODE_ABORT_LAST) begin
        wait_cycles(400);
        if (reads_held == 0) fail($sformatf("tag 0x%04h: the held reads drained while held", tag));
        if (tb_job_record_addr(handle) >= 0)
          fail($sformatf("tag 0x%04h: record written while reads of its source were still held", tag));
        release_reads();
      end else begin
        wait_cycles(200);
        if (tb_job_record_addr(handle) >= 0)
          fail($sformatf("tag 0x%04h: record written while the completion writer was stopped", tag));
        clear_errors();
        reg_write("ERR_STATUS", tb_const("ERR_CPL"));
        reg_write("CQ_ERROR", tb_const("CQ_ERROR_RETRY"));
      end
      finish_phase(label);
      clear_errors();

      // Check the order met and the record against the rule
      if (read_error_beats == 0) fail($sformatf("tag 0x%04h: no SLVERR beat was handed over", tag));
      if (order != ENCODE_ABORT_LAST && watch_last_beat[0] <= abort_response)
        fail($sformatf("tag 0x%04h: last source beat at %0d, not after the abort response at %0d", tag,
                       watch_last_beat[0], abort_response));
      if (tb_job_dst_written(handle) != 0)
        fail($sformatf("tag 0x%04h: %0d destination bytes written after a read error", tag,
                       tb_job_dst_written(handle)));
      if (watch_count != 1) fail($sformatf("tag 0x%04h: %0d records, expected 1", tag, watch_count));
      else if (watch_record.status != STATUS_AXI_ERROR)
        fail($sformatf("tag 0x%04h: status %0d, expected AXI_ERROR (%0d) with the %s", tag, watch_record.status,
                       STATUS_AXI_ERROR, label));
      else cover_hit($sformatf("ENCODE %s", label));
      watch_tag = -1;

      // The encoder runs its next jobs normally
      for (int i = 0; i < 2; i++) begin
        int next;
        submit_encode(nominal, ring, random_align(), random_align(), next);
      end
      finish_phase("encodes after the failed load");
    endtask

    task automatic test_abort_slverr_encode();
      int codes[$];
      mem_fast();
      clear_errors();
      release_reads();
      codes = '{nominal};
      start(default_setup(), codes);
      for (int round = 0; round < count_of(2, 1); round++)
        for (int order = ENCODE_ABORT_FIRST; order <= ENCODE_ABORT_LAST; order++)
          encode_abort_meets_error(order, (3 * round + order) % RINGS, round == 0 ? 32 : 1);
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // A job loading while an aborted job's load drains

    // Each round places a job that is aborted while it loads and, behind it
    // in the same doorbell, a job that must run normally. Reads are slow and
    // the abort moves later from round to round, so that most aborts land with
    // reads of the first job outstanding. A core takes its next job only once
    // the reads of an aborted load have drained, so on one core the later job
    // starts loading while the aborted job still holds the core, before its
    // record. In the large build every other round holds the reads of a third
    // job placed first, so that its core cannot take the later job. The rounds
    // without it let the other core load the later job while the aborted
    // reads drain.
    task automatic test_abort_load_overlap();
      int codes[$];
      int long_code;
      int rounds;
      int same_core;
      int draining;
      mem_fast();
      clear_errors();
      release_reads();
      slot_set(codes, SLOTS - 1);
      long_code = tb_code_derive(nominal, 0, 63, -1, -1);
      codes.push_back(long_code);
      start(default_setup(), codes);
      rounds = count_of(12, 6);
      same_core = 0;
      draining = 0;

      for (int round = 0; round < rounds; round++) begin
        int blocker;
        int victim;
        int follower;
        int victim_tag;
        int core;
        int delay;
        int ring;
        longint abort_cycle;
        longint taken;
        bit on_core;
        bit drained;
        string note;
        ring = round % RINGS;
        delay = 8 + round * 160 / rounds;
        mem_fast();
        mem_cfg.r_valid_pct = 25;

        // Keep the other core loading
        blocker = -1;
        if (is_large && round % 2 == 0) begin
          blocker = make_decode(nominal, 5, 32, 32);
          hold_reads(tb_job_src(blocker), tb_job_src_bytes(blocker));
          submit_job(ring, blocker, nominal, 0, 0);
          for (int i = 0; i < 20000 && tb_job_core(blocker) < 0; i++) @(vif.cb);
          if (tb_job_core(blocker) < 0) fail("the held job never reached a core");
        end

        // Abort a job with reads outstanding, a job queued behind it
        victim = make_hopeless(long_code, 32);
        follower = make_decode(nominal, 5, random_align(), random_align());
        watch_reads(0, tb_job_src(victim), tb_job_src_bytes(victim));
        watch_reads(1, tb_job_src(follower), tb_job_src_bytes(follower));
        submit_job(ring, victim, long_code, 0, 1 << STATUS_ABORTED, 0);
        victim_tag = next_tag;
        submit_job(ring, follower, nominal, 0, 0);
        watch_tag = victim_tag;
        watch_count = 0;
        for (int i = 0; i < 20000 && watch_first_issue[0] < 0; i++) @(vif.cb);
        if (watch_first_issue[0] < 0) fail($sformatf("tag 0x%04h: no read of its source was issued", victim_tag));
        wait_cycles(delay);
        abort_cycle = longint'(cycle);
        reg_write("ABORT", victim_tag);

        // Free the other core once the later job has a core
        if (blocker >= 0) begin
          for (int i = 0; i < 20000 && tb_job_core(follower) < 0; i++) @(vif.cb);
          release_reads();
        end
        finish_phase($sformatf("overlap round %0d", round));
        if (watch_count != 1) fail($sformatf("tag 0x%04h: %0d records, expected 1", victim_tag, watch_count));
        watch_tag = -1;

        // Find where and when the later job loaded
        core = tb_job_core(victim);
        taken = tb_job_dispatch_cycle(follower);
        on_core = core >= 0 && tb_job_core(follower) == core && taken >= abort_cycle && taken < watch_record_cycle;
        drained = watch_first_issue[1] >= 0 && watch_first_issue[1] < watch_last_beat[0] &&
            watch_last_beat[1] > abort_cycle;
        note = "";
        if (on_core) begin
          same_core++;
          note = {note, ", same core before the record"};
        end
        if (drained) begin
          draining++;
          note = {note, ", read during the drain"};
        end
        $display("[%0d] round %0d: abort at %0d; aborted job on core %0d, reads %0d to %0d, record at %0d; later job on core %0d from %0d, reads from %0d%s",
                 cycle, round, abort_cycle, core, watch_first_issue[0], watch_last_beat[0], watch_record_cycle,
                 tb_job_core(follower), taken, watch_first_issue[1], note);
        $fflush();
      end

      $display("[%0d] later job taken by the aborted job's core before its record in %0d of %0d rounds, reading during the drain in %0d",
               cycle, same_core, rounds, draining);
      $fflush();
      if (same_core == 0) fail("no round had the later job taken by the aborted job's core before its record");
      else cover_hit("job taken by the core of an aborted job before its record");
      if (is_large && draining == 0) fail("no round had the later job read its source while the aborted reads drained");
      mem_fast();
      check_quiet();
    endtask

    task automatic test_tag_reuse();
      int codes[$];
      int handle;
      int tag;
      mem_random();
      slot_set(codes);
      start(default_setup(), codes);

      // One tag after another, each reused once its record is read
      for (int i = 0; i < count_of(24, 9); i++) begin
        int code;
        code = codes[$urandom%codes.size()];
        tag = 16'h0A00 + (i % 3);
        handle = make_decode(code, random_errors(code, 1), random_align(), random_align());
        submit(i % RINGS, handle, tb_const("OP_DECODE_HARD"), slot_of(code), tag, 0);
        if (i % 3 == 2) wait_outstanding();
      end
      finish_phase("sequential reuse");

      // Several jobs with one tag
      for (int i = 0; i < count_of(12, 6); i++) begin
        int code;
        code = codes[$urandom%codes.size()];
        handle = make_decode(code, random_errors(code, 1), random_align(), random_align());
        submit(i % RINGS, handle, tb_const("OP_DECODE_HARD"), slot_of(code), 16'h0B00 + (i % 2), 0);
      end
      finish_phase("shared tags in flight");

      // Abort every job with the tag
      mem_slow();
      for (int i = 0; i < RINGS; i++) begin
        handle = make_decode(nominal, 5, 32, 32);
        submit(i % RINGS, handle, tb_const("OP_DECODE_HARD"), slot_of(nominal), 16'h0C00,
               (1 << tb_job_expect_status(handle)) | (1 << STATUS_ABORTED));
      end
      wait_cycles(200);
      reg_write("ABORT", 16'h0C00);
      finish_phase("abort of a shared tag");
      mem_fast();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Slot and register tests

    task automatic test_slot_busy();
      int codes[$];
      int handle;
      int slot;
      int other;
      int first_code;
      mem_fast();
      slot_set(codes, 4);
      start(default_setup(), codes);
      slot = 2;
      first_code = codes[slot];
      other = codes[3];

      // A job holds its slot, so a rewrite is refused and changes nothing.
      mem_cfg.read_latency_min = 1500;
      mem_cfg.read_latency_max = 2000;
      handle = make_decode(first_code, random_errors(first_code, 1), 32, 32);
      submit_job(0, handle, first_code, 0, 0);
      poll("SLOT_BUSY", 1 << slot, 1 << slot, 2000);
      stage_code(other);
      reg_write_expect("SLOT_COMMIT", slot, RESP_SLVERR);
      reg_write_expect("SLOT_COMMIT", slot | tb_const("SLOT_COMMIT_CLEAR"), RESP_SLVERR);
      expect_reg("SLOT_VALID", 1 << slot, 1 << slot);
      mem_fast();
      finish_phase("busy slot");
      expect_reg("SLOT_BUSY", 1 << slot, 0);

      // Free slot takes the code
      reg_write_expect("SLOT_COMMIT", slot, RESP_OKAY);
      slot_code[slot] = other;
      handle = tb_job_decode(other, slot, random_errors(other, 1), 32, 32);
      submit(0, handle, tb_const("OP_DECODE_HARD"), slot, new_tag(), 0);
      finish_phase("rewritten slot");

      // Cleared slot invalidates descriptors
      reg_write_expect("SLOT_COMMIT", slot | tb_const("SLOT_COMMIT_CLEAR"), RESP_OKAY);
      slot_code[slot] = -1;
      expect_reg("SLOT_VALID", 1 << slot, 0);
      handle = tb_job_invalid(other, slot);
      submit(0, handle, tb_const("OP_DECODE_HARD"), slot, new_tag(), 1 << STATUS_ABORTED);
      finish_phase("cleared slot");

      // Malformed slot contents are refused
      for (int bad = 0; bad < 8; bad++) begin
        stage_code(nominal);
        case (bad)
          0: reg_write("STG_GEOMETRY", (20 << 0) | (24 << 8));
          1: reg_write("STG_GEOMETRY", (64 << 0) | (11 << 8));
          2: reg_write("STG_GEOMETRY", (64 << 0) | (25 << 8));
          3: reg_write("STG_GEOMETRY", (128 << 0) | (24 << 8));
          4: reg_write("STG_GEOMETRY", (64 << 0) | (24 << 8) | ((22 * 64) << 16));
          5: reg_write("STG_DECODE", 0);
          6: reg_write("STG_COEF", 32'h0101_0100, 0);
          default: reg_write("STG_SHIFT", 32'h0000_0040, 0);
        endcase
        reg_write_expect("SLOT_COMMIT", 9, RESP_SLVERR);
        expect_reg("SLOT_VALID", 1 << 9, 0);
      end

      // Refuse strobes other than 1111
      begin
        logic [ 1:0] resp;
        logic [31:0] data;
        axil.write_raw(16'(tb_reg("COAL_TIME", 0)), 32'h1234, 4'b0011, resp);
        if (resp != RESP_SLVERR) fail("a partial-strobe write was answered OKAY");
        expect_reg("COAL_TIME", -1, 0);
        axil.read_raw(16'h0FFC, data, resp);
        if (resp != RESP_SLVERR || data != 0) fail("a read of an unmapped address was not SLVERR with data 0");
      end
      check_quiet();
    endtask

    task automatic test_reset_traffic();
      int codes[$];
      int handle;
      mem_random();
      slot_set(codes);
      start(default_setup(), codes);

      for (int round = 0; round < 2; round++) begin
        int value;
        int count;
        count = count_of(20, 12);
        for (int i = 0; i < count; i++) begin
          int code;
          code = codes[$urandom%codes.size()];
          if (i % 5 == 4) submit_encode(code, i % RINGS, random_align(), random_align(), handle);
          else submit_decode(code, i % RINGS, random_errors(code, 2), random_align(), random_align(), handle);
        end
        wait_outstanding(count - 4 - 4 * round);
        $display("[%0d] reset with %0d jobs in flight", cycle, outstanding);
        $fflush();
        safe_reset();

        // First-cycle access after reset
        fork
          begin
            reg_read("ID", value);
            if (value != tb_const("ID_VALUE")) fail($sformatf("ID right after reset reads 0x%08h", value));
          end
          reg_write("COAL_COUNT", 7);
        join
        expect_reg("COAL_COUNT", 16'hFFFF, 7);
        expect_reg("CTRL", -1, 0);
        expect_reg("SLOT_VALID", 16'hFFFF, 0);
        expect_reg("CQ_TAIL", -1, 0);
        expect_reg("IRQ_STATUS", -1, 0);
        expect_reg("STAT_OK", -1, 0);
        if (vif.cb.irq) fail("irq high after reset");

        // Old rings and buffers are retired, so any write there is flagged.
        start(default_setup(), codes);
        for (int i = 0; i < count_of(12, 4); i++) begin
          int code;
          code = codes[$urandom%codes.size()];
          submit_decode(code, i % RINGS, random_errors(code, 2), random_align(), random_align(), handle);
        end
        finish_phase($sformatf("after reset %0d", round));
      end
      check_quiet();
    endtask

    task automatic test_invalid_desc();
      int codes[$];
      int handle;
      int opcodes[$];
      int reads[$];
      int slots[$];
      int rounds;
      mem_random();
      slot_set(codes, 12);
      start(default_setup(), codes);

      opcodes = '{0, 5, 6, 7, tb_const("OP_RECOVER"), tb_const("OP_DECODE_HARD"), tb_const("OP_ENCODE"),
                  tb_const("OP_DECODE_SOFT"), tb_const("OP_DECODE_SOFT"), tb_const("OP_DECODE_SOFT"),
                  tb_const("OP_DECODE_SOFT")};
      reads = '{1, 1, 1, 1, 1, 1, 1, 0, 8, 15, 3};
      slots = '{0, 1, 0, 2, 0, 13, 14, 0, 1, 0, 15};
      rounds = count_of(2, 1);
      for (int round = 0; round < rounds; round++) begin
        foreach (opcodes[i]) begin
          int valid_handle;
          handle = tb_job_invalid(codes[0], slots[i]);
          submit(i % RINGS, handle, opcodes[i], slots[i], new_tag(), 1 << STATUS_ABORTED, 1, reads[i], 3);
          submit_decode(codes[i%codes.size()], (i + 1) % RINGS, 4, random_align(), random_align(), valid_handle);
        end
      end
      finish_phase("invalid descriptors");
      if (status_count[STATUS_ABORTED] != rounds * opcodes.size())
        fail($sformatf("%0d ABORTED records, expected %0d", status_count[STATUS_ABORTED], rounds * opcodes.size()));
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Encoder tests

    task automatic test_encode();
      int batch[$];
      int handle;
      int unsigned peak;
      int singular;
      int done;
      mem_random();
      singular = tb_code_derive(nominal, 1, -1, -1, -1);
      done = 0;
      while (done < test_codes.size()) begin
        batch.delete();
        while (batch.size() < SLOTS - 1 && done < test_codes.size()) begin
          batch.push_back(test_codes[done]);
          done++;
        end
        batch.push_back(singular);
        if (done <= SLOTS - 1) start(default_setup(), batch);
        else foreach (batch[i]) load_slot(i, batch[i]);
        foreach (batch[i]) begin
          submit_encode(batch[i], i % RINGS, random_align(), random_align(), handle);
          submit_encode(batch[i], (i + 2) % RINGS, 1, 1, handle);
        end
        finish_phase($sformatf("encode, %0d of %0d codes", done, test_codes.size()));
      end
      if (status_count[STATUS_ABORTED] == 0) fail("the singular slot gave no ABORTED record");

      // Hold every write response for 300 to 400 cycles behind a run of jobs
      mem_random();
      mem_cfg.aw_ready_pct = 100;
      mem_cfg.w_ready_pct = 100;
      mem_cfg.b_valid_pct = 100;
      mem_cfg.write_latency_min = 300;
      mem_cfg.write_latency_max = 400;
      writes_outstanding_peak = 0;
      for (int i = 0; i < 12; i++) submit_encode(batch[0], i % RINGS, 1, 1, handle);
      finish_phase("encode with held write responses");
      peak = writes_outstanding_peak;
      $display("[%0d] encode: %0d write bursts outstanding at most with held responses", cycle, peak);
      if (peak < 8) fail($sformatf("only %0d write bursts outstanding at most behind 12 ENCODE jobs", peak));
      check_quiet();
    endtask

    task automatic test_encode_decode();
      int codes[$];
      int encodes[$];
      int encode_codes[$];
      int handle;
      mem_random();
      slot_set(codes);
      start(default_setup(), codes);
      foreach (codes[i]) begin
        submit_encode(codes[i], i % RINGS, random_align(), random_align(), handle);
        encodes.push_back(handle);
        encode_codes.push_back(codes[i]);
      end
      finish_phase("encode");
      foreach (encodes[i]) begin
        int code;
        code = encode_codes[i];
        handle = tb_job_decode_at(code, slot_of(code), tb_job_dst(encodes[i]), random_errors(code, 2),
                                  random_align());
        submit(i % RINGS, handle, tb_const("OP_DECODE_HARD"), slot_of(code), new_tag(), 0);
      end
      finish_phase("decode of encoded frames");
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Interrupt coalescing

    task automatic test_irq_coalesce();
      int codes[$];
      int handle;
      setup_t cfg;
      longint written;
      longint rise;
      mem_fast();
      codes = '{nominal};
      cfg = default_setup();
      cfg.coalesce_count = 4;
      cfg.irq_enable = tb_const("IRQ_CPL");
      start(cfg, codes);
      poll_enable = 0;

      // Three records keep irq low and the fourth raises it
      for (int i = 0; i < 3; i++) submit_decode(nominal, 0, 4, 32, 32, handle);
      poll("CQ_TAIL", 16'hFFFF, 3, 4000);
      expect_irq_stays(0, 300, "three records under a count of four");
      submit_decode(nominal, 0, 4, 32, 32, handle);
      poll("CQ_TAIL", 16'hFFFF, 4, 4000);
      wait_irq(1, 4, "fourth record");
      expect_reg("IRQ_STATUS", tb_const("IRQ_CPL"), tb_const("IRQ_CPL"));

      // Acknowledge below the count
      reg_write("CQ_HEAD", 2);
      wait_irq(0, 4, "two records acknowledged");
      void'(read_records());
      reg_write("CQ_HEAD", cq_head);
      expect_irq_stays(0, 50, "all acknowledged");

      // A count of 0 acts as 1
      reg_write("COAL_COUNT", 0);
      submit_decode(nominal, 0, 4, 32, 32, handle);
      poll("CQ_TAIL", 16'hFFFF, 5, 4000);
      wait_irq(1, 4, "count of 0");
      void'(read_records());
      reg_write("CQ_HEAD", cq_head);
      wait_irq(0, 4, "acknowledged");

      // Coalescing by time
      reg_write("COAL_COUNT", 100);
      reg_write("COAL_TIME", 300);
      last_cq_b_cycle = 0;
      submit_decode(nominal, 0, 4, 32, 32, handle);
      while (last_cq_b_cycle == 0) @(vif.cb);
      written = longint'(last_cq_b_cycle);
      wait_irq(1, 400, "coalescing time");
      rise = longint'(cycle);
      if (rise < written + 300 || rise > written + 300 + 24)
        fail($sformatf("irq rose %0d cycles after the record's write response, COAL_TIME is 300", rise - written));
      void'(read_records());
      reg_write("CQ_HEAD", cq_head);
      wait_irq(0, 4, "time acknowledged");

      // CQ_HEAD write restarts the timer
      last_cq_b_cycle = 0;
      submit_decode(nominal, 0, 4, 32, 32, handle);
      while (last_cq_b_cycle == 0) @(vif.cb);
      wait_cycles(150);
      reg_write("CQ_HEAD", cq_head);
      written = longint'(cycle);
      expect_irq_stays(0, 250, "timer restarted by CQ_HEAD");
      wait_irq(1, 120, "restarted timer");
      void'(read_records());
      reg_write("CQ_HEAD", cq_head);

      // Disabled cause, IRQ_STATUS only
      reg_write("IRQ_ENABLE", 0);
      reg_write("COAL_COUNT", 1);
      submit_decode(nominal, 0, 4, 32, 32, handle);
      poll("IRQ_STATUS", tb_const("IRQ_CPL"), tb_const("IRQ_CPL"), 4000);
      expect_irq_stays(0, 20, "IRQ_ENABLE clear");
      void'(read_records());
      reg_write("CQ_HEAD", cq_head);
      poll_enable = 1;
      finish_phase("coalescing");
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Throughput

    task automatic test_throughput_hard();
      int codes[$];
      int handles[$];
      int jobs;
      int errors;
      int code;
      int redrawn;
      setup_t cfg;
      longint start_cycle;
      longint cycles;
      real bytes;
      real rate;
      real target;
      mem_fast();
      code = tb_code_derive(nominal, 0, -1, 8, 31);
      codes = '{code};
      cfg = default_setup();
      foreach (cfg.sq_log[r]) cfg.sq_log[r] = 7;
      cfg.cq_log = 10;
      start(cfg, codes);
      jobs = 16;
      void'($value$plusargs("THROUGHPUT_JOBS=%d", jobs));
      errors = 4;

      // Draw every frame first, so the model is out of the timed part, and
      // redraw the frames that the model does not correct within three iterations
      redrawn = 0;
      for (int i = 0; i < jobs; i++) begin
        int handle;
        handle = make_decode(code, errors, 32, 32);
        while (tb_job_expect_status(handle) != STATUS_OK || tb_job_expect_iterations(handle) > 3) begin
          tb_job_forget(handle);
          redrawn++;
          if (redrawn > 20 * jobs) begin
            fail("too few frames converge within three iterations");
            return;
          end
          handle = make_decode(code, errors, 32, 32);
        end
        handles.push_back(handle);
      end
      $display("[%0d] %0d frames drawn with %0d bit errors each, %0d more redrawn because the model took over three iterations",
               cycle, jobs, errors, redrawn);
      $fflush();

      start_cycle = longint'(cycle);
      first_submit_cycle = -1;
      for (int i = 0; i < jobs; i++) begin
        submit_job(i % RINGS, handles[i], code, 0, 0, (i % 8 == 7) || (i >= jobs - RINGS));
        if (i % 100 == 99) $display("[%0d] %0d jobs submitted, %0d records read", cycle, i + 1, records_seen);
      end
      for (int r = 0; r < RINGS; r++) ring_doorbell(r);
      wait_outstanding();
      cycles = last_record_cycle - start_cycle;

      // Every record was held to the model as it arrived
      if (status_count[STATUS_OK] != jobs)
        fail($sformatf("%0d of %0d records are OK", status_count[STATUS_OK], jobs));
      for (int i = 4; i < 64; i++)
        if (iteration_histogram[i] != 0) fail($sformatf("%0d records report %0d iterations", iteration_histogram[i], i));

      bytes = real'(jobs) * real'(tb_code_user_bytes(code));
      rate = bytes * 360.0e6 / real'(cycles);
      target = is_large ? 1.0e9 : 180.0e6;
      $display("throughput_hard: %0d jobs of %0d user bytes, code %s (N %0d, dc %0d), %0d bit errors a frame",
               jobs, tb_code_user_bytes(code), tb_code_name(code), tb_code_stored(code), tb_code_dc(code), errors);
      $display("throughput_hard: %0.0f user bytes in %0d cycles from the first doorbell to the last record", bytes,
               cycles);
      for (int i = 1; i < 64; i++)
        if (iteration_histogram[i] != 0) $display("throughput_hard: iterations %0d: %0d frames", i, iteration_histogram[i]);
      $display("throughput_hard: %0.3f GB/s at 360 MHz, target %0.3f GB/s over 500 jobs: %s%s", rate / 1.0e9,
               target / 1.0e9, rate >= target ? "met" : "NOT met", jobs < 500 ? " (fewer jobs than the target's 500)" : "");
      $fflush();
      if (jobs >= 500 && rate < target) fail("the throughput target is not met");
      check_quiet();
    endtask


    // ------------------------------------------------------------------
    // Nominal code, cores and corner cases

    function automatic int named_code(string name);
      int code;
      code = tb_code_find(name);
      if (code < 0) fail($sformatf("the test codes hold no code named %s", name));
      return code;
    endfunction

    task automatic test_decode_hard_nominal();
      int codes[$];
      int handle;
      int count;
      setup_t cfg;
      mem_random();
      cfg = default_setup();
      foreach (cfg.sq_weight[r]) cfg.sq_weight[r] = 1 + $urandom % 8;
      codes = '{nominal};
      start(cfg, codes);
      count = count_of(is_large ? 96 : 48, 16);
      for (int i = 0; i < count; i++) begin
        submit_decode(nominal, $urandom % RINGS, random_errors(nominal, 3), random_align(), random_align(), handle,
                      0, ($urandom % 3) != 0);
        if (i % 16 == 15) $display("[%0d] %0d jobs submitted", cycle, i + 1);
      end
      for (int r = 0; r < RINGS; r++) ring_doorbell(r);
      finish_phase("random nominal decode");
      $display("[%0d] OK %0d, UNCORRECTABLE %0d", cycle, status_count[STATUS_OK],
               status_count[STATUS_UNCORRECTABLE]);
      $fflush();
      check_quiet();
    endtask

    // Enough nominal jobs to keep every core busy, each one traced to its core
    task automatic test_dual_core();
      int codes[$];
      int handles[$];
      int cores;
      int count;
      int value;
      mem_random();
      codes = '{nominal};
      start(default_setup(), codes);
      core_stats_clear();
      reg_write("STAT_CLEAR", tb_const("STAT_CLEAR_ALL"));
      cores = is_large ? 2 : 1;
      count = is_large ? 64 : 24;
      for (int i = 0; i < count; i++) begin
        int handle;
        submit_decode(nominal, i % RINGS, random_errors(nominal, 2), random_align(), random_align(), handle);
        handles.push_back(handle);
        if (i % 16 == 15) $display("[%0d] %0d jobs submitted", cycle, i + 1);
      end
      finish_phase("jobs on every core");

      // Every job went to exactly one core, and every core decoded
      foreach (handles[i])
        if (tb_job_core(handles[i]) < 0 || tb_job_core(handles[i]) >= cores)
          fail($sformatf("job %0d was taken by core %0d", i, tb_job_core(handles[i])));
      for (int c = 0; c < cores; c++) begin
        $display("[%0d] core %0d: %0d jobs taken, %0d frames decoded, busy %0d cycles", cycle, c,
                 core_jobs_taken[c], core_frames[c], core_busy_cycles[c]);
        if (core_jobs_taken[c] == 0 || core_frames[c] == 0) fail($sformatf("core %0d decoded nothing", c));
      end
      $display("[%0d] both cores busy in %0d cycles", cycle, both_busy_cycles);
      if (cores == 2 && both_busy_cycles == 0) fail("the two cores never held jobs at the same time");
      if (core_jobs_taken[0] + core_jobs_taken[1] != count)
        fail($sformatf("the cores took %0d jobs, %0d were submitted", core_jobs_taken[0] + core_jobs_taken[1], count));
      check_quiet();

      // Busy counters against core outputs
      for (int c = 0; c < 2; c++) begin
        reg_read("STAT_CORE_BUSY_LO", value, c);
        if (longint'(unsigned'(value)) != core_busy_cycles[c])
          fail($sformatf("STAT_CORE_BUSY(%0d) reads %0d, core_stats_busy was high in %0d cycles", c, value,
                         core_busy_cycles[c]));
      end
    endtask

    // Alternate dc 24 and dc 12 frames on one ring, so each core sees both
    task automatic test_mixed_dc();
      int codes[$];
      string partners[2] = '{"dc12_z16_short", "dc12_z128"};
      mem_random();
      codes = '{nominal, named_code(partners[0]), named_code(partners[1])};
      start(default_setup(), codes);
      foreach (partners[p]) begin
        int handles[$];
        int partner;
        int switches;
        partner = codes[1+p];
        core_stats_clear();
        for (int i = 0; i < count_of(24, 8); i++) begin
          int code;
          int handle;
          code = i % 2 == 0 ? nominal : partner;
          submit_decode(code, 0, random_errors(code, 2), random_align(), random_align(), handle);
          handles.push_back(handle);
        end
        finish_phase($sformatf("dc 24 alternating with %s", partners[p]));

        // Count dc changes per core
        switches = 0;
        for (int c = 0; c < CORES_MAX; c++) begin
          int previous;
          longint previous_cycle;
          previous = -1;
          previous_cycle = -1;
          forever begin
            int next;
            longint next_cycle;
            next = -1;
            foreach (handles[i]) begin
              longint at;
              at = tb_job_dispatch_cycle(handles[i]);
              if (tb_job_core(handles[i]) == c && at > previous_cycle && (next < 0 || at < next_cycle)) begin
                next = handles[i];
                next_cycle = at;
              end
            end
            if (next < 0) break;
            if (previous >= 0 && tb_code_dc(tb_job_code(previous)) != tb_code_dc(tb_job_code(next))) switches++;
            previous = next;
            previous_cycle = next_cycle;
          end
        end
        $display("[%0d] %0d changes between dc 12 and dc 24 on one core", cycle, switches);
        if (switches == 0) fail("no core ran a dc 12 frame next to a dc 24 frame");
      end
      check_quiet();
    endtask

    // One bit error in every parity symbol, the last included, as in the
    // failing case of the staircase wrap edge
    task automatic test_parity_errors();
      int codes[$];
      mem_fast();
      codes = '{named_code("dc12_z16_short"), nominal};
      start(default_setup(), codes);
      foreach (codes[c]) begin
        int first;
        int last;
        first = tb_code_info_stored(codes[c]);
        last = tb_code_stored(codes[c]) - 1;
        $display("[%0d] %s: one bit error in each of stored symbols %0d to %0d", cycle, tb_code_name(codes[c]), first,
                 last);
        $fflush();
        for (int m = first; m <= last; m++) begin
          int handle;
          if (short_form && codes[c] == nominal && (m - first) % 8 != 0 && m < last - 1) continue;
          tb_symbol_errors_clear();
          tb_symbol_error_add(m, 1 << ($urandom % 6));
          handle = tb_job_decode_symbols(codes[c], slot_of(codes[c]), random_align(), random_align());
          if (tb_job_expect_status(handle) != STATUS_OK)
            fail($sformatf("the model leaves a bit error in parity symbol %0d of %s uncorrected", m,
                           tb_code_name(codes[c])));
          submit(m % RINGS, handle, tb_const("OP_DECODE_HARD"), slot_of(codes[c]), new_tag(), 0);
          if (m % 32 == 31) $display("[%0d] %0d jobs submitted, %0d records read", cycle, m - first + 1, records_seen);
        end

        // A frame with one bit error takes a few iterations, so a long gap
        // between records is a stall
        wait_outstanding_bounded(50000, tb_code_name(codes[c]));
        if (outstanding > 0) return;
        finish_phase($sformatf("parity positions of %s", tb_code_name(codes[c])));
      end
      if (status_count[STATUS_OK] != records_seen) fail("a bit error in a parity symbol was not corrected");
      check_quiet();
    endtask

    // Errors in the stored symbols on both sides of the shortened range
    task automatic test_shortened_errors();
      int codes[$];
      mem_random();
      codes = '{named_code("dc20_z64_short"), named_code("dc12_z16_short")};
      start(default_setup(), codes);
      foreach (codes[c]) begin
        int edge_index;
        edge_index = tb_code_info_stored(codes[c]);
        $display("[%0d] %s: errors around stored symbol %0d, where the shortened range was removed", cycle,
                 tb_code_name(codes[c]), edge_index);
        $fflush();

        // Single bit errors, each of which the model must correct
        for (int m = edge_index - 3; m < edge_index + 3; m++) begin
          int handle;
          tb_symbol_errors_clear();
          tb_symbol_error_add(m, 1 << ($urandom % 6));
          handle = tb_job_decode_symbols(codes[c], slot_of(codes[c]), random_align(), random_align());
          if (tb_job_expect_status(handle) != STATUS_OK)
            fail($sformatf("the model leaves a bit error in stored symbol %0d of %s uncorrected", m,
                           tb_code_name(codes[c])));
          submit(m % RINGS, handle, tb_const("OP_DECODE_HARD"), slot_of(codes[c]), new_tag(), 0);
        end

        // Two to four errors within eight symbols of the edge
        for (int j = 0; j < count_of(12, 4); j++) begin
          int handle;
          int errors;
          tb_symbol_errors_clear();
          errors = 2 + $urandom % 3;
          for (int e = 0; e < errors; e++) tb_symbol_error_add(edge_index - 8 + $urandom % 16, 1 + $urandom % 63);
          handle = tb_job_decode_symbols(codes[c], slot_of(codes[c]), random_align(), random_align());
          submit(j % RINGS, handle, tb_const("OP_DECODE_HARD"), slot_of(codes[c]), new_tag(), 0);
        end
        finish_phase($sformatf("shortened edge of %s", tb_code_name(codes[c])));
      end
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Iteration time from the cores' statistics ports

    task automatic test_iteration_time();
      int codes[$];
      int handles[$];
      int jobs;
      int cores;
      int lone;
      longint model_iterations;
      real target;
      mem_fast();
      codes = '{nominal};
      start(default_setup(), codes);
      cores = is_large ? 2 : 1;
      jobs = count_of(is_large ? 120 : 60, is_large ? 48 : 24);
      target = is_large ? 180.0 : 560.0;

      // Back-to-back frames with random errors, drawn before the timed part
      for (int i = 0; i < jobs; i++) handles.push_back(make_decode(nominal, random_errors(nominal, 2), 32, 32));
      core_stats_clear();
      foreach (handles[i]) submit_job(i % RINGS, handles[i], nominal, 0, 0, (i % 8 == 7) || (i >= jobs - RINGS));
      for (int r = 0; r < RINGS; r++) ring_doorbell(r);
      finish_phase("back-to-back frames");

      // The ports saw every frame with the model's iteration count
      model_iterations = 0;
      foreach (handles[i]) model_iterations += tb_job_expect_iterations(handles[i]);
      if (core_frames[0] + core_frames[1] != jobs)
        fail($sformatf("core_stats_iter_valid pulsed %0d times for %0d frames", core_frames[0] + core_frames[1],
                       jobs));
      if (core_iterations[0] + core_iterations[1] != model_iterations)
        fail($sformatf("core_stats_iterations sum to %0d, the model's counts to %0d",
                       core_iterations[0] + core_iterations[1], model_iterations));

      // Count between the fourth and the fourth-last frame of each core, where
      // both of its frame areas are in use
      for (int c = 0; c < cores; c++) begin
        int frames;
        longint cycles;
        longint iterations;
        real per_iteration;
        frames = core_frames[c] < FRAME_LOG ? core_frames[c] : FRAME_LOG;
        if (frames < 12) begin
          fail($sformatf("core %0d finished %0d frames, too few to measure", c, frames));
          continue;
        end
        cycles = core_frame_cycle[c][frames-4] - core_frame_cycle[c][3];
        iterations = 0;
        for (int f = 4; f <= frames - 4; f++) iterations += core_frame_iterations[c][f];
        per_iteration = real'(cycles) / real'(iterations);
        $display("iteration_time: core %0d: %0.1f cycles per iteration back to back (%0d iterations of %0d frames in %0d cycles), target %0.0f: %s",
                 c, per_iteration, iterations, frames - 7, cycles, target, per_iteration <= target ? "met" : "NOT met");
        $display("iteration_time: core %0d: %0.1f busy cycles per iteration over the whole run, load and output included",
                 c, real'(core_busy_cycles[c]) / real'(core_iterations[c]));
      end
      $fflush();

      // One frame alone, from its dispatch to its last iteration
      core_stats_clear();
      lone = make_hopeless(nominal, 32);
      submit_job(0, lone, nominal, 0, 0);
      finish_phase("lone frame");
      for (int c = 0; c < cores; c++) begin
        if (core_frames[c] == 0) continue;
        $display("iteration_time: lone frame on core %0d: %0.1f cycles per iteration (%0d iterations, load included)",
                 c, real'(longint'(core_frame_cycle[c][0]) - tb_job_dispatch_cycle(lone)) / real'(core_frame_iterations[c][0]),
                 core_frame_iterations[c][0]);
      end
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Statistics registers against the records

    task automatic expect_counter(string name, longint expected, input bit wide = 0, input int index = 0);
      longint value;
      int word;
      if (wide) begin
        read_sum(name, value, index);
      end else begin
        reg_read(name, word, index);
        value = longint'(unsigned'(word));
      end
      if (value != expected) fail($sformatf("%s(%0d) reads %0d, expected %0d", name, index, value, expected));
    endtask

    // Compare registers with own counts
    task automatic compare_stats(string label);
      string names[4] = '{"STAT_OK", "STAT_UNCORR", "STAT_AXI_ERROR", "STAT_ABORTED"};
      for (int s = 0; s < 4; s++) expect_counter(names[s], status_count[s]);
      expect_counter("STAT_ZERO_TO_ONE", zero_to_one_total, 1);
      expect_counter("STAT_ONE_TO_ZERO", one_to_zero_total, 1);
      for (int c = 0; c < CORES_MAX; c++) begin
        expect_counter("STAT_CORE_BUSY", c < stat_cores ? core_busy_cycles[c] : 0, 1, c);
        for (int b = 0; b < 64; b++) expect_counter("STAT_HIST", stat_histogram[c][b], 0, 64 * c + b);
      end
      expect_counter("RR_STALE", 0);
      $display("[%0d] %s: every statistics register matches (%0d OK, %0d UNCORRECTABLE, %0d ABORTED, busy %0d / %0d cycles)",
               cycle, label, status_count[STATUS_OK], status_count[STATUS_UNCORRECTABLE],
               status_count[STATUS_ABORTED], core_busy_cycles[0], core_busy_cycles[1]);
      $fflush();
    endtask

    // Clear the registers and the own counts while the cores are idle
    task automatic clear_stats();
      reg_write("STAT_CLEAR", tb_const("STAT_CLEAR_ALL"));
      core_stats_clear();
      status_count = '{0, 0, 0, 0};
      zero_to_one_total = 0;
      one_to_zero_total = 0;
      foreach (stat_histogram[c, b]) stat_histogram[c][b] = 0;
    endtask

    task automatic test_stats();
      int codes[$];
      int long_code;
      int jobs;
      int value;
      mem_random();
      long_code = tb_code_derive(nominal, 0, 63, -1, -1);
      codes = '{nominal, named_code("dc12_z128"), long_code};
      start(default_setup(), codes);
      stat_cores = is_large ? 2 : 1;
      stat_counting = 1;

      // Start from zero
      clear_stats();
      compare_stats("after the first clear");

      // OK and UNCORRECTABLE results of two codes on every core
      jobs = count_of(is_large ? 48 : 24, 12);
      for (int i = 0; i < jobs; i++) begin
        int code;
        int handle;
        code = i % 3 == 0 ? codes[1] : nominal;
        if (i % 5 == 4) handle = make_hopeless(code, random_align());
        else handle = make_decode(code, random_errors(code, 2), random_align(), random_align());
        submit_job(i % RINGS, handle, code, 0, 0);
      end
      finish_phase("OK and UNCORRECTABLE decodes");

      // Aborts in mid-decode
      for (int round = 0; round < 3; round++) begin
        int handle;
        int tag;
        handle = make_hopeless(long_code, 32);
        submit_job(round % RINGS, handle, long_code, 0, 1 << STATUS_ABORTED);
        tag = next_tag;
        wait_source_read(handle, tb_job_src_bytes(handle));
        wait_cycles(300 + $urandom % 600);
        reg_write("ABORT", tag);
        finish_phase("abort while decoding");
      end
      if (status_count[STATUS_OK] == 0 || status_count[STATUS_UNCORRECTABLE] == 0 || status_count[STATUS_ABORTED] != 3)
        fail("the job mix lacks OK, UNCORRECTABLE or ABORTED records");
      for (int c = 0; c < stat_cores; c++) begin
        int results;
        results = 0;
        for (int b = 0; b < 64; b++) results += stat_histogram[c][b];
        $display("[%0d] core %0d: %0d decode results, %0d UNCORRECTABLE, busy %0d cycles", cycle, c, results,
                 stat_histogram[c][0], core_busy_cycles[c]);
        if (results == 0) fail($sformatf("core %0d returned no decode result", c));
      end

      // Write with bit 0 clear
      wait_cycles(64);
      reg_write("STAT_CLEAR", ~tb_const("STAT_CLEAR_ALL"));
      compare_stats("after a write with bit 0 clear");

      // Clear, then read zeros
      clear_stats();
      compare_stats("after the clear");

      // Count again after the clear
      for (int i = 0; i < 6; i++) begin
        int handle;
        submit_decode(nominal, i % RINGS, random_errors(nominal, 2), random_align(), random_align(), handle);
      end
      finish_phase("decodes after the clear");
      wait_cycles(64);
      compare_stats("after the clear and six decodes");
      stat_counting = 0;
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Frame error rate of the RTL on the NAND channel

    task automatic test_fer_rtl();
      int codes[$];
      int frames;
      int fer_seed;
      mem_fast();
      frames = count_of(3, 1);
      fer_seed = 1;
      void'($value$plusargs("FER_FRAMES=%d", frames));
      void'($value$plusargs("FER_SEED=%d", fer_seed));
      tb_fer_seed(fer_seed);
      for (int p = 0; p < 3; p++) codes.push_back(tb_code_fer(p, 28 + p));
      start(default_setup(), codes);
      $display("fer_rtl: the first %0d frames of each point of make fer with seed %0d, n_m %0d, hard reads", frames,
               fer_seed, tb_nm());
      $fflush();
      foreach (codes[p]) begin
        int handles[$];
        int ok_before;
        int uncorrectable_before;
        int records_before;
        longint iterations_before;
        longint bit_errors;
        int rtl_errors;
        int model_errors;
        ok_before = status_count[STATUS_OK];
        uncorrectable_before = status_count[STATUS_UNCORRECTABLE];
        records_before = records_seen;
        iterations_before = iterations_total;
        for (int f = 0; f < frames; f++) begin
          int handle;
          handle = tb_job_channel(codes[p], p, p);
          handles.push_back(handle);
          submit_job(f % RINGS, handle, codes[p], 0, 0);
          if (f % 25 == 24)
            $display("[%0d] point %0d: %0d frames submitted, %0d records read", cycle, p, f + 1, records_seen);
        end
        finish_phase($sformatf("channel point %0d", p));
        if (records_seen - records_before != frames)
          fail($sformatf("point %0d: %0d records for %0d frames", p, records_seen - records_before, frames));

        // Frame errors of the design's output against the data that was sent
        bit_errors = 0;
        rtl_errors = 0;
        model_errors = 0;
        foreach (handles[i]) begin
          bit_errors += tb_job_bit_errors(handles[i]);
          rtl_errors += tb_job_frame_error(handles[i]);
          model_errors += tb_job_model_frame_error(handles[i]);
        end
        $display("fer_rtl: point %0d sigma %0.3f: raw BER %0.2e, RTL frame errors %0d of %0d (FER %0.3f), model %0d, OK %0d, UNCORRECTABLE %0d, %0.2f iterations a frame",
                 p, tb_fer_sigma(p), real'(bit_errors) / (real'(frames) * 6.0 * real'(tb_code_stored(codes[p]))),
                 rtl_errors, frames, real'(rtl_errors) / real'(frames), model_errors,
                 status_count[STATUS_OK] - ok_before, status_count[STATUS_UNCORRECTABLE] - uncorrectable_before,
                 real'(iterations_total - iterations_before) / real'(frames));

        // Totals in the form make fer prints for the model
        $display("fer_rtl: point %0d head %0d frames: %0d frame errors, %0d iterations", p, frames, rtl_errors,
                 iterations_total - iterations_before);
        $fflush();
        if (rtl_errors != model_errors)
          fail($sformatf("point %0d: %0d RTL frame errors against %0d in the model", p, rtl_errors, model_errors));
      end
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // A job's data write meeting another job's read of the same bytes

    function automatic string overlap_name(int outcome);
      case (outcome)
        OVERLAP_OLD: return "old";
        OVERLAP_NEW: return "new";
        default: return "mixed";
      endcase
    endfunction

    // Copy bytes in memory, keeping what follows them
    function automatic void copy_bytes(longint from, longint to, int bytes);
      for (int offset = 0; offset < bytes; offset += 4) begin
        int word;
        word = tb_mem_read32(from + offset);
        if (offset + 4 > bytes) begin
          int keep;
          keep = tb_mem_read32(to + offset);
          for (int b = bytes - offset; b < 4; b++) word[8*b+:8] = keep[8*b+:8];
        end
        tb_mem_write32(to + offset, word);
      end
    endfunction

    // Take the reader's record as the decode of the old bytes, or of the writer's frame once all of
    // it has landed. Returns 0 when the record matches neither, which the interface specification
    // leaves open for bursts that interleave (the record is then counted without the model check)
    function automatic bit overlap_choose(record_t record);
      int fresh;
      overlap_record = record;
      overlap_count++;
      overlap_outcome = OVERLAP_MIXED;
      if (record_matches(overlap_old, record)) begin
        overlap_outcome = OVERLAP_OLD;
        return 1;
      end
      if (tb_job_dst_written(overlap_writer) == tb_job_dst_bytes(overlap_writer)) begin
        fresh = tb_job_decode_at(nominal, slot_of(nominal), overlap_frame, 0, 1);
        copy_bytes(tb_job_dst(overlap_old), tb_job_dst(fresh), tb_job_dst_bytes(overlap_old));
        if (record_matches(fresh, record)) begin
          foreach (pending[record.tag][i])
            if (pending[record.tag][i].handle == overlap_old) pending[record.tag][i].handle = fresh;
          tb_job_forget(overlap_old);
          overlap_outcome = OVERLAP_NEW;
          return 1;
        end
        tb_job_forget(fresh);
      end
      return 0;
    endfunction

    // Count a reader's record that matches neither frame: one record, status OK or UNCORRECTABLE
    function automatic void overlap_drop(record_t record);
      pending_t entry;
      int pick;
      pick = -1;
      foreach (pending[record.tag][i]) if (pick < 0 && pending[record.tag][i].handle == overlap_old) pick = i;
      if (pick < 0) begin
        fail($sformatf("tag 0x%04h: the reader's job is not outstanding", record.tag));
        return;
      end
      entry = pending[record.tag][pick];
      pending[record.tag].delete(pick);
      if (pending[record.tag].size() == 0) pending.delete(record.tag);
      outstanding--;
      bound_record(entry);
      if (record.ring != entry.ring)
        fail($sformatf("tag 0x%04h: RING %0d, its descriptor was written to ring %0d", record.tag, record.ring,
                       entry.ring));
      if (record.status > STATUS_UNCORRECTABLE || record.invalid)
        fail($sformatf("tag 0x%04h: the reader of mixed bytes completed with status %0d, INVALID %0d", record.tag,
                       record.status, record.invalid));
      tb_job_forget(overlap_old);
      records_seen++;
      status_count[record.status]++;
      cover_hit($sformatf("record status %0d", record.status));
      cover_hit($sformatf("record from ring %0d", record.ring));
      zero_to_one_total += record.zero_to_one;
      one_to_zero_total += record.one_to_zero;
      iterations_total += record.iterations;
      if (record.iterations < 64) iteration_histogram[record.iterations]++;
      last_record = record;
      last_handle = entry.handle;
      last_record_cycle = longint'(cycle);
      progress();
    endfunction

    // One round: an ENCODE job writes its frame over a noisy codeword that a DECODE_HARD job reads.
    // Order 0 holds the encoder's source until the decode has its record, order 1 holds the
    // decode's reads until the encoder has its record, and order 2 holds nothing and places the
    // decode delay cycles after the encode
    task automatic overlap_round(int order, int delay, int ring);
      int writer;
      int seed;
      int tag;
      int bytes;
      int reader_ring;
      int tail;
      longint frame;
      longint first_landed;
      longint all_landed;
      string label;
      if (order == 0) label = "read first";
      else if (order == 1) label = "write first";
      else label = $sformatf("free, decode %0d cycles later", delay);

      // Place a noisy codeword where the encoder will write its frame
      writer = tb_job_encode(nominal, slot_of(nominal), random_align(), random_align());
      frame = tb_job_dst(writer);
      bytes = tb_job_dst_bytes(writer);
      seed = tb_job_decode(nominal, slot_of(nominal), 12, 1, 1);
      copy_bytes(tb_job_src(seed), frame, bytes);
      tb_job_forget(seed);
      overlap_old = tb_job_decode_at(nominal, slot_of(nominal), frame, 0, random_align());
      overlap_writer = writer;
      overlap_frame = frame;
      overlap_count = 0;
      watch_reads(0, frame, bytes);
      if (order == 0) hold_reads(tb_job_src(writer), tb_job_src_bytes(writer));
      if (order == 1) hold_reads(frame, bytes);

      // Submit the two jobs, the reader's descriptor pointing at the frame
      reader_ring = (ring + 1) % RINGS;
      if (order == 1) begin
        tail = sq_tail[reader_ring];
        submit(reader_ring, overlap_old, tb_const("OP_DECODE_HARD"), slot_of(nominal), new_tag(), 0, 0);
        tb_mem_write32(sq_base[reader_ring] + 64 * tail + 16, int'(frame));
        tb_mem_write32(sq_base[reader_ring] + 64 * tail + 20, int'(frame >> 32));
        tag = next_tag;
        overlap_tag = tag;
        ring_doorbell(reader_ring);
        submit(ring, writer, tb_const("OP_ENCODE"), slot_of(nominal), new_tag(), 0);
      end else begin
        submit(ring, writer, tb_const("OP_ENCODE"), slot_of(nominal), new_tag(), 0);
        wait_cycles(delay);
        tail = sq_tail[reader_ring];
        submit(reader_ring, overlap_old, tb_const("OP_DECODE_HARD"), slot_of(nominal), new_tag(), 0, 0);
        tb_mem_write32(sq_base[reader_ring] + 64 * tail + 16, int'(frame));
        tb_mem_write32(sq_base[reader_ring] + 64 * tail + 20, int'(frame >> 32));
        tag = next_tag;
        overlap_tag = tag;
        ring_doorbell(reader_ring);
      end

      // Follow the frame landing until both records are in, releasing the held reads
      first_landed = -1;
      all_landed = -1;
      for (int i = 0; i < 400000 && outstanding > 0; i++) begin
        if (first_landed < 0 && tb_job_dst_written(writer) > 0) first_landed = longint'(cycle);
        if (all_landed < 0 && tb_job_dst_written(writer) == bytes) all_landed = longint'(cycle);
        if (order == 0 && read_hold_hi != 0 && overlap_count != 0) begin
          if (tb_job_dst_written(writer) != 0)
            fail($sformatf("tag 0x%04h: the encoder wrote its frame while its source reads were held", tag));
          release_reads();
        end
        if (order == 1 && read_hold_hi != 0 && all_landed >= 0 && tb_job_record_addr(writer) >= 0) begin
          if (overlap_count != 0) fail($sformatf("tag 0x%04h: record written while its reads were held", tag));
          if (reads_held == 0) fail($sformatf("tag 0x%04h: no read of the frame was held while the encoder wrote it", tag));
          release_reads();
        end
        @(vif.cb);
      end
      release_reads();
      finish_phase($sformatf("overlap, %s", label));
      overlap_tag = -1;
      if (overlap_count != 1) begin
        fail($sformatf("tag 0x%04h: %0d records for the reader, expected 1", tag, overlap_count));
        return;
      end

      // Judge the outcome by the cycles the memory saw
      $display("[%0d] overlap, %s: frame reads from %0d to %0d, frame landed from %0d to %0d, decode of the %s bytes",
               cycle, label, watch_first_issue[0], watch_last_beat[0], first_landed, all_landed,
               overlap_name(overlap_outcome));
      $fflush();
      if (order == 0 && overlap_outcome != OVERLAP_OLD)
        fail($sformatf("tag 0x%04h: read before the write, the record is not the old frame's decode", tag));
      if (order == 1 && overlap_outcome != OVERLAP_NEW)
        fail($sformatf("tag 0x%04h: read after the write, the record is not the new frame's decode", tag));
      if (order == 2) begin
        if (watch_last_beat[0] < first_landed && overlap_outcome != OVERLAP_OLD)
          fail($sformatf("tag 0x%04h: every frame read came before the frame landed, the record is not the old frame's decode", tag));
        if (watch_first_issue[0] > all_landed && overlap_outcome != OVERLAP_NEW)
          fail($sformatf("tag 0x%04h: every frame read came after the frame landed, the record is not the new frame's decode", tag));
        if (watch_first_issue[0] <= all_landed && watch_last_beat[0] >= first_landed) begin
          overlap_met++;
          cover_hit("frame read meets its write");
        end
      end
      if (overlap_outcome == OVERLAP_MIXED) overlap_mixed++;
      cover_hit($sformatf("overlap reader sees %s bytes", overlap_name(overlap_outcome)));
    endtask

    // The two orders held, then free rounds with the decode placed later each time
    task automatic test_write_meets_read();
      int codes[$];
      mem_random();
      clear_errors();
      release_reads();
      codes = '{nominal};
      start(default_setup(), codes);
      overlap_met = 0;
      overlap_mixed = 0;
      overlap_round(0, 0, 0);
      overlap_round(1, 0, 1);
      for (int round = 0; round < count_of(12, 6); round++) overlap_round(2, round * count_of(30, 60), round % RINGS);
      $display("[%0d] overlap: %0d free rounds had frame reads while the frame landed, %0d decodes saw mixed bytes",
               cycle, overlap_met, overlap_mixed);
      if (overlap_met == 0) fail("no free round had the decode's frame reads while the encoder's frame landed");
      check_quiet();
    endtask


    // ------------------------------------------------------------------
    // Destination after an AXI error

    // Compare the destination of one job with that of a reference job decoding the same frame,
    // over the bytes from first up to but not including last, and return the mismatches
    function automatic int dst_differs(int handle, int reference, int first, int last);
      int count;
      count = 0;
      for (int i = first; i < last; i++) begin
        int got;
        int want;
        got  = tb_mem_read32(tb_job_dst(handle) + longint'(i)) & 'hFF;
        want = tb_mem_read32(tb_job_dst(reference) + longint'(i)) & 'hFF;
        if (got != want) count++;
      end
      return count;
    endfunction

    // A read error leaves the destination unwritten, and after a write error every output burst has
    // been issued and the bursts answered OKAY hold the output
    task automatic test_slverr_output();
      int codes[$];
      int reference;
      int read_victims[$];
      int write_victims[$];
      int bytes;
      int errors_at_start;
      mem_random();
      clear_errors();
      codes = '{nominal};
      start(default_setup(), codes);

      // Decode a frame normally, so its checked output is the reference
      reference = make_decode(nominal, random_errors(nominal, 1), 32, random_align());
      submit_job(0, reference, nominal, 0, 0);
      finish_phase("reference decode");
      bytes = tb_job_dst_bytes(reference);
      $display("[%0d] slverr output: reference decode of %0d output bytes in", cycle, bytes);

      // Read errors on the first beat of a decode's and an encode's source
      read_victims.push_back(make_decode(nominal, random_errors(nominal, 1), random_align(), random_align()));
      read_victims.push_back(tb_job_encode(nominal, slot_of(nominal), random_align(), random_align()));
      set_read_error(0, tb_job_src(read_victims[0]), 1);
      set_read_error(1, tb_job_src(read_victims[1]), 1);

      // Write errors on the first and on the last output byte of two decodes of the reference frame
      for (int i = 0; i < 2; i++) begin
        write_victims.push_back(tb_job_decode_at(nominal, slot_of(nominal), tb_job_src(reference), 0,
                                                 i == 0 ? 32 : 1));
        set_write_error(i, tb_job_dst(write_victims[i]) + longint'(i == 0 ? 0 : bytes - 1), 1);
      end
      read_errors_given = 0;
      write_errors_given = 0;
      submit_job(1, read_victims[0], nominal, 0, 1 << STATUS_AXI_ERROR);
      submit_job(2, read_victims[1], nominal, 1, 1 << STATUS_AXI_ERROR);
      submit_job(3, write_victims[0], nominal, 0, 1 << STATUS_AXI_ERROR);
      submit_job(0, write_victims[1], nominal, 0, 1 << STATUS_AXI_ERROR);
      finish_phase("output after errors");
      if (read_errors_given < 2 || write_errors_given < 2)
        fail($sformatf("%0d read and %0d write error responses given, expected 2 of each", read_errors_given,
                       write_errors_given));
      if (status_count[STATUS_AXI_ERROR] != 4)
        fail($sformatf("%0d AXI_ERROR records, expected 4", status_count[STATUS_AXI_ERROR]));

      // Nothing is written after a read error
      foreach (read_victims[i]) begin
        $display("[%0d] slverr output: %s job with a read error wrote %0d destination bytes", cycle,
                 i == 0 ? "DECODE_HARD" : "ENCODE", tb_job_dst_written(read_victims[i]));
        if (tb_job_dst_written(read_victims[i]) != 0 || tb_job_pending(read_victims[i]) != 0)
          fail($sformatf("%s job with a read error wrote %0d bytes of its destination",
                         i == 0 ? "DECODE_HARD" : "ENCODE", tb_job_dst_written(read_victims[i])));
      end

      // A burst holds at most 512 bytes, so every byte 512 or more away from the failing byte belongs
      // to a burst answered OKAY and must hold the reference output
      foreach (write_victims[i]) begin
        int first;
        int last;
        int differ;
        first  = (i == 0) ? 512 : 0;
        last   = (i == 0) ? bytes : bytes - 512;
        differ = dst_differs(write_victims[i], reference, first, last);
        $display("[%0d] slverr output: write error on output byte %0d, %0d bytes written, %0d of bytes %0d to %0d differ from the reference",
                 cycle, i == 0 ? 0 : bytes - 1, tb_job_dst_written(write_victims[i]), differ, first, last - 1);
        if (differ != 0)
          fail($sformatf("write error on output byte %0d: %0d bytes of the bursts answered OKAY (bytes %0d to %0d) do not hold the output",
                         i == 0 ? 0 : bytes - 1, differ, first, last - 1));
      end
      clear_errors();
      check_quiet();
    endtask

    // An ENCODE job whose output write is answered SLVERR, then the next ENCODE on the encoder. The
    // failing job encodes the next job's source, so the next job's output, checked against the model,
    // is what the bursts answered OKAY must hold
    task automatic test_slverr_encode_output();
      int codes[$];
      mem_random();
      clear_errors();
      codes = '{nominal, named_code("dc16_z96")};
      start(default_setup(), codes);
      for (int round = 0; round < 4; round++) begin
        int code;
        int victim;
        int next;
        int bytes;
        int failing;
        int first;
        int last;
        int differ;
        code = codes[(round / 2) % codes.size()];
        next = tb_job_encode(code, slot_of(code), random_align(), random_align());
        victim = tb_job_encode(code, slot_of(code), random_align(), round % 2 == 0 ? 32 : random_align());
        copy_bytes(tb_job_src(next), tb_job_src(victim), tb_job_src_bytes(next));
        bytes = tb_job_dst_bytes(victim);

        // Fail the first output byte in even rounds and the last in odd ones
        failing = round % 2 == 0 ? 0 : bytes - 1;
        set_write_error(0, tb_job_dst(victim) + longint'(failing), 1);
        write_errors_given = 0;
        submit_job(round % RINGS, victim, code, 1, 1 << STATUS_AXI_ERROR);
        finish_phase($sformatf("round %0d: ENCODE with a write error on output byte %0d", round, failing));
        clear_errors();
        if (write_errors_given == 0) fail($sformatf("round %0d: no write error response given", round));

        // The next ENCODE on the encoder matches the model
        submit_job((round + 1) % RINGS, next, code, 1, 0);
        finish_phase($sformatf("round %0d: next ENCODE", round));

        // Every byte 512 or more bytes from the failing one is in a burst answered OKAY
        first = failing == 0 ? 512 : 0;
        last = failing == 0 ? bytes : bytes - 512;
        differ = dst_differs(victim, next, first, last);
        $display("[%0d] round %0d: code %s, write error on output byte %0d of %0d, %0d bytes written, %0d of bytes %0d to %0d differ from the next job's frame",
                 cycle, round, tb_code_name(code), failing, bytes, tb_job_dst_written(victim), differ, first,
                 last - 1);
        $fflush();
        if (differ != 0)
          fail($sformatf("round %0d: %0d bytes of the bursts answered OKAY (bytes %0d to %0d) do not hold the frame",
                         round, differ, first, last - 1));
      end
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // HALT and the AXI address channels

    // Write a register straight on the AXI4-Lite channels and return the cycle in which both the
    // address and the data have been taken, and the first cycle of the response. The completion
    // loop's accesses wait on the write lock
    task automatic timed_reg_write(string name, int data, output longint handshake, output longint response,
                                   input int index = 0);
      bit address_taken;
      bit data_taken;
      axil.write_lock.get(1);
      @(vif.cb);
      vif.awvalid <= 1;
      vif.awaddr  <= 16'(reg_addr(name, index));
      vif.awprot  <= 3'b000;
      vif.wvalid  <= 1;
      vif.wdata   <= data;
      vif.wstrb   <= 4'hF;
      address_taken = 0;
      data_taken = 0;
      handshake = -1;
      for (int i = 0; i < 200 && !(address_taken && data_taken); i++) begin
        @(vif.cb);
        if (vif.cb.awready && !address_taken) begin
          address_taken = 1;
          vif.awvalid <= 0;
        end
        if (vif.cb.wready && !data_taken) begin
          data_taken = 1;
          vif.wvalid <= 0;
        end
        if (address_taken && data_taken) handshake = longint'(cycle);
      end
      vif.bready <= 1;
      do @(vif.cb); while (!vif.cb.bvalid);
      response = longint'(cycle);
      if (vif.cb.bresp != RESP_OKAY) fail($sformatf("%s write of 0x%0h answered %0d", name, data, vif.cb.bresp));
      vif.bready <= 0;
      axil.write_lock.put(1);
      bound_register(name, data);
      if (handshake < 0) fail($sformatf("%s write was never taken", name));
    endtask

    // HALT set in heavy traffic with every address taken at once: an address handshake may come up
    // to the cycle after the effect cycle and none later while HALT is set, and every burst
    // offered completes. Write responses are held from the handshake on, so every address taken
    // later shows as a rise of the outstanding count
    task automatic test_halt_bursts();
      int codes[$];
      int handle;
      int trials;
      int reached;
      int flowing;
      mem_fast();
      clear_errors();
      codes = '{nominal};
      start(default_setup(), codes);
      trials = count_of(16, 8);
      reached = 0;
      flowing = 0;
      for (int trial = 0; trial < trials; trial++) begin
        longint handshake;
        longint response;
        int writes_base;
        int writes_prev;
        int late_writes;
        int late_reads;
        int unsigned taken;
        longint dispatch;

        // Load the rings
        for (int i = 0; i < 4; i++) begin
          if (i == 3) submit_encode(nominal, trial % RINGS, random_align(), random_align(), handle);
          else submit_decode(nominal, i, random_errors(nominal, 1), random_align(), random_align(), handle);
        end

        // Start the write a few cycles after core 0 takes a job, as its frame load begins
        taken = core_jobs_taken[0];
        for (int c = 0; c < 40000 && core_jobs_taken[0] == taken; c++) @(vif.cb);
        watch_reads(0, 0, 64'h7FFF_FFFF_FFFF_FFFF);
        dispatch = longint'(cycle);
        wait_cycles(trial % 8);

        // Set HALT and hold write responses from the handshake on
        timed_reg_write("CTRL", tb_const("CTRL_ENABLE") | tb_const("CTRL_HALT"), handshake, response);
        mem_cfg.b_valid_pct = 0;
        while (longint'(cycle) < handshake + 2) @(vif.cb);
        @(negedge vif.clk);
        watch_reads(1, 0, 64'h7FFF_FFFF_FFFF_FFFF);
        writes_base = writes_outstanding;
        writes_prev = writes_base;
        late_writes = 0;

        // No address is taken after the cycle after the effect cycle
        for (int c = 0; c < 400; c++) begin
          @(negedge vif.clk);
          if (writes_outstanding > writes_prev) late_writes += writes_outstanding - writes_prev;
          writes_prev = writes_outstanding;
        end
        late_reads = watch_first_issue[1] >= 0 ? 1 : 0;
        $display("[%0d] halt bursts: trial %0d, CTRL handshake %0d cycles after core 0 took a job, first read address after that %s, %0d writes outstanding after the cycle after the effect cycle, %0d write addresses taken later",
                 cycle, trial, handshake - dispatch, (watch_first_issue[0] < 0) ? "none" :
                 $sformatf("%0d cycles after the handshake", watch_first_issue[0] - handshake), writes_base, late_writes);
        if (late_reads != 0)
          fail($sformatf("read address taken at cycle %0d, %0d cycles after the CTRL write's handshake with HALT set",
                         watch_first_issue[1], watch_first_issue[1] - handshake));
        if (late_writes != 0)
          fail($sformatf("%0d write addresses taken more than two cycles after the CTRL write's handshake with HALT set",
                         late_writes));

        // Every burst offered completes, and still no address follows
        mem_cfg.b_valid_pct = 100;
        wait_cycles(300);
        writes_prev = writes_outstanding;
        for (int c = 0; c < 200; c++) begin
          @(negedge vif.clk);
          if (writes_outstanding > writes_prev) late_writes++;
          writes_prev = writes_outstanding;
        end
        if (reads_outstanding != 0 || writes_outstanding != 0)
          fail($sformatf("%0d read and %0d write bursts still outstanding 500 cycles into HALT", reads_outstanding,
                         writes_outstanding));
        if (watch_first_issue[1] >= 0 && late_reads == 0)
          fail($sformatf("read address taken at cycle %0d while HALT is set", watch_first_issue[1]));
        if (late_writes != 0) fail("write address taken while HALT is set, after the held responses were let go");
        if (outstanding == 0) fail("every job finished before HALT was set, so the trial saw no traffic");
        if (watch_first_issue[0] >= handshake - 4 && watch_first_issue[0] <= handshake + 2) flowing++;
        if (watch_first_issue[0] >= handshake + 1 && watch_first_issue[0] <= handshake + 2) reached++;

        // Clear HALT and the jobs go on
        reg_write("CTRL", tb_const("CTRL_ENABLE"));
      end
      finish_phase("halt bursts");
      $display("[%0d] halt bursts: %0d of %0d trials had the first read address of a frame load from four cycles before the handshake to the cycle after the effect cycle, %0d in the effect cycle or the one after",
               cycle, flowing, trials, reached);
      if (flowing == 0) fail("no trial had a frame load's first read address near the HALT write");
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Aborts, errors and finishing units driven to their meeting cycles

    localparam int PLACE_NONE = 0;
    localparam int PLACE_SOURCE = 1;
    localparam int PLACE_OUTPUT = 2;
    localparam int MEET_LATENCY = 16;

    // Port cycles of one timed job, -1 for an event that did not occur
    typedef struct {
      longint doorbell;
      longint handshake;
      longint response;
      longint last_beat;
      longint first_write;
      longint read_error;
      longint write_error;
      int     status;
      int     expected;
      int     records;
    } meet_trial_t;

    int meet_lead;

    // Fixed memory timing, so a job runs to the same cycle in every trial
    task automatic meet_start(output int code);
      int codes[$];
      mem_fast();
      mem_cfg.read_latency_min = MEET_LATENCY;
      mem_cfg.read_latency_max = MEET_LATENCY;
      mem_cfg.write_latency_min = MEET_LATENCY;
      mem_cfg.write_latency_max = MEET_LATENCY;
      clear_errors();
      release_reads();
      code = tb_code_find("dc12_z16_short");
      if (code < 0) begin
        fail("the test codes hold no dc12_z16_short code");
        code = nominal;
      end
      codes = '{code};
      start(default_setup(), codes);
      meet_lead = 2;
    endtask

    // A codeword, which the model decodes OK in one iteration, keeps a decode trial short
    function automatic int meet_decode(int code);
      int handle;
      handle = make_decode(code, 0, 32, 32);
      if (tb_job_expect_status(handle) != STATUS_OK || tb_job_expect_iterations(handle) != 1)
        fail($sformatf("a codeword decodes with status %0d in %0d iterations in the model",
                       tb_job_expect_status(handle), tb_job_expect_iterations(handle)));
      return handle;
    endfunction

    function automatic string unit_name(bit encode);
      return encode ? "ENCODE" : "DECODE_HARD";
    endfunction

    // Place one job through a doorbell written on the AXI4-Lite channels, and
    // write ABORT so that its handshake comes aim cycles after the doorbell's
    // (no ABORT when aim is negative). An SLVERR can be armed on the first
    // byte of the source or of the output.
    task automatic meet_trial(int code, bit encode, int place, longint aim, output meet_trial_t trial);
      int handle;
      int accept;
      int beats;
      int tag;
      longint source;
      longint start;
      longint doorbell_response;
      handle = encode ? tb_job_encode(code, slot_of(code), 32, 32) : meet_decode(code);
      source = tb_job_src(handle);
      beats = int'(((source + longint'(tb_job_src_bytes(handle)) + 31) >> 5) - (source >> 5));
      clear_errors();
      if (place == PLACE_SOURCE) set_read_error(0, source, 1);
      if (place == PLACE_OUTPUT) set_write_error(0, tb_job_dst(handle), 1);
      watch_reads(0, source, tb_job_src_bytes(handle));
      watch_writes(0, tb_job_dst(handle), tb_job_dst_bytes(handle));
      trial.expected = place == PLACE_NONE ? tb_job_expect_status(handle) : STATUS_AXI_ERROR;
      accept = (1 << trial.expected) | (aim >= 0 ? 1 << STATUS_ABORTED : 0);
      submit_job(0, handle, code, encode, accept, 0);
      tag = next_tag;
      watch_tag = tag;
      watch_count = 0;

      // Ring the doorbell, then write ABORT at its aimed cycle
      timed_reg_write("SQ_TAIL", sq_tail[0], trial.doorbell, doorbell_response, 0);
      bound_start(0);
      trial.handshake = -1;
      trial.response = -1;
      if (aim >= 0) begin
        while (longint'(cycle) + longint'(meet_lead) < trial.doorbell + aim) @(vif.cb);
        start = longint'(cycle);
        timed_reg_write("ABORT", tag, trial.handshake, trial.response);
        if (trial.handshake > start) meet_lead = int'(trial.handshake - start);
      end
      wait_outstanding_bounded(40000, "timed job");

      // Collect the port cycles
      trial.last_beat = watch_beats[0] >= beats ? watch_last_beat[0] : -1;
      trial.first_write = write_watch_first_issue[0];
      trial.read_error = watch_first_error[0];
      trial.write_error = write_watch_first_error[0];
      trial.status = watch_record.status;
      trial.records = watch_count;
      watch_tag = -1;
      clear_errors();
    endtask

    // Shift a cycle to the doorbell of its trial, keeping -1 for none
    function automatic string meet_at(longint event_cycle, longint doorbell);
      return event_cycle < 0 ? "none" : $sformatf("%0d", event_cycle - doorbell);
    endfunction

    function automatic void meet_show(meet_trial_t t, string label);
      $display("[%0d] %s: from the doorbell, abort handshake %s, response %s, last source beat %s, first output write %s, SLVERR beat %s, SLVERR response %s; status %0d",
               cycle, label, meet_at(t.handshake, t.doorbell), meet_at(t.response, t.doorbell),
               meet_at(t.last_beat, t.doorbell), meet_at(t.first_write, t.doorbell),
               meet_at(t.read_error, t.doorbell), meet_at(t.write_error, t.doorbell), t.status);
      $fflush();
    endfunction

    // Hold a trial to the rules of the interface specification (Abort at the ports)
    function automatic void meet_judge(meet_trial_t t, string label);
      longint error;
      error = t.read_error >= 0 ? t.read_error : t.write_error;
      if (t.records != 1) begin
        fail($sformatf("%s: %0d records, expected 1", label, t.records));
        return;
      end

      // Rules 2 and 3 hold together only when the output follows the source
      if (t.first_write >= 0 && t.last_beat >= 0 && t.first_write < t.last_beat)
        fail($sformatf("%s: first output write at cycle %0d, before the last source beat at %0d", label,
                       t.first_write, t.last_beat));

      if (error >= 0) begin
        if (t.status != STATUS_AXI_ERROR)
          fail($sformatf("%s: status %0d after an error response at cycle %0d, expected AXI_ERROR", label, t.status,
                         error));
      end else if (t.handshake < 0) begin
        if (t.status != t.expected)
          fail($sformatf("%s: status %0d without an abort, expected %0d", label, t.status, t.expected));
      end else if (t.last_beat < 0 || t.response < t.last_beat) begin
        if (t.status != STATUS_ABORTED)
          fail($sformatf("%s: status %0d with the abort response at cycle %0d, before the last source beat at %s, expected ABORTED",
                         label, t.status, t.response, t.last_beat < 0 ? "none" : $sformatf("%0d", t.last_beat)));
      end else if (t.first_write >= 0 && t.first_write < t.handshake) begin
        if (t.status != t.expected)
          fail($sformatf("%s: status %0d with the first output write at cycle %0d, before the abort handshake at %0d, expected %0d",
                         label, t.status, t.first_write, t.handshake, t.expected));
      end else if (t.status != STATUS_ABORTED && t.status != t.expected) begin
        fail($sformatf("%s: status %0d between the last source beat and the first output write, expected ABORTED or %0d",
                       label, t.status, t.expected));
      end
      if (t.status == STATUS_ABORTED && t.first_write >= 0)
        fail($sformatf("%s: ABORTED after an output write at cycle %0d", label, t.first_write));
    endfunction

    // The abort swept over the last source beat of a job and over its first
    // output write. The first sweep moves the abort response from span cycles
    // before the last source beat to span cycles after it, and the second the
    // handshake over the first output write, for DECODE_HARD and ENCODE.
    localparam int FINISH_BEFORE_LAST = 0;
    localparam int FINISH_AT_LAST = 1;
    localparam int FINISH_BEFORE_WRITE = 2;
    localparam int FINISH_AFTER_WRITE = 3;

    function automatic string finish_case(int index);
      case (index)
        FINISH_BEFORE_LAST: return "abort response 1 or 2 cycles before the last source beat";
        FINISH_AT_LAST: return "abort response at the last source beat or 1 cycle after it";
        FINISH_BEFORE_WRITE: return "abort handshake at the first output write or 1 cycle before it";
        default: return "abort handshake 1 or 2 cycles after the first output write";
      endcase
    endfunction

    task automatic test_abort_finish_sweep();
      int code;
      int span;
      meet_start(code);
      span = count_of(6, 3);
      for (int encode = 0; encode < 2; encode++) begin
        meet_trial_t lone;
        longint to_last;
        longint to_write;
        longint latest_write;
        longint latency;
        int hits[4];
        int aborted;
        int moved;
        int trials;
        string unit;
        unit = unit_name(encode);
        hits = '{0, 0, 0, 0};
        aborted = 0;
        moved = 0;
        trials = 0;

        // Measure the job alone
        meet_trial(code, encode, PLACE_NONE, -1, lone);
        meet_show(lone, {unit, " alone"});
        meet_judge(lone, {unit, " alone"});
        if (lone.last_beat < 0 || lone.first_write < 0) begin
          fail($sformatf("%s alone: no last source beat or no output write seen", unit));
          continue;
        end
        to_last = lone.last_beat - lone.doorbell;
        to_write = lone.first_write - lone.doorbell;
        latest_write = to_write;
        latency = 4;

        // Step the abort over each event, then aim again at a case not yet reached
        for (int sweep = 0; sweep < 2; sweep++) begin
          longint aims[$];
          int retries;
          for (int step = -span; step <= span; step++) aims.push_back(sweep == 0 ? to_last - latency + step : to_write + step);
          retries = 0;
          while (aims.size() > 0) begin
            meet_trial_t t;
            longint aim;
            longint write;
            string label;
            aim = aims.pop_front();
            label = $sformatf("%s, %s sweep, aimed %0d cycles from it", unit, sweep == 0 ? "last beat" : "first write",
                              sweep == 0 ? aim + latency - to_last : aim - to_write);
            meet_trial(code, encode, PLACE_NONE, aim, t);
            meet_show(t, label);
            meet_judge(t, label);
            trials++;
            if (t.response > t.handshake) latency = t.response - t.handshake;
            if (t.status == STATUS_ABORTED) aborted++;

            // An aborted job shows no output write, so its cycle is taken from the lone job
            write = t.first_write >= 0 ? t.first_write : t.doorbell + to_write;
            if (t.first_write >= 0 && t.first_write - t.doorbell != to_write) moved++;
            if (t.first_write >= 0) latest_write = t.first_write - t.doorbell;
            if (t.last_beat >= 0 && t.response < t.last_beat && t.response >= t.last_beat - 2)
              hits[FINISH_BEFORE_LAST]++;
            if (t.last_beat >= 0 && t.response >= t.last_beat && t.response <= t.last_beat + 1) hits[FINISH_AT_LAST]++;
            if (t.handshake >= write - 1 && t.handshake <= write) hits[FINISH_BEFORE_WRITE]++;
            if (t.handshake > write && t.handshake <= write + 2) hits[FINISH_AFTER_WRITE]++;

            // The output can start at another cycle from job to job, so a
            // missed case gets more trials, aimed at the latest output seen
            if (aims.size() == 0 && retries < 2 * span) begin
              retries++;
              if (sweep == 0 && hits[FINISH_BEFORE_LAST] == 0) aims.push_back(to_last - latency - 1);
              else if (sweep == 0 && hits[FINISH_AT_LAST] == 0) aims.push_back(to_last - latency);
              else if (sweep == 1 && hits[FINISH_BEFORE_WRITE] == 0) aims.push_back(latest_write);
              else if (sweep == 1 && hits[FINISH_AFTER_WRITE] == 0) aims.push_back(latest_write + 1);
            end
          end
        end

        $display("[%0d] %s: last source beat %0d and first output write %0d cycles after the doorbell alone, %0d of %0d trials ABORTED, %0d with the first output write at another cycle",
                 cycle, unit, to_last, to_write, aborted, trials, moved);
        for (int h = 0; h < 4; h++) begin
          $display("[%0d] %s: %0d trials with the %s", cycle, unit, hits[h], finish_case(h));
          if (hits[h] == 0) fail($sformatf("%s: no trial with the %s", unit, finish_case(h)));
          else cover_hit($sformatf("%s %s", unit, finish_case(h)));
        end
        $fflush();
      end
      check_quiet();
    endtask

    // The abort swept over an error response of the job, on its source (first
    // source beat) and on its output (first write response). Every trial with
    // an error response must end AXI_ERROR.
    localparam int ERROR_AFTER_RESPONSE = 0;
    localparam int ERROR_IN_WRITE = 1;
    localparam int ERROR_BEFORE_HANDSHAKE = 2;
    localparam int ERROR_NONE = 3;

    function automatic string error_case(int index);
      case (index)
        ERROR_AFTER_RESPONSE: return "error response after the abort response";
        ERROR_IN_WRITE: return "error response from the abort handshake to its response";
        ERROR_BEFORE_HANDSHAKE: return "error response before the abort handshake";
        default: return "no error response";
      endcase
    endfunction

    task automatic test_abort_error_meet();
      int code;
      int span;
      meet_start(code);
      span = count_of(6, 3);
      for (int encode = 0; encode < 2; encode++) begin
        for (int place = PLACE_SOURCE; place <= PLACE_OUTPUT; place++) begin
          meet_trial_t lone;
          longint to_error;
          int hits[4];
          int first;
          string label;
          label = $sformatf("%s with an SLVERR on its %s", unit_name(encode), place == PLACE_SOURCE ? "source" : "output");
          hits = '{0, 0, 0, 0};

          // Measure the error response without an abort
          meet_trial(code, encode, place, -1, lone);
          meet_show(lone, {label, ", alone"});
          meet_judge(lone, {label, ", alone"});
          to_error = place == PLACE_SOURCE ? lone.read_error : lone.write_error;
          if (to_error < 0) begin
            fail($sformatf("%s: no error response given", label));
            continue;
          end
          to_error -= lone.doorbell;

          // A source error must also be reached after the abort response, while the reads drain
          first = place == PLACE_SOURCE ? -span - 6 : -span;
          for (int step = first; step <= span; step++) begin
            meet_trial_t t;
            longint error;
            string name;
            name = $sformatf("%s, step %0d", label, step);
            meet_trial(code, encode, place, to_error + step, t);
            meet_show(t, name);
            meet_judge(t, name);
            error = place == PLACE_SOURCE ? t.read_error : t.write_error;
            if (error < 0) hits[ERROR_NONE]++;
            else if (error < t.handshake) hits[ERROR_BEFORE_HANDSHAKE]++;
            else if (error <= t.response) hits[ERROR_IN_WRITE]++;
            else hits[ERROR_AFTER_RESPONSE]++;
          end

          for (int h = 0; h < 4; h++) $display("[%0d] %s: %0d trials with the %s", cycle, label, hits[h], error_case(h));
          $fflush();
          if (hits[ERROR_BEFORE_HANDSHAKE] == 0) fail($sformatf("%s: no trial with the %s", label, error_case(ERROR_BEFORE_HANDSHAKE)));
          if (hits[ERROR_IN_WRITE] + hits[ERROR_AFTER_RESPONSE] == 0)
            fail($sformatf("%s: no trial with the error response at or after the abort handshake", label));
          if (place == PLACE_SOURCE) begin
            if (hits[ERROR_IN_WRITE] == 0) fail($sformatf("%s: no trial with the %s", label, error_case(ERROR_IN_WRITE)));
            if (hits[ERROR_AFTER_RESPONSE] == 0)
              fail($sformatf("%s: no trial with the %s", label, error_case(ERROR_AFTER_RESPONSE)));
          end
          for (int h = 0; h < 3; h++) if (hits[h] != 0) cover_hit($sformatf("%s, %s", label, error_case(h)));
        end
      end
      check_quiet();
    endtask

    // Two units finishing together. One job is placed through a timed doorbell
    // on ring 0. The other job's source reads, issued earlier from ring 1, are
    // held and let go a chosen number of cycles before or after that doorbell.
    // Its output is answered UNIT_DELAY cycles later than the other's, so that
    // the two jobs' write bursts are far apart when their last write responses
    // come together, and neither job's bursts wait for the other's.
    localparam int UNIT_NONE = -1;
    localparam int UNIT_CORE = 0;
    localparam int UNIT_ENCODER = 1;
    localparam int UNIT_DELAY = 64;

    typedef struct {
      longint doorbell;
      longint released;
      longint free_last;
      longint held_last;
      longint free_record;
      longint held_record;
      longint free_entry;
      longint held_entry;
      int     free_core;
      int     held_core;
    } pair_trial_t;

    function automatic int pair_job(int code, int kind);
      return kind == UNIT_ENCODER ? tb_job_encode(code, slot_of(code), 32, 32) : meet_decode(code);
    endfunction

    // Let the held reads go from the next edge on
    task automatic pair_release(output longint released);
      released = longint'(cycle);
      @(negedge vif.clk);
      release_reads();
    endtask

    task automatic pair_trial(int code, int free_kind, int held_kind, longint offset, output pair_trial_t t);
      int free_handle;
      int held_handle;
      int seen;
      int jobs;
      longint start;
      longint response;
      free_handle = -1;
      held_handle = -1;
      seen = records_seen;
      jobs = 0;
      if (free_kind != UNIT_NONE) jobs++;
      if (held_kind != UNIT_NONE) jobs++;

      // Issue the held job's reads and keep their data back
      if (held_kind != UNIT_NONE) begin
        held_handle = pair_job(code, held_kind);
        hold_reads(tb_job_src(held_handle), tb_job_src_bytes(held_handle));
        delay_writes(tb_job_dst(held_handle), tb_job_dst_bytes(held_handle), UNIT_DELAY);
        submit_job(1, held_handle, code, held_kind == UNIT_ENCODER, 0);
        for (int i = 0; i < 20000 && reads_held == 0; i++) @(vif.cb);
        if (reads_held == 0) fail("the held job issued no read");
        wait_cycles(64);
      end

      // Ring the other job's doorbell and let the held reads go, offset cycles apart
      if (free_kind != UNIT_NONE) begin
        free_handle = pair_job(code, free_kind);
        submit_job(0, free_handle, code, free_kind == UNIT_ENCODER, 0, 0);
      end
      t.doorbell = -1;
      t.released = -1;
      if (free_kind != UNIT_NONE) begin

        // The write's handshake comes meet_lead cycles after its start
        if (held_kind != UNIT_NONE && offset + meet_lead < 0) begin
          pair_release(t.released);
          @(vif.cb);
          start = t.released - offset - longint'(meet_lead);
          while (longint'(cycle) < start) @(vif.cb);
          start = longint'(cycle);
          timed_reg_write("SQ_TAIL", sq_tail[0], t.doorbell, response, 0);
        end else begin
          start = longint'(cycle);
          fork
            timed_reg_write("SQ_TAIL", sq_tail[0], t.doorbell, response, 0);
            if (held_kind != UNIT_NONE) begin
              while (longint'(cycle) < start + meet_lead + offset) @(vif.cb);
              pair_release(t.released);
            end
          join
        end
        if (t.doorbell > start) meet_lead = int'(t.doorbell - start);
        bound_start(0);
      end else begin
        t.doorbell = longint'(cycle);
        if (held_kind != UNIT_NONE) pair_release(t.released);
      end
      wait_outstanding_bounded(40000, "units finishing");
      delay_writes(0, 0, 0);
      if (records_seen - seen != jobs) fail($sformatf("%0d records for %0d jobs", records_seen - seen, jobs));

      // Last data write responses and the record bursts
      t.free_last = free_handle < 0 ? -1 : tb_job_last_response(free_handle);
      t.held_last = held_handle < 0 ? -1 : tb_job_last_response(held_handle);
      t.free_record = free_handle < 0 ? -1 : tb_job_record_issue(free_handle);
      t.held_record = held_handle < 0 ? -1 : tb_job_record_issue(held_handle);
      t.free_entry = free_handle < 0 ? -1 : (tb_job_record_addr(free_handle) - cq_base) / 16;
      t.held_entry = held_handle < 0 ? -1 : (tb_job_record_addr(held_handle) - cq_base) / 16;
      t.free_core = free_handle < 0 ? -1 : tb_job_core(free_handle);
      t.held_core = held_handle < 0 ? -1 : tb_job_core(held_handle);
    endtask

    function automatic string kind_name(int kind);
      return kind == UNIT_ENCODER ? "encoder" : "core";
    endfunction

    // The ports do not show a record reaching the completion writer. A job's
    // record is due there a fixed number of cycles after its last data write
    // response, which a lone job shows as the cycles from that response to its
    // record's write address, so two records are due in one cycle when their
    // last responses are apart by the difference of these counts. The sweep
    // moves the two due cycles over each other one cycle a trial.
    task automatic test_units_finish_together();
      int code;
      int span;
      int pairs;
      longint to_free[2];
      longint to_held[2];
      longint path_free[2];
      longint path_held[2];
      meet_start(code);
      span = count_of(6, 3);

      // Each unit's job alone, placed by its doorbell and let go from held reads
      for (int kind = UNIT_CORE; kind <= UNIT_ENCODER; kind++) begin
        pair_trial_t t;
        pair_trial(code, kind, UNIT_NONE, 0, t);
        to_free[kind] = t.free_last - t.doorbell;
        path_free[kind] = t.free_record - t.free_last;
        pair_trial(code, UNIT_NONE, kind, 0, t);
        to_held[kind] = t.held_last - t.released;
        path_held[kind] = t.held_record - t.held_last;
        $display("[%0d] %s job alone: last data write response %0d cycles after its doorbell, or %0d after its held reads were let go, and its record's write address %0d or %0d cycles after that response",
                 cycle, kind_name(kind), to_free[kind], to_held[kind], path_free[kind], path_held[kind]);
        $fflush();
      end

      // Core and encoder, and in the large build two cores
      pairs = is_large ? 2 : 1;
      for (int pair = 0; pair < pairs; pair++) begin
        int free_kind;
        int held_kind;
        int met[2];
        int together;
        int order[2];
        int cores_apart;
        int retries;
        longint steps[$];
        longint base;
        longint aim;
        string label;
        string free_name;
        string held_name;
        held_kind = pair == 0 ? UNIT_ENCODER : UNIT_CORE;
        free_kind = UNIT_CORE;

        // Let go the job with the more cycles left, so that the reads are let go after the doorbell
        if (pair == 0 && to_free[UNIT_ENCODER] - to_held[UNIT_CORE] + path_free[UNIT_ENCODER] - path_held[UNIT_CORE] >
                         to_free[UNIT_CORE] - to_held[UNIT_ENCODER] + path_free[UNIT_CORE] - path_held[UNIT_ENCODER]) begin
          free_kind = UNIT_ENCODER;
          held_kind = UNIT_CORE;
        end
        base = to_free[free_kind] - to_held[held_kind];
        aim = path_free[free_kind] - path_held[held_kind];
        label = pair == 0 ? "core and encoder" : "two cores";
        free_name = pair == 0 ? kind_name(free_kind) : "core of the doorbell's job";
        held_name = pair == 0 ? kind_name(held_kind) : "core of the held job";
        met = '{0, 0};
        order = '{0, 0};
        together = 0;
        cores_apart = 0;

        for (int step = -span; step <= span; step++) steps.push_back(step);
        retries = 0;
        while (steps.size() > 0) begin
          pair_trial_t t;
          longint offset;
          longint apart;
          longint due;
          longint step;
          bit held_first;
          step = steps.pop_front();
          offset = base + aim + step;
          pair_trial(code, free_kind, held_kind, offset, t);

          // Due cycles at the completion writer. A unit can finish on a grid of
          // two cycles, so the next trial's aim moves only on a larger error.
          apart = t.held_last - t.free_last;
          due = apart - aim;
          if (offset - apart > base + 1 || offset - apart < base - 1) base = offset - apart;
          held_first = t.held_record < t.free_record ||
              (t.held_record == t.free_record && t.held_entry < t.free_entry);
          order[held_first]++;
          if (t.held_record == t.free_record) together++;
          if (due >= -1 && due <= 0) met[0]++;
          if (due >= 0 && due <= 1) met[1]++;
          if (t.free_core != t.held_core) cores_apart++;
          $display("[%0d] %s, step %0d: reads let go %0d cycles after the doorbell, last data responses %s %0d and %s %0d cycles later, records due %0d apart, written at entries %0d and %0d from write addresses at %0d and %0d%s",
                   cycle, label, step, t.released - t.doorbell, free_name, t.free_last - t.doorbell, held_name,
                   t.held_last - t.released, due,
                   t.free_entry, t.held_entry, t.free_record, t.held_record,
                   t.held_record == t.free_record ? ", one burst" : "");
          if (pair == 1 && t.free_core == t.held_core)
            $display("[%0d] %s, step %0d: both jobs ran on core %0d", cycle, label, step, t.free_core);
          $fflush();

          // A unit's own timing can move its last response, so a missed order gets more trials
          if (steps.size() == 0 && retries < 2 * span) begin
            retries++;
            if (met[0] == 0) steps.push_back(-(retries % 2));
            else if (met[1] == 0) steps.push_back(retries % 2);
          end
        end

        $display("[%0d] %s: records due in one cycle or the %s's 1 cycle first in %0d trials, in one cycle or the %s's 1 cycle first in %0d; in one burst in %0d, the %s's record first in %0d and the %s's in %0d",
                 cycle, label, held_name, met[0], free_name, met[1], together, free_name, order[0], held_name,
                 order[1]);
        $fflush();
        if (met[0] == 0 || met[1] == 0)
          fail($sformatf("%s: the records were never due within one cycle in both orders", label));
        else cover_hit($sformatf("%s finishing within one cycle in both orders", label));
        if (pair == 1 && cores_apart == 0) fail("two cores: the two jobs never ran on different cores");
      end
      check_quiet();
    endtask

  endclass

endpackage
