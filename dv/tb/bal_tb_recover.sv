// Soft decode and recovery tests

package bal_tb_recover_pkg;
  import bal_tb_pkg::*;

  // Soft reads and pages
  import "DPI-C" function void tb_recover_seed(input int seed);
  import "DPI-C" function void tb_soft_table(input int table_index, input int reads, input longint sets,
                                             input int sigma_milli, input int drift_milli, input int scale_tenths);
  import "DPI-C" function int tb_soft_job(input int code, input int slot, input int reads, input longint sets,
                                          input int table_index, input int sigma_milli, input int drift_milli,
                                          input int src_align, input int stride_extra, input int dst_align);
  import "DPI-C" function int tb_soft_stride();
  import "DPI-C" function void tb_desc_write_full(input longint addr, input int opcode, input int slot,
                                                  input int reads, input int tag, input int llr_table,
                                                  input int ladder_rung, input int die, input int block,
                                                  input int page, input int stride, input longint src,
                                                  input longint dst);

  // Ladder and pages
  import "DPI-C" function void tb_ladder_clear();
  import "DPI-C" function void tb_ladder_rung(input int rung, input int reads, input int table_index);
  import "DPI-C" function void tb_ladder_thresh(input int read, input int set);
  import "DPI-C" function int tb_ladder_reads(input int rung);
  import "DPI-C" function int tb_ladder_table(input int rung);
  import "DPI-C" function int tb_ladder_set(input int read);
  import "DPI-C" function int tb_page_new(input int code, input int sigma_milli, input int drift_milli);
  import "DPI-C" function int tb_page_search(input int code, input int last_rung, input int want_rung,
                                             input int want_ok, input int sigma_milli, input int drift_lo,
                                             input int drift_hi, input int tries);
  import "DPI-C" function int tb_page_die(input int page);
  import "DPI-C" function int tb_page_block(input int page);
  import "DPI-C" function int tb_page_page(input int page);
  import "DPI-C" function int tb_page_requests(input int page);
  import "DPI-C" function int tb_page_responses(input int page);
  import "DPI-C" function int tb_page_errors(input int page);
  import "DPI-C" function int tb_page_reach_rung(input int page);
  import "DPI-C" function int tb_page_reach_status(input int page);
  import "DPI-C" function void tb_page_error_on(input int page, input int n);
  import "DPI-C" function void tb_page_delay_on(input int page, input int n, input int cycles);
  import "DPI-C" function void tb_page_hold(input int page, input int hold);
  import "DPI-C" function void tb_page_retire(input int page);
  import "DPI-C" function int tb_recover_job(input int page, input int slot, input int last_rung,
                                             input int dst_align);
  import "DPI-C" function int tb_recover_job_unwritten(input int page, input int slot, input int last_rung,
                                                       input int dst_align, input int status, input int rung);

  // Flash buffer pool
  import "DPI-C" function void tb_rr_pool(input int count, input int bytes);
  import "DPI-C" function int tb_rr_request(input int id, input int die, input int block, input int page,
                                            input int thresh, input int force_error, output int error,
                                            output int delay);
  import "DPI-C" function int tb_rr_request_held(input int request);
  import "DPI-C" function int tb_rr_answer(input int request, output longint addr);
  import "DPI-C" function int tb_rr_request_error(input int request);
  import "DPI-C" function int tb_rr_request_page(input int request);
  import "DPI-C" function void tb_rr_delivered(input longint addr);
  import "DPI-C" function int tb_rr_release(input longint addr);
  import "DPI-C" function int tb_rr_held();
  import "DPI-C" function int tb_rr_free();
  import "DPI-C" function int tb_rr_reclaim();
  import "DPI-C" function void tb_rr_epoch(input int epoch);
  import "DPI-C" function int tb_pages_requesting(input int first, input int count);
  import "DPI-C" function int tb_rreg(input string name, input int index);
  import "DPI-C" function int tb_cpl_rr_flags(input longint addr);

  // Flash model settings
  int unsigned flash_latency_min = 20;
  int unsigned flash_latency_max = 400;
  int unsigned flash_error_pct = 0;
  int unsigned flash_req_ready_pct = 70;
  int unsigned flash_release_ready_pct = 70;
  bit          flash_in_order = 0;
  bit          flash_hold = 0;

  // Read of a page whose buffer answers the frame load with SLVERR, armed as
  // the answer is presented, and held back as well when flash_fail_hold is set
  int          flash_fail_page = -1;
  int          flash_fail_read = 0;
  int          flash_fail_bytes = 0;
  bit          flash_fail_hold = 0;
  longint      flash_fail_addr = 0;

  // Flash model counts
  int unsigned flash_requests;
  int unsigned flash_responses;
  int unsigned flash_errors;
  int unsigned flash_releases;
  int unsigned flash_queue_peak;

  // Port events of the one RECOVER job a test follows: the start of each
  // re-read request offer and each acceptance (cycle and read), each response
  // handshake, the read beats of its re-read buffers and its first output
  // write address. Cleared by follow_job.
  int          follow_page = -1;
  longint      follow_dst_lo;
  longint      follow_dst_hi;
  longint      follow_buffer_bytes;
  longint      follow_offer_cycles[$];
  int          follow_offer_reads[$];
  longint      follow_accept_cycles[$];
  int          follow_accept_reads[$];
  longint      follow_response_cycles[$];
  int          follow_response_reads[$];
  longint      follow_buffers[$];
  longint      follow_source_beats[$];
  longint      follow_first_write;

  function automatic void follow_job(int page, longint dst, longint dst_bytes, longint buffer_bytes);
    follow_page = page;
    follow_dst_lo = dst;
    follow_dst_hi = dst + dst_bytes;
    follow_buffer_bytes = buffer_bytes;
    follow_offer_cycles.delete();
    follow_offer_reads.delete();
    follow_accept_cycles.delete();
    follow_accept_reads.delete();
    follow_response_cycles.delete();
    follow_response_reads.delete();
    follow_buffers.delete();
    follow_source_beats.delete();
    follow_first_write = -1;
  endfunction

  function automatic bit follow_buffer_hit(longint lo, longint hi);
    foreach (follow_buffers[i]) if (lo < follow_buffers[i] + follow_buffer_bytes && follow_buffers[i] < hi) return 1;
    return 0;
  endfunction

endpackage

