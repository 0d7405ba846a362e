// Encoder unit testbench

module bal_encoder_tb;

  import bal_pkg::*;

  import "DPI-C" function int bal_encoder_tb_encode(
    input int z,
    input int dc,
    input int shortening,
    input int coef[],
    input int shift[],
    input byte unsigned user[],
    inout byte unsigned frame[]
  );

  import "DPI-C" function int bal_encoder_tb_syndrome(
    input int z,
    input int dc,
    input int shortening,
    input int coef[],
    input int shift[],
    input byte unsigned frame[]
  );

  import "DPI-C" function int bal_encoder_tb_singular(
    input int z,
    input int dc,
    input int coef [],
    input int shift[]
  );

  parameter build_e BUILD = BUILD_LARGE;

  localparam int MAX_BYTES = 2048;
  localparam int GUARD_BYTES = 40;
  localparam byte unsigned FILL = 8'hA5;
  localparam int RANDOM_JOBS = 400;
  localparam int RESET_JOBS = 120;
  localparam int RATE_FRAMES = 14;
  localparam int RATE_SKIP = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bit trace = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic                             scheduler_enc_job_valid;
  logic                             scheduler_enc_job_ready;
  enc_job_t                         scheduler_enc_job;
  logic                             scheduler_enc_abort_valid;
  logic        [      JOB_BITS-1:0] scheduler_enc_abort_job;
  logic                             enc_scheduler_result_valid;
  logic                             enc_scheduler_result_ready;
  job_result_t                      enc_scheduler_result;
  logic                             enc_code_rd_valid;
  logic        [CODE_SLOT_BITS-1:0] enc_code_rd_slot;
  code_slot_t                       code_enc_rd_data;
  logic                             enc_dma_rd_req_valid;
  logic                             enc_dma_rd_req_ready;
  dma_req_t                         enc_dma_rd_req;
  logic                             dma_enc_rd_valid;
  logic                             dma_enc_rd_ready;
  logic        [ AXI_DATA_BITS-1:0] dma_enc_rd_data;
  logic                             dma_enc_rd_last;
  logic                             dma_enc_rd_error;
  logic                             enc_dma_wr_req_valid;
  logic                             enc_dma_wr_req_ready;
  dma_req_t                         enc_dma_wr_req;
  logic                             enc_dma_wr_valid;
  logic                             enc_dma_wr_ready;
  logic        [ AXI_DATA_BITS-1:0] enc_dma_wr_data;
  logic                             enc_dma_wr_last;
  logic                             dma_enc_wr_done;
  logic                             dma_enc_wr_error;

  bal_encoder #(
      .BUILD(BUILD)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .scheduler_enc_job_valid   (scheduler_enc_job_valid),
      .scheduler_enc_job_ready   (scheduler_enc_job_ready),
      .scheduler_enc_job         (scheduler_enc_job),
      .scheduler_enc_abort_valid (scheduler_enc_abort_valid),
      .scheduler_enc_abort_job   (scheduler_enc_abort_job),
      .enc_scheduler_result_valid(enc_scheduler_result_valid),
      .enc_scheduler_result_ready(enc_scheduler_result_ready),
      .enc_scheduler_result      (enc_scheduler_result),
      .enc_code_rd_valid         (enc_code_rd_valid),
      .enc_code_rd_slot          (enc_code_rd_slot),
      .code_enc_rd_data          (code_enc_rd_data),
      .enc_dma_rd_req_valid      (enc_dma_rd_req_valid),
      .enc_dma_rd_req_ready      (enc_dma_rd_req_ready),
      .enc_dma_rd_req            (enc_dma_rd_req),
      .dma_enc_rd_valid          (dma_enc_rd_valid),
      .dma_enc_rd_ready          (dma_enc_rd_ready),
      .dma_enc_rd_data           (dma_enc_rd_data),
      .dma_enc_rd_last           (dma_enc_rd_last),
      .dma_enc_rd_error          (dma_enc_rd_error),
      .enc_dma_wr_req_valid      (enc_dma_wr_req_valid),
      .enc_dma_wr_req_ready      (enc_dma_wr_req_ready),
      .enc_dma_wr_req            (enc_dma_wr_req),
      .enc_dma_wr_valid          (enc_dma_wr_valid),
      .enc_dma_wr_ready          (enc_dma_wr_ready),
      .enc_dma_wr_data           (enc_dma_wr_data),
      .enc_dma_wr_last           (enc_dma_wr_last),
      .dma_enc_wr_done           (dma_enc_wr_done),
      .dma_enc_wr_error          (dma_enc_wr_error)
  );

  // Scoreboard counters
  int passed = 0;
  int failed = 0;
  int status_count[4] = '{0, 0, 0, 0};
  int invalid_count = 0;

  function automatic void fail(string message);
    failed++;
    $display("[%0d] FAIL: %s", cycle, message);
  endfunction

  // Traffic knobs, percentages unless noted
  int rd_req_ready_pct = 100;
  int rd_valid_pct = 100;
  int rd_error_pct = 0;
  int rd_latency = 4;
  int wr_req_ready_pct = 100;
  int wr_ready_pct = 100;
  int wr_error_pct = 0;
  int done_delay_max = 0;
  int result_ready_pct = 100;
  int job_valid_pct = 100;
  int abort_permille = 0;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  // Code slots
  code_slot_t codes[CODE_SLOTS];
  int code_coef[CODE_SLOTS][2*24];
  int code_shift[CODE_SLOTS][2*22];
  bit code_singular[CODE_SLOTS];

  function automatic void make_code(int slot, int dc, int z, int shortening, bit singular);
    code_slot_t code;
    int k;
    code = '0;
    code.valid = 1'b1;
    code.z = 8'(z);
    code.dc = 5'(dc);
    code.shortening = 11'(shortening);
    code.iter_limit = 6'd10;
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < 24; b++) begin
        code_coef[slot][r*24+b] = 0;
        if (b < dc) code_coef[slot][r*24+b] = 1 + ($urandom % 63);
        code.coef[r][b] = 6'(code_coef[slot][r*24+b]);
      end
      for (int b = 0; b < 22; b++) begin
        code_shift[slot][r*22+b] = 0;
        if (b < dc - 2) code_shift[slot][r*22+b] = $urandom % z;
        code.shift[r][b] = 7'(code_shift[slot][r*22+b]);
      end
    end

    // Draw staircase coefficients until the model agrees on singularity
    do begin
      k = 1 + ($urandom % 63);
      for (int r = 0; r < 2; r++) begin
        for (int b = dc - 2; b < dc; b++) begin
          code_coef[slot][r*24+b] = singular ? k : 1 + ($urandom % 63);
          code.coef[r][b] = 6'(code_coef[slot][r*24+b]);
        end
      end
    end while ((bal_encoder_tb_singular(
        z, dc, code_coef[slot], code_shift[slot]
    ) != 0) != singular);
    codes[slot] = code;
    code_singular[slot] = singular;
  endfunction

  function automatic int user_bytes(int slot);
    return (6 * ((codes[slot].dc - 2) * codes[slot].z - codes[slot].shortening) + 7) / 8;
  endfunction

  function automatic int frame_bytes(int slot);
    return (6 * (codes[slot].dc * codes[slot].z - codes[slot].shortening) + 7) / 8;
  endfunction

  // Answer code table reads one cycle later
  always @(posedge clk) begin
    if (enc_code_rd_valid) code_enc_rd_data <= codes[enc_code_rd_slot];
  end

  // Memory
  byte unsigned mem[longint unsigned];

  function automatic byte unsigned mem_read(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  // Jobs in flight
  typedef struct {
    bit              active;
    int              serial;
    int              slot;
    longint unsigned src;
    longint unsigned dst;
    bit              abort_sent;
    longint          abort_cycle;
    bit              read_seen;
    bit              read_error;
    bit              last_beat_seen;
    longint          last_beat_cycle;
    bit              write_seen;
    longint          write_cycle;
    bit              write_error;
  } job_info_t;

  job_info_t jobs[JOBS];
  int src_job[longint unsigned];
  int dst_job[longint unsigned];
  int serial_next = 0;
  int jobs_sent = 0;
  int jobs_done = 0;
  int jobs_lost = 0;
  longint result_cycle[$];
  int todo_slots[$];

  // Offer to-do jobs
  always @(posedge clk) begin
    begin
      if (scheduler_enc_job_valid && scheduler_enc_job_ready) begin
        if (trace)
          $display(
              "[%0d] accept job %0d serial %0d slot %0d",
              cycle,
              scheduler_enc_job.job,
              jobs[scheduler_enc_job.job].serial,
              scheduler_enc_job.code_slot
          );
        jobs[scheduler_enc_job.job].active = 1'b1;
        jobs_sent++;
      end
      if (!scheduler_enc_job_valid || scheduler_enc_job_ready) begin
        scheduler_enc_job_valid <= 1'b0;
        if ((todo_slots.size() != 0) && chance(job_valid_pct)) begin
          int index;
          int free  [$];
          free.delete();
          for (int j = 0; j < JOBS; j++) begin
            if (!jobs[j].active) begin
              free.push_back(j);
            end
          end
          if (free.size() != 0) begin
            int slot;
            job_info_t info;
            index = free[$urandom%free.size()];
            slot = todo_slots.pop_front();
            info = '{default: 0};
            info.serial = serial_next++;
            info.slot = slot;
            info.src = 64'h1_0000_0000 + 64'(info.serial) * 64'h1000 + 64'($urandom % 64);
            info.dst = 64'h2_0000_0000 + 64'(info.serial) * 64'h1000 + 64'($urandom % 64);
            for (int b = 0; b < user_bytes(slot); b++) mem[info.src+64'(b)] = 8'($urandom);
            for (int b = 0; b < frame_bytes(slot) + GUARD_BYTES; b++) mem[info.dst+64'(b)] = FILL;
            src_job[info.src] = index;
            dst_job[info.dst] = index;
            jobs[index] = info;
            scheduler_enc_job_valid <= 1'b1;
            scheduler_enc_job <= '{
                job: 6'(index),
                code_slot: 4'(slot),
                src: info.src,
                dst: info.dst
            };
          end
        end
      end
    end
  end

  // Aborts, mostly of jobs in flight and sometimes of idle indices
  always @(posedge clk) begin
    scheduler_enc_abort_valid <= 1'b0;
    if (rst_n && (abort_permille != 0) && (($urandom % 1000) < abort_permille)) begin
      int index;
      int held  [$];
      held.delete();
      for (int j = 0; j < JOBS; j++) if (jobs[j].active) held.push_back(j);
      index = $urandom % JOBS;
      if ((held.size() != 0) && chance(80)) index = held[$urandom%held.size()];
      scheduler_enc_abort_valid <= 1'b1;
      scheduler_enc_abort_job   <= 6'(index);
      if (jobs[index].active && !jobs[index].abort_sent) begin
        jobs[index].abort_sent  = 1'b1;
        jobs[index].abort_cycle = cycle + 1;
      end
    end
  end

  // DMA read client model
  typedef struct {
    longint unsigned addr;
    int              bytes;
    int              beats;
    bit              error;
    int              job;
    longint          ready_cycle;
  } rd_req_t;

  rd_req_t rd_queue[$];
  int rd_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_queue.delete();
      rd_beat = 0;
      enc_dma_rd_req_ready <= 1'b0;
      dma_enc_rd_valid <= 1'b0;
    end else begin
      // Accept a request
      if (enc_dma_rd_req_valid && enc_dma_rd_req_ready) begin
        rd_req_t request;
        request.addr = enc_dma_rd_req.addr;
        request.bytes = int'(enc_dma_rd_req.bytes);
        request.beats = (request.bytes + 31) / 32;
        request.error = chance(rd_error_pct);
        request.ready_cycle = cycle + longint'(rd_latency);
        request.job = src_job.exists(request.addr) ? src_job[request.addr] : -1;
        if (trace)
          $display(
              "[%0d] read request %h bytes %0d job %0d",
              cycle,
              request.addr,
              request.bytes,
              request.job
          );
        if (request.job < 0 || !jobs[request.job].active) begin
          fail($sformatf("read request at %h names no job in flight", request.addr));
        end else begin
          if (jobs[request.job].read_seen) fail($sformatf("job %0d read twice", request.job));
          if (request.bytes != user_bytes(jobs[request.job].slot)) begin
            fail($sformatf(
                 "job %0d read %0d bytes, expected %0d",
                 request.job,
                 request.bytes,
                 user_bytes(
                     jobs[request.job].slot
                 )
                 ));
          end
          jobs[request.job].read_seen  = 1'b1;
          jobs[request.job].read_error = request.error;
        end
        rd_queue.push_back(request);
      end
      enc_dma_rd_req_ready <= chance(rd_req_ready_pct);

      // Retire a beat
      if (dma_enc_rd_valid && dma_enc_rd_ready) begin
        if (dma_enc_rd_last) begin
          if (rd_queue[0].job >= 0) begin
            jobs[rd_queue[0].job].last_beat_seen  = 1'b1;
            jobs[rd_queue[0].job].last_beat_cycle = cycle;
          end
          void'(rd_queue.pop_front());
          rd_beat = 0;
        end else begin
          rd_beat++;
        end
      end

      // Present or hold a beat
      if (!dma_enc_rd_valid || dma_enc_rd_ready) begin
        dma_enc_rd_valid <= 1'b0;
        if ((rd_queue.size() != 0) && (rd_queue[0].ready_cycle <= cycle) && chance(
                rd_valid_pct
            )) begin
          logic [AXI_DATA_BITS-1:0] data;
          int base;
          base = 32 * rd_beat;
          for (int b = 0; b < 32; b++) begin
            data[8*b+:8] = (base + b < rd_queue[0].bytes) ?
                mem_read(rd_queue[0].addr + 64'(base + b)) : 8'h00;
          end
          dma_enc_rd_valid <= 1'b1;
          dma_enc_rd_data  <= data;
          dma_enc_rd_last  <= (rd_beat == rd_queue[0].beats - 1);
          dma_enc_rd_error <= (rd_beat == rd_queue[0].beats - 1) && rd_queue[0].error;
        end
      end
    end
  end

  // DMA write client model
  typedef struct {
    longint unsigned addr;
    int              bytes;
    int              beats;
    int              job;
  } wr_req_t;

  typedef struct {
    longint due;
    bit     error;
  } done_t;

  wr_req_t wr_queue[$];
  done_t done_queue[$];
  int wr_beat = 0;
  longint last_due = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_queue.delete();
      done_queue.delete();
      wr_beat = 0;
      enc_dma_wr_req_ready <= 1'b0;
      enc_dma_wr_ready <= 1'b0;
      dma_enc_wr_done <= 1'b0;
      dma_enc_wr_error <= 1'b0;
    end else begin
      // Accept a request
      if (enc_dma_wr_req_valid && enc_dma_wr_req_ready) begin
        wr_req_t request;
        request.addr  = enc_dma_wr_req.addr;
        request.bytes = int'(enc_dma_wr_req.bytes);
        request.beats = (request.bytes + 31) / 32;
        request.job   = dst_job.exists(request.addr) ? dst_job[request.addr] : -1;
        if (trace)
          $display(
              "[%0d] write request %h bytes %0d job %0d",
              cycle,
              request.addr,
              request.bytes,
              request.job
          );
        if (request.job < 0 || !jobs[request.job].active) begin
          fail($sformatf("write request at %h names no job in flight", request.addr));
        end else begin
          if (jobs[request.job].write_seen) fail($sformatf("job %0d written twice", request.job));
          if (request.bytes != frame_bytes(jobs[request.job].slot)) begin
            fail($sformatf(
                 "job %0d writes %0d bytes, expected %0d",
                 request.job,
                 request.bytes,
                 frame_bytes(
                     jobs[request.job].slot
                 )
                 ));
          end
          jobs[request.job].write_seen  = 1'b1;
          jobs[request.job].write_cycle = cycle;
          jobs[request.job].write_error = chance(wr_error_pct);
        end
        wr_queue.push_back(request);
      end
      enc_dma_wr_req_ready <= chance(wr_req_ready_pct);

      // Store a beat
      if (enc_dma_wr_valid && enc_dma_wr_ready) begin
        if (wr_queue.size() == 0) begin
          fail("write beat without a request");
        end else begin
          for (int b = 0; b < 32; b++) begin
            if (32 * wr_beat + b < wr_queue[0].bytes)
              mem[wr_queue[0].addr+64'(32*wr_beat+b)] = enc_dma_wr_data[8*b+:8];
          end
          if (enc_dma_wr_last != (wr_beat == wr_queue[0].beats - 1)) begin
            fail($sformatf(
                 "write last flag %0d on beat %0d of %0d",
                 enc_dma_wr_last,
                 wr_beat,
                 wr_queue[0].beats
                 ));
          end
          if (wr_beat == wr_queue[0].beats - 1) begin
            done_t done;
            done.due = cycle + 1 + longint'(done_delay_max == 0 ? 0 : $urandom % (done_delay_max + 1));
            if (done.due <= last_due) done.due = last_due + 1;
            last_due   = done.due;
            done.error = (wr_queue[0].job >= 0) && jobs[wr_queue[0].job].write_error;
            done_queue.push_back(done);
            void'(wr_queue.pop_front());
            wr_beat = 0;
          end else begin
            wr_beat++;
          end
        end
      end
      enc_dma_wr_ready <= chance(wr_ready_pct);

      // Pulse done in request order
      dma_enc_wr_done  <= 1'b0;
      dma_enc_wr_error <= 1'b0;
      if ((done_queue.size() != 0) && (done_queue[0].due <= cycle)) begin
        dma_enc_wr_done  <= 1'b1;
        dma_enc_wr_error <= done_queue[0].error;
        void'(done_queue.pop_front());
      end
    end
  end

  // Check results against the model
  task automatic check_result(job_result_t result);
    job_info_t info;
    int slot;
    bit frame_ok;
    bit untouched;
    bit abort_early;
    byte unsigned user[MAX_BYTES];
    byte unsigned frame[MAX_BYTES];
    int model_status;
    string problem;

    info = jobs[result.job];
    slot = info.slot;
    problem = "";
    for (int b = 0; b < MAX_BYTES; b++) begin
      user[b]  = 0;
      frame[b] = 0;
    end
    for (int b = 0; b < user_bytes(slot); b++) user[b] = mem_read(info.src + 64'(b));
    model_status = bal_encoder_tb_encode(
        int'(codes[slot].z),
        int'(codes[slot].dc),
        int'(codes[slot].shortening),
        code_coef[slot],
        code_shift[slot],
        user,
        frame
    );

    // Compare frame and guard bytes
    frame_ok = 1'b1;
    untouched = 1'b1;
    for (int b = 0; b < frame_bytes(slot) + GUARD_BYTES; b++) begin
      byte unsigned value;
      value = mem_read(info.dst + 64'(b));
      if (value != FILL) untouched = 1'b0;
      if (b < frame_bytes(slot) && value != frame[b]) frame_ok = 1'b0;
      if (b >= frame_bytes(slot) && value != FILL) frame_ok = 1'b0;
    end

    abort_early = info.abort_sent && (!info.last_beat_seen || info.abort_cycle <= info.last_beat_cycle);
    if (result.iterations != 0 || result.corrected_symbols != 0 || result.zero_to_one != 0 || result.one_to_zero != 0) begin
      problem = "nonzero decoder fields";
    end else if (model_status != 0 && !code_singular[slot]) begin
      problem = "model refused a regular slot";
    end else if (code_singular[slot]) begin
      if (model_status == 0) problem = "model encoded a singular slot";
      else if (result.status != STATUS_ABORTED)
        problem = $sformatf("singular slot gave status %0d", result.status);
      else if (!result.invalid && !info.abort_sent) problem = "singular slot without invalid";
      else if (info.read_seen || info.write_seen || !untouched)
        problem = "singular slot moved data";
    end else if (result.invalid) begin
      problem = "invalid set on a regular slot";
    end else if (info.read_error) begin
      if (result.status != STATUS_AXI_ERROR)
        problem = $sformatf("read error gave status %0d", result.status);
      else if (info.write_seen || !untouched) problem = "failed read still wrote";
    end else if (abort_early) begin
      if (result.status != STATUS_ABORTED)
        problem = $sformatf("abort before the last input beat gave status %0d", result.status);
      else if (info.write_seen || !untouched) problem = "aborted job wrote";
    end else if (result.status == STATUS_ABORTED) begin
      if (!info.abort_sent) problem = "aborted without an abort";
      else if (info.write_seen && info.write_cycle < info.abort_cycle)
        problem = "aborted after its write began";
      else if (info.write_seen || !untouched) problem = "aborted job wrote";
    end else if (!info.write_seen) begin
      problem = "finished without a write";
    end else if (info.write_error) begin
      if (result.status != STATUS_AXI_ERROR)
        problem = $sformatf("write error gave status %0d", result.status);
    end else if (result.status != STATUS_OK) begin
      problem = $sformatf("status %0d instead of OK", result.status);
    end else if (!frame_ok) begin
      problem = "frame differs from the model";
    end else if (bal_encoder_tb_syndrome(
            int'(codes[slot].z),
            int'(codes[slot].dc),
            int'(codes[slot].shortening),
            code_coef[slot],
            code_shift[slot],
            frame
        ) != 0) begin
      problem = "model frame has a nonzero syndrome";
    end

    if (problem == "") begin
      passed++;
    end else begin
      fail($sformatf(
           "job %0d (serial %0d, slot %0d, dc %0d, z %0d, s %0d): %s",
           result.job,
           info.serial,
           slot,
           codes[slot].dc,
           codes[slot].z,
           codes[slot].shortening,
           problem
           ));
    end
  endtask

  // Take and check results
  always @(posedge clk) begin
    if (!rst_n) begin
      enc_scheduler_result_ready <= 1'b0;
    end else begin
      if (enc_scheduler_result_valid && enc_scheduler_result_ready) begin
        if (trace)
          $display(
              "[%0d] result job %0d status %0d",
              cycle,
              enc_scheduler_result.job,
              enc_scheduler_result.status
          );
        if (!jobs[enc_scheduler_result.job].active) begin
          fail($sformatf("result for job %0d, which is not in flight", enc_scheduler_result.job));
        end else begin
          check_result(enc_scheduler_result);
          status_count[enc_scheduler_result.status]++;
          if (enc_scheduler_result.invalid) invalid_count++;
          jobs[enc_scheduler_result.job].active = 1'b0;
          jobs_done++;
          result_cycle.push_back(cycle);
        end
      end
      enc_scheduler_result_ready <= chance(result_ready_pct);
    end
  end

  // Check that ports stay quiet in reset and in the first cycle after it
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !reset_seen) begin
      if (scheduler_enc_job_ready || dma_enc_rd_ready || enc_dma_rd_req_valid || enc_dma_wr_req_valid
          || enc_dma_wr_valid || enc_scheduler_result_valid || enc_code_rd_valid) begin
        fail("port active in reset or in the first cycle after it");
      end
    end
    reset_seen <= rst_n;
  end

  // Sequence helpers
  task automatic wait_idle(int limit);
    longint start;
    start = cycle;
    while ((todo_slots.size() != 0 || jobs_done + jobs_lost < jobs_sent || scheduler_enc_job_valid)
           && cycle - start < limit) begin
      @(posedge clk);
    end
    if (cycle - start >= limit) fail("jobs did not complete in time");
    repeat (10) @(posedge clk);
  endtask

  task automatic set_ideal();
    rd_req_ready_pct = 100;
    rd_valid_pct = 100;
    rd_error_pct = 0;
    rd_latency = 4;
    wr_req_ready_pct = 100;
    wr_ready_pct = 100;
    wr_error_pct = 0;
    done_delay_max = 0;
    result_ready_pct = 100;
    job_valid_pct = 100;
    abort_permille = 0;
  endtask

  task automatic set_random();
    rd_req_ready_pct = 40 + $urandom % 61;
    rd_valid_pct = 30 + $urandom % 71;
    rd_error_pct = 8;
    rd_latency = $urandom % 30;
    wr_req_ready_pct = 40 + $urandom % 61;
    wr_ready_pct = 30 + $urandom % 71;
    wr_error_pct = 8;
    done_delay_max = $urandom % 40;
    result_ready_pct = 30 + $urandom % 71;
    job_valid_pct = 20 + $urandom % 81;
    abort_permille = 4 + $urandom % 12;
  endtask

  task automatic apply_reset(int length, int refill);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    for (int j = 0; j < JOBS; j++) begin
      if (jobs[j].active) begin
        jobs[j].active = 1'b0;
        jobs_lost++;
      end
    end

    // Offer the next job while still in reset, so it meets the first cycle after release
    todo_slots.delete();
    for (int n = 0; n < refill; n++) todo_slots.push_back($urandom % CODE_SLOTS);
    job_valid_pct = 100;
    repeat (2) @(posedge clk);
    if (!scheduler_enc_job_valid) fail("no job offered across the reset release");
    rst_n <= 1'b1;
  endtask

  // Code shapes by dc, Z and shortening
  int shape_dc[12] = '{12, 16, 24, 12, 13, 20, 24, 18, 13, 22, 15, 12};
  int shape_z [12] = '{128, 96, 64, 16, 32, 48, 16, 80, 112, 64, 96, 128};

  function automatic void make_codes();
    for (int slot = 0; slot < 12; slot++) begin
      int k;
      int shortening;
      k = (shape_dc[slot] - 2) * shape_z[slot];
      shortening = (slot % 3 == 1) ? ($urandom % k) : ((slot % 3 == 2) ? ($urandom % 40) : 0);
      if (slot < 3) shortening = 0;
      make_code(slot, shape_dc[slot], shape_z[slot], shortening, 1'b0);
    end
    make_code(12, 12, 128, 1100, 1'b0);
    make_code(13, 24, 64, 1407, 1'b0);
    make_code(14, 20, 32, 5, 1'b0);
    make_code(15, 16, 48, 0, 1'b1);
  endfunction

  // Throughput without stalls
  task automatic measure_rate(int slot);
    int  first;
    int  in_beats;
    int  out_beats;
    int  chain;
    int  bound;
    real per_frame;
    set_ideal();
    first = result_cycle.size();
    for (int n = 0; n < RATE_FRAMES; n++) todo_slots.push_back(slot);
    wait_idle(20000);
    per_frame = real'(result_cycle[first+RATE_FRAMES-1] - result_cycle[first+RATE_SKIP])
              / real'(RATE_FRAMES - 1 - RATE_SKIP);
    in_beats = (user_bytes(slot) + 31) / 32;
    out_beats = (frame_bytes(slot) + 31) / 32;
    bound = (in_beats > out_beats ? in_beats : out_beats) + 2;

    // A short frame waits for both chain passes before its parity beats
    chain = 2 * codes[slot].z / 16 + 8 + out_beats - (user_bytes(slot) * 8) / 256;
    if (chain + 2 > bound) bound = chain + 2;
    $display("rate: dc %0d z %0d s %0d: %0d input beats, %0d output beats, %.1f cycles per frame",
             codes[slot].dc, codes[slot].z, codes[slot].shortening, in_beats, out_beats, per_frame);
    $display("rate: %.2f input beats and %.2f output beats per cycle, bound %0d cycles per frame",
             real'(in_beats) / per_frame, real'(out_beats) / per_frame, bound);
    if (per_frame > real'(bound)) begin
      fail($sformatf(
           "rate for dc %0d: %.1f cycles per frame exceeds %0d", codes[slot].dc, per_frame, bound));
    end else begin
      passed++;
    end
  endtask

  // Count held read beats
  bit     hold_watch = 1'b0;
  longint held_beats = 0;
  longint held_last_beats = 0;

  always @(posedge clk) begin
    if (hold_watch && rst_n && dma_enc_rd_valid && !dma_enc_rd_ready) begin
      held_beats++;
      if (dma_enc_rd_last) held_last_beats++;
    end
  end

  // Frames whose last beat leaves a partial word, sent while the result queue is blocked
  task automatic test_held_input();
    int user_symbols[3] = '{40, 84, 1235};
    int shape_z[3] = '{32, 64, 128};
    $display("encoder: partial last words while earlier results are held");
    for (int shape = 0; shape < 3; shape++) begin
      make_code(3 + shape, 12, shape_z[shape], 10 * shape_z[shape] - user_symbols[shape], 1'b0);
    end
    for (int shape = 0; shape < 3; shape++) begin
      set_ideal();
      result_ready_pct = 0;
      held_beats = 0;
      held_last_beats = 0;
      hold_watch = 1'b1;
      for (int n = 0; n < 8; n++) todo_slots.push_back(3 + shape);
      while (todo_slots.size() != 0) @(posedge clk);
      repeat (400) @(posedge clk);
      hold_watch = 1'b0;
      result_ready_pct = 100;
      wait_idle(20000);
      $display("encoder: %0d user symbols, %0d read beats held, %0d of them last beats", user_symbols[shape],
               held_beats, held_last_beats);
      if (held_beats == 0) fail($sformatf("no read beat was held for %0d user symbols", user_symbols[shape]));
    end
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("encoder: seed %0d", seed);
    scheduler_enc_job_valid = 1'b0;
    scheduler_enc_job = '0;
    scheduler_enc_abort_valid = 1'b0;
    scheduler_enc_abort_job = '0;
    make_codes();

    // Offer a job in reset
    set_ideal();
    $display("encoder: directed frames on every slot");
    for (int slot = 0; slot < CODE_SLOTS; slot++) todo_slots.push_back(slot);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_idle(20000);
    $display("encoder: %0d passed, %0d failed so far", passed, failed);

    $display("encoder: throughput with a DMA that never stalls");
    measure_rate(0);
    measure_rate(1);
    measure_rate(2);
    measure_rate(12);

    $display("encoder: %0d random jobs with backpressure, errors and aborts", RANDOM_JOBS);
    set_random();
    for (int n = 0; n < RANDOM_JOBS; n++) todo_slots.push_back($urandom % CODE_SLOTS);
    begin
      int last_report;
      int last_knobs;
      last_report = 0;
      last_knobs  = todo_slots.size();
      while (todo_slots.size() != 0) begin
        @(posedge clk);
        if (jobs_done - last_report >= 100) begin
          last_report = jobs_done;
          $display("encoder: %0d jobs done, %0d passed, %0d failed", jobs_done, passed, failed);
        end
        if (last_knobs - todo_slots.size() >= 50) begin
          last_knobs = todo_slots.size();
          set_random();
        end
      end
    end
    wait_idle(400000);
    $display("encoder: %0d passed, %0d failed so far", passed, failed);

    for (int round = 0; round < 2; round++) begin
      $display("encoder: reset in mid-traffic, round %0d", round + 1);
      set_random();
      for (int n = 0; n < 30; n++) todo_slots.push_back($urandom % CODE_SLOTS);
      repeat (300 + $urandom % 300) @(posedge clk);
      apply_reset(3 + $urandom % 5, RESET_JOBS / 2);
      set_random();
      wait_idle(200000);
    end
    $display("encoder: %0d jobs lost to the reset", jobs_lost);

    test_held_input();

    $display("encoder: %0d jobs sent, %0d completed", jobs_sent, jobs_done);
    $display("encoder: results OK %0d, AXI_ERROR %0d, ABORTED %0d (%0d invalid)",
             status_count[STATUS_OK], status_count[STATUS_AXI_ERROR], status_count[STATUS_ABORTED],
             invalid_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "encoder: failures");
    $finish;
  end

endmodule
