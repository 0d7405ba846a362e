// Job dispatch

module bal_job_dispatch
  import bal_pkg::*;
  import bal_host_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int unsigned ENTRIES = JOBS,
    localparam int unsigned CORES = build_cores(BUILD),
    localparam int unsigned UNIT_BITS = $clog2(CORES + 2)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            job_table_dispatch_hold,
    input  logic                                            job_table_dispatch_store,
    input  logic         [ JOB_BITS-1:0]                    job_table_dispatch_store_job,
    input  job_payload_t                                    job_table_dispatch_payload,
    input  logic                                            job_table_dispatch_dec_valid,
    input  logic         [ JOB_BITS-1:0]                    job_table_dispatch_dec_job,
    input  logic                                            job_table_dispatch_enc_valid,
    input  logic         [ JOB_BITS-1:0]                    job_table_dispatch_enc_job,
    input  logic         [  ENTRIES-1:0]                    job_table_dispatch_recover,
    input  logic         [  ENTRIES-1:0][    RUNG_BITS-1:0] job_table_dispatch_rung,
    input  logic         [  ENTRIES-1:0][    RUNG_BITS-1:0] job_table_dispatch_last,
    output logic                                            dispatch_job_table_idle,
    output logic                                            dispatch_job_table_launch_dec,
    output logic                                            dispatch_job_table_launch_enc,
    output logic         [ JOB_BITS-1:0]                    dispatch_job_table_launch_job,
    output logic         [UNIT_BITS-1:0]                    dispatch_job_table_launch_unit,
    // Each reader takes only its own fields of the shared ladder.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ladder_t                                         regs_ladder,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [READS_MAX-1:0][AXI_ADDR_BITS-1:0] recovery_job_table_src,
    output logic         [    CORES-1:0]                    scheduler_core_job_valid,
    input  logic         [    CORES-1:0]                    scheduler_core_job_ready,
    output core_job_t    [    CORES-1:0]                    scheduler_core_job,
    output logic                                            scheduler_enc_job_valid,
    input  logic                                            scheduler_enc_job_ready,
    output enc_job_t                                        scheduler_enc_job
);

  localparam int unsigned ENCODER = CORES;
  localparam int unsigned PAYLOAD_BITS = $bits(job_payload_t);

  typedef enum logic [1:0] {
    DISPATCH_IDLE,
    DISPATCH_READ,
    DISPATCH_ADD,
    DISPATCH_OFFER
  } dispatch_state_e;

  logic                                                     dispatch_open;
  logic                                                     dec_can_go;
  logic                                                     enc_can_go;
  logic                                                     launch_dec;
  logic                                                     launch_enc;
  logic                                                     launch;
  logic            [       JOB_BITS-1:0]                    launch_job;
  logic            [      UNIT_BITS-1:0]                    launch_unit;
  logic            [          CORES-1:0]                    core_pick;
  logic            [      UNIT_BITS-1:0]                    core_unit;
  dispatch_state_e                                          dispatch_q;
  logic            [       JOB_BITS-1:0]                    dispatch_job_q;
  logic            [      UNIT_BITS-1:0]                    dispatch_unit_q;
  logic                                                     dispatch_recover_q;
  logic                                                     prefer_enc_q;
  logic                                                     prefer_core1_q;
  job_payload_t                                             ram_payload;
  logic            [ CODE_SLOT_BITS-1:0]                    code_slot_q;
  logic            [READ_COUNT_BITS-1:0]                    read_count_q;
  logic            [ LLR_TABLE_BITS-1:0]                    llr_table_q;
  logic            [  AXI_ADDR_BITS-1:0]                    dst_q;
  logic            [    STRIDE_BITS-1:0]                    stride_q;
  logic            [      READS_MAX-1:0][AXI_ADDR_BITS-1:0] src_q;
  logic                                                     offer_fire;
  logic                                                     retry_follows_q;

  // Store payloads of accepted jobs
  bal_ram_1r1w #(
      .WIDTH(PAYLOAD_BITS),
      .DEPTH(ENTRIES)
  ) u_payload_ram (
      .clk         (clk),
      .write_enable(job_table_dispatch_store),
      .write_addr  (job_table_dispatch_store_job),
      .write_data  (job_table_dispatch_payload),
      .read_enable (launch),
      .read_addr   (launch_job),
      .read_data   (ram_payload)
  );

  // Launch when the unit has room
  assign dispatch_open = (dispatch_q == DISPATCH_IDLE) && !job_table_dispatch_hold;
  assign dec_can_go = job_table_dispatch_dec_valid && (scheduler_core_job_ready != '0);
  assign enc_can_go = job_table_dispatch_enc_valid && scheduler_enc_job_ready;
  assign launch_enc = dispatch_open && enc_can_go && (!dec_can_go || prefer_enc_q);
  assign launch_dec = dispatch_open && dec_can_go && !launch_enc;
  assign launch = launch_dec || launch_enc;
  assign launch_job = launch_enc ? job_table_dispatch_enc_job : job_table_dispatch_dec_job;

  always_comb begin
    core_pick = '0;
    if (CORES > 1 && prefer_core1_q && scheduler_core_job_ready[CORES-1]) begin
      core_pick[CORES-1] = 1'b1;
    end else begin
      for (int c = CORES - 1; c >= 0; c--) begin
        if (scheduler_core_job_ready[c]) core_pick = CORES'(1) << c;
      end
    end
    core_unit = '0;
    for (int c = 0; c < CORES; c++) begin
      if (core_pick[c]) core_unit = UNIT_BITS'(c);
    end
  end

  assign launch_unit                    = launch_enc ? UNIT_BITS'(ENCODER) : core_unit;

  assign dispatch_job_table_idle        = (dispatch_q == DISPATCH_IDLE);
  assign dispatch_job_table_launch_dec  = launch_dec;
  assign dispatch_job_table_launch_enc  = launch_enc;
  assign dispatch_job_table_launch_job  = launch_job;
  assign dispatch_job_table_launch_unit = launch_unit;

  // Form the read addresses over two adder stages
  always_ff @(posedge clk) begin
    if (dispatch_q == DISPATCH_READ) begin
      code_slot_q     <= ram_payload.code_slot;
      read_count_q    <= ram_payload.read_count;
      llr_table_q     <= ram_payload.llr_table;
      retry_follows_q <= 1'b0;
      dst_q           <= ram_payload.dst;
      stride_q        <= ram_payload.stride;
      src_q[0]        <= ram_payload.src;
      src_q[1]        <= ram_payload.src + AXI_ADDR_BITS'(ram_payload.stride);
      src_q[2]        <= ram_payload.src + AXI_ADDR_BITS'({ram_payload.stride, 1'b0});
      src_q[4]        <= ram_payload.src + AXI_ADDR_BITS'({ram_payload.stride, 2'b00});
      if (dispatch_recover_q) begin
        read_count_q <= regs_ladder.reads[job_table_dispatch_rung[dispatch_job_q]];
        retry_follows_q <= (job_table_dispatch_rung[dispatch_job_q] != job_table_dispatch_last[dispatch_job_q]);
        if (job_table_dispatch_rung[dispatch_job_q] != '0)
          llr_table_q <= regs_ladder.llr_table[job_table_dispatch_rung[dispatch_job_q]];
        src_q <= recovery_job_table_src;
      end
    end
    if (dispatch_q == DISPATCH_ADD && !dispatch_recover_q) begin
      src_q[3] <= src_q[1] + AXI_ADDR_BITS'({stride_q, 1'b0});
      src_q[5] <= src_q[1] + AXI_ADDR_BITS'({stride_q, 2'b00});
      src_q[6] <= src_q[2] + AXI_ADDR_BITS'({stride_q, 2'b00});
    end
  end

  // Offer the job
  for (genvar c = 0; c < CORES; c++) begin : g_core_offer
    assign scheduler_core_job_valid[c]     = (dispatch_q == DISPATCH_OFFER) && (dispatch_unit_q == UNIT_BITS'(c));
    assign scheduler_core_job[c].job = dispatch_job_q;
    assign scheduler_core_job[c].code_slot = code_slot_q;
    assign scheduler_core_job[c].read_count = read_count_q;
    assign scheduler_core_job[c].llr_table = llr_table_q;
    assign scheduler_core_job[c].retry_follows = retry_follows_q;
    assign scheduler_core_job[c].dst = dst_q;
    assign scheduler_core_job[c].src = src_q;
  end

  assign scheduler_enc_job_valid = (dispatch_q == DISPATCH_OFFER) && (dispatch_unit_q == UNIT_BITS'(ENCODER));
  assign scheduler_enc_job.job = dispatch_job_q;
  assign scheduler_enc_job.code_slot = code_slot_q;
  assign scheduler_enc_job.src = src_q[0];
  assign scheduler_enc_job.dst = dst_q;

  assign offer_fire = ((scheduler_core_job_valid & scheduler_core_job_ready) != '0) ||
                      (scheduler_enc_job_valid && scheduler_enc_job_ready);

  // Sequence dispatch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_q         <= DISPATCH_IDLE;
      dispatch_job_q     <= '0;
      dispatch_unit_q    <= '0;
      dispatch_recover_q <= 1'b0;
      prefer_enc_q       <= 1'b0;
      prefer_core1_q     <= 1'b0;
    end else begin
      unique case (dispatch_q)
        DISPATCH_IDLE: begin
          if (launch) begin
            dispatch_q         <= DISPATCH_READ;
            dispatch_job_q     <= launch_job;
            dispatch_unit_q    <= launch_unit;
            dispatch_recover_q <= job_table_dispatch_recover[launch_job];
            prefer_enc_q       <= launch_dec;
            if (launch_dec) prefer_core1_q <= (core_unit == '0);
          end
        end
        DISPATCH_READ:  dispatch_q <= DISPATCH_ADD;
        DISPATCH_ADD:   dispatch_q <= DISPATCH_OFFER;
        DISPATCH_OFFER: if (offer_fire) dispatch_q <= DISPATCH_IDLE;
        default:        dispatch_q <= DISPATCH_IDLE;
      endcase
    end
  end

endmodule
