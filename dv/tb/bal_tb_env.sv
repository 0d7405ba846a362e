// Firmware model and scoreboard

package bal_tb_env_pkg;
  import bal_tb_pkg::*;
  import bal_tb_axil_pkg::*;

  import "DPI-C" function void tb_fer_seed(input int seed);

  localparam int unsigned RINGS = 4;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned STATUS_OK = 0;
  localparam int unsigned STATUS_UNCORRECTABLE = 1;
  localparam int unsigned STATUS_AXI_ERROR = 2;
  localparam int unsigned STATUS_ABORTED = 3;

  // Ladder bound terms in cycles: F for the doorbell and the fetch decision,
  // G per job for validation, dispatch and record queuing, V per attempt for
  // the load and output pipelines (seven reads of 36 beats, 192 generator
  // cycles, 36 output beats), S per rung for the sequencer, and the
  // iteration time as a multiple of the iteration target
  localparam longint BOUND_FETCH = 256;
  localparam longint BOUND_JOB = 16;
  localparam longint BOUND_ATTEMPT = 1024;
  localparam longint BOUND_RUNG = 32;
  localparam longint BOUND_ITERATION_FACTOR = 8;
  localparam longint ITERATION_TARGET_LARGE = 180;
  localparam longint ITERATION_TARGET_SMALL = 560;
  localparam longint BURST_BEATS = 16;
  localparam longint AXI_OUTSTANDING = 16;
  localparam longint BURST_BYTES = 512;
  localparam longint TIMEOUT_SLACK = 8;

  // Ladder bound work of one job
  typedef struct {
    longint bursts;
    longint cycles;
    longint reads;
    longint rungs;
  } bound_work_t;

  // Largest environment limits seen
  typedef struct {
    longint burst;
    longint answer;
    longint port;
    longint timeout;
    bit     timeout_off;
  } bound_limits_t;

  typedef struct {
    int            handle;
    int            tag;
    int            ring;
    int            accept;
    longint        submit_cycle;
    int            opcode;
    longint        order;
    bit            started;
    bit            reported;
    longint        elapsed;
    bound_work_t   own;
    bound_work_t   ahead;
    bound_limits_t limits;
  } pending_t;

  typedef struct {
    int tag;
    int status;
    int invalid;
    int phase;
    int iterations;
    int rung;
    int corrected;
    int zero_to_one;
    int one_to_zero;
    int ring;
    longint addr;
  } record_t;

  typedef struct {
    int sq_log[RINGS];
    int sq_weight[RINGS];
    int cq_log;
    int coalesce_count;
    int coalesce_time;
    int irq_enable;
  } setup_t;

  class bal_tb_env;
    virtual bal_tb_axil_if vif;
    bal_tb_axil            axil;
    bit                    is_large;
    string                 cases_dir;

    // Rings
    longint                sq_base          [RINGS];
    int                    sq_log           [RINGS];
    int                    sq_tail          [RINGS];
    int                    sq_head          [RINGS];
    longint                cq_base;
    int                    cq_log;
    int                    cq_head;
    bit                    cq_phase;
    bit                    cq_auto_ack;
    bit                    poll_enable;

    // Scoreboard
    pending_t              pending          [int]                     [$];
    int                    outstanding;
    int                    records_seen;
    int                    status_count     [4];
    longint                zero_to_one_total;
    longint                one_to_zero_total;
    longint                iterations_total;
    record_t               last_record;
    int                    last_handle;
    int                    slot_code        [SLOTS];
    int                    ring_region_ids  [$];
    int                    next_tag;
    int                    iteration_histogram[64];
    longint                first_submit_cycle;
    longint                last_record_cycle;

    // Ladder bound
    longint                bound_order;
    int                    bound_rr_timeout;
    bit                    bound_halt;
    bit                    bound_ring_stall;
    int                    bound_checked;
    longint                last_bound;
    longint                last_elapsed;
    real                   bound_ratio_max;
    int                    bound_ratio_tag;
    longint                bound_ratio_elapsed;
    longint                bound_ratio_bound;
    longint                bound_hold_cycles;

    function new(virtual bal_tb_axil_if vif, bit is_large, string cases_dir);
      this.vif = vif;
      this.is_large = is_large;
      this.cases_dir = cases_dir;
      axil = new(vif);
      cq_auto_ack = 1;
      poll_enable = 0;
      next_tag = 16'h0100;
      first_submit_cycle = -1;
      foreach (slot_code[s]) slot_code[s] = -1;
    endfunction

    // ------------------------------------------------------------------
    // Basic register access by name

    function automatic int reg_addr(string name, int index = 0);
      return tb_reg(name, index);
    endfunction

    task automatic reg_write(string name, int data, int index = 0);
      axil.write(reg_addr(name, index), data);
      bound_register(name, data);
    endtask

    task automatic reg_read(string name, output int data, input int index = 0);
      axil.read(reg_addr(name, index), data);
    endtask

    task automatic reg_write_expect(string name, int data, logic [1:0] resp, int index = 0);
      axil.write_expect(reg_addr(name, index), data, resp);
    endtask

    task automatic wait_cycles(int count);
      repeat (count) @(vif.cb);
    endtask

    // Poll a register until (value & mask) == expected
    task automatic poll(string name, int mask, int expected, int limit, input int index = 0);
      int value;
      for (int i = 0; i < limit; i++) begin
        reg_read(name, value, index);
        if ((value & mask) == expected) return;
        wait_cycles(16);
      end
      fail($sformatf("%s(%0d) & 0x%08h never reached 0x%08h (last 0x%08h)", name, index, mask, expected, value));
    endtask

    // ------------------------------------------------------------------
    // Reset

    task automatic reset_pulse(int cycles);
      @(negedge vif.clk);
      vif.rst_n <= 0;
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n <= 1;
    endtask

    // Forget every job in flight, as a reset discards them without a record
    function automatic void forget_all();
      foreach (pending[tag]) begin
        foreach (pending[tag][i]) tb_job_forget(pending[tag][i].handle);
      end
      pending.delete();
      outstanding = 0;
      bound_rr_timeout = 0;
      bound_ring_stall = 0;
      foreach (slot_code[s]) slot_code[s] = -1;
    endfunction

    // Halt, wait for idle, then reset, as the interface requires
    task automatic safe_reset();
      int ctrl;
      reg_read("CTRL", ctrl);
      reg_write("CTRL", ctrl | tb_const("CTRL_HALT"));
      poll("STATUS", tb_const("STATUS_IDLE"), tb_const("STATUS_IDLE"), 4000);
      poll_enable = 0;
      if (outstanding > 0) cover_hit("reset with jobs in flight");
      reset_pulse(between(2, 12));
      forget_all();
      foreach (ring_region_ids[i]) tb_region_disable(ring_region_ids[i]);
      ring_region_ids.delete();
    endtask

    // ------------------------------------------------------------------
    // Setup

    function automatic setup_t default_setup();
      setup_t cfg;
      foreach (cfg.sq_log[r]) begin
        cfg.sq_log[r] = 6;
        cfg.sq_weight[r] = 1 + r;
      end
      cfg.cq_log = 8;
      cfg.coalesce_count = 1;
      cfg.coalesce_time = 0;
      cfg.irq_enable = tb_const("IRQ_CPL") | tb_const("IRQ_ERR");
      return cfg;
    endfunction

    // Hard tables differ in magnitude so that the selected table matters. Table 31
    // has the largest magnitude, at which the nominal code converges fastest.
    function automatic void define_llr_tables();
      for (int t = 0; t < 32; t++) begin
        int magnitude;
        magnitude = t == 31 ? 31 : 16 + (t * 5) % 16;
        for (int e = 0; e < 8; e++) tb_llr_set(t, e, int'($urandom % 64) - 32);
        tb_llr_set(t, 0, magnitude);
        tb_llr_set(t, 1, -magnitude);
      end
    endfunction

    task automatic check_identity();
      int value;
      int expected;
      reg_read("ID", value);
      if (value != tb_const("ID_VALUE")) fail($sformatf("ID reads 0x%08h", value));
      reg_read("BUILD", value);
      expected = ((is_large ? 2 : 1) << tb_const("BUILD_CORES_SHIFT")) |
          ((is_large ? 16 : 4) << tb_const("BUILD_CNPS_SHIFT")) | (tb_nm() << tb_const("BUILD_NM_SHIFT")) |
          (is_large ? tb_const("BUILD_LARGE_MASK") : 0);
      if (value != expected) fail($sformatf("BUILD reads 0x%08h, expected 0x%08h", value, expected));
    endtask

    task automatic load_llr_tables();
      for (int t = 0; t < 32; t++) begin
        reg_write("LLR_TABLE", tb_llr_word(t, 0), 2 * t);
        reg_write("LLR_TABLE", tb_llr_word(t, 1), 2 * t + 1);
      end
    endtask

    task automatic stage_code(int code);
      int addr;
      int data;
      int word;
      int slot_commit;
      slot_commit = tb_reg("SLOT_COMMIT", 0);
      word = 0;
      while (tb_slot_word(code, 0, word, addr, data) != 0) begin
        if (addr != slot_commit) axil.write(addr, data);
        word++;
      end
    endtask

    task automatic load_slot(int slot, int code);
      stage_code(code);
      reg_write("SLOT_COMMIT", slot);
      slot_code[slot] = code;
    endtask

    task automatic setup_rings(setup_t cfg);
      int bytes;

      // Completion ring, cleared before its size is written
      cq_log = cfg.cq_log;
      bytes = 16 << cq_log;
      cq_base = tb_alloc_ring(bytes);
      tb_mem_fill(cq_base, bytes, 0);
      ring_region_ids.push_back(tb_region_ring(cq_base, bytes, 1));
      reg_write("CQ_BASE_LO", int'(cq_base[31:0]));
      reg_write("CQ_BASE_HI", int'(cq_base[63:32]));
      reg_write("CQ_SIZE", cq_log);
      cq_head = 0;
      cq_phase = 1;

      // Submission rings
      for (int r = 0; r < RINGS; r++) begin
        sq_log[r] = cfg.sq_log[r];
        sq_tail[r] = 0;
        sq_head[r] = 0;
        if (sq_log[r] == 0) continue;
        bytes = 64 << sq_log[r];
        sq_base[r] = tb_alloc_ring(bytes);
        ring_region_ids.push_back(tb_region_ring(sq_base[r], bytes, 0));
        reg_write("SQ_BASE_LO", int'(sq_base[r][31:0]), r);
        reg_write("SQ_BASE_HI", int'(sq_base[r][63:32]), r);
        reg_write("SQ_SIZE", sq_log[r], r);
        reg_write("SQ_WEIGHT", cfg.sq_weight[r], r);
      end

      reg_write("COAL_COUNT", cfg.coalesce_count);
      reg_write("COAL_TIME", cfg.coalesce_time);
      reg_write("IRQ_ENABLE", cfg.irq_enable);
    endtask

    // Bring the subsystem up with the listed codes in slots 0 onward
    task automatic setup(setup_t cfg, int codes[$]);
      int epoch;
      reg_write("CTRL", 0);
      check_identity();
      load_llr_tables();
      foreach (codes[i]) load_slot(i, codes[i]);
      setup_rings(cfg);

      // Move to another epoch, since a write of the current one is refused
      reg_read("RR_EPOCH", epoch);
      reg_write("RR_EPOCH", (epoch + 1 + int'($urandom % 15)) % 16);
      reg_write("CTRL", tb_const("CTRL_ENABLE"));
      records_seen = 0;
      status_count = '{0, 0, 0, 0};
      zero_to_one_total = 0;
      one_to_zero_total = 0;
      iterations_total = 0;
      poll_enable = 1;
    endtask

    // ------------------------------------------------------------------
    // Submission

    function automatic int new_tag();
      next_tag = (next_tag + 1) & 16'hFFFF;
      return next_tag;
    endfunction

    function automatic int slot_of(int code);
      foreach (slot_code[s]) if (slot_code[s] == code) return s;
      fail($sformatf("code %0d is in no slot", code));
      return 0;
    endfunction

    function automatic int ring_free(int ring);
      int size;
      size = 1 << sq_log[ring];
      return size - 1 - ((sq_tail[ring] - sq_head[ring] + size) % size);
    endfunction

    // Write one descriptor, waiting for room, and optionally ring the doorbell
    task automatic submit(int ring, int handle, int opcode, int slot, int tag, int accept, bit doorbell = 1,
                          int reads = 1, int llr_table = 0, int last_rung = 0);
      longint addr;
      pending_t entry;
      int tries;

      tries = 0;
      if (ring_free(ring) == 0) ring_doorbell(ring);
      while (ring_free(ring) == 0) begin
        int head;
        reg_read("SQ_HEAD", head, ring);
        sq_head[ring] = head;
        if (ring_free(ring) == 0) wait_cycles(32);
        if (++tries > 20000) begin
          fail($sformatf("submission ring %0d never drained", ring));
          return;
        end
      end
      addr = sq_base[ring] + 64 * sq_tail[ring];
      tb_desc_write(addr, opcode, slot, reads, tag, llr_table, 0, tb_job_src(handle), tb_job_dst(handle));
      tb_job_bind(handle, tag);
      tb_job_bind_ring(handle, ring, accept);
      entry = '{handle: handle, tag: tag, ring: ring, accept: accept, submit_cycle: longint'(cycle), opcode: opcode,
                order: bound_order++, started: 0, reported: 0, elapsed: 0,
                own: job_work(handle, opcode, reads, last_rung), ahead: '{0, 0, 0, 0}, limits: '{0, 0, 0, 0, 0}};
      pending[tag].push_back(entry);
      outstanding++;
      if (first_submit_cycle < 0) first_submit_cycle = longint'(cycle);
      sq_tail[ring] = (sq_tail[ring] + 1) % (1 << sq_log[ring]);
      if (doorbell) ring_doorbell(ring);
    endtask

    task automatic ring_doorbell(int ring);
      reg_write("SQ_TAIL", sq_tail[ring], ring);
      bound_start(ring);
    endtask

    task automatic submit_decode(int code, int ring, int errors, int src_align, int dst_align, output int handle,
                                 input int accept = 0, input bit doorbell = 1);
      int slot;
      slot = slot_of(code);
      handle = tb_job_decode(code, slot, errors, src_align, dst_align);
      submit(ring, handle, tb_const("OP_DECODE_HARD"), slot, new_tag(), accept, doorbell);
    endtask

    task automatic submit_encode(int code, int ring, int src_align, int dst_align, output int handle,
                                 input int accept = 0);
      int slot;
      slot = slot_of(code);
      handle = tb_job_encode(code, slot, src_align, dst_align);
      submit(ring, handle, tb_const("OP_ENCODE"), slot, new_tag(), accept);
    endtask

    // ------------------------------------------------------------------
    // Completions

    function automatic bit record_matches(int handle, record_t record);
      if (record.status != tb_job_expect_status(handle)) return 0;
      if (record.status > STATUS_UNCORRECTABLE) return 1;
      return record.iterations == tb_job_expect_iterations(handle) &&
          record.zero_to_one == tb_job_expect_z2o(handle) && record.one_to_zero == tb_job_expect_o2z(handle) &&
          tb_job_data_ready(handle) != 0;
    endfunction

    virtual function void process_record(record_t record);
      int pick;
      pending_t entry;

      if (!pending.exists(record.tag) || pending[record.tag].size() == 0) begin
        fail($sformatf("record for tag 0x%04h, which has no job outstanding (status %0d)", record.tag,
                       record.status));
        return;
      end

      // Take the job that the write monitor matched to this record, else tell
      // jobs sharing a tag apart by ring and by their expected result
      pick = -1;
      foreach (pending[record.tag][i]) begin
        if (pick < 0 && tb_job_record_addr(pending[record.tag][i].handle) == record.addr) pick = i;
      end
      foreach (pending[record.tag][i]) begin
        if (pick < 0 && pending[record.tag][i].ring == record.ring &&
            record_matches(pending[record.tag][i].handle, record))
          pick = i;
      end
      if (pick < 0) begin
        foreach (pending[record.tag][i]) if (pick < 0 && pending[record.tag][i].ring == record.ring) pick = i;
      end
      if (pick < 0) begin
        fail($sformatf("record for tag 0x%04h names ring %0d, where no job with that tag was submitted",
                       record.tag, record.ring));
        pick = 0;
      end
      entry = pending[record.tag][pick];
      pending[record.tag].delete(pick);
      if (pending[record.tag].size() == 0) pending.delete(record.tag);
      outstanding--;
      bound_record(entry);

      // Hold RING to the ring the descriptor was written to
      if (record.ring != entry.ring)
        fail($sformatf("tag 0x%04h: RING %0d, its descriptor was written to ring %0d", record.tag, record.ring,
                       entry.ring));

      void'(tb_job_check(entry.handle, entry.accept, record.status, record.invalid, record.iterations, record.rung,
                         record.corrected, record.zero_to_one, record.one_to_zero));
      records_seen++;
      status_count[record.status]++;
      cover_hit($sformatf("record status %0d%s", record.status, record.invalid ? " invalid" : ""));
      cover_hit($sformatf("record from ring %0d", record.ring));
      if (record.iterations == 1 && record.status == STATUS_OK) cover_hit("record OK in iteration 1");
      if (pending.exists(record.tag)) cover_hit("record while its tag is shared");
      zero_to_one_total += record.zero_to_one;
      one_to_zero_total += record.one_to_zero;
      iterations_total += record.iterations;
      if (record.status <= STATUS_UNCORRECTABLE && record.iterations < 64)
        iteration_histogram[record.iterations]++;
      last_record = record;
      last_handle = entry.handle;
      last_record_cycle = longint'(cycle);
      progress();
    endfunction

    // Read new records, return the count
    function automatic int read_records();
      int count;
      count = 0;
      forever begin
        record_t record;
        longint  addr;
        addr = cq_base + 16 * cq_head;
        record.addr = addr;
        if (tb_cpl_read(addr, record.tag, record.status, record.invalid, record.phase, record.iterations,
                        record.rung, record.corrected, record.zero_to_one, record.one_to_zero, record.ring) == 0)
          fail($sformatf("record at entry %0d has reserved bits set", cq_head));
        if (record.phase != cq_phase) break;
        process_record(record);
        count++;
        cq_head = (cq_head + 1) % (1 << cq_log);
        if (cq_head == 0) begin
          cq_phase = !cq_phase;
          cover_hit("completion ring wrap");
        end
      end
      return count;
    endfunction

    task automatic drain();
      if (read_records() > 0 && cq_auto_ack) reg_write("CQ_HEAD", cq_head);
    endtask

    // Background completion handling
    task automatic completion_loop();
      forever begin
        if (poll_enable && vif.rst_n) drain();
        @(vif.cb);
      end
    endtask

    task automatic wait_outstanding(int target = 0);
      while (outstanding > target) @(vif.cb);
    endtask

    // Print outstanding jobs and rings
    task automatic show_outstanding(string label);
      int value;
      $display("[%0d] %s: %0d jobs outstanding, %0d records read", cycle, label, outstanding, records_seen);
      foreach (pending[tag]) begin
        foreach (pending[tag][i]) begin
          int handle;
          handle = pending[tag][i].handle;
          $display("  tag 0x%04h ring %0d: core %0d, dispatched at cycle %0d, %0d source bytes read, submitted at cycle %0d",
                   tag, pending[tag][i].ring, tb_job_core(handle), tb_job_dispatch_cycle(handle),
                   tb_job_src_read(handle), pending[tag][i].submit_cycle);
        end
      end
      reg_read("STATUS", value);
      $display("  STATUS 0x%08h", value);
      for (int r = 0; r < RINGS; r++) begin
        if (sq_log[r] == 0) continue;
        reg_read("SQ_HEAD", value, r);
        $display("  ring %0d: SQ_HEAD %0d, tail %0d", r, value, sq_tail[r]);
      end
      reg_read("CQ_TAIL", value);
      $display("  CQ_TAIL %0d, head %0d", value, cq_head);
      reg_read("SLOT_BUSY", value);
      $display("  SLOT_BUSY 0x%04h", value);
      for (int c = 0; c < CORES_MAX; c++)
        $display("  core %0d: %0d jobs taken, %0d frames finished", c, core_jobs_taken[c], core_frames[c]);
      $fflush();
    endtask

    // Wait for every job, failing when no record arrives for idle_limit cycles
    task automatic wait_outstanding_bounded(int idle_limit, string label);
      int seen;
      longint since;
      seen = records_seen;
      since = longint'(cycle);
      while (outstanding > 0) begin
        @(vif.cb);
        if (records_seen != seen) begin
          seen = records_seen;
          since = longint'(cycle);
        end else if (longint'(cycle) - since > idle_limit) begin
          show_outstanding(label);
          fail($sformatf("%s: no record for %0d cycles with %0d jobs outstanding", label, idle_limit, outstanding));
          return;
        end
      end
    endtask

    // Check statistics against records
    task automatic check_stats();
      int value;
      longint sum;
      string names[4] = '{"STAT_OK", "STAT_UNCORR", "STAT_AXI_ERROR", "STAT_ABORTED"};
      for (int s = 0; s < 4; s++) begin
        reg_read(names[s], value);
        if (value != status_count[s])
          fail($sformatf("%s reads %0d, %0d such records were read", names[s], value, status_count[s]));
      end
      read_sum("STAT_ZERO_TO_ONE", sum);
      if (sum != zero_to_one_total)
        fail($sformatf("STAT_ZERO_TO_ONE reads %0d, records sum to %0d", sum, zero_to_one_total));
      read_sum("STAT_ONE_TO_ZERO", sum);
      if (sum != one_to_zero_total)
        fail($sformatf("STAT_ONE_TO_ZERO reads %0d, records sum to %0d", sum, one_to_zero_total));
    endtask

    // Read a 48-bit counter, LO first so that HI comes from its latch
    task automatic read_sum(string name, output longint value, input int index = 0);
      int low;
      int high;
      reg_read({name, "_LO"}, low, index);
      reg_read({name, "_HI"}, high, index);
      if (high[31:16] != 0) fail($sformatf("%s_HI(%0d) reads 0x%08h, bits 31:16 set", name, index, high));
      value = {16'h0, high[15:0], low};
    endtask

    // Quiet state at test end
    task automatic check_quiet();
      int value;
      wait_cycles(64);
      void'(read_records());
      if (outstanding != 0) begin
        fail($sformatf("%0d jobs never completed", outstanding));
        foreach (pending[tag]) foreach (pending[tag][i])
          $display("  tag 0x%04h ring %0d: no record, %0d of %0d bound cycles used", tag, pending[tag][i].ring,
                   pending[tag][i].elapsed, bound_of(pending[tag][i]));
      end
      reg_read("STATUS", value);
      if ((value & tb_const("STATUS_BUSY")) != 0 || (value & tb_const("STATUS_JOBS_MASK")) != 0)
        fail($sformatf("STATUS 0x%08h shows jobs after every record was read", value));
      reg_read("SLOT_BUSY", value);
      if (value != 0) fail($sformatf("SLOT_BUSY 0x%04h with no job in flight", value));
      check_stats();
    endtask

    task automatic finish_phase(string label);
      wait_outstanding();
      $display("[%0d] %s: %0d records checked, %0d errors so far", cycle, label, records_seen, tb_errors());
      $fflush();
    endtask

    // ------------------------------------------------------------------
    // Ladder bound

    // Cumulative reads of a RECOVER rung, from the ladder that tests load
    virtual function int ladder_reads(int rung);
      return rung + 1;
    endfunction

    function automatic longint iteration_limit_cycles();
      return BOUND_ITERATION_FACTOR * (is_large ? ITERATION_TARGET_LARGE : ITERATION_TARGET_SMALL);
    endfunction

    // Bursts of a buffer
    function automatic longint buffer_bursts(longint bytes);
      return bytes / BURST_BYTES + 2;
    endfunction

    // Work of one job
    function automatic bound_work_t job_work(int handle, int opcode, int reads, int last_rung);
      bound_work_t work;
      int code;
      longint limit;
      longint frame;
      longint attempts;
      code = tb_job_code(handle);
      limit = (code < 0 || opcode == tb_const("OP_ENCODE")) ? 0 : longint'(tb_code_iter_limit(code));
      frame = code < 0 ? 0 : longint'(tb_code_frame_bytes(code));
      if (last_rung > 6) last_rung = 6;
      if (last_rung < 0) last_rung = 0;
      attempts = opcode == tb_const("OP_RECOVER") ? longint'(last_rung) + 1 : 1;
      work.bursts = 2;
      work.reads = 0;
      work.rungs = 0;
      if (opcode == tb_const("OP_RECOVER")) begin
        for (int k = 0; k <= last_rung; k++)
          work.bursts += longint'(ladder_reads(k)) * buffer_bursts(frame) +
              buffer_bursts(longint'(tb_job_dst_bytes(handle)));
        work.reads = longint'(ladder_reads(last_rung));
        work.rungs = attempts;
      end else begin
        work.bursts += buffer_bursts(longint'(tb_job_src_bytes(handle))) + longint'(reads > 1 ? reads : 1) +
            buffer_bursts(longint'(tb_job_dst_bytes(handle)));
      end
      work.cycles = BOUND_JOB + attempts * (BOUND_ATTEMPT + limit * iteration_limit_cycles()) +
          work.rungs * BOUND_RUNG;
      return work;
    endfunction

    function automatic bound_work_t work_add(bound_work_t a, bound_work_t b);
      return '{a.bursts + b.bursts, a.cycles + b.cycles, a.reads + b.reads, a.rungs + b.rungs};
    endfunction

    // Worst-case cycles of the work
    function automatic longint work_cycles(bound_work_t work, bound_limits_t limits);
      longint answer;
      longint queue_wait;
      answer = limits.answer;
      queue_wait = 0;
      if (limits.timeout != 0) begin
        queue_wait = limits.timeout + TIMEOUT_SLACK;
        if (!limits.timeout_off && queue_wait < answer) answer = queue_wait;
      end
      return work.bursts * limits.burst + work.cycles + work.reads * limits.port + work.rungs * (answer + queue_wait);
    endfunction

    function automatic longint bound_of(pending_t entry);
      return BOUND_FETCH + work_cycles(work_add(entry.own, entry.ahead), entry.limits);
    endfunction

    // Worst cycles of one burst under the memory model's settings: its latency,
    // the beats of every other outstanding burst, and the handshakes
    function automatic longint burst_limit();
      longint least_pct;
      longint latency;
      least_pct = mem_cfg.ar_ready_pct;
      if (mem_cfg.aw_ready_pct < least_pct) least_pct = mem_cfg.aw_ready_pct;
      if (mem_cfg.w_ready_pct < least_pct) least_pct = mem_cfg.w_ready_pct;
      if (mem_cfg.r_valid_pct < least_pct) least_pct = mem_cfg.r_valid_pct;
      if (mem_cfg.b_valid_pct < least_pct) least_pct = mem_cfg.b_valid_pct;
      if (least_pct < 1) least_pct = 1;
      latency = mem_cfg.read_latency_max > mem_cfg.write_latency_max ? mem_cfg.read_latency_max :
          mem_cfg.write_latency_max;
      return latency + ((AXI_OUTSTANDING + 1) * BURST_BEATS + 4) * 100 / least_pct;
    endfunction

    // Register writes the bound reads
    function automatic void bound_register(string name, int data);
      case (name)
        "RR_TIMEOUT": bound_rr_timeout = data;
        "CTRL": bound_halt = (data & tb_const("CTRL_HALT")) != 0 || (data & tb_const("CTRL_ENABLE")) == 0;
        "SQ_ERROR", "CQ_ERROR": bound_ring_stall = 0;
        default: ;
      endcase
    endfunction

    // An error range that the bench placed on a ring stops it until the bench restarts it
    function automatic bit ring_error_set();
      for (int i = 0; i < RANGES; i++) begin
        if (cq_log != 0 && write_error_lo[i] < cq_base + (16 << cq_log) && cq_base < write_error_hi[i]) return 1;
        for (int r = 0; r < RINGS; r++)
          if (sq_log[r] != 0 && read_error_lo[i] < sq_base[r] + (64 << sq_log[r]) && sq_base[r] < read_error_hi[i])
            return 1;
      end
      return 0;
    endfunction

    // Cycles that the bench itself holds up: reset, HALT or ENABLE clear, a
    // stopped ring, unacknowledged records, held read data, held re-read answers
    function automatic bit bound_hold();
      if (ring_error_set()) bound_ring_stall = 1;
      return !vif.rst_n || bound_halt || bound_ring_stall || !cq_auto_ack || read_hold_hi > read_hold_lo ||
          flash_stalled;
    endfunction

    // Start the bound of every job of the ring that the doorbell covers. Jobs
    // in flight are ahead of it, and a later job is ahead of a RECOVER, whose
    // attempts queue anew, or of a job of another ring, which can be fetched
    // first. A later job of the same ring still shares the fetch and record paths.
    function automatic void bound_start(int ring);
      pending_t waiting[$];
      foreach (pending[tag]) foreach (pending[tag][i])
        if (!pending[tag][i].started && pending[tag][i].ring == ring) waiting.push_back(pending[tag][i]);
      waiting.sort(entry) with (entry.order);
      foreach (waiting[w]) begin
        foreach (pending[tag]) foreach (pending[tag][i]) begin
          if (!pending[tag][i].started) continue;
          waiting[w].ahead = work_add(waiting[w].ahead, pending[tag][i].own);
          if (pending[tag][i].ring != ring || pending[tag][i].opcode == tb_const("OP_RECOVER"))
            pending[tag][i].ahead = work_add(pending[tag][i].ahead, waiting[w].own);
          else pending[tag][i].ahead.bursts += 2;
        end
        foreach (pending[waiting[w].tag][i]) begin
          if (pending[waiting[w].tag][i].order == waiting[w].order) begin
            pending[waiting[w].tag][i] = waiting[w];
            pending[waiting[w].tag][i].started = 1;
            pending[waiting[w].tag][i].limits = '{burst: burst_limit(), answer: longint'(flash_answer_limit),
                                                  port: longint'(flash_port_limit),
                                                  timeout: longint'(bound_rr_timeout),
                                                  timeout_off: bound_rr_timeout == 0};
          end
        end
      end
    endfunction

    // Count every cycle not held by the bench against each started job until
    // the write monitor has seen its record land, and fail a job as soon as it
    // has used its bound without a record
    task automatic bound_loop();
      forever begin
        bit     hold;
        longint burst;
        @(vif.cb);
        hold = bound_hold();
        if (hold) bound_hold_cycles++;
        burst = burst_limit();
        foreach (pending[tag]) foreach (pending[tag][i]) begin
          if (!pending[tag][i].started) continue;
          if (burst > pending[tag][i].limits.burst) pending[tag][i].limits.burst = burst;
          if (flash_answer_limit > pending[tag][i].limits.answer)
            pending[tag][i].limits.answer = longint'(flash_answer_limit);
          if (flash_port_limit > pending[tag][i].limits.port) pending[tag][i].limits.port = longint'(flash_port_limit);
          if (bound_rr_timeout > pending[tag][i].limits.timeout)
            pending[tag][i].limits.timeout = longint'(bound_rr_timeout);
          if (bound_rr_timeout == 0) pending[tag][i].limits.timeout_off = 1;
          if (hold || tb_job_record_addr(pending[tag][i].handle) >= 0) continue;
          pending[tag][i].elapsed++;
          if (!pending[tag][i].reported && pending[tag][i].elapsed > bound_of(pending[tag][i])) begin
            pending[tag][i].reported = 1;
            fail($sformatf("tag 0x%04h ring %0d: no record %0d cycles after its doorbell, beyond its ladder bound of %0d",
                           tag, pending[tag][i].ring, pending[tag][i].elapsed, bound_of(pending[tag][i])));
          end
        end
      end
    endtask

    // Check a record against its job's bound and keep the largest ratio
    function automatic void bound_record(pending_t entry);
      longint bound;
      real ratio;
      bound = bound_of(entry);
      if (!entry.started) begin
        fail($sformatf("tag 0x%04h: record before its doorbell", entry.tag));
        return;
      end
      bound_checked++;
      last_bound = bound;
      last_elapsed = entry.elapsed;
      ratio = real'(entry.elapsed) / real'(bound);
      if (ratio > bound_ratio_max) begin
        bound_ratio_max = ratio;
        bound_ratio_tag = entry.tag;
        bound_ratio_elapsed = entry.elapsed;
        bound_ratio_bound = bound;
      end
      if (entry.elapsed > bound && !entry.reported)
        fail($sformatf("tag 0x%04h: record %0d cycles after its doorbell, beyond its ladder bound of %0d", entry.tag,
                       entry.elapsed, bound));
    endfunction

    function automatic void bound_report();
      $display("[%0d] ladder bound: %0d records checked, largest ratio %.4f (tag 0x%04h, %0d of %0d cycles), %0d cycles held by the bench",
               cycle, bound_checked, bound_ratio_max, bound_ratio_tag, bound_ratio_elapsed, bound_ratio_bound,
               bound_hold_cycles);
      if (outstanding != 0) fail($sformatf("%0d accepted jobs have no record at the end of the test", outstanding));
      $fflush();
    endfunction

    // ------------------------------------------------------------------
    // Codes

    int test_codes[$];
    int nominal;

    task automatic load_codes();
      int count;
      count = tb_codes_load({cases_dir, "/codes.txt"});
      if (count == 0) fail("no test codes available");
      test_codes.delete();
      for (int c = 0; c < count; c++) test_codes.push_back(c);
      nominal = tb_code_find_shape(1536, 24, 0);
      if (nominal < 0) fail("the test codes hold no nominal code (N = 1536, dc = 24, no shortening)");
      $display("[%0d] %0d test codes loaded, nominal code %s", cycle, count,
               nominal >= 0 ? tb_code_name(nominal) : "missing");
    endtask

    // Slot codes, nominal first
    function automatic void slot_set(output int codes[$], input int limit = SLOTS);
      codes.delete();
      if (nominal >= 0) codes.push_back(nominal);
      foreach (test_codes[i]) begin
        if (codes.size() >= limit) break;
        if (test_codes[i] != nominal && !tb_code_singular(test_codes[i])) codes.push_back(test_codes[i]);
      end
    endfunction

    function automatic int random_errors(int code, int per_mille);
      int bits;
      bits = 8 * tb_code_frame_bytes(code);
      return int'($urandom % (bits * per_mille / 1000 + 1));
    endfunction

    function automatic int random_align();
      case ($urandom % 3)
        0: return 32;
        1: return 1;
        default: return 4;
      endcase
    endfunction

  endclass

endpackage
