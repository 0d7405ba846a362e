// Decoder core testbench

module bal_core_tb;

  import bal_pkg::*;

  import "DPI-C" function void tb_coverage_save(input string filename);
  import "DPI-C" function int bal_core_tb_encode(
    input int param[],
    input int coef[],
    input int shift[],
    input byte unsigned user[],
    inout byte unsigned frame[]
  );

  import "DPI-C" function void bal_core_tb_decode(
    input int nm,
    input int param[],
    input int coef[],
    input int shift[],
    input int reads,
    input int frame_stride,
    input byte unsigned frames[],
    input int table_values[],
    inout byte unsigned user[],
    inout int result[]
  );

  import "DPI-C" function int bal_core_tb_singular(
    input int param[],
    input int coef[],
    input int shift[]
  );

  parameter int BUILD_SEL = 1;

  localparam build_e BUILD = build_e'(BUILD_SEL);
  localparam int NM = build_nm(BUILD);
  localparam int P = build_cnps(BUILD);
  localparam int T = NM + 4;
  localparam int TARGET_CYCLES = (BUILD == BUILD_LARGE) ? 180 : 560;
  localparam int MAX_BYTES = 1152;
  localparam int HARD_TABLE = 3;
  localparam int SOFT_TABLE_BASE = 8;
  localparam int READS = 7;
  localparam int STALL_LIMIT = 100000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;

  // Start the clock after reset has fallen
  initial begin
    #2;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic                       scheduler_core_job_valid;
  logic                       scheduler_core_job_ready;
  core_job_t                  scheduler_core_job;
  logic                       scheduler_core_abort_valid;
  logic [JOB_BITS-1:0]        scheduler_core_abort_job;
  logic                       core_scheduler_result_valid;
  logic                       core_scheduler_result_ready;
  job_result_t                core_scheduler_result;
  logic                       core_code_rd_valid;
  logic [CODE_SLOT_BITS-1:0]  core_code_rd_slot;
  code_slot_t                 code_core_rd_data;
  logic [LLR_TABLE_BITS-1:0]  core_regs_table_sel;
  llr_table_t                 regs_core_table;
  logic                       core_dma_rd_req_valid;
  logic                       core_dma_rd_req_ready;
  dma_req_t                   core_dma_rd_req;
  logic                       dma_core_rd_valid;
  logic                       dma_core_rd_ready;
  logic [AXI_DATA_BITS-1:0]   dma_core_rd_data;
  logic                       dma_core_rd_last;
  logic                       dma_core_rd_error;
  logic                       core_dma_wr_req_valid;
  logic                       core_dma_wr_req_ready;
  dma_req_t                   core_dma_wr_req;
  logic                       core_dma_wr_valid;
  logic                       core_dma_wr_ready;
  logic [AXI_DATA_BITS-1:0]   core_dma_wr_data;
  logic                       core_dma_wr_last;
  logic                       dma_core_wr_done;
  logic                       dma_core_wr_error;
  logic                       core_stats_busy;
  logic                       core_stats_iter_valid;
  logic [ITER_BITS-1:0]       core_stats_iterations;

  bal_core #(
      .BUILD  (BUILD),
      .CORE_ID(0)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .scheduler_core_job_valid   (scheduler_core_job_valid),
      .scheduler_core_job_ready   (scheduler_core_job_ready),
      .scheduler_core_job         (scheduler_core_job),
      .scheduler_core_abort_valid (scheduler_core_abort_valid),
      .scheduler_core_abort_job   (scheduler_core_abort_job),
      .core_scheduler_result_valid(core_scheduler_result_valid),
      .core_scheduler_result_ready(core_scheduler_result_ready),
      .core_scheduler_result      (core_scheduler_result),
      .core_code_rd_valid         (core_code_rd_valid),
      .core_code_rd_slot          (core_code_rd_slot),
      .code_core_rd_data          (code_core_rd_data),
      .core_regs_table_sel        (core_regs_table_sel),
      .regs_core_table            (regs_core_table),
      .core_dma_rd_req_valid      (core_dma_rd_req_valid),
      .core_dma_rd_req_ready      (core_dma_rd_req_ready),
      .core_dma_rd_req            (core_dma_rd_req),
      .dma_core_rd_valid          (dma_core_rd_valid),
      .dma_core_rd_ready          (dma_core_rd_ready),
      .dma_core_rd_data           (dma_core_rd_data),
      .dma_core_rd_last           (dma_core_rd_last),
      .dma_core_rd_error          (dma_core_rd_error),
      .core_dma_wr_req_valid      (core_dma_wr_req_valid),
      .core_dma_wr_req_ready      (core_dma_wr_req_ready),
      .core_dma_wr_req            (core_dma_wr_req),
      .core_dma_wr_valid          (core_dma_wr_valid),
      .core_dma_wr_ready          (core_dma_wr_ready),
      .core_dma_wr_data           (core_dma_wr_data),
      .core_dma_wr_last           (core_dma_wr_last),
      .dma_core_wr_done           (dma_core_wr_done),
      .dma_core_wr_error          (dma_core_wr_error),
      .core_stats_busy            (core_stats_busy),
      .core_stats_iter_valid      (core_stats_iter_valid),
      .core_stats_iterations      (core_stats_iterations)
  );

  // Pass and fail bookkeeping
  int run_seed = 1;
  int passed = 0;
  int failed = 0;
  bit trace = 1'b0;

  function automatic void fail(string message);
    failed++;
    $display("[%0d] FAIL: %s", cycle, message);
  endfunction

  // Code slots
  int code_param[CODE_SLOTS][6];
  int code_coef[CODE_SLOTS][2*24];
  int code_shift[CODE_SLOTS][2*22];
  llr_table_t tables[LLR_TABLES];

  function automatic int code_k(int slot);
    return (code_param[slot][1] - 2) * code_param[slot][0];
  endfunction

  function automatic int stored_symbols(int slot);
    return code_param[slot][1] * code_param[slot][0] - code_param[slot][2];
  endfunction

  function automatic int frame_bytes(int slot);
    return (6 * stored_symbols(slot) + 7) / 8;
  endfunction

  function automatic int user_bytes(int slot);
    return (6 * (code_k(slot) - code_param[slot][2]) + 7) / 8;
  endfunction

  // Draw a code with random coefficients and shifts, redrawn until the staircase is solvable
  function automatic void make_code(int slot, int z, int dc, int shortening, int iter_limit, int offset);
    code_param[slot][0] = z;
    code_param[slot][1] = dc;
    code_param[slot][2] = shortening;
    code_param[slot][3] = iter_limit;
    code_param[slot][4] = offset;
    code_param[slot][5] = HARD_TABLE;
    do begin
      for (int r = 0; r < 2; r++) begin
        for (int b = 0; b < 24; b++) code_coef[slot][r*24+b] = (b < dc) ? 1 + ($urandom % 63) : 0;
        for (int b = 0; b < 22; b++) code_shift[slot][r*22+b] = (b < dc - 2) ? $urandom % z : 0;
      end
    end while (bal_core_tb_singular(code_param[slot], code_coef[slot], code_shift[slot]) != 0);
  endfunction

  function automatic code_slot_t slot_contents(int slot);
    code_slot_t code;
    code = '0;
    code.valid = 1'b1;
    code.z = Z_BITS'(code_param[slot][0]);
    code.dc = 5'(code_param[slot][1]);
    code.shortening = SYM_IDX_BITS'(code_param[slot][2]);
    code.iter_limit = ITER_BITS'(code_param[slot][3]);
    code.vnp_offset = LLR_BITS'(code_param[slot][4]);
    code.hard_table = LLR_TABLE_BITS'(code_param[slot][5]);
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < 24; b++) code.coef[r][b] = GF_BITS'(code_coef[slot][r*24+b]);
      for (int b = 0; b < 22; b++) code.shift[r][b] = SHIFT_BITS'(code_shift[slot][r*22+b]);
    end
    return code;
  endfunction

  // Answer code slot reads
  always @(posedge clk) begin
    if (core_code_rd_valid) code_core_rd_data <= slot_contents(int'(core_code_rd_slot));
  end

  assign regs_core_table = tables[core_regs_table_sel];

  // Memory behind the DMA client
  byte unsigned mem[longint unsigned];

  function automatic byte unsigned mem_read(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  // Jobs
  typedef struct {
    int              slot;
    int              reads;
    int              llr_table;
    longint unsigned src[READS];
    longint unsigned dst;
    int              status;
    int              iterations;
    int              corrected;
    int              zero_to_one;
    int              one_to_zero;
    byte unsigned    user[MAX_BYTES];
    bit              outstanding;
    bit              submitted;
    bit              written;
    int              results;
  } job_info_t;

  job_info_t jobs[JOBS];
  int next_job = 0;
  longint unsigned next_addr = 64'h1000_0000;

  // Encode random user data, corrupt the chosen stored symbols and compute the expected outcome
  function automatic int prepare_job(int slot, int errors[$]);
    return prepare_reads(slot, errors, 1, HARD_TABLE, 0);
  endfunction

  // Prepare a job of several reads. Every read flips the pattern bits of each error symbol, each
  // with probability 3/4 when there are two or more reads, and a further noise_bits random bits,
  // so region indices take every value.
  function automatic int prepare_reads(int slot, int errors[$], int reads, int llr_table, int noise_bits);
    byte unsigned user[MAX_BYTES];
    byte unsigned frame[MAX_BYTES];
    byte unsigned read_frames[READS*MAX_BYTES];
    byte unsigned expect_user[MAX_BYTES];
    int           flips[$];
    int           table_values[8];
    int           result[5];
    int           job;
    int           user_symbols;
    job = next_job;
    next_job = (next_job + 1) % JOBS;
    user_symbols = code_k(slot) - code_param[slot][2];
    for (int b = 0; b < MAX_BYTES; b++) begin
      user[b] = 8'($urandom);
      frame[b] = 8'h00;
      expect_user[b] = 8'h00;
    end
    for (int bit_index = 6 * user_symbols; bit_index < 8 * MAX_BYTES; bit_index++) begin
      user[bit_index/8][bit_index%8] = 1'b0;
    end
    if (bal_core_tb_encode(code_param[slot], code_coef[slot], code_shift[slot], user, frame) != 0) begin
      fail($sformatf("slot %0d could not be encoded", slot));
    end
    foreach (errors[e]) flips.push_back(1 + ($urandom % 63));
    for (int r = 0; r < READS; r++) begin
      for (int b = 0; b < MAX_BYTES; b++) read_frames[r*MAX_BYTES+b] = frame[b];
      if (r >= reads) continue;
      foreach (errors[e]) begin
        for (int i = 0; i < 6; i++) begin
          if (flips[e][i] && (reads == 1 || ($urandom % 4) != 0)) begin
            read_frames[r*MAX_BYTES+(6*errors[e]+i)/8][(6*errors[e]+i)%8] ^= 1'b1;
          end
        end
      end
      for (int n = 0; n < noise_bits; n++) begin
        int bit_index;
        bit_index = $urandom % (6 * stored_symbols(slot));
        read_frames[r*MAX_BYTES+bit_index/8][bit_index%8] ^= 1'b1;
      end
    end
    for (int i = 0; i < 8; i++) table_values[i] = $signed(tables[llr_table][i]);
    bal_core_tb_decode(NM, code_param[slot], code_coef[slot], code_shift[slot], reads, MAX_BYTES, read_frames,
                       table_values, expect_user, result);
    jobs[job].slot = slot;
    jobs[job].reads = reads;
    jobs[job].llr_table = llr_table;
    for (int r = 0; r < READS; r++) jobs[job].src[r] = next_addr + 64'h1000 * 64'(r) + 64'($urandom % 32);
    jobs[job].dst = next_addr + 64'h8000 + 64'($urandom % 32);
    next_addr += 64'h10000;
    jobs[job].status = result[0];
    jobs[job].iterations = result[1];
    jobs[job].corrected = result[2];
    jobs[job].zero_to_one = result[3];
    jobs[job].one_to_zero = result[4];
    jobs[job].user = expect_user;
    jobs[job].outstanding = 1'b1;
    jobs[job].submitted = 1'b0;
    jobs[job].written = 1'b0;
    jobs[job].results = 0;
    for (int r = 0; r < reads; r++) begin
      for (int b = 0; b < frame_bytes(slot); b++) mem[jobs[job].src[r]+64'(b)] = read_frames[r*MAX_BYTES+b];
    end
    for (int b = 0; b < user_bytes(slot) + 32; b++) mem[jobs[job].dst+64'(b)] = 8'hA5;
    return job;
  endfunction

  // Pick distinct error positions
  function automatic void random_errors(int slot, int count, ref int errors[$]);
    errors.delete();
    while (errors.size() < count) begin
      int position;
      position = $urandom % stored_symbols(slot);
      if (!(position inside {errors})) errors.push_back(position);
    end
  endfunction

  // Offer one job
  task automatic submit(int job);
    core_job_t payload;
    payload = '0;
    payload.job = JOB_BITS'(job);
    payload.code_slot = CODE_SLOT_BITS'(jobs[job].slot);
    payload.read_count = 3'(jobs[job].reads);
    payload.llr_table = LLR_TABLE_BITS'(jobs[job].llr_table);
    payload.dst = jobs[job].dst;
    for (int r = 0; r < READS; r++) payload.src[r] = jobs[job].src[r];
    @(negedge clk);
    scheduler_core_job = payload;
    scheduler_core_job_valid = 1'b1;
    while (!scheduler_core_job_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    scheduler_core_job_valid = 1'b0;
    jobs[job].submitted = 1'b1;
    if (trace) $display("[%0d] submitted job %0d", cycle, job);
  endtask

  // Random-latency DMA reads
  typedef struct {
    longint unsigned addr;
    int              bytes;
  } request_t;

  request_t read_queue[$];
  request_t read_active;
  bit       read_busy = 1'b0;
  int       read_beat = 0;
  int       read_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_dma_rd_req_ready <= 1'b0;
      dma_core_rd_valid <= 1'b0;
      read_queue.delete();
      read_busy = 1'b0;
    end else begin
      core_dma_rd_req_ready <= ($urandom % 4) != 0;
      if (core_dma_rd_req_valid && core_dma_rd_req_ready) begin
        read_queue.push_back('{core_dma_rd_req.addr, int'(core_dma_rd_req.bytes)});
      end
      if (dma_core_rd_valid && dma_core_rd_ready) begin
        read_beat++;
        dma_core_rd_valid <= 1'b0;
        if (dma_core_rd_last) read_busy = 1'b0;
      end
      if (!read_busy && read_queue.size() > 0) begin
        read_active = read_queue.pop_front();
        read_busy = 1'b1;
        read_beat = 0;
        read_wait = $urandom % 24;
      end
      if (read_busy && !(dma_core_rd_valid && !dma_core_rd_ready)) begin
        if (read_wait > 0) begin
          read_wait--;
          dma_core_rd_valid <= 1'b0;
        end else if (($urandom % 5) != 0) begin
          logic [AXI_DATA_BITS-1:0] data;
          int                       beats;
          beats = (read_active.bytes + 31) / 32;
          for (int b = 0; b < 32; b++) begin
            data[8*b+:8] = (32 * read_beat + b < read_active.bytes)
                           ? mem_read(read_active.addr + 64'(32 * read_beat + b)) : 8'h00;
          end
          dma_core_rd_valid <= 1'b1;
          dma_core_rd_data <= data;
          dma_core_rd_last <= (read_beat == beats - 1);
          dma_core_rd_error <= 1'b0;
        end else begin
          dma_core_rd_valid <= 1'b0;
        end
      end
    end
  end

  // Randomly stalled DMA writes
  request_t write_queue[$];
  int       write_beat = 0;
  longint   done_cycle[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      core_dma_wr_req_ready <= 1'b0;
      core_dma_wr_ready <= 1'b0;
      dma_core_wr_done <= 1'b0;
      dma_core_wr_error <= 1'b0;
      write_queue.delete();
      done_cycle.delete();
      write_beat = 0;
    end else begin
      core_dma_wr_req_ready <= ($urandom % 3) != 0;
      core_dma_wr_ready <= ($urandom % 4) != 0;
      if (core_dma_wr_req_valid && core_dma_wr_req_ready) begin
        write_queue.push_back('{core_dma_wr_req.addr, int'(core_dma_wr_req.bytes)});
        if (trace) $display("[%0d] write request %h, %0d bytes", cycle, core_dma_wr_req.addr, core_dma_wr_req.bytes);
      end
      if (core_dma_wr_valid && core_dma_wr_ready) begin
        if (write_queue.size() == 0) begin
          fail("write beat without a write request");
        end else begin
          int beats;
          beats = (write_queue[0].bytes + 31) / 32;
          for (int b = 0; b < 32; b++) begin
            if (32 * write_beat + b < write_queue[0].bytes) begin
              mem[write_queue[0].addr+64'(32*write_beat+b)] = core_dma_wr_data[8*b+:8];
            end
          end
          if (core_dma_wr_last != (write_beat == beats - 1)) begin
            fail($sformatf("write last flag on beat %0d of %0d", write_beat, beats));
          end
          write_beat++;
          if (write_beat == beats) begin
            void'(write_queue.pop_front());
            write_beat = 0;
            done_cycle.push_back(cycle + 4 + $urandom % 40);
          end
        end
      end
      dma_core_wr_done <= 1'b0;
      if (done_cycle.size() > 0 && cycle >= done_cycle[0]) begin
        void'(done_cycle.pop_front());
        dma_core_wr_done <= 1'b1;
      end
    end
  end

  // Check results against the model
  int results_seen = 0;
  longint last_progress = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_scheduler_result_ready <= 1'b0;
    end else begin
      core_scheduler_result_ready <= ($urandom % 3) != 0;
      if (core_scheduler_result_valid && core_scheduler_result_ready) begin
        int job;
        int errors_before;
        job = int'(core_scheduler_result.job);
        errors_before = failed;
        results_seen++;
        last_progress = cycle;
        if (!jobs[job].outstanding) begin
          fail($sformatf("result for job %0d that is not outstanding", job));
        end else begin
          jobs[job].outstanding = 1'b0;
          if (int'(core_scheduler_result.status) != jobs[job].status) begin
            fail($sformatf("job %0d status %0d, model %0d", job, core_scheduler_result.status, jobs[job].status));
          end
          if (int'(core_scheduler_result.iterations) != jobs[job].iterations) begin
            fail($sformatf("job %0d iterations %0d, model %0d", job, core_scheduler_result.iterations,
                           jobs[job].iterations));
          end
          if (int'(core_scheduler_result.corrected_symbols) != jobs[job].corrected
              || int'(core_scheduler_result.zero_to_one) != jobs[job].zero_to_one
              || int'(core_scheduler_result.one_to_zero) != jobs[job].one_to_zero) begin
            fail($sformatf("job %0d corrections %0d/%0d/%0d, model %0d/%0d/%0d", job,
                           core_scheduler_result.corrected_symbols, core_scheduler_result.zero_to_one,
                           core_scheduler_result.one_to_zero, jobs[job].corrected, jobs[job].zero_to_one,
                           jobs[job].one_to_zero));
          end
          begin
            int mismatches;
            mismatches = 0;
            for (int b = 0; b < user_bytes(jobs[job].slot); b++) begin
              if (mem_read(jobs[job].dst + 64'(b)) != jobs[job].user[b]) begin
                if (mismatches == 0) begin
                  $display("[%0d] job %0d byte %0d at %h is %h, model %h", cycle, job, b, jobs[job].dst + 64'(b),
                           mem_read(jobs[job].dst + 64'(b)), jobs[job].user[b]);
                end
                mismatches++;
              end
            end
            if (mem_read(jobs[job].dst + 64'(user_bytes(jobs[job].slot))) != 8'hA5) mismatches++;
            if (mismatches != 0) fail($sformatf("job %0d output has %0d wrong bytes", job, mismatches));
          end
          if (failed == errors_before) passed++;
        end
      end
    end
  end

  // Unit latencies, taken from the start strobes that the unit checkers hold to LATENCY
  longint vnp_first_in = -1;
  longint cnp_first_in = -1;
  int     vnp_latency = 0;
  int     cnp_latency = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.read_vnp_start[0] && vnp_first_in < 0) vnp_first_in = cycle;
      if (u_dut.vnp_column_start[0] && vnp_latency == 0 && vnp_first_in >= 0) vnp_latency = int'(cycle - vnp_first_in);
      if (u_dut.align_cnp_start && cnp_first_in < 0) cnp_first_in = cycle;
      if (u_dut.cnp_out_start[0] && cnp_latency == 0 && cnp_first_in >= 0) cnp_latency = int'(cycle - cnp_first_in);
    end
  end

  // Budget of the core's own steps: address generator, read to VNP start, align, write-back
  localparam int ADDR_CYCLES = 5;
  localparam int READ_CYCLES = 4;
  localparam int ALIGN_CYCLES = 1;

  // Request to last write of a slot read in phases_m1 + 1 phases
  function automatic int design_latency(int phases_m1);
    return ADDR_CYCLES + READ_CYCLES + vnp_latency + ALIGN_CYCLES + cnp_latency + NM + 2 * phases_m1 * NM;
  endfunction

  // Slot start to the release of its frame's next row
  function automatic int design_turnaround(int phases_m1);
    return READ_CYCLES + vnp_latency + ALIGN_CYCLES + cnp_latency + 1 + 2 * phases_m1 * NM;
  endfunction

  // Measure per-slot latency against the budget
  longint slot_request[$];
  longint slot_start[$];
  longint slot_release_start[$];
  int     slot_phases[$];
  int     slot_release_phases[$];
  longint latency_min = 0;
  longint latency_max = 0;
  longint turnaround_max = 0;
  longint slots_measured = 0;
  int     latency_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.ctrl_addr_req_valid) slot_request.push_back(cycle);
      if (u_dut.addr_slot_valid) begin
        slot_start.push_back(cycle);
        slot_release_start.push_back(cycle);
        slot_phases.push_back(int'(u_dut.addr_slot.phases_m1));
        slot_release_phases.push_back(int'(u_dut.addr_slot.phases_m1));
      end
      if (u_dut.write_ctrl_release && slot_release_start.size() > 0) begin
        longint turnaround;
        int     phases_m1;
        turnaround = cycle - slot_release_start.pop_front();
        phases_m1 = slot_release_phases.pop_front();
        if (phases_m1 == 0 && turnaround > turnaround_max) turnaround_max = turnaround;
        if (turnaround != longint'(design_turnaround(phases_m1))) begin
          if (latency_errors == 0) begin
            fail($sformatf("slot release %0d cycles after its start, budget %0d", turnaround,
                           design_turnaround(phases_m1)));
          end
          latency_errors++;
        end
      end
      if (u_dut.write_ctrl_done && slot_start.size() > 0 && slot_request.size() > 0) begin
        longint latency;
        int     phases_m1;
        void'(slot_start.pop_front());
        latency = cycle - slot_request.pop_front();
        phases_m1 = slot_phases.pop_front();
        slots_measured++;
        if (phases_m1 == 0) begin
          if (latency_min == 0 || latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
        if (latency != longint'(design_latency(phases_m1))) begin
          if (latency_errors == 0) begin
            fail($sformatf("slot request to last write %0d cycles with %0d phases, budget %0d", latency,
                           phases_m1 + 1, design_latency(phases_m1)));
          end
          latency_errors++;
        end
      end
    end
  end

  // Throughput counters
  longint window_slots = 0;
  longint window_iterations = 0;
  longint window_first = -1;
  longint window_last = 0;
  longint frame_first = -1;
  longint frame_cycles = 0;
  bit     window_open = 1'b0;

  always @(posedge clk) begin
    if (window_open && u_dut.ctrl_addr_req_valid) begin
      window_slots++;
      if (window_first < 0) window_first = cycle;
      if (frame_first < 0) frame_first = cycle;
    end
    if (window_open && core_stats_iter_valid) begin
      window_iterations += longint'(core_stats_iterations);
      window_last = cycle;
      frame_cycles += cycle - frame_first;
      frame_first = -1;
    end
  end

  task automatic open_window();
    window_slots = 0;
    window_iterations = 0;
    window_first = -1;
    window_last = 0;
    frame_first = -1;
    frame_cycles = 0;
    window_open = 1'b1;
  endtask

  // Print state on a stall
  task automatic dump_state();
    for (int e = 0; e < 4; e++) begin
      $display("  entry %0d state %0d intrinsic %0d", e, u_dut.u_iter_ctrl.entry_q[e].state,
               u_dut.u_iter_ctrl.entry_q[e].intrinsic_buf);
    end
    for (int f = 0; f < 2; f++) begin
      $display("  frame %0d state %0d entry %0d iteration %0d row %0d outstanding %0d", f,
               u_dut.u_iter_ctrl.frame_q[f].state, u_dut.u_iter_ctrl.frame_q[f].entry,
               u_dut.u_iter_ctrl.frame_q[f].iteration, u_dut.u_iter_ctrl.frame_q[f].row,
               u_dut.u_iter_ctrl.frame_q[f].outstanding);
    end
    $display("  issuing %0d in flight %0d intrinsic busy %b", u_dut.u_iter_ctrl.issuing_q,
             u_dut.u_iter_ctrl.in_flight_q, u_dut.u_iter_ctrl.intrinsic_busy_q);
  endtask

  // Trace job and frame events

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (scheduler_core_job_valid && scheduler_core_job_ready) $display("[%0d] accept job %0d", cycle, scheduler_core_job.job);
      if (u_dut.ctrl_load_valid && u_dut.ctrl_load_ready) $display("[%0d] load job %0d intrinsic %0d dec %0d", cycle,
          u_dut.ctrl_load.job.job, u_dut.ctrl_load.intrinsic_buf, u_dut.ctrl_load.dec_buf);
      if (u_dut.load_ctrl_done_valid && u_dut.load_ctrl_done_ready) $display("[%0d] loaded job %0d", cycle,
          u_dut.load_ctrl_done.job);
      for (int f = 0; f < 2; f++) begin
        if (u_dut.u_iter_ctrl.frame_finish[f]) $display("[%0d] frame %0d finishes, status %0d iterations %0d", cycle,
            f, u_dut.u_iter_ctrl.frame_status[f], u_dut.u_iter_ctrl.frame_iterations[f]);
      end
      if (u_dut.u_iter_ctrl.select_valid) $display("[%0d] row of frame %0d", cycle, u_dut.u_iter_ctrl.select_frame);
      if (u_dut.ctrl_out_valid && u_dut.ctrl_out_ready) $display("[%0d] output job %0d", cycle, u_dut.ctrl_out.job.job);
      if (core_scheduler_result_valid && core_scheduler_result_ready) $display("[%0d] result job %0d", cycle,
          core_scheduler_result.job);
    end
  end

  // Wait until every submitted job has its result, leaving prepared jobs alone
  task automatic drain(string name);
    bit busy;
    last_progress = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int j = 0; j < JOBS; j++) if (jobs[j].outstanding && jobs[j].submitted) busy = 1'b1;
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("%s: no result for %0d cycles", name, STALL_LIMIT));
        dump_state();
        for (int j = 0; j < JOBS; j++) if (jobs[j].submitted) jobs[j].outstanding = 1'b0;
        busy = 1'b0;
      end
    end while (busy);
  endtask

  // Run a job list
  task automatic run_jobs(string name, int job_list[$], bit lone);
    $display("[%0d] %s: %0d frames%s", cycle, name, job_list.size(), lone ? ", one at a time" : "");
    foreach (job_list[i]) begin
      submit(job_list[i]);
      if (lone) drain(name);
    end
    drain(name);
    $display("[%0d] %s: done, %0d passed, %0d failed so far", cycle, name, passed, failed);
  endtask

  function automatic void make_jobs(int slot, int frames, int errors_min, int errors_max, ref int job_list[$]);
    int errors[$];
    job_list.delete();
    for (int f = 0; f < frames; f++) begin
      random_errors(slot, errors_min + $urandom % (errors_max - errors_min + 1), errors);
      job_list.push_back(prepare_job(slot, errors));
    end
  endfunction

  // Tests
  task automatic test_nominal();
    int job_list[$];
    make_code(0, 64, 24, 0, 10, 4);
    make_jobs(0, 6, 0, 12, job_list);
    run_jobs("nominal", job_list, 1'b0);
  endtask

  task automatic test_dc12_z128();
    int job_list[$];
    make_code(1, 128, 12, 0, 10, 4);
    make_jobs(1, 4, 1, 10, job_list);
    run_jobs("dc12_z128", job_list, 1'b0);
  endtask

  task automatic test_dc16_z96();
    int job_list[$];
    make_code(2, 96, 16, 0, 10, 4);
    make_jobs(2, 4, 1, 10, job_list);
    run_jobs("dc16_z96", job_list, 1'b0);
  endtask

  task automatic test_shortened();
    int job_list[$];
    int errors[$];
    int first;
    make_code(3, 64, 24, 150, 10, 4);
    first = code_k(3) - 150;
    errors = '{first - 1, first - 3, first, first + 2};
    job_list.push_back(prepare_job(3, errors));
    errors = '{first - 2, first + 1};
    job_list.push_back(prepare_job(3, errors));
    random_errors(3, 6, errors);
    job_list.push_back(prepare_job(3, errors));
    run_jobs("shortened", job_list, 1'b0);
  endtask

  task automatic test_codeword();
    int job_list[$];
    make_code(4, 64, 24, 0, 10, 4);
    make_jobs(4, 3, 0, 0, job_list);
    foreach (job_list[i]) begin
      if (jobs[job_list[i]].iterations != 1 || jobs[job_list[i]].corrected != 0) begin
        fail("model does not converge a codeword in iteration 1");
      end
    end
    run_jobs("codeword", job_list, 1'b0);
  endtask

  task automatic test_parity();
    int job_list[$];
    int errors[$];
    make_code(5, 32, 12, 0, 10, 4);
    for (int m = code_k(5); m < stored_symbols(5); m++) begin
      errors = '{m};
      job_list.push_back(prepare_job(5, errors));
      if (job_list.size() == 4 || m == stored_symbols(5) - 1) begin
        run_jobs($sformatf("parity up to %0d", m), job_list, 1'b0);
        job_list.delete();
      end
    end
  endtask

  task automatic test_mixed();
    int job_list[$];
    int errors[$];
    make_code(6, 128, 12, 0, 10, 4);
    make_code(7, 64, 24, 0, 10, 4);
    for (int f = 0; f < 8; f++) begin
      int slot;
      slot = (f % 2 == 0) ? 6 : 7;
      random_errors(slot, 1 + $urandom % 8, errors);
      job_list.push_back(prepare_job(slot, errors));
    end
    run_jobs("mixed dc 12 and 24", job_list, 1'b0);
  endtask

  task automatic test_limit();
    int job_list[$];
    make_code(8, 64, 24, 0, 3, 4);
    make_jobs(8, 3, 90, 120, job_list);
    run_jobs("iteration limit", job_list, 1'b0);
  endtask

  // Soft decodes of two to seven reads on the nominal code and on dc 12, Z 128
  task automatic test_soft();
    int job_list[$];
    int errors[$];
    make_code(11, 64, 24, 0, 10, 4);
    make_code(12, 128, 12, 0, 10, 4);
    for (int f = 0; f < 8; f++) begin
      int slot;
      int reads;
      slot = (f % 4 == 3) ? 12 : 11;
      reads = 2 + (f % 6);
      random_errors(slot, 4 + $urandom % 12, errors);
      job_list.push_back(prepare_reads(slot, errors, reads, SOFT_TABLE_BASE + reads, 24));
      $display("[%0d] soft: job %0d, slot %0d, %0d reads, %0d error symbols, model status %0d after %0d iterations",
               cycle, job_list[$], slot, reads, errors.size(), jobs[job_list[$]].status, jobs[job_list[$]].iterations);
    end
    run_jobs("soft", job_list, 1'b0);
  endtask

  // Abort a job by index
  task automatic abort_job(int job);
    @(negedge clk);
    scheduler_core_abort_job = JOB_BITS'(job);
    scheduler_core_abort_valid = 1'b1;
    @(negedge clk);
    scheduler_core_abort_valid = 1'b0;
    if (trace) $display("[%0d] abort job %0d", cycle, job);
  endtask

  // Expect an empty ABORTED result
  function automatic void expect_aborted(int job);
    jobs[job].status = int'(STATUS_ABORTED);
    jobs[job].iterations = 0;
    jobs[job].corrected = 0;
    jobs[job].zero_to_one = 0;
    jobs[job].one_to_zero = 0;
    for (int b = 0; b < MAX_BYTES; b++) jobs[job].user[b] = 8'hA5;
  endfunction

  // Aborts while loading and while decoding, with a decoding partner checked against the model
  task automatic test_abort();
    int job_list[$];
    int errors[$];
    int loading;
    int decoding;
    int partner;
    int after;
    make_code(10, 64, 24, 0, 10, 4);
    random_errors(10, 200, errors);
    decoding = prepare_job(10, errors);
    random_errors(10, 4, errors);
    partner = prepare_job(10, errors);
    random_errors(10, 4, errors);
    loading = prepare_job(10, errors);
    random_errors(10, 4, errors);
    after = prepare_job(10, errors);
    if (jobs[decoding].status != int'(STATUS_UNCORRECTABLE)) fail("abort: model corrects the frame meant to run to its limit");
    expect_aborted(decoding);
    expect_aborted(loading);
    $display("[%0d] abort: while decoding and while loading", cycle);
    submit(decoding);
    submit(partner);
    @(posedge clk iff (u_dut.load_ctrl_done_valid && u_dut.load_ctrl_done_ready));
    repeat (400) @(posedge clk);
    abort_job(decoding);
    submit(loading);
    repeat (20) @(posedge clk);
    abort_job(loading);
    submit(after);
    drain("abort");
    $display("[%0d] abort: done, %0d passed, %0d failed so far", cycle, passed, failed);
  endtask

  // Cycle of each job's result, for the order of results after an abort
  longint result_cycle[JOBS];

  always @(posedge clk) begin
    if (rst_n && core_scheduler_result_valid && core_scheduler_result_ready) begin
      result_cycle[int'(core_scheduler_result.job)] = cycle;
    end
  end

  // Abort a job in the cycle that the iteration control checker shows it waiting, a loaded job for a
  // frame area or a decoding frame for its row turn, after skip earlier waits have passed
  task automatic abort_when_waiting(string name, int job, bit for_turn, int skip);
    bit was_waiting;
    bit aborted;
    was_waiting = 1'b0;
    aborted = 1'b0;
    for (int c = 0; c < STALL_LIMIT && !aborted; c++) begin
      bit waiting;
      @(negedge clk);
      waiting = 1'b0;
      for (int e = 0; e < bal_core_pkg::DEC_BUFS; e++) begin
        if (!u_dut.u_iter_ctrl.u_bal_iter_ctrl_chk.entry_free[e] &&
            int'(u_dut.u_iter_ctrl.u_bal_iter_ctrl_chk.entry_job[e]) == job &&
            (for_turn ? u_dut.u_iter_ctrl.u_bal_iter_ctrl_chk.entry_waits_for_turn[e]
                      : u_dut.u_iter_ctrl.u_bal_iter_ctrl_chk.entry_waits_for_frame[e])) begin
          waiting = 1'b1;
        end
      end
      if (waiting && !was_waiting && skip > 0) begin
        skip--;
      end else if (waiting && !was_waiting) begin
        scheduler_core_abort_job = JOB_BITS'(job);
        scheduler_core_abort_valid = 1'b1;
        @(negedge clk);
        scheduler_core_abort_valid = 1'b0;
        aborted = 1'b1;
        $display("[%0d] %s: job %0d aborted while waiting for %s", cycle, name, job,
                 for_turn ? "its row turn" : "a frame area");
      end
      was_waiting = waiting;
    end
    if (!aborted) fail($sformatf("%s: job %0d never waited for %s", name, job, for_turn ? "its row turn" : "a frame area"));
  endtask

  // Expect an aborted job's result ahead of the result of a job that decodes beside it
  function automatic void expect_first(string name, int aborted, int other);
    if (jobs[aborted].outstanding || jobs[other].outstanding) return;
    if (result_cycle[aborted] >= result_cycle[other]) begin
      fail($sformatf("%s: aborted job %0d returned at cycle %0d, after job %0d at cycle %0d", name, aborted,
                     result_cycle[aborted], other, result_cycle[other]));
    end else begin
      passed++;
    end
  endfunction

  // Aborts of a loaded job waiting for a frame area and of decoding frames waiting for their row turn
  task automatic test_abort_waiting();
    int errors[$];
    int first;
    int second;
    int loaded;
    int after;
    int lead;
    int early;
    int later;
    int tail;
    make_code(13, 64, 24, 0, 10, 4);

    // Keep both frame areas busy to the limit while a third job loads
    random_errors(13, 200, errors);
    first = prepare_job(13, errors);
    random_errors(13, 200, errors);
    second = prepare_job(13, errors);
    random_errors(13, 4, errors);
    loaded = prepare_job(13, errors);
    random_errors(13, 4, errors);
    after = prepare_job(13, errors);
    if (jobs[first].status != int'(STATUS_UNCORRECTABLE) || jobs[second].status != int'(STATUS_UNCORRECTABLE)) begin
      fail("abort_waiting: model corrects a frame meant to run to its limit");
    end
    expect_aborted(loaded);
    $display("[%0d] abort_waiting: loaded job behind two decoding frames", cycle);
    submit(first);
    submit(second);
    submit(loaded);
    abort_when_waiting("abort_waiting", loaded, 1'b0, 0);
    submit(after);
    drain("abort_waiting");
    expect_first("abort_waiting", loaded, first);
    expect_first("abort_waiting", loaded, second);

    // Decode one frame to its limit and abort two partners while they wait for a row turn, the
    // first at its first wait and the second at a wait after it has issued a row
    random_errors(13, 200, errors);
    lead = prepare_job(13, errors);
    random_errors(13, 200, errors);
    early = prepare_job(13, errors);
    random_errors(13, 200, errors);
    later = prepare_job(13, errors);
    random_errors(13, 4, errors);
    tail = prepare_job(13, errors);
    if (jobs[lead].status != int'(STATUS_UNCORRECTABLE)) fail("abort_waiting: model corrects the lead frame");
    expect_aborted(early);
    expect_aborted(later);
    $display("[%0d] abort_waiting: decoding frames waiting for their row turn", cycle);
    submit(lead);
    submit(early);
    abort_when_waiting("abort_waiting", early, 1'b1, 0);
    submit(later);
    abort_when_waiting("abort_waiting", later, 1'b1, 1);
    submit(tail);
    drain("abort_waiting");
    expect_first("abort_waiting", early, lead);
    expect_first("abort_waiting", later, lead);
    $display("[%0d] abort_waiting: done, %0d passed, %0d failed so far", cycle, passed, failed);
  endtask

  // Throughput on the nominal code, back to back and one frame at a time
  task automatic test_throughput();
    int   job_list[$];
    real  per_iteration;
    real  lone_per_iteration;
    real  idle_slots;
    longint lone_iterations;
    longint back_iterations;
    make_code(9, 64, 24, 0, 10, 4);
    make_jobs(9, 12, 2, 6, job_list);
    open_window();
    run_jobs("back to back", job_list, 1'b0);
    window_open = 1'b0;
    per_iteration = real'(window_last - window_first) / real'(window_iterations);
    back_iterations = window_iterations;
    idle_slots = (real'(window_last - window_first) - real'(window_slots * T)) / real'(T);
    make_jobs(9, 3, 2, 6, job_list);
    open_window();
    run_jobs("lone frame", job_list, 1'b1);
    window_open = 1'b0;
    lone_per_iteration = real'(frame_cycles) / real'(window_iterations);
    lone_iterations = window_iterations;
    begin
      string build_name;
      string command;
      build_name = (BUILD == BUILD_LARGE) ? "large" : "small";
      command = $sformatf("dv/unit/core/run.sh %s %0d throughput", build_name, run_seed);
      $display("MEASURED: VNP latency %0d, CNP latency %0d, %0d slots checked against the budget, %0d off it",
               vnp_latency, cnp_latency, slots_measured, latency_errors);
      $display("FIGURE | %s | slot request to last write | %0d to %0d cycles, budget %0d | %s", build_name,
               latency_min, latency_max, design_latency(0), command);
      $display("FIGURE | %s | slot start to release of the next row | %0d cycles, budget %0d | %s", build_name,
               turnaround_max, design_turnaround(0), command);
      $display("FIGURE | %s | back to back, cycles per iteration | %0.1f over %0d iterations, %0.1f idle slots, target %0d | %s",
               build_name, per_iteration, back_iterations, idle_slots, TARGET_CYCLES, command);
      $display("FIGURE | %s | lone frame, cycles per iteration | %0.1f over %0d iterations | %s", build_name,
               lone_per_iteration, lone_iterations, command);
    end
    if (per_iteration > real'(TARGET_CYCLES)) begin
      fail($sformatf("iteration time %0.1f cycles exceeds the target of %0d", per_iteration, TARGET_CYCLES));
    end
  endtask

  // Check that the loader writes nothing between reset and the first job
  bit job_seen = 1'b0;
  bit idle_write_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      job_seen <= 1'b0;
    end else begin
      if (scheduler_core_job_valid && scheduler_core_job_ready) job_seen <= 1'b1;
      if (!job_seen && !idle_write_seen && u_dut.u_loader.group_wr_enable) begin
        idle_write_seen <= 1'b1;
        fail("the loader wrote its group RAM before the first job after reset");
      end
    end
  end

  // Stop a run that passes +max_cycles=N, such as a mutant run that waits on a job
  // the core never accepts, where the stall check of the drain cannot see it
  initial begin
    longint max_cycles;
    if ($value$plusargs("max_cycles=%d", max_cycles) && max_cycles > 0) begin
      wait (cycle >= max_cycles);
      fail($sformatf("watchdog: no result for %0d cycles", max_cycles));
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "core: watchdog");
    end
  end

  initial begin
    int    seed;
    string test;
    string coverage_file;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    run_seed = seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    trace = $test$plusargs("trace");
`ifdef BAL_CORE_DUMP
    // Dump the waveform
    $dumpfile("core.fst");
    $dumpvars(0, bal_core_tb);
`endif
    void'($urandom(seed));
    $display("core: build %s, seed %0d, test %s", BUILD == BUILD_LARGE ? "large" : "small", seed, test);

    for (int t = 0; t < LLR_TABLES; t++) tables[t] = '0;
    tables[HARD_TABLE][0] = 6'sd10;
    tables[HARD_TABLE][1] = -6'sd10;

    // Give R reads a table from +24 at region 0 down to -24 at region R
    for (int reads = 2; reads <= READS; reads++) begin
      for (int region = 0; region <= reads; region++) begin
        tables[SOFT_TABLE_BASE+reads][region] = 6'((24 * (reads - 2 * region)) / reads);
      end
    end
    for (int j = 0; j < JOBS; j++) jobs[j].outstanding = 1'b0;

    scheduler_core_job_valid = 1'b0;
    scheduler_core_job = '0;
    scheduler_core_abort_valid = 1'b0;
    scheduler_core_abort_job = '0;

    // Drop reset after time zero and before the first clock edge, because a
    // change at time zero is not seen as an edge by the asynchronous resets
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (test == "all" || test == "nominal") test_nominal();
    if (test == "all" || test == "codeword") test_codeword();
    if (test == "all" || test == "dc12_z128") test_dc12_z128();
    if (test == "all" || test == "dc16_z96") test_dc16_z96();
    if (test == "all" || test == "shortened") test_shortened();
    if (test == "all" || test == "parity") test_parity();
    if (test == "all" || test == "mixed") test_mixed();
    if (test == "all" || test == "limit") test_limit();
    if (test == "all" || test == "abort") test_abort();
    if (test == "all" || test == "abort_waiting") test_abort_waiting();
    if (test == "all" || test == "soft") test_soft();
    if (test == "all" || test == "throughput") test_throughput();

    if (passed == 0 && failed == 0) fail($sformatf("no test named %s", test));
    $display("%0d passed, %0d failed", passed, failed);

    // Save coverage before final blocks
    if ($value$plusargs("COVERAGE_FILE=%s", coverage_file)) tb_coverage_save(coverage_file);
    if (failed != 0) $fatal(1, "core: failures");
    $finish;
  end

endmodule