package bal_tb_recover_tests_pkg;
  import bal_tb_pkg::*;
  import bal_tb_axil_pkg::*;
  import bal_tb_env_pkg::*;
  import bal_tb_tests_pkg::*;
  import bal_tb_recover_pkg::*;

  localparam int unsigned POOL_BUFFERS = 96;
  localparam int unsigned BUFFER_BYTES = 1152;

  // Ladder of moving thresholds, read r at -r/8 V and table r fitted to a drift of 0.13 r V
  localparam int unsigned LADDER_RUNGS = 7;
  localparam int unsigned SHORT_ITER_LIMIT = 8;
  localparam int unsigned PAGE_TRIES = 64;
  localparam int unsigned LADDER_TABLE_BASE = 20;
  localparam int unsigned LADDER_SIGMA = 300;
  localparam int unsigned LADDER_DRIFT_STEP = 130;
  localparam int unsigned LADDER_STEP = 8;
  localparam int unsigned LLR_SCALE_TENTHS = 40;

  localparam int unsigned RR_ERROR = 1;
  localparam int unsigned RR_TIMEOUT = 2;
  localparam int unsigned LADDER_ERROR_BUSY = 4;

  // Ladder of the attempt-end aborts: rung 1 adds reads at -1/8 and -1/4 V
  // through a table fitted to a drift of 0.7 V, which puts about 8 % of read
  // 0's bits in error at a spread of 0.3 V
  localparam int unsigned ATTEMPT_TABLE = 19;
  localparam int unsigned ATTEMPT_DRIFT = 700;
  localparam int unsigned ATTEMPT_ITER_LIMIT = 2;
  localparam int unsigned ATTEMPT_ANSWER = 4;
  localparam int unsigned ATTEMPT_LATENCY = 16;
  localparam int unsigned ATTEMPT_STEP = 6;
  localparam int unsigned ATTEMPT_WINDOWS = 3;
  localparam int unsigned WINDOW_BEFORE_VERDICT = 0;
  localparam int unsigned WINDOW_BEFORE_RESULT = 1;
  localparam int unsigned WINDOW_AFTER_RESULT = 2;

  typedef struct {
    int page;
    int handle;
    bit exact_reads;
    int flags;
    int last_rung;
    int abort_rung;
    int error_rung;
    longint submit_cycle;
  } recover_job_t;

  class bal_tb_recover extends bal_tb_tests;
    recover_job_t recover_jobs[int];
    int           soft_tables  [int];
    int           epoch;
    int           rr_timeout;

    function new(virtual bal_tb_axil_if vif, bit is_large, string cases_dir);
      super.new(vif, is_large, cases_dir);
    endfunction

    task automatic run_recover(string name, output bit known);
      int seed;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      tb_recover_seed(seed);

      // Fail ladders sooner in the short form, because every failing rung decodes to the limit
      if (short_form) nominal = tb_code_derive(nominal, 0, SHORT_ITER_LIMIT, -1, -1);

      known = 1;
      case (name)
        "decode_soft": test_decode_soft();
        "recover_ladder": test_recover_ladder();
        "recover_errors": test_recover_errors();
        "recover_abort": test_recover_abort();
        "recover_stale": test_recover_stale();
        "recover_many": test_recover_many();
        "table_busy": test_table_busy();
        "recover_mid_soft": test_recover_mid_soft();
        "recover_timeouts": test_recover_timeouts();
        "abort_slverr_recover": test_abort_slverr_recover();
        "recover_abort_error": test_recover_abort_error();
        "abort_attempt_end": test_abort_attempt_end();
        default: known = 0;
      endcase
    endtask

    // ------------------------------------------------------------------
    // Records of RECOVER jobs

    virtual function void process_record(record_t record);
      recover_job_t job;
      bit mine;
      int flags;
      mine = recover_jobs.exists(record.tag);
      if (mine) job = recover_jobs[record.tag];
      flags = tb_cpl_rr_flags(cq_base + 16 * cq_head);
      super.process_record(record);
      if (!mine) begin
        if (flags != 0)
          fail($sformatf("tag 0x%04h: RR_ERROR or RR_TIMEOUT set in a record of another opcode", record.tag));
        return;
      end
      recover_jobs.delete(record.tag);
      tb_page_retire(job.page);
      cover_hit($sformatf("RECOVER record status %0d rung %0d", record.status, record.rung));

      // Reason flags only on the ladder's own end, and an aborted job names a rung it could reach
      if (flags != (record.status == STATUS_UNCORRECTABLE ? job.flags : 0))
        fail($sformatf("tag 0x%04h: status %0d with RR_ERROR %0d RR_TIMEOUT %0d, expected %0d %0d", record.tag,
                       record.status, flags & RR_ERROR, (flags & RR_TIMEOUT) != 0, job.flags & RR_ERROR,
                       (job.flags & RR_TIMEOUT) != 0));
      if (record.status == STATUS_ABORTED && record.rung > job.last_rung)
        fail($sformatf("tag 0x%04h: ABORTED at rung %0d beyond its last rung %0d", record.tag, record.rung,
                       job.last_rung));
      if (record.status == STATUS_ABORTED && job.abort_rung >= 0 && record.rung != job.abort_rung)
        fail($sformatf("tag 0x%04h: ABORTED at rung %0d, the abort reached it at rung %0d", record.tag, record.rung,
                       job.abort_rung));

      // A failed load ends the ladder at its own rung, and below the last rung nothing is written
      if (record.status == STATUS_AXI_ERROR && job.error_rung >= 0 && record.rung != job.error_rung)
        fail($sformatf("tag 0x%04h: AXI_ERROR at rung %0d, the failed load was rung %0d's", record.tag, record.rung,
                       job.error_rung));
      if (record.status == STATUS_AXI_ERROR && record.rung < job.last_rung && tb_job_dst_written(job.handle) != 0)
        fail($sformatf("tag 0x%04h: AXI_ERROR at rung %0d below its last rung %0d, %0d destination bytes written",
                       record.tag, record.rung, job.last_rung, tb_job_dst_written(job.handle)));

      // A finished ladder read exactly the reads of the rung it reached
      if (job.exact_reads && record.status <= STATUS_UNCORRECTABLE &&
          tb_page_requests(job.page) != tb_ladder_reads(record.rung))
        fail($sformatf("tag 0x%04h: %0d re-reads requested, rung %0d needs %0d", record.tag,
                       tb_page_requests(job.page), record.rung, tb_ladder_reads(record.rung)));

      // Only the final attempt writes, so every destination byte is written once, or never after a re-read fault.
      if (record.status <= STATUS_UNCORRECTABLE &&
          tb_job_dst_written(job.handle) != (job.flags != 0 ? 0 : tb_job_user_bytes(job.handle)))
        fail($sformatf("tag 0x%04h: %0d destination bytes written for %0d user bytes", record.tag,
                       tb_job_dst_written(job.handle), job.flags != 0 ? 0 : tb_job_user_bytes(job.handle)));
    endfunction

    virtual function int ladder_reads(int rung);
      return tb_ladder_reads(rung);
    endfunction

    task automatic set_rr_timeout(int value);
      reg_write("RR_TIMEOUT", value);
      rr_timeout = value;
    endtask

    // ------------------------------------------------------------------
    // Setup

    function automatic longint pack_sets(int sets[$]);
      longint packed_sets;
      packed_sets = 0;
      foreach (sets[i]) packed_sets |= longint'(sets[i] & 8'hFF) << (8 * i);
      return packed_sets;
    endfunction

    // Codes of every shape class, shared banks and shortening among them
    function automatic void recover_codes(output int codes[$]);
      string names[$] = '{"dc16_z96", "dc20_z64_short", "dc12_z16_short", "dc12_z128"};
      codes = '{nominal};
      foreach (names[i]) begin
        int code;
        code = tb_code_find(names[i]);
        if (code >= 0) codes.push_back(code);
      end
    endfunction

    // Define the ladder in the model and its LLR tables before they are loaded
    function automatic void define_ladder();
      int sets[$];
      tb_ladder_clear();
      for (int r = 0; r < 7; r++) begin
        sets.push_back(-int'(LADDER_STEP) * r);
        tb_ladder_thresh(r, sets[r] & 8'hFF);
      end
      for (int r = 0; r < LADDER_RUNGS; r++) begin
        tb_soft_table(LADDER_TABLE_BASE + r, r + 1, pack_sets(sets), LADDER_SIGMA, LADDER_DRIFT_STEP * r,
                      LLR_SCALE_TENTHS);
        tb_ladder_rung(r, r + 1, r == 0 ? 0 : LADDER_TABLE_BASE + r);
      end
    endfunction

    // Load and commit the model's ladder
    task automatic load_ladder(int rungs = LADDER_RUNGS);
      int value;
      for (int k = 0; k < 7; k++)
        axil.write(tb_rreg("LADDER_STG_RUNG", k), k < rungs ? (tb_ladder_reads(k) | (tb_ladder_table(k) << 8)) : 0);
      for (int w = 0; w < 2; w++) begin
        value = 0;
        for (int i = 0; i < 4 && 4 * w + i < 7; i++) value |= (tb_ladder_set(4 * w + i) & 8'hFF) << (8 * i);
        axil.write(tb_rreg("LADDER_STG_TH", w), value);
      end
      axil.write_expect(tb_rreg("LADDER_COMMIT", 0), 1, RESP_OKAY);
      axil.read(tb_rreg("LADDER_STATUS", 0), value);
      if ((value & 7) != rungs || ((value >> 8) & 7) != 0)
        fail($sformatf("LADDER_STATUS reads 0x%08h after a commit of %0d rungs", value, rungs));
      for (int k = 0; k < rungs; k++) begin
        axil.read(tb_rreg("LADDER_RUNG", k), value);
        if ((value & 16'h1F0F) != (tb_ladder_reads(k) | (tb_ladder_table(k) << 8)))
          fail($sformatf("LADDER_RUNG(%0d) reads 0x%08h", k, value));
      end
    endtask

    task automatic set_epoch(int value);
      reg_write("RR_EPOCH", value & 15);
      epoch = value & 15;
      tb_rr_epoch(epoch);
    endtask

    task automatic recover_start(setup_t cfg, int codes[$], int timeout = 0);
      define_ladder();
      start(cfg, codes);
      load_ladder();
      set_rr_timeout(timeout);
      reg_read("RR_EPOCH", epoch);
      tb_rr_epoch(epoch);
      tb_rr_pool(POOL_BUFFERS, BUFFER_BYTES);
      flash_enabled = 1;
    endtask

    // A page whose ladder ends at the wanted rung, drawn with a drift that suits that rung
    function automatic int draw_page(int code, int last_rung, int want_rung, bit want_ok);
      int page;
      int low;
      int high;
      low = want_ok ? (want_rung == 0 ? 0 : 280 + 70 * want_rung) : 800;
      high = want_ok ? (want_rung == 0 ? 200 : 380 + 70 * want_rung) : 950;
      page = tb_page_search(code, last_rung, want_rung, want_ok, LADDER_SIGMA, low, high, PAGE_TRIES);
      if (page < 0) begin
        fail($sformatf("no page drawn in %0d tries ends its ladder at rung %0d %s", PAGE_TRIES, want_rung,
                       want_ok ? "OK" : "UNCORRECTABLE"));
        page = tb_page_new(code, LADDER_SIGMA, low);
      end
      return page;
    endfunction

    task automatic submit_full(int ring, int handle, int opcode, int slot, int tag, int accept, int reads = 0,
                               int llr_table = 0, int last_rung = 0, int page = -1, int stride = 0);
      int entry;
      submit(ring, handle, opcode, slot, tag, accept, 0, reads, llr_table, last_rung);
      entry = (sq_tail[ring] + (1 << sq_log[ring]) - 1) % (1 << sq_log[ring]);
      tb_desc_write_full(sq_base[ring] + 64 * entry, opcode, slot, reads, tag, llr_table, last_rung,
                         page >= 0 ? tb_page_die(page) : 0, page >= 0 ? tb_page_block(page) : 0,
                         page >= 0 ? tb_page_page(page) : 0, stride, tb_job_src(handle), tb_job_dst(handle));
      ring_doorbell(ring);
    endtask

    // Submit a RECOVER job on a page
    task automatic submit_recover(int page, int code, int last_rung, int ring, output int handle, output int tag,
                                  input int accept = 0, input bit exact_reads = 1, input int flags = 0,
                                  input int end_rung = -1);
      if (flags != 0) handle = tb_recover_job_unwritten(page, slot_of(code), last_rung, random_align(), 1, end_rung);
      else handle = tb_recover_job(page, slot_of(code), last_rung, random_align());
      tag = new_tag();
      recover_jobs[tag] = '{page: page, handle: handle, exact_reads: exact_reads && flags == 0, flags: flags,
                            last_rung: last_rung, abort_rung: -1, error_rung: -1, submit_cycle: longint'(cycle)};
      submit_full(ring, handle, tb_const("OP_RECOVER"), slot_of(code), tag, accept, 0, 0, last_rung, page);
    endtask

    // Every buffer handed out came back, and nothing waits in the flash model
    task automatic check_flash_quiet();
      for (int i = 0; i < 2000 && tb_rr_held() != 0; i++) @(vif.cb);
      if (tb_rr_held() != 0) fail($sformatf("%0d re-read buffers still held at the end", tb_rr_held()));
      $display("[%0d] flash: %0d requests, %0d responses (%0d errors), %0d releases, queue peak %0d", cycle,
               flash_requests, flash_responses, flash_errors, flash_releases, flash_queue_peak);
      $fflush();
    endtask

    // ------------------------------------------------------------------
    // DECODE_SOFT

    task automatic test_decode_soft();
      int codes[$];
      int read_counts[$];
      int sets[$];
      int table_of[int];
      int handle;
      int jobs;
      mem_random();
      recover_codes(codes);

      // Answer reads late, so that bursts of several clients are outstanding at once
      mem_cfg.read_latency_min = 300;
      mem_cfg.read_latency_max = 600;

      // One table per read count, fitted to the channel, and one of noise
      sets = '{0, -8, 8, -16, 16, -24, 24};
      read_counts = '{2, 4, 7, 1, 3};
      table_of[1] = 2;
      table_of[2] = 6;
      table_of[3] = 18;
      table_of[4] = 13;
      table_of[7] = 29;
      foreach (read_counts[i])
        tb_soft_table(table_of[read_counts[i]], read_counts[i], pack_sets(sets), 420, 0, LLR_SCALE_TENTHS);
      start(default_setup(), codes);

      jobs = 0;
      for (int round = 0; round < 3; round++) begin
        if (short_form && round == 1) continue;
        foreach (read_counts[i]) begin
          int reads;
          int code;
          int table_index;
          int sigma;
          int src_align;
          int stride_extra;
          reads = read_counts[i];
          if (round == 2 && reads < 4) continue;
          code = codes[(jobs + round) % codes.size()];
          table_index = (round == 2 && reads == 4) ? 9 : table_of[reads];
          sigma = 380 + 30 * round + 10 * (reads % 3);
          src_align = (jobs % 3 == 0) ? 1 : random_align();
          stride_extra = (jobs % 4 == 0) ? 0 : int'($urandom % 97);

          // Encode beside the first seven-read job, so the encoder's reads and
          // the loader's are outstanding together
          if (round == 0 && reads == 7) begin
            for (int e = 0; e < 2; e++) submit_encode(codes[e%codes.size()], (jobs + 1 + e) % RINGS, 1, 1, handle);
          end
          handle = tb_soft_job(code, slot_of(code), reads, pack_sets(sets), table_index, sigma, 0, src_align,
                               stride_extra, random_align());
          submit_full(jobs % RINGS, handle, tb_const("OP_DECODE_SOFT"), slot_of(code), new_tag(), 0, reads,
                      table_index, 0, -1, tb_soft_stride());
          $display("[%0d] DECODE_SOFT %0d: code %s, %0d reads, table %0d, stride %0d, model status %0d", cycle,
                   jobs, tb_code_name(code), reads, table_index, tb_soft_stride(), tb_job_expect_status(handle));
          $fflush();
          cover_hit($sformatf("DECODE_SOFT with %0d reads", reads));
          cover_hit($sformatf("DECODE_SOFT model status %0d", tb_job_expect_status(handle)));
          jobs++;
        end
      end
      finish_phase("soft decodes");
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // RECOVER ladder

    task automatic test_recover_ladder();
      int codes[$];
      int handle;
      int tag;
      int pages[$];
      int lasts[$];
      mem_random();
      recover_codes(codes);
      recover_start(default_setup(), codes);

      // Success at every rung, failure at the last rung and at a shorter last rung
      for (int rung = 0; rung < LADDER_RUNGS; rung++) begin
        pages.push_back(draw_page(nominal, LADDER_RUNGS - 1, rung, 1));
        lasts.push_back(LADDER_RUNGS - 1);
      end
      pages.push_back(draw_page(nominal, LADDER_RUNGS - 1, LADDER_RUNGS - 1, 0));
      lasts.push_back(LADDER_RUNGS - 1);
      pages.push_back(draw_page(nominal, 2, 2, 0));
      lasts.push_back(2);
      foreach (pages[i]) begin
        submit_recover(pages[i], nominal, lasts[i], i % RINGS, handle, tag);
        $display("[%0d] RECOVER tag 0x%04h: last rung %0d, model ends at rung %0d with status %0d", cycle, tag,
                 lasts[i], tb_page_reach_rung(pages[i]), tb_page_reach_status(pages[i]));
        $fflush();
      end
      finish_phase("ladder");

      // Late, far apart and reordered answers
      flash_latency_min = 2000;
      flash_latency_max = 6000;
      for (int rung = 0; rung < count_of(4, 2); rung++)
        submit_recover(draw_page(nominal, LADDER_RUNGS - 1, rung, 1), nominal, LADDER_RUNGS - 1, rung, handle, tag);
      finish_phase("late answers");
      flash_latency_min = 20;
      flash_latency_max = 400;
      check_flash_quiet();
      check_quiet();
    endtask


    // ------------------------------------------------------------------
    // Helpers for the flash and the registers of the recovery tests

    task automatic rreg_read(string name, output int value, input int index = 0);
      axil.read(tb_rreg(name, index), value);
    endtask

    task automatic wait_requests(int page, int count, int limit = 40000);
      for (int i = 0; i < limit; i++) begin
        if (tb_page_requests(page) >= count) return;
        @(vif.cb);
      end
      fail($sformatf("page %0d saw %0d re-read requests, expected %0d", page, tb_page_requests(page), count));
    endtask

    task automatic wait_responses(int page, int count, int limit = 60000);
      for (int i = 0; i < limit; i++) begin
        if (tb_page_responses(page) + tb_page_errors(page) >= count) return;
        @(vif.cb);
      end
      fail($sformatf("page %0d got %0d re-read answers, expected %0d", page,
                     tb_page_responses(page) + tb_page_errors(page), count));
    endtask

    task automatic expect_stale(int previous, int added);
      int value;
      for (int i = 0; i < 200; i++) begin
        rreg_read("RR_STALE", value);
        if (value == previous + added) break;
        wait_cycles(32);
      end
      if (value != previous + added)
        fail($sformatf("RR_STALE reads %0d, expected %0d, after %0d responses handed over in the whole test", value,
                       previous + added, flash_responses));
      cover_hit("stale re-read response dropped");
    endtask

    // ------------------------------------------------------------------
    // Re-read errors and timeouts

    task automatic test_recover_errors();
      int codes[$];
      int handle;
      int tag;
      int page;
      int stale;
      mem_random();
      recover_codes(codes);
      recover_start(default_setup(), codes, 4000);

      // An error on rung 0's read and on the read that rung 2 adds
      page = draw_page(nominal, LADDER_RUNGS - 1, 0, 1);
      tb_page_error_on(page, 0);
      submit_recover(page, nominal, LADDER_RUNGS - 1, 0, handle, tag, 0, 0, RR_ERROR, 0);
      page = draw_page(nominal, LADDER_RUNGS - 1, 3, 1);
      tb_page_error_on(page, 2);
      submit_recover(page, nominal, LADDER_RUNGS - 1, 1, handle, tag, 0, 0, RR_ERROR, 2);
      finish_phase("re-read errors");

      // A timeout on the read that rung 1 adds, answered long after
      rreg_read("RR_STALE", stale);
      page = draw_page(nominal, LADDER_RUNGS - 1, 2, 1);
      tb_page_delay_on(page, 1, 20000);
      submit_recover(page, nominal, LADDER_RUNGS - 1, 2, handle, tag, 0, 0, RR_TIMEOUT, 1);
      finish_phase("re-read timeout");
      wait_responses(page, 2);
      expect_stale(stale, 1);

      // Later ladders run normally
      for (int rung = 0; rung < 3; rung++) begin
        page = draw_page(nominal, LADDER_RUNGS - 1, rung, 1);
        submit_recover(page, nominal, LADDER_RUNGS - 1, rung % RINGS, handle, tag);
      end
      finish_phase("after errors");
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Aborts

    task automatic test_recover_abort();
      int codes[$];
      int handle;
      int tag;
      int page;
      int stale;
      mem_random();
      recover_codes(codes);
      recover_start(default_setup(), codes);

      // Waiting on rung 0's read, then on rung 1's, with stale answers
      for (int round = 0; round < 2; round++) begin
        rreg_read("RR_STALE", stale);
        page = draw_page(nominal, LADDER_RUNGS - 1, 1, 1);
        if (round == 0) tb_page_hold(page, 1);
        else tb_page_delay_on(page, 1, 30000);
        submit_recover(page, nominal, LADDER_RUNGS - 1, round, handle, tag, 1 << STATUS_ABORTED, 0);
        wait_requests(page, round + 1);
        wait_cycles(200);
        reg_write("ABORT", tag);
        finish_phase($sformatf("abort waiting on read %0d", round));
        tb_page_hold(page, 0);
        wait_responses(page, round + 1);
        expect_stale(stale, 1);
      end

      // Mid soft decode of rung 1
      page = draw_page(nominal, LADDER_RUNGS - 1, 3, 1);
      submit_recover(page, nominal, LADDER_RUNGS - 1, 2, handle, tag, 1 << STATUS_ABORTED, 0);
      wait_responses(page, 2);
      wait_cycles(400);
      reg_write("ABORT", tag);
      finish_phase("abort mid soft decode");

      // Abort ignored during output
      mem_cfg.aw_ready_pct = 20;
      mem_cfg.w_ready_pct = 20;
      mem_cfg.write_latency_min = 400;
      mem_cfg.write_latency_max = 800;
      page = draw_page(nominal, LADDER_RUNGS - 1, 1, 1);
      submit_recover(page, nominal, LADDER_RUNGS - 1, 3, handle, tag);
      for (int i = 0; i < 200000 && tb_job_dst_written(handle) == 0; i++) @(vif.cb);
      reg_write("ABORT", tag);
      finish_phase("abort while writing");
      mem_random();

      // After the record is queued, with the completion writer stopped
      clear_errors();
      set_write_error(0, cq_base + 16 * cq_head, 16);
      page = draw_page(nominal, LADDER_RUNGS - 1, 0, 1);
      submit_recover(page, nominal, LADDER_RUNGS - 1, 0, handle, tag);
      poll("STATUS", tb_const("STATUS_CQ_STALLED"), tb_const("STATUS_CQ_STALLED"), 8000);
      reg_write("ABORT", tag);
      clear_errors();
      reg_write("ERR_STATUS", tb_const("ERR_CPL"));
      reg_write("CQ_ERROR", tb_const("CQ_ERROR_RETRY"));
      finish_phase("abort of a queued record");

      // Aborts of several ladders at random points, next to ones left alone
      for (int i = 0; i < count_of(6, 2); i++) begin
        page = draw_page(nominal, LADDER_RUNGS - 1, i % 3, 1);
        submit_recover(page, nominal, LADDER_RUNGS - 1, i % RINGS, handle, tag,
                       (1 << STATUS_ABORTED) | (1 << tb_page_reach_status(page)), 0);
        if (i % 2 == 0) begin
          wait_cycles(between(50, 3000));
          reg_write("ABORT", tag);
        end
      end
      finish_phase("random aborts");
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Stale responses
    // A timed-out read is answered while its entry serves a new job, and reads
    // are answered after a reset with a new epoch.

    task automatic test_recover_stale();
      int codes[$];
      int handle;
      int tag;
      int late;
      int waiting;
      int stale;
      int old_epoch;
      int held[$];
      mem_random();
      recover_codes(codes);
      recover_start(default_setup(), codes, 3000);

      // A read times out, then 33 held ladders fill every entry, the timed-out
      // one's included under its next generation, before the late answer lands
      for (int i = 0; i < 33; i++) begin
        held.push_back(draw_page(nominal, LADDER_RUNGS - 1, i % 2, 1));
        tb_page_hold(held[i], 1);
      end
      rreg_read("RR_STALE", stale);
      late = draw_page(nominal, LADDER_RUNGS - 1, 0, 1);
      tb_page_delay_on(late, 0, 12000);
      submit_recover(late, nominal, LADDER_RUNGS - 1, 0, handle, tag, 0, 0, RR_TIMEOUT, 0);
      finish_phase("timed out");
      set_rr_timeout(0);
      foreach (held[i]) submit_recover(held[i], nominal, LADDER_RUNGS - 1, i % RINGS, handle, tag);
      for (int i = 0; i < 30000 && tb_pages_requesting(held[0], 33) < 32; i++) @(vif.cb);
      wait_responses(late, 1);
      expect_stale(stale, 1);
      foreach (held[i]) tb_page_hold(held[i], 0);
      finish_phase("entries reused");
      set_rr_timeout(3000);

      // One ladder timed out and one waiting when the subsystem is reset
      late = draw_page(nominal, LADDER_RUNGS - 1, 0, 1);
      tb_page_delay_on(late, 0, 15000);
      submit_recover(late, nominal, LADDER_RUNGS - 1, 1, handle, tag, 0, 0, RR_TIMEOUT, 0);
      finish_phase("timed out before reset");
      set_rr_timeout(0);
      waiting = draw_page(nominal, LADDER_RUNGS - 1, 1, 1);
      tb_page_hold(waiting, 1);
      submit_recover(waiting, nominal, LADDER_RUNGS - 1, 2, handle, tag);
      wait_requests(waiting, 1);
      old_epoch = epoch;
      safe_reset();
      recover_jobs.delete();
      tb_page_retire(late);
      tb_page_retire(waiting);
      $display("[%0d] reset with a ladder waiting, %0d buffers taken back", cycle, tb_rr_reclaim());
      $fflush();

      // New epoch, after which the old answers arrive and are dropped
      recover_start(default_setup(), codes, 3000);
      set_epoch(old_epoch + 1);
      tb_page_hold(waiting, 0);
      for (int i = 0; i < count_of(4, 2); i++) begin
        int page;
        page = draw_page(nominal, LADDER_RUNGS - 1, i % 3, 1);
        submit_recover(page, nominal, LADDER_RUNGS - 1, i % RINGS, handle, tag);
      end
      finish_phase("after reset");
      wait_responses(late, 1);
      wait_responses(waiting, 1);
      expect_stale(0, 2);
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // 32 waiting entries full, decodes running, a 33rd ladder waits

    task automatic test_recover_many();
      int codes[$];
      int pages[$];
      int handle;
      int tag;
      int long_code;
      int first;
      int requesting;
      int released;
      int tags[$];
      mem_random();
      recover_codes(codes);
      long_code = tb_code_derive(nominal, 0, count_of(63, 24), -1, -1);
      codes.push_back(long_code);
      recover_start(default_setup(), codes);

      for (int i = 0; i < 33; i++) begin
        pages.push_back(draw_page(nominal, LADDER_RUNGS - 1, i % 2, 1));
        tb_page_hold(pages[i], 1);
      end
      first = pages[0];
      for (int i = 0; i < 3; i++) begin
        handle = make_hopeless(long_code, 32);
        submit_job(i % RINGS, handle, long_code, 0, 0);
      end
      foreach (pages[i]) begin
        submit_recover(pages[i], nominal, LADDER_RUNGS - 1, i % RINGS, handle, tag);
        tags.push_back(tag);
      end

      // Exactly 32 ladders request while every answer is held
      for (int i = 0; i < 30000 && tb_pages_requesting(first, 33) < 32; i++) @(vif.cb);
      wait_cycles(3000);
      requesting = tb_pages_requesting(first, 33);
      $display("[%0d] %0d of 33 ladders have requested", cycle, requesting);
      $fflush();
      if (requesting != 32) fail($sformatf("%0d ladders requested with 32 waiting entries", requesting));
      cover_hit("33rd RECOVER waits for an entry");

      // One ladder finishing lets the 33rd request. Its attempt queues behind
      // the hopeless decodes, so the bound runs from its record on.
      released = -1;
      foreach (pages[i]) begin
        if (released < 0 && tb_page_requests(pages[i]) > 0) released = i;
      end
      tb_page_hold(pages[released], 0);
      for (int i = 0; i < 400000 && recover_jobs.exists(tags[released]); i++) @(vif.cb);
      if (recover_jobs.exists(tags[released]))
        fail($sformatf("the released ladder tag 0x%04h never completed", tags[released]));
      $display("[%0d] released ladder tag 0x%04h completed, %0d ladders have requested", cycle, tags[released],
               tb_pages_requesting(first, 33));
      $fflush();
      for (int i = 0; i < 4000 && tb_pages_requesting(first, 33) < 33; i++) @(vif.cb);
      if (tb_pages_requesting(first, 33) != 33) fail("the 33rd ladder never requested after an entry came free");
      foreach (pages[i]) tb_page_hold(pages[i], 0);
      finish_phase("33 ladders");
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // An abort, a re-read error and a stale error response, each timed into
    // a running soft decode

    // Wait for the job's attempt on the given reads to reach a core, and return
    // the core and its finished frame count at that point
    task automatic wait_soft_dispatch(int page, int handle, int reads, output int core, output int frames);
      longint answered;
      wait_responses(page, reads);
      answered = longint'(cycle);
      for (int i = 0; i < 200000 && tb_job_dispatch_cycle(handle) <= answered; i++) @(vif.cb);
      if (tb_job_dispatch_cycle(handle) <= answered) fail($sformatf("job %0d never reached a core", handle));
      core = tb_job_core(handle);
      if (core < 0 || core >= CORES_MAX) core = 0;
      frames = core_frames[core];
      $display("[%0d] attempt on %0d reads dispatched to core %0d", cycle, reads, core);
      $fflush();
    endtask

    // The core has finished no frame since the dispatch, so the event landed mid decode.
    function automatic void expect_mid_decode(int core, int frames, string what);
      if (core_frames[core] != frames || !core_busy_now[core])
        fail($sformatf("%s landed after the soft decode had ended", what));
      else cover_hit($sformatf("%s mid soft decode", what));
    endfunction

    task automatic test_recover_mid_soft();
      int codes[$];
      int handle;
      int other_handle;
      int tag;
      int decoding;
      int other;
      int core;
      int frames;
      int answered;
      int stale;
      mem_random();
      recover_codes(codes);
      recover_start(default_setup(), codes);

      // Abort while rung 1 decodes, after its reads have loaded
      rreg_read("RR_STALE", stale);
      decoding = draw_page(nominal, LADDER_RUNGS - 1, 3, 1);
      submit_recover(decoding, nominal, LADDER_RUNGS - 1, 0, handle, tag, 1 << STATUS_ABORTED, 0);
      recover_jobs[tag].abort_rung = 1;
      wait_soft_dispatch(decoding, handle, 2, core, frames);

      // Abort sooner in the short form, because its rung of eight iterations ends
      // 3,576 cycles after dispatch in the large build, inside the full
      // form's window of 2,500 to 4,000 cycles.
      wait_cycles(short_form ? between(1000, 2000) : between(2500, 4000));
      expect_mid_decode(core, frames, "abort");
      reg_write("ABORT", tag);
      finish_phase("abort mid soft decode");
      if (tb_page_requests(decoding) != 2)
        fail($sformatf("the aborted ladder requested %0d reads, its rung 1 needs 2", tb_page_requests(decoding)));

      // Another ladder's read fails
      decoding = draw_page(nominal, LADDER_RUNGS - 1, 2, 1);
      other = draw_page(nominal, LADDER_RUNGS - 1, 0, 1);
      tb_page_error_on(other, 0);
      tb_page_hold(other, 1);
      submit_recover(decoding, nominal, LADDER_RUNGS - 1, 1, handle, tag);
      submit_recover(other, nominal, LADDER_RUNGS - 1, 2, other_handle, tag, 0, 0, RR_ERROR, 0);
      wait_requests(other, 1);
      wait_soft_dispatch(decoding, handle, 2, core, frames);
      wait_cycles(between(1500, 3000));
      answered = flash_errors;
      tb_page_hold(other, 0);
      for (int i = 0; i < 4000 && flash_errors == answered; i++) @(vif.cb);
      expect_mid_decode(core, frames, "re-read error");
      finish_phase("re-read error mid soft decode");

      // A timed-out read is answered with an error while rung 1 decodes
      set_rr_timeout(1500);
      other = draw_page(nominal, LADDER_RUNGS - 1, 0, 1);
      tb_page_error_on(other, 0);
      tb_page_hold(other, 1);
      submit_recover(other, nominal, LADDER_RUNGS - 1, 3, other_handle, tag, 0, 0, RR_TIMEOUT, 0);
      finish_phase("timed out");
      set_rr_timeout(0);
      decoding = draw_page(nominal, LADDER_RUNGS - 1, 2, 1);
      submit_recover(decoding, nominal, LADDER_RUNGS - 1, 0, handle, tag);
      wait_soft_dispatch(decoding, handle, 2, core, frames);
      wait_cycles(between(1500, 3000));
      answered = flash_errors;
      tb_page_hold(other, 0);
      for (int i = 0; i < 4000 && flash_errors == answered; i++) @(vif.cb);
      expect_mid_decode(core, frames, "stale error response");
      expect_stale(stale, 1);
      finish_phase("stale error mid soft decode");

      // Later ladders run normally
      for (int rung = 0; rung < 3; rung++)
        submit_recover(draw_page(nominal, LADDER_RUNGS - 1, rung, 1), nominal, LADDER_RUNGS - 1, rung, handle, tag);
      finish_phase("after the mid-decode events");
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // An abort and a load read error meeting in a RECOVER attempt

    // The attempt of the rung loads read `read` from a buffer that answers
    // SLVERR. The flash model arms the range when it presents that read's
    // answer, before the subsystem can take the address.
    task automatic recover_abort_meets_error(bit abort_first, int rung, int read, int ring);
      int page;
      int handle;
      int tag;
      int follower;
      int core;
      int bytes;
      bytes = tb_code_frame_bytes(nominal);
      page = draw_page(nominal, LADDER_RUNGS - 1, 2, 1);
      clear_errors();
      read_errors_given = 0;
      read_error_beats = 0;
      flash_fail_page = page;
      flash_fail_read = read;
      flash_fail_bytes = bytes;
      flash_fail_hold = abort_first;
      flash_fail_addr = 0;
      submit_recover(page, nominal, LADDER_RUNGS - 1, ring, handle, tag, 1 << STATUS_AXI_ERROR, 0);
      recover_jobs[tag].error_rung = rung;
      watch_tag = tag;
      watch_count = 0;
      $display("[%0d] RECOVER tag 0x%04h: rung %0d loads read %0d from a failing buffer, %s", cycle, tag, rung, read,
               abort_first ? "abort, then SLVERR" : "SLVERR, then abort");
      $fflush();

      // The failing read is answered once the rungs below have run
      for (int i = 0; i < 200000 && flash_fail_addr == 0; i++) @(vif.cb);
      if (flash_fail_addr == 0) fail($sformatf("tag 0x%04h: read %0d was never answered", tag, read));
      abort_meets_read_error(handle, tag, abort_first, flash_fail_addr, bytes, ring, follower, core);
      finish_phase(abort_first ? "abort before the read error" : "read error before the abort");
      flash_fail_page = -1;
      clear_errors();
      if (read_error_beats == 0) fail("no SLVERR beat was handed over");
      expect_axi_error_record(tag, ring, rung);
      watch_tag = -1;
      if (tb_page_requests(page) != tb_ladder_reads(rung))
        fail($sformatf("tag 0x%04h: %0d re-reads requested, an AXI_ERROR at rung %0d ends the ladder after %0d",
                       tag, tb_page_requests(page), rung, tb_ladder_reads(rung)));
      for (int i = 0; i < 2000 && tb_rr_held() != 0; i++) @(vif.cb);
      if (tb_rr_held() != 0) fail($sformatf("tag 0x%04h: %0d re-read buffers still held after its record", tag,
                                            tb_rr_held()));

      // The next job on the same core sees none of the drained beats
      if (!follower_on_core(follower, core)) decode_on_core(core, ring, "after the drained load");
    endtask

    task automatic test_abort_slverr_recover();
      int codes[$];
      int handle;
      int tag;
      mem_fast();
      clear_errors();
      release_reads();
      recover_codes(codes);
      recover_start(default_setup(), codes);

      // Rung 1 fails on its new read, and in the full form rung 0 on its only read
      for (int order = 0; order < 2; order++) recover_abort_meets_error(order == 0, 1, 1, order);
      if (!short_form) for (int order = 0; order < 2; order++) recover_abort_meets_error(order == 0, 0, 0, 2 + order);

      // Later ladders run normally
      for (int rung = 0; rung < 2; rung++)
        submit_recover(draw_page(nominal, LADDER_RUNGS - 1, rung, 1), nominal, LADDER_RUNGS - 1, rung, handle, tag);
      finish_phase("after the failed loads");
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // An abort meeting a re-read error or timeout of one ladder

    // Stop the completion writer on the next record, a decode's
    task automatic stall_writer();
      int handle;
      clear_errors();
      set_write_error(0, cq_base + 16 * cq_head, 16);
      write_errors_given = 0;
      submit_decode(nominal, 0, 3, 32, 32, handle);
      poll("STATUS", tb_const("STATUS_CQ_STALLED"), tb_const("STATUS_CQ_STALLED"), 8000);
    endtask

    // Queue the records of invalid descriptors behind the stopped writer until
    // the record path is full and fetching stops
    task automatic fill_records(int count);
      int handle;
      int fetched;
      int head;
      int first_head[RINGS];
      for (int r = 0; r < RINGS; r++) reg_read("SQ_HEAD", first_head[r], r);
      for (int i = 0; i < count; i++) begin
        handle = tb_job_invalid(nominal, slot_of(nominal));
        submit(i % RINGS, handle, 0, slot_of(nominal), new_tag(), 1 << STATUS_ABORTED, 0);
      end
      for (int r = 0; r < RINGS; r++) ring_doorbell(r);
      wait_cycles(600);
      fetched = 0;
      for (int r = 0; r < RINGS; r++) begin
        reg_read("SQ_HEAD", head, r);
        fetched += (head - first_head[r] + (1 << sq_log[r])) % (1 << sq_log[r]);
      end
      $display("[%0d] %0d of %0d descriptors fetched behind the stopped writer", cycle, fetched, count);
      $fflush();
    endtask

    task automatic retry_writer();
      clear_errors();
      reg_write("ERR_STATUS", tb_const("ERR_CPL"));
      reg_write("CQ_ERROR", tb_const("CQ_ERROR_RETRY"));
    endtask

    // Rung 0's only read fails or times out before or after the abort. An
    // error or timeout that comes first ends the ladder while the completion
    // writer is stopped and 40 records queue behind it, so the failure waits
    // for the record path when ABORT is written. An abort that comes first
    // leaves the answer or the timeout nothing to end.
    task automatic recover_abort_meets_failure(bit abort_first, bit timeout, int ring);
      int page;
      int handle;
      int tag;
      int stale;
      int flags;
      int timeout_cycles;
      longint requested;
      string failure;
      string label;
      flags = timeout ? RR_TIMEOUT : RR_ERROR;
      failure = timeout ? "timeout" : "re-read error";
      label = abort_first ? {"abort, then ", failure} : {failure, ", then abort"};
      timeout_cycles = abort_first ? 400 : 2000;
      rreg_read("RR_STALE", stale);
      if (timeout) set_rr_timeout(timeout_cycles);
      page = draw_page(nominal, LADDER_RUNGS - 1, 0, 1);
      if (!timeout) tb_page_error_on(page, 0);
      tb_page_hold(page, 1);
      if (!abort_first) stall_writer();
      if (abort_first) begin
        submit_recover(page, nominal, LADDER_RUNGS - 1, ring, handle, tag, 1 << STATUS_ABORTED, 0);
        recover_jobs[tag].abort_rung = 0;
      end else begin
        submit_recover(page, nominal, LADDER_RUNGS - 1, ring, handle, tag, 0, 0, flags, 0);
      end
      $display("[%0d] RECOVER tag 0x%04h: %s", cycle, tag, label);
      $fflush();
      wait_requests(page, 1);
      requested = longint'(cycle);

      // Bring the first event to the job
      if (abort_first) begin
        wait_cycles(100);
        reg_write("ABORT", tag);
        finish_phase($sformatf("%s, aborted", label));
        if (timeout) wait_cycles(1000);
        tb_page_hold(page, 0);
        wait_responses(page, 1);
        expect_stale(stale, 1);
      end else begin
        fill_records(40);
        if (timeout) begin
          while (longint'(cycle) < requested + timeout_cycles + TIMEOUT_SLACK + 100) @(vif.cb);
        end else begin
          tb_page_hold(page, 0);
          wait_responses(page, 1);
          wait_cycles(100);
        end
        if (outstanding != 42)
          fail($sformatf("%0d jobs outstanding behind the stopped writer, expected 42", outstanding));
        reg_write("ABORT", tag);
        wait_cycles(100);
        retry_writer();
        finish_phase($sformatf("%s, record written", label));
        if (timeout) begin
          tb_page_hold(page, 0);
          wait_responses(page, 1);
          expect_stale(stale, 1);
        end
      end
      if (timeout) set_rr_timeout(0);
      if (tb_page_requests(page) != 1)
        fail($sformatf("tag 0x%04h: %0d re-reads requested, its ladder ended on read 0", tag, tb_page_requests(page)));
      cover_hit({"RECOVER ", label});
    endtask

    task automatic test_recover_abort_error();
      int codes[$];
      int handle;
      int tag;
      mem_random();
      recover_codes(codes);
      recover_start(default_setup(), codes);
      for (int order = 0; order < 4; order++) recover_abort_meets_failure(order < 2, order % 2 == 1, order);

      // Later ladders run normally
      for (int rung = 0; rung < count_of(2, 1); rung++)
        submit_recover(draw_page(nominal, LADDER_RUNGS - 1, rung, 1), nominal, LADDER_RUNGS - 1, rung, handle, tag);
      finish_phase("after the ended ladders");
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Tables in use refuse writes

    task automatic test_table_busy();
      int codes[$];
      int sets[$];
      int handle;
      int tag;
      int page;
      int value;
      int status;
      mem_fast();
      recover_codes(codes);
      sets = '{0, -8, 8, -16};
      tb_soft_table(13, 4, pack_sets(sets), 420, 0, LLR_SCALE_TENTHS);
      recover_start(default_setup(), codes);

      // Table of a loading DECODE_SOFT
      mem_cfg.read_latency_min = 1500;
      mem_cfg.read_latency_max = 2000;
      handle = tb_soft_job(nominal, slot_of(nominal), 4, pack_sets(sets), 13, 420, 0, 32, 0, 32);
      submit_full(0, handle, tb_const("OP_DECODE_SOFT"), slot_of(nominal), new_tag(), 0, 4, 13, 0, -1,
                  tb_soft_stride());
      for (int i = 0; i < 200; i++) begin
        rreg_read("LLR_BUSY", value);
        if (value[13]) break;
        wait_cycles(8);
      end
      if (!value[13]) fail($sformatf("LLR_BUSY reads 0x%08h while a job uses table 13", value));
      axil.write_expect(tb_reg("LLR_TABLE", 26), 32'h0101_0101, RESP_SLVERR);
      axil.read(tb_reg("LLR_TABLE", 26), value);
      if ((value & 32'h3F3F_3F3F) != tb_llr_word(13, 0)) fail("a refused LLR table write changed the table");
      axil.write_expect(tb_reg("LLR_TABLE", 28), tb_llr_word(14, 0), RESP_OKAY);
      mem_fast();
      finish_phase("LLR table in use");
      rreg_read("LLR_BUSY", value);
      if (value != 0) fail($sformatf("LLR_BUSY reads 0x%08h with no job", value));
      axil.write_expect(tb_reg("LLR_TABLE", 26), tb_llr_word(13, 0), RESP_OKAY);

      // The ladder, its tables and RR_EPOCH while a RECOVER waits
      page = draw_page(nominal, 2, 1, 1);
      tb_page_hold(page, 1);
      submit_recover(page, nominal, 2, 1, handle, tag);
      wait_requests(page, 1);
      rreg_read("LADDER_STATUS", status);
      if ((status & 16'h10) == 0) fail($sformatf("LADDER_STATUS 0x%08h lacks BUSY with a RECOVER job", status));
      axil.write_expect(tb_rreg("LADDER_COMMIT", 0), 1, RESP_SLVERR);
      rreg_read("LADDER_STATUS", status);
      if (((status >> 8) & 7) != LADDER_ERROR_BUSY || ((status >> 12) & 7) != 0 || (status & 7) != LADDER_RUNGS)
        fail($sformatf("LADDER_STATUS reads 0x%08h after a commit while busy", status));
      axil.write_expect(tb_reg("RR_EPOCH", 0), (epoch + 1) & 15, RESP_SLVERR);
      reg_read("RR_EPOCH", value);
      if (value != epoch) fail("a refused RR_EPOCH write changed it");
      rreg_read("LLR_BUSY", value);
      if (!value[LADDER_TABLE_BASE+1] || !value[LADDER_TABLE_BASE+2] || value[LADDER_TABLE_BASE+3])
        fail($sformatf("LLR_BUSY reads 0x%08h for a ladder ending at rung 2", value));
      axil.write_expect(tb_reg("LLR_TABLE", 2 * (LADDER_TABLE_BASE + 2)), 0, RESP_SLVERR);
      tb_page_hold(page, 0);
      finish_phase("ladder in use");

      // Free again, and malformed ladders are refused with their cause
      load_ladder();
      set_epoch(epoch + 1);
      for (int bad = 0; bad < 3; bad++) begin
        for (int k = 0; k < 7; k++) axil.write(tb_rreg("LADDER_STG_RUNG", k), (k + 1) | (5 << 8));
        case (bad)
          0: axil.write(tb_rreg("LADDER_STG_RUNG", 0), 2);
          1: axil.write(tb_rreg("LADDER_STG_RUNG", 2), 2);
          default: axil.write(tb_rreg("LADDER_STG_RUNG", 3), 8);
        endcase
        axil.write_expect(tb_rreg("LADDER_COMMIT", 0), 1, RESP_SLVERR);
        rreg_read("LADDER_STATUS", status);
        if (((status >> 8) & 7) != bad + 1 || ((status >> 12) & 7) != (bad == 0 ? 0 : bad + 1) ||
            (status & 7) != LADDER_RUNGS)
          fail($sformatf("LADDER_STATUS reads 0x%08h after malformed ladder %0d", status, bad));
        rreg_read("LADDER_RUNG", value, 1);
        if ((value & 15) != tb_ladder_reads(1)) fail("a refused ladder commit changed the active ladder");
      end
      load_ladder();
      page = draw_page(nominal, LADDER_RUNGS - 1, 1, 1);
      submit_recover(page, nominal, LADDER_RUNGS - 1, 2, handle, tag);
      finish_phase("after refusals");
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // Every rung of a ladder answered just inside its timeout

    task automatic test_recover_timeouts();
      int codes[$];
      int handle;
      int tag;
      int page;
      int timeout;
      int margin;
      longint least;
      mem_random();
      recover_codes(codes);
      timeout = 1500;
      margin = 16;
      recover_start(default_setup(), codes, timeout);

      // Answer every read margin cycles before its timeout, accept every request at once
      flash_latency_min = timeout - margin;
      flash_latency_max = timeout - margin;
      flash_req_ready_pct = 100;
      flash_in_order = 1;
      page = draw_page(nominal, LADDER_RUNGS - 1, LADDER_RUNGS - 1, 1);
      bound_checked = 0;
      submit_recover(page, nominal, LADDER_RUNGS - 1, 0, handle, tag);
      $display("[%0d] RECOVER tag 0x%04h: every read answered %0d cycles after it is accepted, RR_TIMEOUT %0d, model ends at rung %0d with status %0d",
               cycle, tag, timeout - margin, timeout, tb_page_reach_rung(page), tb_page_reach_status(page));
      $fflush();
      finish_phase("answers at the timeout");

      // The record came once, from the model, at the ladder bound and after every rung's wait
      least = longint'(LADDER_RUNGS) * longint'(timeout - margin);
      if (bound_checked != 1) fail("the RECOVER record was not checked against the ladder bound");
      if (last_elapsed < least)
        fail($sformatf("record %0d cycles after submission, before the %0d cycles of seven answered waits", last_elapsed,
                       least));
      if (tb_page_requests(page) != tb_ladder_reads(LADDER_RUNGS - 1))
        fail($sformatf("%0d re-reads requested, the last rung needs %0d", tb_page_requests(page),
                       tb_ladder_reads(LADDER_RUNGS - 1)));
      $display("[%0d] ladder bound: record %0d cycles after submission, at least %0d waited, bound %0d", cycle,
               last_elapsed, least, last_bound);
      $fflush();
      flash_latency_min = 20;
      flash_latency_max = 400;
      flash_req_ready_pct = 70;
      flash_in_order = 0;
      check_flash_quiet();
      check_quiet();
    endtask

    // ------------------------------------------------------------------
    // An abort at the end of a RECOVER attempt

    longint attempt_verdict;
    longint attempt_result;
    int     attempt_lead;
    int     attempt_hits        [ATTEMPT_WINDOWS];
    int     attempt_aborted;
    int     attempt_normal;

    function automatic string window_name(int window);
      case (window)
        WINDOW_BEFORE_VERDICT: return "before the verdict";
        WINDOW_BEFORE_RESULT: return "after the verdict and before the result";
        default: return "with or after the result";
      endcase
    endfunction

    // Rung 0 hard, rung 1 on three reads, and no rung 2 (LENGTH 2)
    function automatic void define_attempt_ladder();
      int sets[$];
      sets = '{0, -8, -16};
      tb_ladder_clear();
      foreach (sets[r]) tb_ladder_thresh(r, sets[r] & 8'hFF);
      tb_soft_table(ATTEMPT_TABLE, 3, pack_sets(sets), LADDER_SIGMA, ATTEMPT_DRIFT, LLR_SCALE_TENTHS);
      tb_ladder_rung(0, 1, 0);
      tb_ladder_rung(1, 3, ATTEMPT_TABLE);
    endfunction

    // A page whose rung 0 ends UNCORRECTABLE, its rung 1 ending as preferred when the draw allows
    function automatic int attempt_page(int code, bit prefer_ok);
      int page;
      for (int pass = 0; pass < 2; pass++) begin
        page = tb_page_search(code, 1, 1, pass == 0 ? prefer_ok : !prefer_ok, LADDER_SIGMA, ATTEMPT_DRIFT,
                              ATTEMPT_DRIFT, PAGE_TRIES);
        if (page >= 0) return page;
      end
      fail("no page drawn ends its rung 0 attempt UNCORRECTABLE");
      return tb_page_new(code, LADDER_SIGMA, ATTEMPT_DRIFT);
    endfunction

    // One RECOVER whose rung 0 attempt ends UNCORRECTABLE, aborted with its
    // handshake aim cycles after the attempt reached a core, or not aborted
    // when aim is negative. The run without an abort measures when the core
    // takes its verdict and returns its result.
    task automatic attempt_trial(int code, int trial, longint aim);
      int page;
      int handle;
      int tag;
      int core;
      int frames;
      int accept;
      int stale_before;
      int stale_after;
      int stale;
      int late_offers;
      int late_answers;
      int added_answers;
      int window;
      bit abort;
      bit rung_known;
      bit added_before;
      longint dispatched;
      longint verdict;
      longint result;
      longint handshake;
      longint response;
      longint effect;
      longint verdict_at;
      longint next_dispatch;
      longint last_beat;
      longint start;
      record_t record;

      abort = aim >= 0;
      page = attempt_page(code, trial % 2);
      rreg_read("RR_STALE", stale_before);
      accept = abort ? (1 << STATUS_ABORTED) | (1 << tb_page_reach_status(page)) : 0;
      follow_job(page, 0, 0, BUFFER_BYTES);
      submit_recover(page, code, 1, trial % RINGS, handle, tag, accept);
      follow_dst_lo = tb_job_dst(handle);
      follow_dst_hi = follow_dst_lo + tb_job_dst_bytes(handle);
      watch_tag = tag;
      watch_count = 0;

      // Rung 0's attempt in its core
      for (int i = 0; i < 40000 && tb_job_dispatch_cycle(handle) < 0; i++) @(vif.cb);
      dispatched = tb_job_dispatch_cycle(handle);
      if (dispatched < 0) begin
        fail($sformatf("trial %0d: rung 0 of tag 0x%04h never reached a core", trial, tag));
        finish_phase("attempt never dispatched");
        return;
      end
      core = tb_job_core(handle);
      frames = core_frames[core];

      // Watch the core's verdict and result while the abort is written
      verdict = -1;
      result = -1;
      handshake = -1;
      response = -1;
      fork
        begin
          bit busy_seen;
          busy_seen = 0;
          for (int i = 0; i < 200000 && result < 0; i++) begin
            if (verdict < 0 && core_frames[core] > frames) verdict = longint'(core_frame_cycle[core][frames]);
            if (core_busy_now[core]) busy_seen = 1;
            else if (busy_seen) result = longint'(cycle);
            @(vif.cb);
          end
        end
        if (abort) begin
          while (longint'(cycle) + longint'(attempt_lead) < dispatched + aim) @(vif.cb);
          start = longint'(cycle);
          timed_reg_write("ABORT", tag, handshake, response);
          if (handshake > start) attempt_lead = int'(handshake - start);
        end
      join
      finish_phase($sformatf("trial %0d", trial));

      // Every request answered and every buffer back before RR_STALE is read
      for (int i = 0; i < 4000 && tb_page_responses(page) + tb_page_errors(page) < tb_page_requests(page); i++)
        @(vif.cb);
      for (int i = 0; i < 2000 && tb_rr_held() != 0; i++) @(vif.cb);
      if (tb_rr_held() != 0)
        fail($sformatf("trial %0d: %0d re-read buffers still held after the record", trial, tb_rr_held()));
      wait_cycles(16);
      rreg_read("RR_STALE", stale_after);
      stale = stale_after - stale_before;
      record = watch_record;
      watch_tag = -1;
      if (watch_count != 1) begin
        fail($sformatf("trial %0d: %0d records for tag 0x%04h", trial, watch_count, tag));
        return;
      end

      // The later attempt's dispatch and its last source beat
      next_dispatch = tb_job_dispatch_cycle(handle) > dispatched ? tb_job_dispatch_cycle(handle) : -1;
      last_beat = -1;
      if (next_dispatch >= 0) foreach (follow_source_beats[i]) if (follow_source_beats[i] >= next_dispatch)
        last_beat = follow_source_beats[i];
      if (verdict < 0 && !abort) fail($sformatf("trial %0d: no verdict seen from core %0d", trial, core));

      if (!abort) begin
        attempt_verdict = verdict - dispatched;
        attempt_result = result - dispatched;
        $display("[%0d] trial %0d without an abort: status %0d rung %0d, verdict %0d and result %0d cycles after rung 0 reached core %0d",
                 cycle, trial, record.status, record.rung, attempt_verdict, attempt_result, core);
        if (stale != 0) fail($sformatf("trial %0d: RR_STALE rose by %0d without an abort", trial, stale));
        if (attempt_result <= attempt_verdict)
          fail($sformatf("trial %0d: result %0d cycles after the verdict", trial, attempt_result - attempt_verdict));
        $fflush();
        return;
      end

      // Window of the abort's effect cycle against the rung 0 attempt
      effect = handshake + 1;
      verdict_at = verdict >= 0 ? verdict : dispatched + attempt_verdict;
      window = effect < verdict_at ? WINDOW_BEFORE_VERDICT :
          (result < 0 || effect < result) ? WINDOW_BEFORE_RESULT : WINDOW_AFTER_RESULT;
      attempt_hits[window]++;
      late_offers = 0;
      late_answers = 0;
      added_answers = 0;
      added_before = 0;
      foreach (follow_offer_cycles[i]) if (follow_offer_cycles[i] > response) late_offers++;
      foreach (follow_response_cycles[i]) begin
        if (follow_response_cycles[i] > response) late_answers++;
        if (follow_response_reads[i] != 0) added_answers++;
      end
      foreach (follow_accept_cycles[i]) if (follow_accept_reads[i] != 0 && follow_accept_cycles[i] < handshake)
        added_before = 1;
      $display("[%0d] trial %0d: abort effect %0d cycles after rung 0 reached core %0d (verdict %0d, result %0d), %s; response at %0d, status %0d rung %0d, %0d requests offered and %0d answers after the response, RR_STALE +%0d",
               cycle, trial, effect - dispatched, core, verdict_at - dispatched,
               result < 0 ? -1 : result - dispatched, window_name(window), response - dispatched, record.status,
               record.rung, late_offers, late_answers, stale);
      $fflush();

      if (record.status == STATUS_ABORTED) begin
        attempt_aborted++;

        // Nothing requested after the response, and every later answer dropped as stale
        if (late_offers != 0)
          fail($sformatf("trial %0d: ABORTED job offered %0d re-read requests after the abort response", trial,
                         late_offers));
        if (stale < late_answers || stale > added_answers)
          fail($sformatf("trial %0d: RR_STALE rose by %0d, with %0d answers after the abort response and %0d answers to added reads",
                         trial, stale, late_answers, added_answers));
        if (follow_first_write >= 0 && follow_first_write < handshake)
          fail($sformatf("trial %0d: ABORTED although its first output write came %0d cycles before the abort handshake",
                         trial, handshake - follow_first_write));

        // The rung it had reached, where the ports tell
        rung_known = window == WINDOW_BEFORE_VERDICT || added_before;
        if (rung_known && record.rung != (added_before ? 1 : 0))
          fail($sformatf("trial %0d: ABORTED at rung %0d, expected %0d", trial, record.rung, added_before ? 1 : 0));
      end else begin
        attempt_normal++;

        // The job's own end needs the abort response at or after the last attempt's last source beat
        if (last_beat < 0)
          fail($sformatf("trial %0d: status %0d rung %0d, although no later attempt read its source", trial,
                         record.status, record.rung));
        else if (response < last_beat)
          fail($sformatf("trial %0d: status %0d rung %0d, although the abort response came %0d cycles before the last source beat of the rung 1 attempt",
                         trial, record.status, record.rung, last_beat - response));
        if (stale != 0)
          fail($sformatf("trial %0d: RR_STALE rose by %0d for a job that kept its own record", trial, stale));
      end
    endtask

    task automatic test_abort_attempt_end();
      int codes[$];
      int code;
      int trials;
      int early;
      int middle;
      int late;
      int trial;
      longint span;

      // Fixed memory and flash timing, so every attempt runs to the same cycle
      mem_fast();
      mem_cfg.read_latency_min = ATTEMPT_LATENCY;
      mem_cfg.read_latency_max = ATTEMPT_LATENCY;
      mem_cfg.write_latency_min = ATTEMPT_LATENCY;
      mem_cfg.write_latency_max = ATTEMPT_LATENCY;
      flash_latency_min = ATTEMPT_ANSWER;
      flash_latency_max = ATTEMPT_ANSWER;
      flash_req_ready_pct = 100;
      flash_release_ready_pct = 100;
      flash_in_order = 1;

      // Slot of the dc 12, Z 16 code with ITER_LIMIT 2, and the two-rung ladder
      code = tb_code_find("dc12_z16_short");
      if (code < 0) begin
        fail("the test codes hold no dc12_z16_short code");
        return;
      end
      code = tb_code_derive(code, 0, ATTEMPT_ITER_LIMIT, -1, -1);
      codes = '{code};
      define_attempt_ladder();
      start(default_setup(), codes);
      load_ladder(2);
      set_rr_timeout(0);
      reg_read("RR_EPOCH", epoch);
      tb_rr_epoch(epoch);
      tb_rr_pool(POOL_BUFFERS, BUFFER_BYTES);
      flash_enabled = 1;
      attempt_lead = 2;
      attempt_hits = '{0, 0, 0};
      attempt_aborted = 0;
      attempt_normal = 0;

      // Measure the attempt without an abort
      attempt_trial(code, 0, -1);
      span = attempt_result - attempt_verdict;
      if (span < 1) begin
        fail("no cycle between the verdict and the result to aim at");
        span = 1;
      end

      // Sweep the abort's effect cycle over the attempt's end: a quarter of the
      // trials before the verdict, half up to the result, the rest after it
      trials = count_of(24, 8);
      early = trials / 4;
      middle = trials / 2;
      late = trials - early - middle;
      trial = 1;
      for (int k = 0; k < early; k++)
        attempt_trial(code, trial++, attempt_verdict - 2 - longint'(ATTEMPT_STEP * k));
      for (int k = 0; k < middle; k++)
        attempt_trial(code, trial++, attempt_verdict - 1 + span * longint'(k) / longint'(middle));
      for (int k = 0; k < late; k++)
        attempt_trial(code, trial++, attempt_result - 1 + longint'(ATTEMPT_STEP * k));

      $display("[%0d] abort at the attempt's end: %0d trials, %0d %s, %0d %s, %0d %s; %0d ABORTED, %0d kept the job's own record",
               cycle, trials, attempt_hits[0], window_name(0), attempt_hits[1], window_name(1), attempt_hits[2],
               window_name(2), attempt_aborted, attempt_normal);
      $fflush();
      for (int w = 0; w < ATTEMPT_WINDOWS; w++) begin
        if (attempt_hits[w] == 0) fail($sformatf("no trial aborted %s", window_name(w)));
        else cover_hit($sformatf("RECOVER abort %s of an attempt", window_name(w)));
      end

      follow_page = -1;
      flash_latency_min = 20;
      flash_latency_max = 400;
      flash_req_ready_pct = 70;
      flash_release_ready_pct = 70;
      flash_in_order = 0;
      check_flash_quiet();
      check_quiet();
    endtask

  endclass

endpackage
