// Testbench shared state and model imports

package bal_tb_pkg;

  // Errors and progress
  import "DPI-C" function void tb_error(input string message);
  import "DPI-C" function int tb_errors();

  // Coverage data
  import "DPI-C" function void tb_coverage_save(input string filename);

  // Memory
  import "DPI-C" function void tb_mem_reset();
  import "DPI-C" function void tb_mem_fill(input longint addr, input int bytes, input int value);
  import "DPI-C" function int tb_mem_read32(input longint addr);
  import "DPI-C" function void tb_mem_write32(input longint addr, input int value);
  import "DPI-C" function void tb_mem_read_beat(input longint addr, output bit [255:0] data);
  import "DPI-C" function void tb_mem_corrupt_beat(output bit [255:0] data);
  import "DPI-C" function void tb_mem_write_issue(input longint addr, input int len);
  import "DPI-C" function int tb_mem_stage_open();
  import "DPI-C" function void tb_mem_stage_beat(input int handle, input longint addr, input bit [255:0] data,
                                                 input bit [31:0] strb);
  import "DPI-C" function int tb_mem_stage_close(input int handle, input int commit, input longint aw_cycle,
                                                  input longint b_cycle);
  import "DPI-C" function void tb_mem_flip_bits(input longint addr, input int bits, input int count);
  import "DPI-C" function int tb_region_ring(input longint addr, input int bytes, input int completion);
  import "DPI-C" function void tb_region_disable(input int id);
  import "DPI-C" function longint tb_alloc(input int bytes, input int align);
  import "DPI-C" function longint tb_alloc_ring(input int bytes);

  // Codes and tables
  import "DPI-C" function int tb_codes_load(input string path);
  import "DPI-C" function int tb_code_count();
  import "DPI-C" function int tb_code_find(input string name);
  import "DPI-C" function int tb_code_find_shape(input int n, input int dc, input int shortening);
  import "DPI-C" function int tb_code_derive(input int base, input int singular, input int iter_limit,
                                             input int vnp_offset, input int hard_table);
  import "DPI-C" function int tb_code_singular(input int code);
  import "DPI-C" function int tb_code_user_bytes(input int code);
  import "DPI-C" function int tb_code_frame_bytes(input int code);
  import "DPI-C" function int tb_code_dc(input int code);
  import "DPI-C" function int tb_code_iter_limit(input int code);
  import "DPI-C" function string tb_code_name(input int code);
  import "DPI-C" function int tb_slot_word(input int code, input int slot, input int word, output int addr,
                                           output int data);
  import "DPI-C" function void tb_llr_set(input int table_index, input int entry, input int value);
  import "DPI-C" function int tb_llr_word(input int table_index, input int word);

  // Register map, descriptors and records
  import "DPI-C" function int tb_reg(input string name, input int index);
  import "DPI-C" function int tb_const(input string name);
  import "DPI-C" function void tb_desc_write(input longint addr, input int opcode, input int slot, input int reads,
                                             input int tag, input int llr_table, input int stride,
                                             input longint src, input longint dst);
  import "DPI-C" function int tb_cpl_read(input longint addr, output int tag, output int status,
                                          output int invalid, output int phase, output int iterations,
                                          output int rung, output int corrected, output int zero_to_one,
                                          output int one_to_zero, output int ring);

  // Jobs
  import "DPI-C" function int tb_job_decode(input int code, input int slot, input int bit_errors,
                                            input int src_align, input int dst_align);
  import "DPI-C" function int tb_job_decode_at(input int code, input int slot, input longint src,
                                               input int bit_errors, input int dst_align);
  import "DPI-C" function int tb_job_encode(input int code, input int slot, input int src_align,
                                            input int dst_align);
  import "DPI-C" function int tb_job_invalid(input int code, input int slot);
  import "DPI-C" function longint tb_job_src(input int handle);
  import "DPI-C" function longint tb_job_dst(input int handle);
  import "DPI-C" function int tb_job_src_bytes(input int handle);
  import "DPI-C" function int tb_job_dst_bytes(input int handle);
  import "DPI-C" function longint tb_job_src_read(input int handle);
  import "DPI-C" function longint tb_job_dst_written(input int handle);
  import "DPI-C" function int tb_job_pending(input int handle);
  import "DPI-C" function int tb_job_expect_status(input int handle);
  import "DPI-C" function int tb_job_expect_iterations(input int handle);
  import "DPI-C" function int tb_job_expect_z2o(input int handle);
  import "DPI-C" function int tb_job_expect_o2z(input int handle);
  import "DPI-C" function int tb_job_user_bytes(input int handle);
  import "DPI-C" function void tb_job_bind(input int handle, input int tag);
  import "DPI-C" function void tb_job_bind_ring(input int handle, input int ring, input int accept);
  import "DPI-C" function longint tb_job_record_addr(input int handle);
  import "DPI-C" function longint tb_job_record_issue(input int handle);
  import "DPI-C" function longint tb_job_last_response(input int handle);
  import "DPI-C" function void tb_job_dispatched(input longint dst, input int core, input longint cycle);
  import "DPI-C" function int tb_job_core(input int handle);
  import "DPI-C" function longint tb_job_dispatch_cycle(input int handle);
  import "DPI-C" function int tb_job_code(input int handle);
  import "DPI-C" function void tb_symbol_errors_clear();
  import "DPI-C" function void tb_symbol_error_add(input int stored_index, input int value);
  import "DPI-C" function int tb_job_decode_symbols(input int code, input int slot, input int src_align,
                                                    input int dst_align);
  import "DPI-C" function int tb_code_stored(input int code);
  import "DPI-C" function int tb_code_info_stored(input int code);
  import "DPI-C" function int tb_code_fer(input int point, input int table_index);
  import "DPI-C" function real tb_fer_sigma(input int point);
  import "DPI-C" function int tb_job_channel(input int code, input int slot, input int point);
  import "DPI-C" function int tb_job_bit_errors(input int handle);
  import "DPI-C" function int tb_job_frame_error(input int handle);
  import "DPI-C" function int tb_job_model_frame_error(input int handle);
  import "DPI-C" function void tb_job_forget(input int handle);
  import "DPI-C" function int tb_job_data_ready(input int handle);
  import "DPI-C" function int tb_job_check(input int handle, input int accept, input int status, input int invalid,
                                           input int iterations, input int rung, input int corrected,
                                           input int zero_to_one, input int one_to_zero);

  // Flash buffers
  import "DPI-C" function longint tb_flash_buffer(input int bytes);
  import "DPI-C" function int tb_flash_release(input longint addr);

  // Setup
  import "DPI-C" function void tb_init(input int large_build, input int seed);
  import "DPI-C" function int tb_nm();

  localparam int unsigned RANGES = 4;

  // Memory model settings
  typedef struct {
    int unsigned ar_ready_pct;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned r_valid_pct;
    int unsigned b_valid_pct;
    int unsigned read_latency_min;
    int unsigned read_latency_max;
    int unsigned write_latency_min;
    int unsigned write_latency_max;
    bit          read_interleave;
  } mem_cfg_t;

  mem_cfg_t mem_cfg;

  // SLVERR address ranges, inclusive low and exclusive high
  longint unsigned read_error_lo[RANGES];
  longint unsigned read_error_hi[RANGES];
  longint unsigned write_error_lo[RANGES];
  longint unsigned write_error_hi[RANGES];
  int unsigned read_errors_given;
  int unsigned write_errors_given;
  int unsigned read_error_beats;

  // Read data held back by address, inclusive low and exclusive high, and the
  // bursts whose next beat is held
  longint unsigned read_hold_lo;
  longint unsigned read_hold_hi;
  int unsigned reads_held;

  // Extra write response latency of bursts into one address range, inclusive
  // low and exclusive high
  longint unsigned write_delay_lo;
  longint unsigned write_delay_hi;
  int unsigned write_delay_cycles;

  // Read bursts of watched address ranges, inclusive low and exclusive high:
  // bursts answered in full, the cycle of the first address handshake and of
  // the last beat handed over
  localparam int unsigned WATCHES = 2;

  longint unsigned watch_lo[WATCHES];
  longint unsigned watch_hi[WATCHES];
  int unsigned watch_done[WATCHES];
  longint watch_first_issue[WATCHES];
  longint watch_last_beat[WATCHES];

  // Beats handed over from watched bursts, and the first of them answered SLVERR
  int unsigned watch_beats[WATCHES];
  longint watch_first_error[WATCHES];

  // Write bursts of watched address ranges, inclusive low and exclusive high:
  // the first address handshake, the latest write response and the first
  // error response
  longint unsigned write_watch_lo[WATCHES];
  longint unsigned write_watch_hi[WATCHES];
  int unsigned write_watch_issued[WATCHES];
  longint write_watch_first_issue[WATCHES];
  longint write_watch_last_response[WATCHES];
  longint write_watch_first_error[WATCHES];

  // Shared run state
  longint unsigned cycle;
  longint unsigned progress_cycle;
  longint unsigned last_cq_b_cycle;
  int unsigned flash_enabled;
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int unsigned writes_outstanding_peak;

  // Flash model limits for the ladder bound, set by the model every cycle. The
  // answer limit is the longest delay the model gives a queued read, the port
  // limit the cycles allowed per read for its request, response and release
  // handshakes, and a stall is an answer the bench holds or one waiting for a
  // free buffer.
  int unsigned flash_answer_limit;
  int unsigned flash_port_limit;
  bit          flash_stalled;

  // Decoder core statistics
  localparam int unsigned CORES_MAX = 2;
  localparam int unsigned FRAME_LOG = 4096;

  bit core_busy_now[CORES_MAX];
  longint unsigned core_busy_cycles[CORES_MAX];
  longint unsigned both_busy_cycles;
  int unsigned core_jobs_taken[CORES_MAX];
  int unsigned core_frames[CORES_MAX];
  longint unsigned core_iterations[CORES_MAX];
  longint unsigned core_frame_cycle[CORES_MAX][FRAME_LOG];
  int unsigned core_frame_iterations[CORES_MAX][FRAME_LOG];

  function automatic void core_stats_clear();
    for (int c = 0; c < CORES_MAX; c++) begin
      core_busy_cycles[c] = 0;
      core_jobs_taken[c] = 0;
      core_frames[c] = 0;
      core_iterations[c] = 0;
    end
    both_busy_cycles = 0;
  endfunction

  // Cover point counts
  int unsigned cover_count[string];

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function automatic void fail(string message);
    tb_error($sformatf("[cycle %0d] %s", cycle, message));
  endfunction

  function automatic void progress();
    progress_cycle = cycle;
  endfunction

  function automatic void mem_fast();
    mem_cfg = '{
        ar_ready_pct: 100,
        aw_ready_pct: 100,
        w_ready_pct: 100,
        r_valid_pct: 100,
        b_valid_pct: 100,
        read_latency_min: 8,
        read_latency_max: 24,
        write_latency_min: 8,
        write_latency_max: 24,
        read_interleave: 0
    };
  endfunction

  function automatic void mem_random();
    mem_cfg = '{
        ar_ready_pct: 70,
        aw_ready_pct: 70,
        w_ready_pct: 80,
        r_valid_pct: 80,
        b_valid_pct: 70,
        read_latency_min: 4,
        read_latency_max: 120,
        write_latency_min: 4,
        write_latency_max: 120,
        read_interleave: 1
    };
  endfunction

  function automatic void mem_slow();
    mem_cfg = '{
        ar_ready_pct: 20,
        aw_ready_pct: 25,
        w_ready_pct: 30,
        r_valid_pct: 25,
        b_valid_pct: 20,
        read_latency_min: 40,
        read_latency_max: 400,
        write_latency_min: 40,
        write_latency_max: 400,
        read_interleave: 1
    };
  endfunction

  function automatic void clear_errors();
    for (int i = 0; i < RANGES; i++) begin
      read_error_lo[i] = 0;
      read_error_hi[i] = 0;
      write_error_lo[i] = 0;
      write_error_hi[i] = 0;
    end
  endfunction

  function automatic void set_read_error(int index, longint unsigned lo, longint unsigned bytes);
    read_error_lo[index] = lo;
    read_error_hi[index] = lo + bytes;
  endfunction

  function automatic void set_write_error(int index, longint unsigned lo, longint unsigned bytes);
    write_error_lo[index] = lo;
    write_error_hi[index] = lo + bytes;
  endfunction

  function automatic void hold_reads(longint unsigned lo, longint unsigned bytes);
    read_hold_lo = lo;
    read_hold_hi = lo + bytes;
  endfunction

  function automatic void release_reads();
    read_hold_lo = 0;
    read_hold_hi = 0;
  endfunction

  function automatic void watch_reads(int index, longint unsigned lo, longint unsigned bytes);
    watch_lo[index] = lo;
    watch_hi[index] = lo + bytes;
    watch_done[index] = 0;
    watch_first_issue[index] = -1;
    watch_last_beat[index] = -1;
    watch_beats[index] = 0;
    watch_first_error[index] = -1;
  endfunction

  function automatic void watch_writes(int index, longint unsigned lo, longint unsigned bytes);
    write_watch_lo[index] = lo;
    write_watch_hi[index] = lo + bytes;
    write_watch_issued[index] = 0;
    write_watch_first_issue[index] = -1;
    write_watch_last_response[index] = -1;
    write_watch_first_error[index] = -1;
  endfunction

  function automatic bit write_watch_hit(int index, longint unsigned lo, longint unsigned hi);
    return lo < write_watch_hi[index] && write_watch_lo[index] < hi;
  endfunction

  function automatic void delay_writes(longint unsigned lo, longint unsigned bytes, int unsigned cycles);
    write_delay_lo = lo;
    write_delay_hi = lo + bytes;
    write_delay_cycles = cycles;
  endfunction

  function automatic int unsigned write_delay_of(longint unsigned lo, longint unsigned hi);
    return (lo < write_delay_hi && write_delay_lo < hi) ? write_delay_cycles : 0;
  endfunction

  function automatic bit watch_hit(int index, longint unsigned lo, longint unsigned hi);
    return lo < watch_hi[index] && watch_lo[index] < hi;
  endfunction

  function automatic bit beat_held(longint unsigned beat_addr);
    return beat_addr < read_hold_hi && read_hold_lo < beat_addr + 32;
  endfunction

  function automatic bit range_hit(bit is_write, longint unsigned lo, longint unsigned hi);
    for (int i = 0; i < RANGES; i++) begin
      if (is_write && lo < write_error_hi[i] && write_error_lo[i] < hi) return 1;
      if (!is_write && lo < read_error_hi[i] && read_error_lo[i] < hi) return 1;
    end
    return 0;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int unsigned between(int unsigned low, int unsigned high);
    return (high > low) ? low + ($urandom % (high - low + 1)) : low;
  endfunction

endpackage
