// Iteration control, frame scheduling and buffer allocation

module bal_iter_ctrl
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input logic clk,
    input logic rst_n,

    // Jobs and results
    input  logic                       scheduler_core_job_valid,
    output logic                       scheduler_core_job_ready,
    input  core_job_t                  scheduler_core_job,
    input  logic                       scheduler_core_abort_valid,
    input  logic        [JOB_BITS-1:0] scheduler_core_abort_job,
    output logic                       core_scheduler_result_valid,
    input  logic                       core_scheduler_result_ready,
    output job_result_t                core_scheduler_result,

    // Code slot read
    output logic                            core_code_rd_valid,
    output logic       [CODE_SLOT_BITS-1:0] core_code_rd_slot,
    input  code_slot_t                      code_core_rd_data,

    // Load commands
    output logic       ctrl_load_valid,
    input  logic       ctrl_load_ready,
    output load_cmd_t  ctrl_load,
    output logic       ctrl_load_abort,
    input  logic       load_ctrl_done_valid,
    output logic       load_ctrl_done_ready,
    // Only one load is in flight, so the answer needs no index.
    /* verilator lint_off UNUSEDSIGNAL */
    input  load_done_t load_ctrl_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Output commands
    output logic      ctrl_out_valid,
    input  logic      ctrl_out_ready,
    output out_cmd_t  ctrl_out,
    input  logic      out_ctrl_done_valid,
    output logic      out_ctrl_done_ready,
    // Only one output is in flight, so the answer needs no index.
    /* verilator lint_off UNUSEDSIGNAL */
    input  out_done_t out_ctrl_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slot issue and slot events
    output logic                       ctrl_addr_req_valid,
    output slot_req_t                  ctrl_addr_req,
    input  logic                       addr_slot_valid,
    input  logic      [PHASE_BITS-1:0] addr_slot_phases_m1,
    input  logic                       decide_ctrl_valid,
    input  logic                       decide_ctrl_frame,
    input  logic                       decide_ctrl_changed,
    input  logic                       write_ctrl_parity_valid,
    input  logic                       write_ctrl_parity_frame,
    input  logic                       write_ctrl_parity_bad,
    input  logic                       write_ctrl_done,
    input  logic                       write_ctrl_release,
    input  logic                       write_ctrl_release_frame,

    // Statistics outputs
    output logic                 core_stats_busy,
    output logic                 core_stats_iter_valid,
    output logic [ITER_BITS-1:0] core_stats_iterations
);

  localparam int unsigned P = build_cnps(BUILD);
  localparam int unsigned NM = build_nm(BUILD);
  localparam int unsigned LANE_BITS = $clog2(P);
  localparam int unsigned GAP_BITS = 7;
  localparam int unsigned FLIGHT_BITS = SLOT_TAG_BITS + 1;

  typedef enum logic [3:0] {
    ENTRY_FREE,
    ENTRY_CODE,
    ENTRY_CODE_WAIT,
    ENTRY_LOAD_CMD,
    ENTRY_LOAD,
    ENTRY_READY,
    ENTRY_DECODE,
    ENTRY_OUT_CMD,
    ENTRY_OUTPUT,
    ENTRY_RESULT
  } entry_state_e;

  typedef enum logic [1:0] {
    FRAME_FREE,
    FRAME_READY,
    FRAME_ISSUE,
    FRAME_DRAIN
  } frame_state_e;

  typedef struct packed {
    entry_state_e                  state;
    logic                          abort_requested;
    logic                          abort_sent;
    logic [INTRINSIC_BUF_BITS-1:0] intrinsic_buf;
    status_e                       status;
    logic [ITER_BITS-1:0]          iterations;
  } entry_t;

  typedef struct packed {
    frame_state_e            state;
    logic [DEC_BUF_BITS-1:0] entry;
    logic [ITER_BITS-1:0]    iteration;
    logic                    row;
    logic [FLIGHT_BITS-1:0]  outstanding;
    logic                    parity_bad;
    logic                    changed;
  } frame_t;

  entry_t      [          DEC_BUFS-1:0]                entry_q;
  core_job_t   [          DEC_BUFS-1:0]                job_q;
  code_slot_t  [          DEC_BUFS-1:0]                code_q;
  job_result_t [          DEC_BUFS-1:0]                result_q;
  logic        [    INTRINSIC_BUFS-1:0]                intrinsic_busy_q;
  frame_t      [            FRAMES-1:0]                frame_q;

  // Issue state
  logic                                                issuing_q;
  logic                                                issue_frame_q;
  logic        [         SLOT_BITS-1:0]                issue_slot_q;
  logic                                                last_frame_q;
  logic        [          GAP_BITS-1:0]                gap_count_q;
  logic        [          GAP_BITS-1:0]                gap_target_q;
  logic                                                gap_wait_q;
  logic        [       FLIGHT_BITS-1:0]                in_flight_q;

  // Held handshake selections
  logic                                                out_pending_q;
  logic        [      DEC_BUF_BITS-1:0]                out_entry_q;
  logic                                                result_pending_q;
  logic        [      DEC_BUF_BITS-1:0]                result_entry_q;

  logic                                                accept;
  logic                                                free_entry_found;
  logic        [      DEC_BUF_BITS-1:0]                free_entry;
  logic                                                free_intrinsic_found;
  logic        [INTRINSIC_BUF_BITS-1:0]                free_intrinsic;
  logic                                                load_busy;
  logic                                                load_cmd_found;
  logic        [      DEC_BUF_BITS-1:0]                load_cmd_entry;
  logic                                                output_busy;
  logic                                                out_found;
  logic        [      DEC_BUF_BITS-1:0]                out_found_entry;
  logic                                                result_found;
  logic        [      DEC_BUF_BITS-1:0]                result_found_entry;
  logic                                                ready_found;
  logic        [      DEC_BUF_BITS-1:0]                ready_entry;
  logic                                                frame_free_found;
  logic                                                frame_free;
  logic                                                start_frame;
  logic                                                gap_open;
  logic                                                issue_now;
  logic                                                issue_last;
  logic                                                select_valid;
  logic                                                select_frame;
  logic        [            FRAMES-1:0]                frame_ready;
  logic        [            FRAMES-1:0]                frame_drained;
  logic        [            FRAMES-1:0]                frame_finish;
  status_e     [            FRAMES-1:0]                frame_status;
  logic        [            FRAMES-1:0][ITER_BITS-1:0] frame_iterations;
  logic        [            FRAMES-1:0][ITER_BITS-1:0] frame_limit;
  logic        [            FRAMES-1:0][SLOT_BITS-1:0] frame_slots;
  logic                                                out_fire;
  logic                                                result_fire;
  logic                                                load_fire;
  logic        [      DEC_BUF_BITS-1:0]                issue_entry;
  logic                                                issue_frame;
  logic        [         SLOT_BITS-1:0]                issue_slot;

  // Find free resources and work
  always_comb begin
    free_entry_found = 1'b0;
    free_entry = '0;
    load_busy = 1'b0;
    load_cmd_found = 1'b0;
    load_cmd_entry = '0;
    output_busy = 1'b0;
    out_found = 1'b0;
    out_found_entry = '0;
    result_found = 1'b0;
    result_found_entry = '0;
    ready_found = 1'b0;
    ready_entry = '0;
    for (int e = DEC_BUFS - 1; e >= 0; e--) begin
      case (entry_q[e].state)
        ENTRY_FREE: begin
          free_entry_found = 1'b1;
          free_entry = DEC_BUF_BITS'(e);
        end
        ENTRY_CODE, ENTRY_CODE_WAIT: load_busy = 1'b1;
        ENTRY_LOAD_CMD: begin
          load_busy = 1'b1;
          load_cmd_found = 1'b1;
          load_cmd_entry = DEC_BUF_BITS'(e);
        end
        ENTRY_LOAD: load_busy = 1'b1;
        ENTRY_READY: begin
          ready_found = 1'b1;
          ready_entry = DEC_BUF_BITS'(e);
        end
        ENTRY_OUT_CMD: begin
          out_found = 1'b1;
          out_found_entry = DEC_BUF_BITS'(e);
        end
        ENTRY_OUTPUT: output_busy = 1'b1;
        ENTRY_RESULT: begin
          result_found = 1'b1;
          result_found_entry = DEC_BUF_BITS'(e);
        end
        default: ;
      endcase
    end
    free_intrinsic_found = 1'b0;
    free_intrinsic = '0;
    for (int i = INTRINSIC_BUFS - 1; i >= 0; i--) begin
      if (!intrinsic_busy_q[i]) begin
        free_intrinsic_found = 1'b1;
        free_intrinsic = INTRINSIC_BUF_BITS'(i);
      end
    end
    frame_free_found = (frame_q[0].state == FRAME_FREE) || (frame_q[1].state == FRAME_FREE);
    frame_free = (frame_q[0].state == FRAME_FREE) ? 1'b0 : 1'b1;
  end

  // Accept a job
  assign scheduler_core_job_ready = free_entry_found && free_intrinsic_found && !load_busy;
  assign accept = scheduler_core_job_valid && scheduler_core_job_ready;
  assign load_fire = ctrl_load_valid && ctrl_load_ready;
  assign out_fire = ctrl_out_valid && ctrl_out_ready;
  assign result_fire = core_scheduler_result_valid && core_scheduler_result_ready;
  assign start_frame = ready_found && frame_free_found && !entry_q[ready_entry].abort_requested;

  // Read the code slot
  always_comb begin
    core_code_rd_valid = 1'b0;
    core_code_rd_slot  = '0;
    for (int e = 0; e < DEC_BUFS; e++) begin
      if (entry_q[e].state == ENTRY_CODE) begin
        core_code_rd_valid = 1'b1;
        core_code_rd_slot  = job_q[e].code_slot;
      end
    end
  end

  // Load command
  // The job's LLR table is always used, the job table having chosen it for hard decodes
  assign ctrl_load_valid = load_cmd_found;
  assign ctrl_load.job = job_q[load_cmd_entry];
  assign ctrl_load.code = code_q[load_cmd_entry];
  assign ctrl_load.hard = 1'b0;
  assign ctrl_load.intrinsic_buf = entry_q[load_cmd_entry].intrinsic_buf;
  assign ctrl_load.dec_buf = load_cmd_entry;
  assign load_ctrl_done_ready = 1'b1;

  // Offer the output command
  assign ctrl_out_valid = out_pending_q;
  assign ctrl_out.job = job_q[out_entry_q];
  assign ctrl_out.code = code_q[out_entry_q];
  assign ctrl_out.dec_buf = out_entry_q;
  assign ctrl_out.status = entry_q[out_entry_q].status;
  assign ctrl_out.iterations = entry_q[out_entry_q].iterations;
  assign out_ctrl_done_ready = 1'b1;

  // Offer the result
  assign core_scheduler_result_valid = result_pending_q;
  assign core_scheduler_result = result_q[result_entry_q];

  // Derive the frame geometry
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      logic [ITER_BITS-1:0] limit;
      limit = code_q[frame_q[f].entry].iter_limit;
      frame_limit[f] = (limit == '0) ? ITER_BITS'(1) : limit;
      frame_slots[f] = SLOT_BITS'(code_q[frame_q[f].entry].z >> LANE_BITS);
    end
  end

  // Choose the next row, the other frame first
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      frame_ready[f] = (frame_q[f].state == FRAME_READY) && !entry_q[frame_q[f].entry].abort_requested;
    end
    select_valid = !issuing_q && (|frame_ready);
    if (frame_ready[!last_frame_q]) select_frame = !last_frame_q;
    else select_frame = last_frame_q;
  end

  // Slot requests at the stretched slot period, the first in the cycle its row is chosen
  assign gap_open = !gap_wait_q && (gap_count_q >= gap_target_q);
  assign issue_frame = issuing_q ? issue_frame_q : select_frame;
  assign issue_slot = issuing_q ? issue_slot_q : '0;
  assign issue_entry = frame_q[issue_frame].entry;
  assign issue_now = (issuing_q || select_valid) && gap_open && (in_flight_q < FLIGHT_BITS'(SLOT_TAGS))
                     && !entry_q[issue_entry].abort_requested;
  assign issue_last = issue_now && (issue_slot == frame_slots[issue_frame] - 1'b1);

  // The request needs the geometry and the row's tables only
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    code_slot_t code;
    /* verilator lint_on UNUSEDSIGNAL */
    code = code_q[issue_entry];
    ctrl_addr_req_valid = issue_now;
    ctrl_addr_req.frame = issue_frame;
    ctrl_addr_req.intrinsic_buf = entry_q[issue_entry].intrinsic_buf;
    ctrl_addr_req.dec_buf = issue_entry;
    ctrl_addr_req.row = frame_q[issue_frame].row;
    ctrl_addr_req.no_message = (frame_q[issue_frame].iteration == ITER_BITS'(1))
                               && !frame_q[issue_frame].row;
    ctrl_addr_req.slot = issue_slot;
    ctrl_addr_req.z = code.z;
    ctrl_addr_req.dc = code.dc;
    ctrl_addr_req.shortening = code.shortening;
    ctrl_addr_req.offset = code.vnp_offset;
    ctrl_addr_req.shift = code.shift[frame_q[issue_frame].row];
    ctrl_addr_req.coef = code.coef[frame_q[issue_frame].row];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      issue_frame_q <= 1'b0;
      issue_slot_q <= '0;
      last_frame_q <= 1'b1;
      gap_count_q <= '0;
      gap_target_q <= '0;
      gap_wait_q <= 1'b0;
      in_flight_q <= '0;
    end else begin
      if (select_valid) begin
        issue_frame_q <= select_frame;
        last_frame_q  <= select_frame;
      end
      if ((issuing_q || select_valid) && (issue_last || entry_q[issue_entry].abort_requested)) begin
        issuing_q <= 1'b0;
      end else begin
        issuing_q <= issuing_q || select_valid;
        if (issue_now) issue_slot_q <= issue_slot + 1'b1;
        else if (select_valid) issue_slot_q <= '0;
      end

      if (issue_now) begin
        gap_count_q <= GAP_BITS'(1);
        gap_wait_q  <= 1'b1;
      end else if (gap_count_q != '1) begin
        gap_count_q <= gap_count_q + 1'b1;
      end
      if (addr_slot_valid) begin
        gap_wait_q   <= 1'b0;
        gap_target_q <= GAP_BITS'(slot_period(NM, int'(addr_slot_phases_m1) + 1));
      end

      if (issue_now != write_ctrl_done) begin
        in_flight_q <= issue_now ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
      end
    end
  end

  // The row is complete once its last slot releases, counted in the same cycle
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      frame_drained[f] = (frame_q[f].outstanding == '0)
                         || (frame_q[f].outstanding == FLIGHT_BITS'(1) && write_ctrl_release
                             && write_ctrl_release_frame == 1'(f));
    end
  end

  // Complete rows and take the verdict
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      logic aborted;
      logic row_done;
      aborted = entry_q[frame_q[f].entry].abort_requested;
      row_done = (frame_q[f].state == FRAME_DRAIN) && frame_drained[f];
      frame_finish[f] = 1'b0;
      frame_status[f] = STATUS_OK;
      frame_iterations[f] = frame_q[f].iteration;
      if ((frame_q[f].state == FRAME_READY && aborted) || (row_done && aborted)) begin
        frame_finish[f] = 1'b1;
        frame_status[f] = STATUS_ABORTED;
        frame_iterations[f] = '0;
      end else if (row_done && frame_q[f].row) begin
        if (!frame_q[f].parity_bad && !frame_q[f].changed) begin
          frame_finish[f] = 1'b1;
        end else if (frame_q[f].iteration >= frame_limit[f]) begin
          frame_finish[f] = 1'b1;
          frame_status[f] = STATUS_UNCORRECTABLE;
          frame_iterations[f] = frame_limit[f];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FRAMES; f++) begin
        frame_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        logic done_here;
        done_here = write_ctrl_release && (write_ctrl_release_frame == 1'(f));
        if (issue_now && issue_frame == 1'(f) && !done_here) begin
          frame_q[f].outstanding <= frame_q[f].outstanding + 1'b1;
        end else if (done_here && !(issue_now && issue_frame == 1'(f))) begin
          frame_q[f].outstanding <= frame_q[f].outstanding - 1'b1;
        end
        if (decide_ctrl_valid && decide_ctrl_changed && decide_ctrl_frame == 1'(f)) begin
          frame_q[f].changed <= 1'b1;
        end
        if (write_ctrl_parity_valid && write_ctrl_parity_bad && write_ctrl_parity_frame == 1'(f)) begin
          frame_q[f].parity_bad <= 1'b1;
        end

        case (frame_q[f].state)
          FRAME_FREE: begin
            if (start_frame && frame_free == 1'(f)) begin
              frame_q[f].state <= FRAME_READY;
              frame_q[f].entry <= ready_entry;
              frame_q[f].iteration <= ITER_BITS'(1);
              frame_q[f].row <= 1'b0;
              frame_q[f].parity_bad <= 1'b0;
              frame_q[f].changed <= 1'b0;
            end
          end
          FRAME_READY: begin
            if (frame_finish[f]) begin
              frame_q[f].state <= FRAME_FREE;
            end else if (select_valid && select_frame == 1'(f)) begin
              frame_q[f].state <= issue_last ? FRAME_DRAIN : FRAME_ISSUE;
            end
          end
          FRAME_ISSUE: begin
            if (issuing_q && issue_frame_q == 1'(f)
                && (issue_last || entry_q[frame_q[f].entry].abort_requested)) begin
              frame_q[f].state <= FRAME_DRAIN;
            end
          end
          FRAME_DRAIN: begin
            if (frame_finish[f]) begin
              frame_q[f].state <= FRAME_FREE;
            end else if (frame_drained[f]) begin
              frame_q[f].state <= FRAME_READY;
              frame_q[f].row   <= !frame_q[f].row;
              if (frame_q[f].row) begin
                frame_q[f].iteration <= frame_q[f].iteration + 1'b1;
                frame_q[f].parity_bad <= 1'b0;
                frame_q[f].changed <= 1'b0;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Update job entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < DEC_BUFS; e++) begin
        entry_q[e] <= '0;
      end
      intrinsic_busy_q <= '0;
      out_pending_q <= 1'b0;
      out_entry_q <= '0;
      result_pending_q <= 1'b0;
      result_entry_q <= '0;
      ctrl_load_abort <= 1'b0;
    end else begin
      ctrl_load_abort <= 1'b0;

      // Take a new job
      if (accept) begin
        entry_q[free_entry].state <= ENTRY_CODE;
        entry_q[free_entry].abort_requested <= 1'b0;
        entry_q[free_entry].abort_sent <= 1'b0;
        entry_q[free_entry].intrinsic_buf <= free_intrinsic;
        intrinsic_busy_q[free_intrinsic] <= 1'b1;
      end

      for (int e = 0; e < DEC_BUFS; e++) begin
        case (entry_q[e].state)
          ENTRY_CODE: entry_q[e].state <= ENTRY_CODE_WAIT;
          ENTRY_CODE_WAIT: entry_q[e].state <= ENTRY_LOAD_CMD;
          ENTRY_LOAD_CMD: if (load_fire) entry_q[e].state <= ENTRY_LOAD;
          ENTRY_LOAD: begin
            if (entry_q[e].abort_requested && !entry_q[e].abort_sent) begin
              ctrl_load_abort <= 1'b1;
              entry_q[e].abort_sent <= 1'b1;
            end
            if (load_ctrl_done_valid) begin
              if (load_ctrl_done.error || load_ctrl_done.aborted || entry_q[e].abort_requested) begin
                entry_q[e].state <= ENTRY_RESULT;
                entry_q[e].status <= load_ctrl_done.error ? STATUS_AXI_ERROR : STATUS_ABORTED;
                entry_q[e].iterations <= '0;
                intrinsic_busy_q[entry_q[e].intrinsic_buf] <= 1'b0;
              end else begin
                entry_q[e].state <= ENTRY_READY;
              end
            end
          end
          ENTRY_READY: begin
            if (start_frame && ready_entry == DEC_BUF_BITS'(e)) entry_q[e].state <= ENTRY_DECODE;
          end
          ENTRY_OUTPUT: begin
            if (out_ctrl_done_valid) begin
              entry_q[e].state <= ENTRY_RESULT;
              if (out_ctrl_done.error) entry_q[e].status <= STATUS_AXI_ERROR;
            end
          end
          default: ;
        endcase
      end

      // Finish frames, freeing their intrinsic buffers
      for (int f = 0; f < FRAMES; f++) begin
        if (frame_finish[f]) begin
          entry_q[frame_q[f].entry].state <= (frame_status[f] == STATUS_ABORTED) ? ENTRY_RESULT : ENTRY_OUT_CMD;
          entry_q[frame_q[f].entry].status <= frame_status[f];
          entry_q[frame_q[f].entry].iterations <= frame_iterations[f];
          intrinsic_busy_q[entry_q[frame_q[f].entry].intrinsic_buf] <= 1'b0;
        end
      end

      // Drop a loaded frame aborted early
      if (ready_found && entry_q[ready_entry].abort_requested) begin
        entry_q[ready_entry].state <= ENTRY_RESULT;
        entry_q[ready_entry].status <= STATUS_ABORTED;
        entry_q[ready_entry].iterations <= '0;
        intrinsic_busy_q[entry_q[ready_entry].intrinsic_buf] <= 1'b0;
      end

      // Abort a running job
      if (scheduler_core_abort_valid) begin
        for (int e = 0; e < DEC_BUFS; e++) begin
          if (job_q[e].job == scheduler_core_abort_job && !frame_decided(
                  DEC_BUF_BITS'(e)
              ) && entry_q[e].state inside {ENTRY_CODE, ENTRY_CODE_WAIT, ENTRY_LOAD_CMD, ENTRY_LOAD,
                                            ENTRY_READY, ENTRY_DECODE}) begin
            entry_q[e].abort_requested <= 1'b1;
          end
        end
      end

      // Start the output
      if (!out_pending_q && out_found && !output_busy) begin
        out_pending_q <= 1'b1;
        out_entry_q   <= out_found_entry;
      end else if (out_fire) begin
        out_pending_q <= 1'b0;
        entry_q[out_entry_q].state <= ENTRY_OUTPUT;
      end

      // Start the result
      if (!result_pending_q && result_found) begin
        result_pending_q <= 1'b1;
        result_entry_q   <= result_found_entry;
      end else if (result_fire) begin
        result_pending_q <= 1'b0;
        entry_q[result_entry_q].state <= ENTRY_FREE;
      end
    end
  end

  // Store results and jobs
  always_ff @(posedge clk) begin
    if (accept) begin
      job_q[free_entry] <= scheduler_core_job;
    end
    for (int e = 0; e < DEC_BUFS; e++) begin
      if (entry_q[e].state == ENTRY_CODE_WAIT) code_q[e] <= code_core_rd_data;
    end
    for (int e = 0; e < DEC_BUFS; e++) begin
      if (entry_q[e].state == ENTRY_OUTPUT && out_ctrl_done_valid) begin
        result_q[e].corrected_symbols <= out_ctrl_done.result.corrected_symbols;
        result_q[e].zero_to_one <= out_ctrl_done.result.zero_to_one;
        result_q[e].one_to_zero <= out_ctrl_done.result.one_to_zero;
      end else if (entry_q[e].state != ENTRY_RESULT) begin
        result_q[e].corrected_symbols <= '0;
        result_q[e].zero_to_one <= '0;
        result_q[e].one_to_zero <= '0;
      end
      result_q[e].job <= job_q[e].job;
      result_q[e].invalid <= 1'b0;
    end
    for (int e = 0; e < DEC_BUFS; e++) begin
      result_q[e].status <= entry_q[e].status;
      result_q[e].iterations <= entry_q[e].iterations;
      if (entry_q[e].state == ENTRY_OUTPUT && out_ctrl_done_valid && out_ctrl_done.error) begin
        result_q[e].status <= STATUS_AXI_ERROR;
      end
    end
  end

  // A frame whose verdict is being taken this cycle is no longer abortable
  function automatic logic frame_decided(logic [DEC_BUF_BITS-1:0] e);
    logic decided;
    decided = 1'b0;
    for (int f = 0; f < FRAMES; f++) begin
      if (frame_finish[f] && frame_q[f].entry == e) decided = 1'b1;
    end
    return decided;
  endfunction

  // Report busy state and iterations
  assign core_stats_busy = |{entry_q[0].state != ENTRY_FREE, entry_q[1].state != ENTRY_FREE,
                             entry_q[2].state != ENTRY_FREE, entry_q[3].state != ENTRY_FREE};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_stats_iter_valid <= 1'b0;
      core_stats_iterations <= '0;
    end else begin
      core_stats_iter_valid <= 1'b0;
      for (int f = 0; f < FRAMES; f++) begin
        if (frame_finish[f] && frame_status[f] != STATUS_ABORTED) begin
          core_stats_iter_valid <= 1'b1;
          core_stats_iterations <= frame_iterations[f];
        end
      end
    end
  end

endmodule
