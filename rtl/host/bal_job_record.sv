// Completion record arbiter

module bal_job_record
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int unsigned ENTRIES = JOBS,
    localparam int unsigned CORES = build_cores(BUILD)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       job_table_record_abort_valid,
    input  logic        [ JOB_BITS-1:0]                job_table_record_abort_job,
    input  logic                                       job_table_record_invalid_valid,
    input  logic        [ TAG_BITS-1:0]                job_table_record_invalid_tag,
    input  logic        [RING_BITS-1:0]                job_table_record_invalid_ring,
    input  logic        [    CORES-1:0]                core_scheduler_result_valid,
    input  job_result_t [    CORES-1:0]                core_scheduler_result,
    input  logic                                       enc_scheduler_result_valid,
    input  job_result_t                                enc_scheduler_result,
    input  logic                                       recovery_job_table_fail_valid,
    input  logic        [ JOB_BITS-1:0]                recovery_job_table_fail_job,
    input  logic                                       recovery_job_table_fail_timeout,
    input  logic        [    CORES-1:0]                job_table_record_core_abort,
    input  logic        [  ENTRIES-1:0][ TAG_BITS-1:0] job_table_record_tag,
    input  logic        [  ENTRIES-1:0][RING_BITS-1:0] job_table_record_ring,
    input  logic        [  ENTRIES-1:0][RUNG_BITS-1:0] job_table_record_rung,
    input  logic                                       job_table_record_write,
    output logic                                       record_job_table_room,
    output logic                                       record_job_table_push,
    output logic                                       record_job_table_abort_grant,
    output logic                                       record_job_table_invalid_grant,
    output logic        [    CORES-1:0]                record_job_table_core_grant,
    output logic                                       record_job_table_enc_grant,
    output logic                                       record_job_table_fail_grant,
    output logic                                       record_job_table_result_fire,
    output logic        [ JOB_BITS-1:0]                record_job_table_result_job,
    output cpl_record_t                                record_job_table_record,
    output logic                                       job_table_cpl_valid,
    input  logic                                       cpl_job_table_ready,
    output cpl_record_t                                job_table_cpl_record
);

  localparam int unsigned UNITS = CORES + 1;
  localparam int unsigned ENCODER = CORES;
  localparam int unsigned SOURCES = UNITS + 3;
  localparam int unsigned SOURCE_FAIL = UNITS + 2;
  localparam int unsigned SOURCE_BITS = 3;
  localparam int unsigned SOURCE_ABORT = 0;
  localparam int unsigned SOURCE_INVALID = 1;
  localparam int unsigned SOURCE_UNIT = 2;
  localparam int unsigned RECORD_BITS = $bits(cpl_record_t);

  logic        [    SOURCES-1:0] source_request;
  logic        [    SOURCES-1:0] source_grant;
  logic        [SOURCE_BITS-1:0] source_last_q;
  logic                          push_ready;
  logic                          push;
  cpl_record_t                   record;
  logic        [   JOB_BITS-1:0] result_job;
  job_result_t                   result;
  logic                          result_is_core;
  logic                          result_aborted;

  // Collect records in rotation
  always_comb begin
    source_request = '0;
    source_request[SOURCE_ABORT] = job_table_record_abort_valid;
    source_request[SOURCE_INVALID] = job_table_record_invalid_valid;
    for (int c = 0; c < CORES; c++) source_request[SOURCE_UNIT+c] = core_scheduler_result_valid[c];
    source_request[SOURCE_UNIT+ENCODER] = enc_scheduler_result_valid;
    source_request[SOURCE_FAIL] = recovery_job_table_fail_valid;

    source_grant = '0;
    for (int step = SOURCES; step >= 1; step--) begin
      if (source_request[(int'(source_last_q)+step)%SOURCES]) begin
        source_grant = SOURCES'(1) << ((int'(source_last_q) + step) % SOURCES);
      end
    end
  end

  assign push = (source_request != '0) && push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_last_q <= '0;
    end else if (push) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (source_grant[s]) source_last_q <= SOURCE_BITS'(s);
      end
    end
  end

  // Name the grants
  assign record_job_table_room          = push_ready;
  assign record_job_table_push          = push;
  assign record_job_table_abort_grant   = source_grant[SOURCE_ABORT];
  assign record_job_table_invalid_grant = source_grant[SOURCE_INVALID];
  assign record_job_table_core_grant    = source_grant[SOURCE_UNIT+:CORES];
  assign record_job_table_enc_grant     = source_grant[SOURCE_UNIT+ENCODER];
  assign record_job_table_fail_grant    = source_grant[SOURCE_FAIL];

  // Select the result being recorded
  always_comb begin
    result         = enc_scheduler_result;
    result_is_core = 1'b0;
    result_aborted = 1'b0;
    for (int c = 0; c < CORES; c++) begin
      if (source_grant[SOURCE_UNIT+c]) begin
        result         = core_scheduler_result[c];
        result_is_core = 1'b1;
        result_aborted = job_table_record_core_abort[c];
      end
    end
    record_job_table_result_fire = push && (source_grant[SOURCE_UNIT+UNITS-1:SOURCE_UNIT] != '0);
    result_job                   = result.job;
  end

  assign record_job_table_result_job = result_job;

  // Build the record
  always_comb begin
    record = '0;
    if (source_grant[SOURCE_INVALID]) begin
      record.tag     = job_table_record_invalid_tag;
      record.ring    = job_table_record_invalid_ring;
      record.status  = STATUS_ABORTED;
      record.invalid = 1'b1;
    end else if (source_grant[SOURCE_ABORT]) begin
      record.tag    = job_table_record_tag[job_table_record_abort_job];
      record.ring   = job_table_record_ring[job_table_record_abort_job];
      record.status = STATUS_ABORTED;
      record.rung   = job_table_record_rung[job_table_record_abort_job];
    end else if (source_grant[SOURCE_FAIL]) begin
      record.tag        = job_table_record_tag[recovery_job_table_fail_job];
      record.ring       = job_table_record_ring[recovery_job_table_fail_job];
      record.status     = STATUS_UNCORRECTABLE;
      record.rung       = job_table_record_rung[recovery_job_table_fail_job];
      record.rr_error   = !recovery_job_table_fail_timeout;
      record.rr_timeout = recovery_job_table_fail_timeout;
    end else if (result_aborted) begin
      record.tag    = job_table_record_tag[result_job];
      record.ring   = job_table_record_ring[result_job];
      record.status = STATUS_ABORTED;
      record.rung   = job_table_record_rung[result_job];
    end else begin
      record.tag     = job_table_record_tag[result_job];
      record.ring    = job_table_record_ring[result_job];
      record.rung    = job_table_record_rung[result_job];
      record.status  = result.status;
      record.invalid = result.invalid && (result.status == STATUS_ABORTED);
      if (result_is_core && (result.status inside {STATUS_OK, STATUS_UNCORRECTABLE})) begin
        record.iterations  = result.iterations;
        record.corrected   = result.corrected_symbols;
        record.zero_to_one = result.zero_to_one;
        record.one_to_zero = result.one_to_zero;
      end
    end
  end

  assign record_job_table_record = record;

  // The arbiter grants on push_ready and has no use for the count
  // verilator lint_off PINCONNECTEMPTY
  bal_fifo #(
      .WIDTH(RECORD_BITS),
      .DEPTH(CPL_QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_table_record_write),
      .push_ready(push_ready),
      .push_data (record),
      .pop_valid (job_table_cpl_valid),
      .pop_ready (cpl_job_table_ready),
      .pop_data  (job_table_cpl_record),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
