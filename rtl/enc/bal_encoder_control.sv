// Encoder job control

module bal_encoder_control
  import bal_pkg::*;
  import bal_encoder_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                scheduler_enc_job_valid,
    output logic                                                scheduler_enc_job_ready,
    input  enc_job_t                                            scheduler_enc_job,
    input  logic                                                scheduler_enc_abort_valid,
    input  logic             [       JOB_BITS-1:0]              scheduler_enc_abort_job,
    output logic                                                enc_scheduler_result_valid,
    input  logic                                                enc_scheduler_result_ready,
    output job_result_t                                         enc_scheduler_result,
    output logic                                                enc_code_rd_valid,
    output logic             [ CODE_SLOT_BITS-1:0]              enc_code_rd_slot,
    // The setup stage derives the rest of the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  code_slot_t                                          code_enc_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                enc_dma_rd_req_valid,
    input  logic                                                enc_dma_rd_req_ready,
    output dma_req_t                                            enc_dma_rd_req,
    input  logic                                                dma_enc_rd_valid,
    output logic                                                dma_enc_rd_ready,
    input  logic                                                dma_enc_rd_last,
    input  logic                                                dma_enc_rd_error,
    output logic                                                enc_dma_wr_req_valid,
    input  logic                                                enc_dma_wr_req_ready,
    output dma_req_t                                            enc_dma_wr_req,
    input  logic                                                dma_enc_wr_done,
    input  logic                                                dma_enc_wr_error,
    output logic                                                setup_code_valid,
    input  logic                                                const_valid,
    input  enc_chain_const_t                                    const_chain,
    input  enc_geometry_t                                       const_geometry,
    input  logic             [           ROWS-1:0][GF_BITS-1:0] const_row_scale,
    input  logic                                                const_singular,
    output logic                                                unpack_start_valid,
    output logic             [       Z16_BITS-1:0]              unpack_start_z16,
    output logic             [   SYM_IDX_BITS-1:0]              unpack_start_user_symbols,
    output logic             [ USER_WORD_BITS-1:0]              unpack_start_user_words,
    output logic             [BEAT_INDEX_BITS-1:0]              unpack_start_beats,
    output enc_columns_t                                        unpack_start_columns,
    output logic                                                unpack_start_buffer,
    output logic                                                unpack_drop,
    output logic                                                unpack_hold,
    output logic                                                unpack_beat_valid,
    input  logic                                                beat_ready,
    input  logic             [BEAT_INDEX_BITS-1:0]              beat_index,
    input  logic                                                input_done,
    output logic                                                accum_clear_valid,
    output logic                                                accum_clear_buffer,
    input  logic                                                end_done,
    output logic                                                frame_start_valid,
    output logic                                                frame_start_buffer,
    output enc_chain_const_t                                    frame_start_const,
    output logic             [       Z16_BITS-1:0]              frame_start_z16,
    output logic             [ FRAME_BIT_BITS-1:0]              frame_start_info_bits,
    output logic             [ FRAME_BIT_BITS-1:0]              frame_start_frame_bits,
    output logic             [BEAT_INDEX_BITS-1:0]              frame_start_out_beats,
    input  logic                                                chain_release,
    input  logic                                                chain_read_buffer,
    output logic                                                info_write_valid,
    output logic                                                info_write_buffer,
    output logic                                                output_request_sent,
    input  logic                                                out_active,
    input  logic                                                out_buffer,
    input  logic                                                out_info_done,
    input  logic             [BEAT_INDEX_BITS-1:0]              out_info_count,
    input  logic                                                issue_last
);

  // Job context
  typedef struct packed {
    logic [JOB_BITS-1:0]      job;
    logic [AXI_ADDR_BITS-1:0] src;
    logic [AXI_ADDR_BITS-1:0] dst;
    logic                     aborted;
    logic                     read_error;
    logic                     singular;
    logic                     reads;
    logic                     has_buffer;
    logic                     buffer;
    enc_geometry_t            geometry;
    enc_chain_const_t         chain;
  } enc_context_t;

  // Queued result
  typedef struct packed {
    logic [JOB_BITS-1:0] job;
    status_e             status;
    logic                invalid;
  } enc_result_t;

  typedef enum logic [2:0] {
    SETUP_READ    = 3'd0,
    SETUP_CODE    = 3'd1,
    SETUP_CONST   = 3'd2,
    SETUP_REQUEST = 3'd3,
    SETUP_WAIT    = 3'd4
  } setup_state_e;

  // Hold every port off until the cycle after reset release
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Match an abort, ignored once the outcome is decided
  function automatic logic abort_hits(logic valid, logic [JOB_BITS-1:0] job, logic decided,
                                      logic abort_valid, logic [JOB_BITS-1:0] abort_job);
    return valid && abort_valid && (job == abort_job) && !decided;
  endfunction

  // Read the code slot, derive the constants and request the input
  logic                              setup_valid_q;
  setup_state_e                      setup_state_q;
  enc_context_t                      setup_context_q;
  enc_context_t                      setup_context;
  enc_columns_t                      setup_columns_q;
  logic         [CODE_SLOT_BITS-1:0] setup_slot_q;
  logic                              job_accept;
  logic                              setup_move;
  logic                              setup_needs_buffer;
  logic                              rd_req_valid_q;

  assign scheduler_enc_job_ready = alive_q && !setup_valid_q;
  assign job_accept              = scheduler_enc_job_valid && scheduler_enc_job_ready;
  assign enc_code_rd_valid       = setup_valid_q && (setup_state_q == SETUP_READ);
  assign enc_code_rd_slot        = setup_slot_q;
  assign setup_code_valid        = setup_valid_q && (setup_state_q == SETUP_CODE);

  always_comb begin
    setup_context = setup_context_q;
    if (abort_hits(
            setup_valid_q,
            setup_context_q.job,
            setup_context_q.aborted || setup_context_q.singular,
            scheduler_enc_abort_valid,
            scheduler_enc_abort_job
        )) begin
      setup_context.aborted = 1'b1;
    end
  end

  assign setup_needs_buffer = !setup_context.aborted && !setup_context.singular;

  // Input stage state
  logic                       input_valid_q;
  enc_context_t               input_context_q;
  enc_context_t               input_context;
  logic                       input_free;
  logic                       wait_valid_q;
  logic         [BUFFERS-1:0] buffer_busy_q;
  logic                       next_buffer_q;

  assign setup_move = setup_valid_q && (setup_state_q == SETUP_WAIT) && input_free
                    && (!setup_needs_buffer || !buffer_busy_q[next_buffer_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q  <= 1'b0;
      setup_state_q  <= SETUP_READ;
      rd_req_valid_q <= 1'b0;
    end else begin
      if (job_accept) begin
        setup_valid_q <= 1'b1;
        setup_state_q <= SETUP_READ;
      end else if (setup_valid_q) begin
        unique case (setup_state_q)
          SETUP_READ: setup_state_q <= SETUP_CODE;
          SETUP_CODE: setup_state_q <= SETUP_CONST;
          SETUP_CONST: begin
            if (const_valid) begin
              if (setup_context.aborted || const_singular || (const_geometry.in_bytes == '0)) begin
                setup_state_q <= SETUP_WAIT;
              end else begin
                setup_state_q  <= SETUP_REQUEST;
                rd_req_valid_q <= 1'b1;
              end
            end
          end
          SETUP_REQUEST: begin
            if (enc_dma_rd_req_ready) begin
              rd_req_valid_q <= 1'b0;
              setup_state_q  <= SETUP_WAIT;
            end
          end
          SETUP_WAIT: begin
            if (setup_move) setup_valid_q <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      setup_slot_q        <= scheduler_enc_job.code_slot;
      setup_context_q     <= '0;
      setup_context_q.job <= scheduler_enc_job.job;
      setup_context_q.src <= scheduler_enc_job.src;
      setup_context_q.dst <= scheduler_enc_job.dst;
    end else if (setup_valid_q) begin
      setup_context_q <= setup_context;
      if ((setup_state_q == SETUP_CONST) && const_valid) begin
        setup_context_q.geometry <= const_geometry;
        setup_context_q.chain <= const_chain;
        setup_context_q.singular <= const_singular && !setup_context.aborted;
        setup_context_q.reads <= !setup_context.aborted && !const_singular && (const_geometry.in_bytes != '0);
        setup_columns_q.row_scale <= const_row_scale;
      end
    end
    if (setup_valid_q && (setup_state_q == SETUP_CODE)) begin
      for (int r = 0; r < ROWS; r++) begin
        setup_columns_q.coef[r] <= code_enc_rd_data.coef[r][INFO_COLS_MAX-1:0];
      end
      setup_columns_q.shift <= code_enc_rd_data.shift;
    end
  end

  assign enc_dma_rd_req_valid = rd_req_valid_q;
  assign enc_dma_rd_req = '{addr: setup_context_q.src, bytes: setup_context_q.geometry.in_bytes};

  // Start the unpacker on the job
  logic info_ram_free;
  logic beat_fire;

  assign unpack_start_valid = setup_move;
  assign unpack_start_z16 = setup_context.geometry.z16;
  assign unpack_start_user_symbols = setup_context.geometry.user_symbols;
  assign unpack_start_user_words = setup_context.geometry.user_words;
  assign unpack_start_beats = setup_context_q.reads ? setup_context_q.geometry.in_beats : '0;
  assign unpack_start_columns = setup_columns_q;
  assign unpack_start_buffer = next_buffer_q;
  assign unpack_drop = input_context_q.aborted || !input_context_q.has_buffer;
  assign unpack_hold = wait_valid_q;
  assign accum_clear_valid = setup_move && setup_needs_buffer;
  assign accum_clear_buffer = next_buffer_q;

  assign input_free = !input_valid_q;

  // Hold a beat until the output has read the same beat of the previous frame on this buffer
  assign info_ram_free = !out_active || (out_buffer != input_context_q.buffer) || out_info_done
                       || (out_info_count > beat_index) || !input_context_q.has_buffer;
  assign unpack_beat_valid = dma_enc_rd_valid && info_ram_free;
  assign dma_enc_rd_ready = beat_ready && info_ram_free;
  assign beat_fire = dma_enc_rd_valid && dma_enc_rd_ready;
  assign info_write_valid = beat_fire && !input_context_q.aborted && input_context_q.has_buffer;
  assign info_write_buffer = input_context_q.buffer;

  always_comb begin
    input_context = input_context_q;
    if (abort_hits(
            input_valid_q,
            input_context_q.job,
            input_context_q.aborted || input_context_q.singular,
            scheduler_enc_abort_valid,
            scheduler_enc_abort_job
        )) begin
      input_context.aborted = 1'b1;
    end
    if (beat_fire && dma_enc_rd_last && dma_enc_rd_error) begin
      input_context.read_error = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) input_valid_q <= 1'b0;
    else if (setup_move) input_valid_q <= 1'b1;
    else if (input_done) input_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (setup_move) begin
      input_context_q            <= setup_context;
      input_context_q.has_buffer <= setup_needs_buffer;
      input_context_q.buffer     <= next_buffer_q;
    end else if (input_valid_q) begin
      input_context_q <= input_context;
    end
  end

  // Hold a complete input until its sums settle and the output is free
  enc_context_t                         wait_context_q;
  enc_context_t                         wait_context;
  logic                                 wait_sums_q;
  logic                                 wait_failed;
  logic                                 wait_drop;
  logic                                 wait_start;
  logic                                 result_room;
  logic                                 output_free;
  logic                                 wr_req_valid_q;
  logic                                 output_valid_q;
  logic         [    AXI_ADDR_BITS-1:0] output_dst_q;
  logic         [   DMA_BYTES_BITS-1:0] output_bytes_q;
  logic         [RESULT_COUNT_BITS-1:0] done_count;
  logic         [RESULT_COUNT_BITS-1:0] result_count;

  always_comb begin
    wait_context = wait_context_q;
    if (abort_hits(
            wait_valid_q,
            wait_context_q.job,
            wait_context_q.aborted || wait_context_q.read_error || wait_context_q.singular,
            scheduler_enc_abort_valid,
            scheduler_enc_abort_job
        )) begin
      wait_context.aborted = 1'b1;
    end
  end

  assign wait_failed = wait_context.aborted || wait_context.read_error || wait_context.singular;
  assign result_room = (RESULT_COUNT_BITS'(done_count) + RESULT_COUNT_BITS'(result_count))
                     < RESULT_COUNT_BITS'(RESULT_DEPTH);
  assign output_free = !output_valid_q || issue_last;
  assign wait_drop = wait_valid_q && wait_sums_q && wait_failed && result_room && !dma_enc_wr_done;
  assign wait_start  = wait_valid_q && wait_sums_q && !wait_failed && result_room && output_free
                     && !wr_req_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= 1'b0;
      wait_sums_q  <= 1'b0;
    end else begin
      if (input_done) begin
        wait_valid_q <= 1'b1;
        wait_sums_q  <= 1'b0;
      end else begin
        if (wait_drop || wait_start) wait_valid_q <= 1'b0;
        if (end_done) wait_sums_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (input_done) wait_context_q <= input_context;
    else if (wait_valid_q) wait_context_q <= wait_context;
  end

  // Track check-sum buffers from the frame start until the closed chain has read them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_busy_q <= '0;
      next_buffer_q <= 1'b0;
    end else begin
      for (int f = 0; f < BUFFERS; f++) begin
        if (setup_move && setup_needs_buffer && (next_buffer_q == 1'(f))) buffer_busy_q[f] <= 1'b1;
        else if (chain_release && (chain_read_buffer == 1'(f))) buffer_busy_q[f] <= 1'b0;
        else if (wait_drop && wait_context_q.has_buffer && (wait_context_q.buffer == 1'(f)))
          buffer_busy_q[f] <= 1'b0;
      end
      if (setup_move && setup_needs_buffer) next_buffer_q <= !next_buffer_q;
    end
  end

  // Start the chain and the output on the frame, then request the write
  assign frame_start_valid      = wait_start;
  assign frame_start_buffer     = wait_context_q.buffer;
  assign frame_start_const      = wait_context_q.chain;
  assign frame_start_z16        = wait_context_q.geometry.z16;
  assign frame_start_info_bits  = wait_context_q.geometry.info_bits;
  assign frame_start_frame_bits = wait_context_q.geometry.frame_bits;
  assign frame_start_out_beats  = wait_context_q.geometry.out_beats;
  assign output_request_sent    = output_valid_q && (!wr_req_valid_q || enc_dma_wr_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_valid_q <= 1'b0;
      wr_req_valid_q <= 1'b0;
    end else begin
      if (wait_start) output_valid_q <= 1'b1;
      else if (issue_last) output_valid_q <= 1'b0;
      if (wait_start) wr_req_valid_q <= 1'b1;
      else if (enc_dma_wr_req_ready) wr_req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wait_start) begin
      output_dst_q   <= wait_context_q.dst;
      output_bytes_q <= wait_context_q.geometry.out_bytes;
    end
  end

  assign enc_dma_wr_req_valid = wr_req_valid_q;
  assign enc_dma_wr_req       = '{addr: output_dst_q, bytes: output_bytes_q};

  // Queue writing jobs until their done pulse, then queue the results
  logic        [JOB_BITS-1:0] done_job;
  logic                       done_valid;
  logic                       done_push_ready;
  logic                       result_push_valid;
  logic                       result_push_ready;
  enc_result_t                result_push;
  enc_result_t                result_pop;

  bal_fifo #(
      .WIDTH(JOB_BITS),
      .DEPTH(RESULT_DEPTH)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wait_start),
      .push_ready(done_push_ready),
      .push_data (wait_context_q.job),
      .pop_valid (done_valid),
      .pop_ready (dma_enc_wr_done),
      .pop_data  (done_job),
      .count     (done_count)
  );

  always_comb begin
    result_push_valid = 1'b0;
    result_push       = '0;
    if (dma_enc_wr_done) begin
      result_push_valid = 1'b1;
      result_push.job    = done_job;
      result_push.status = dma_enc_wr_error ? STATUS_AXI_ERROR : STATUS_OK;
    end else if (wait_drop) begin
      result_push_valid   = 1'b1;
      result_push.job     = wait_context_q.job;
      result_push.status  = wait_context.read_error ? STATUS_AXI_ERROR : STATUS_ABORTED;
      result_push.invalid = wait_context.singular;
    end
  end

  bal_fifo #(
      .WIDTH($bits(enc_result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_push_valid),
      .push_ready(result_push_ready),
      .push_data (result_push),
      .pop_valid (enc_scheduler_result_valid),
      .pop_ready (enc_scheduler_result_ready),
      .pop_data  (result_pop),
      .count     (result_count)
  );

  always_comb begin
    enc_scheduler_result         = '0;
    enc_scheduler_result.job     = result_pop.job;
    enc_scheduler_result.status  = result_pop.status;
    enc_scheduler_result.invalid = result_pop.invalid;
  end

endmodule
