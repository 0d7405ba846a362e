// Register block

module bal_regs
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_regs_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned CORES = build_cores(BUILD)
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   s_axil_awvalid,
    output logic                                                   s_axil_awready,
    input  logic       [ AXIL_ADDR_BITS-1:0]                       s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes carry no meaning for this block
    input  logic       [                2:0]                       s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                   s_axil_wvalid,
    output logic                                                   s_axil_wready,
    input  logic       [ AXIL_DATA_BITS-1:0]                       s_axil_wdata,
    input  logic       [                3:0]                       s_axil_wstrb,
    output logic                                                   s_axil_bvalid,
    input  logic                                                   s_axil_bready,
    output logic       [                1:0]                       s_axil_bresp,
    input  logic                                                   s_axil_arvalid,
    output logic                                                   s_axil_arready,
    input  logic       [ AXIL_ADDR_BITS-1:0]                       s_axil_araddr,
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [                2:0]                       s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                   s_axil_rvalid,
    input  logic                                                   s_axil_rready,
    output logic       [ AXIL_DATA_BITS-1:0]                       s_axil_rdata,
    output logic       [                1:0]                       s_axil_rresp,
    output logic                                                   irq,
    output logic                                                   regs_ctrl_enable,
    output logic                                                   regs_ctrl_halt,
    input  logic                                                   dma_regs_idle,
    output logic       [          RINGS-1:0][   AXI_ADDR_BITS-1:0] regs_fetch_sq_base,
    output logic       [          RINGS-1:0][  RING_SIZE_BITS-1:0] regs_fetch_sq_size,
    output logic       [          RINGS-1:0][ RING_INDEX_BITS-1:0] regs_fetch_sq_tail,
    output logic       [          RINGS-1:0][RING_WEIGHT_BITS-1:0] regs_fetch_sq_weight,
    output logic       [          RINGS-1:0]                       regs_fetch_sq_reset,
    output logic       [          RINGS-1:0]                       regs_fetch_sq_restart,
    input  logic       [          RINGS-1:0][ RING_INDEX_BITS-1:0] fetch_regs_sq_head,
    input  logic       [          RINGS-1:0]                       fetch_regs_sq_stopped,
    input  logic       [          RINGS-1:0]                       fetch_regs_sq_busy,
    input  logic                                                   fetch_regs_error,
    output logic       [  AXI_ADDR_BITS-1:0]                       regs_cpl_base,
    output logic       [ RING_SIZE_BITS-1:0]                       regs_cpl_size,
    output logic       [RING_INDEX_BITS-1:0]                       regs_cpl_head,
    output logic                                                   regs_cpl_reset,
    output logic                                                   regs_cpl_retry,
    input  logic       [RING_INDEX_BITS-1:0]                       cpl_regs_tail,
    input  logic                                                   cpl_regs_stalled,
    input  logic                                                   cpl_regs_holding,
    input  logic                                                   cpl_regs_error,
    output logic                                                   regs_job_table_abort_valid,
    input  logic                                                   job_table_regs_abort_ready,
    output logic       [       TAG_BITS-1:0]                       regs_job_table_abort_tag,
    output logic                                                   regs_job_table_hold,
    input  logic       [ JOB_COUNT_BITS-1:0]                       job_table_regs_jobs,
    output logic                                                   regs_code_wr_valid,
    output logic       [ CODE_SLOT_BITS-1:0]                       regs_code_wr_slot,
    output code_slot_t                                             regs_code_wr_data,
    input  logic                                                   code_regs_wr_refused,
    input  logic       [     CODE_SLOTS-1:0]                       code_regs_slot_valid,
    input  logic       [     CODE_SLOTS-1:0]                       job_table_regs_slot_busy,
    input  logic       [          CORES-1:0][  LLR_TABLE_BITS-1:0] core_regs_table_sel,
    output llr_table_t [          CORES-1:0]                       regs_core_table,
    output logic       [  RR_EPOCH_BITS-1:0]                       regs_recovery_epoch,
    output logic                                                   regs_recovery_epoch_write,
    output logic       [RR_TIMEOUT_BITS-1:0]                       regs_recovery_timeout,
    input  logic                                                   recovery_regs_req_offered,
    input  logic       [     LLR_TABLES-1:0]                       job_table_regs_llr_busy,
    input  logic                                                   job_table_regs_recover_busy,
    output ladder_t                                                regs_ladder,
    output logic                                                   regs_stats_clear,
    output logic                                                   regs_stats_rd_valid,
    output stat_sel_t                                              regs_stats_rd_sel,
    input  logic                                                   stats_regs_rd_valid,
    input  logic       [ AXIL_DATA_BITS-1:0]                       stats_regs_rd_data
);

  localparam logic [31:0] ID_VALUE = 32'hBA1D_0100;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned SQ_SIZE_FIELD = 5;

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_EXEC,
    WR_RESP
  } wr_state_e;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_DATA,
    RD_STAT,
    RD_RESP
  } rd_state_e;

  logic                                                   live_q;

  wr_state_e                                              wr_state_q;
  logic       [ AXIL_ADDR_BITS-1:0]                       wr_addr_q;
  logic       [ AXIL_DATA_BITS-1:0]                       wr_data_q;
  logic       [                3:0]                       wr_strb_q;
  logic       [                1:0]                       wr_resp_q;
  // verilator lint_off UNUSEDSIGNAL
  // The statistics select is used by reads only
  reg_sel_t                                               wr_sel;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                   wr_accept;
  logic                                                   wr_exec;
  logic                                                   wr_done;
  logic                                                   wr_refused;
  logic                                                   wr_apply;

  rd_state_e                                              rd_state_q;
  logic       [ AXIL_ADDR_BITS-1:0]                       rd_addr_q;
  logic       [ AXIL_DATA_BITS-1:0]                       rd_data_q;
  logic       [                1:0]                       rd_resp_q;
  reg_sel_t                                               rd_sel;
  logic       [ AXIL_DATA_BITS-1:0]                       rd_value;
  logic                                                   rd_mapped;

  logic                                                   ctrl_enable_q;
  logic                                                   ctrl_halt_q;
  logic       [                1:0]                       err_status_q;
  logic       [                1:0]                       irq_enable_q;
  logic       [               15:0]                       coalesce_count_q;
  logic       [               31:0]                       coalesce_time_q;
  logic       [                3:0]                       rr_epoch_q;
  logic       [               31:0]                       rr_timeout_q;
  logic                                                   idle_q;

  logic       [          RINGS-1:0][   AXI_ADDR_BITS-1:0] sq_base_q;
  logic       [          RINGS-1:0][  RING_SIZE_BITS-1:0] sq_size_q;
  logic       [          RINGS-1:0][ RING_INDEX_BITS-1:0] sq_tail_q;
  logic       [          RINGS-1:0][RING_WEIGHT_BITS-1:0] sq_weight_q;
  logic       [          RINGS-1:0]                       sq_restart_q;
  logic       [          RINGS-1:0]                       sq_reset;

  logic       [  AXI_ADDR_BITS-1:0]                       cq_base_q;
  logic       [ RING_SIZE_BITS-1:0]                       cq_size_q;
  logic       [RING_INDEX_BITS-1:0]                       cq_head_q;
  logic                                                   cq_size_valid;
  logic                                                   cq_ring_busy;
  logic                                                   cq_reset;
  logic                                                   cq_retry_q;

  logic       [RING_INDEX_BITS-1:0]                       cq_pending_q;
  logic       [               31:0]                       coalesce_timer_q;
  logic                                                   coalesce_time_hit_q;
  logic                                                   cpl_condition_q;
  logic                                                   irq_q;
  logic       [               15:0]                       coalesce_count_effective;

  code_slot_t                                             stage_code;
  logic                                                   staged_ok;
  logic                                                   ladder_refused;
  logic       [ AXIL_DATA_BITS-1:0]                       tables_rd_data;

  // Hold every port closed in reset and the cycle after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // Write channel, address and data taken together
  assign s_axil_awready = live_q && (wr_state_q == WR_IDLE) && s_axil_wvalid;
  assign s_axil_wready  = live_q && (wr_state_q == WR_IDLE) && s_axil_awvalid;
  assign wr_accept      = live_q && (wr_state_q == WR_IDLE) && s_axil_awvalid && s_axil_wvalid;
  assign s_axil_bvalid  = (wr_state_q == WR_RESP);
  assign s_axil_bresp   = wr_resp_q;
  assign wr_exec        = (wr_state_q == WR_EXEC);
  assign wr_sel         = reg_decode(wr_addr_q);

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      wr_addr_q <= s_axil_awaddr;
      wr_data_q <= s_axil_wdata;
      wr_strb_q <= s_axil_wstrb;
    end
  end

  // Decide write refusal
  always_comb begin
    wr_refused = 1'b0;
    unique case (wr_sel.id)
      REG_NONE:                       wr_refused = 1'b1;
      REG_SQ_BASE_LO, REG_SQ_BASE_HI: begin
        wr_refused = (fetch_regs_sq_head[wr_sel.index[1:0]] != sq_tail_q[wr_sel.index[1:0]]) ||
                     fetch_regs_sq_busy[wr_sel.index[1:0]];
      end
      REG_SQ_SIZE: begin
        wr_refused = (fetch_regs_sq_head[wr_sel.index[1:0]] != sq_tail_q[wr_sel.index[1:0]]) ||
                     fetch_regs_sq_busy[wr_sel.index[1:0]] ||
                     (wr_data_q[SQ_SIZE_FIELD-1:0] > SQ_SIZE_FIELD'(RING_SIZE_MAX));
      end
      REG_SQ_TAIL: begin
        wr_refused = (sq_size_q[wr_sel.index[1:0]] == '0) ||
            ((wr_data_q & ~{16'h0000, ring_mask(sq_size_q[wr_sel.index[1:0]])}) != '0);
      end
      REG_CQ_BASE_LO, REG_CQ_BASE_HI: wr_refused = cq_ring_busy;
      REG_CQ_SIZE:                    wr_refused = cq_ring_busy || !cq_size_valid;
      REG_CQ_HEAD: begin
        wr_refused = (wr_data_q & ~{16'h0000, ring_mask(cq_size_q)}) != '0;
      end
      REG_SLOT_COMMIT: begin
        wr_refused = code_regs_wr_refused || (!wr_data_q[8] && !staged_ok);
      end
      REG_LLR_TABLE:                  wr_refused = job_table_regs_llr_busy[wr_sel.index];
      REG_RR_EPOCH: begin
        wr_refused = job_table_regs_recover_busy || (wr_data_q[RR_EPOCH_BITS-1:0] == rr_epoch_q);
      end
      REG_RR_TIMEOUT:                 wr_refused = wr_data_q[RR_TIMEOUT_BITS-1];
      REG_LADDER_COMMIT:              wr_refused = ladder_refused;
      default:                        wr_refused = 1'b0;
    endcase
    if (wr_strb_q != 4'hF) wr_refused = 1'b1;
  end

  // An abort holds the write until the job table takes it
  assign regs_job_table_abort_valid = wr_exec && (wr_sel.id == REG_ABORT) && (wr_strb_q == 4'hF);
  assign regs_job_table_abort_tag = wr_data_q[TAG_BITS-1:0];
  assign wr_done = wr_exec && (!regs_job_table_abort_valid || job_table_regs_abort_ready);
  assign wr_apply = wr_exec && !wr_refused;

  // Sequence the write channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q <= WR_IDLE;
      wr_resp_q  <= RESP_OKAY;
    end else begin
      unique case (wr_state_q)
        WR_IDLE: if (wr_accept) wr_state_q <= WR_EXEC;
        WR_EXEC: begin
          if (wr_done) begin
            wr_state_q <= WR_RESP;
            wr_resp_q  <= wr_refused ? RESP_SLVERR : RESP_OKAY;
          end
        end
        WR_RESP: if (s_axil_bready) wr_state_q <= WR_IDLE;
        default: wr_state_q <= WR_IDLE;
      endcase
    end
  end

  // Hold job acceptance off for table writes
  assign regs_job_table_hold = wr_exec &&
      (wr_sel.id inside {REG_SLOT_COMMIT, REG_LLR_TABLE, REG_LADDER_COMMIT, REG_RR_EPOCH});
  assign regs_code_wr_valid = wr_apply && (wr_sel.id == REG_SLOT_COMMIT);
  assign regs_code_wr_slot = wr_data_q[CODE_SLOT_BITS-1:0];

  always_comb begin
    regs_code_wr_data       = stage_code;
    regs_code_wr_data.valid = !wr_data_q[8];
  end

  // Control, interrupt and re-read registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q    <= 1'b0;
      ctrl_halt_q      <= 1'b0;
      irq_enable_q     <= '0;
      coalesce_count_q <= 16'd1;
      coalesce_time_q  <= '0;
      rr_epoch_q       <= '0;
      rr_timeout_q     <= '0;
    end else if (wr_apply) begin
      unique case (wr_sel.id)
        REG_CTRL: begin
          ctrl_enable_q <= wr_data_q[0];
          ctrl_halt_q   <= wr_data_q[1];
        end
        REG_IRQ_ENABLE: irq_enable_q <= wr_data_q[1:0];
        REG_COAL_COUNT: coalesce_count_q <= wr_data_q[15:0];
        REG_COAL_TIME:  coalesce_time_q <= wr_data_q;
        REG_RR_EPOCH:   rr_epoch_q <= wr_data_q[3:0];
        REG_RR_TIMEOUT: rr_timeout_q <= wr_data_q;
        default:        ;
      endcase
    end
  end

  // Latch error causes, a new cause wins over a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
    end else begin
      err_status_q <= (err_status_q & ~((wr_apply && wr_sel.id == REG_ERR_STATUS) ? wr_data_q[1:0] : 2'b00))
                    | {cpl_regs_error, fetch_regs_error};
    end
  end

  // The head is cleared in the same cycle as the tail so no stale count is seen
  always_comb begin
    sq_reset = '0;
    if (wr_apply && wr_sel.id == REG_SQ_SIZE) sq_reset[wr_sel.index[1:0]] = 1'b1;
  end

  // Write submission ring registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_base_q    <= '0;
      sq_size_q    <= '0;
      sq_tail_q    <= '0;
      sq_weight_q  <= {RINGS{RING_WEIGHT_BITS'(1)}};
      sq_restart_q <= '0;
    end else begin
      sq_restart_q <= '0;
      if (wr_apply) begin
        unique case (wr_sel.id)
          REG_SQ_BASE_LO:
          sq_base_q[wr_sel.index[1:0]][31:0] <= {wr_data_q[31:DESC_BYTE_BITS], DESC_BYTE_BITS'(0)};
          REG_SQ_BASE_HI: sq_base_q[wr_sel.index[1:0]][63:32] <= wr_data_q;
          REG_SQ_SIZE: begin
            sq_size_q[wr_sel.index[1:0]] <= wr_data_q[RING_SIZE_BITS-1:0];
            sq_tail_q[wr_sel.index[1:0]] <= '0;
          end
          REG_SQ_TAIL: sq_tail_q[wr_sel.index[1:0]] <= wr_data_q[RING_INDEX_BITS-1:0];
          REG_SQ_WEIGHT: sq_weight_q[wr_sel.index[1:0]] <= wr_data_q[RING_WEIGHT_BITS-1:0];
          REG_SQ_ERROR: sq_restart_q[wr_sel.index[1:0]] <= wr_data_q[0];
          default: ;
        endcase
      end
    end
  end

  // Check the completion ring state for its register writes
  assign cq_ring_busy = (cq_head_q != cpl_regs_tail) || cpl_regs_holding;
  assign cq_size_valid = wr_data_q[SQ_SIZE_FIELD-1:0] <= SQ_SIZE_FIELD'(RING_SIZE_MAX);

  // Offer the ring reset in the effect cycle of every CQ_SIZE write that
  // passes its own checks. The writer applies it only when it holds no record
  // and CQ_TAIL equals CQ_HEAD, the same test as cq_ring_busy, so CQ_HEAD and
  // CQ_TAIL clear at one edge while the reset stays free of writer outputs.
  assign cq_reset = wr_exec && (wr_sel.id == REG_CQ_SIZE) && (wr_strb_q == 4'hF) && cq_size_valid;

  // Write completion ring registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_base_q  <= '0;
      cq_size_q  <= '0;
      cq_head_q  <= '0;
      cq_retry_q <= 1'b0;
    end else begin
      cq_retry_q <= 1'b0;
      if (wr_apply) begin
        unique case (wr_sel.id)
          REG_CQ_BASE_LO: cq_base_q[31:0] <= {wr_data_q[31:CPL_BYTE_BITS], CPL_BYTE_BITS'(0)};
          REG_CQ_BASE_HI: cq_base_q[63:32] <= wr_data_q;
          REG_CQ_SIZE: begin
            cq_size_q <= wr_data_q[RING_SIZE_BITS-1:0];
            cq_head_q <= '0;
          end
          REG_CQ_HEAD:    cq_head_q <= wr_data_q[RING_INDEX_BITS-1:0];
          REG_CQ_ERROR:   cq_retry_q <= wr_data_q[0];
          default:        ;
        endcase
      end
    end
  end

  // Drive re-read settings
  assign regs_recovery_epoch       = rr_epoch_q;
  assign regs_recovery_epoch_write = wr_apply && (wr_sel.id == REG_RR_EPOCH);
  assign regs_recovery_timeout     = rr_timeout_q;

  // Code staging, ladder and LLR tables
  bal_regs_tables #(
      .BUILD(BUILD)
  ) u_tables (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .regs_tables_wr_valid         (wr_apply),
      .regs_tables_commit_valid     (wr_exec && (wr_strb_q == 4'hF)),
      .regs_tables_wr_sel           (wr_sel),
      .regs_tables_rd_sel           (rd_sel),
      .regs_tables_wr_data          (wr_data_q),
      .tables_regs_rd_data          (tables_rd_data),
      .tables_regs_stage_code       (stage_code),
      .tables_regs_stage_ok         (staged_ok),
      .tables_regs_ladder_refused   (ladder_refused),
      .job_table_tables_recover_busy(job_table_regs_recover_busy),
      .tables_ladder                (regs_ladder),
      .core_tables_table_sel        (core_regs_table_sel),
      .tables_core_table            (regs_core_table)
  );

  // Coalesce completions
  assign coalesce_count_effective = (coalesce_count_q == '0) ? 16'd1 : coalesce_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_pending_q        <= '0;
      coalesce_timer_q    <= '0;
      coalesce_time_hit_q <= 1'b0;
      cpl_condition_q     <= 1'b0;
      irq_q               <= 1'b0;
      idle_q              <= 1'b0;
    end else begin
      cq_pending_q <= (cpl_regs_tail - cq_head_q) & ring_mask(cq_size_q);
      if ((wr_apply && wr_sel.id == REG_CQ_HEAD) || (cq_pending_q == '0)) coalesce_timer_q <= '0;
      else if (coalesce_timer_q != '1) coalesce_timer_q <= coalesce_timer_q + 32'd1;
      coalesce_time_hit_q <= (coalesce_time_q != '0) && (coalesce_timer_q >= coalesce_time_q);
      cpl_condition_q <= (cq_pending_q >= coalesce_count_effective) || ((cq_pending_q != '0) && coalesce_time_hit_q);
      irq_q <= |({(err_status_q != '0), cpl_condition_q} & irq_enable_q);
      idle_q <= ctrl_halt_q && dma_regs_idle && !recovery_regs_req_offered;
    end
  end

  assign irq                 = irq_q;

  // Clear and read statistics
  assign regs_stats_clear    = wr_apply && (wr_sel.id == REG_STAT_CLEAR) && wr_data_q[0];
  assign regs_stats_rd_valid = (rd_state_q == RD_DATA) && (rd_sel.id == REG_STAT);
  assign regs_stats_rd_sel   = rd_sel.stat;

  // Read channel
  assign s_axil_arready      = live_q && (rd_state_q == RD_IDLE);
  assign s_axil_rvalid       = (rd_state_q == RD_RESP);
  assign s_axil_rdata        = rd_data_q;
  assign s_axil_rresp        = rd_resp_q;
  assign rd_sel              = reg_decode(rd_addr_q);

  // Select read data
  // The tables answer for their own registers.
  always_comb begin
    rd_value  = '0;
    rd_mapped = 1'b1;
    unique case (rd_sel.id)
      REG_NONE:       rd_mapped = 1'b0;
      REG_ID:         rd_value = ID_VALUE;
      REG_BUILD: begin
        rd_value[3:0]   = 4'(build_cores(BUILD));
        rd_value[12:8]  = 5'(build_cnps(BUILD));
        rd_value[20:16] = 5'(build_nm(BUILD));
        rd_value[24]    = (BUILD == BUILD_LARGE);
      end
      REG_CTRL:       rd_value[1:0] = {ctrl_halt_q, ctrl_enable_q};
      REG_STATUS: begin
        rd_value[0]     = idle_q;
        rd_value[1]     = (job_table_regs_jobs != '0);
        rd_value[2]     = cpl_regs_stalled;
        rd_value[7:4]   = fetch_regs_sq_stopped;
        rd_value[22:16] = job_table_regs_jobs;
      end
      REG_ERR_STATUS: rd_value[1:0] = err_status_q;
      REG_IRQ_ENABLE: rd_value[1:0] = irq_enable_q;
      REG_IRQ_STATUS: rd_value[1:0] = {(err_status_q != '0), cpl_condition_q};
      REG_COAL_COUNT: rd_value[15:0] = coalesce_count_q;
      REG_COAL_TIME:  rd_value = coalesce_time_q;
      REG_RR_EPOCH:   rd_value[3:0] = rr_epoch_q;
      REG_RR_TIMEOUT: rd_value = rr_timeout_q;
      REG_LLR_BUSY:   rd_value = job_table_regs_llr_busy;
      REG_SQ_BASE_LO: rd_value = sq_base_q[rd_sel.index[1:0]][31:0];
      REG_SQ_BASE_HI: rd_value = sq_base_q[rd_sel.index[1:0]][63:32];
      REG_SQ_SIZE:    rd_value[RING_SIZE_BITS-1:0] = sq_size_q[rd_sel.index[1:0]];
      REG_SQ_HEAD:    rd_value[RING_INDEX_BITS-1:0] = fetch_regs_sq_head[rd_sel.index[1:0]];
      REG_SQ_TAIL:    rd_value[RING_INDEX_BITS-1:0] = sq_tail_q[rd_sel.index[1:0]];
      REG_SQ_WEIGHT:  rd_value[RING_WEIGHT_BITS-1:0] = sq_weight_q[rd_sel.index[1:0]];
      REG_SQ_ERROR:   rd_value[0] = fetch_regs_sq_stopped[rd_sel.index[1:0]];
      REG_CQ_BASE_LO: rd_value = cq_base_q[31:0];
      REG_CQ_BASE_HI: rd_value = cq_base_q[63:32];
      REG_CQ_SIZE:    rd_value[RING_SIZE_BITS-1:0] = cq_size_q;
      REG_CQ_HEAD:    rd_value[RING_INDEX_BITS-1:0] = cq_head_q;
      REG_CQ_TAIL:    rd_value[RING_INDEX_BITS-1:0] = cpl_regs_tail;
      REG_CQ_ERROR:   rd_value[0] = cpl_regs_stalled;
      REG_SLOT_VALID: rd_value[CODE_SLOTS-1:0] = code_regs_slot_valid;
      REG_SLOT_BUSY:  rd_value[CODE_SLOTS-1:0] = job_table_regs_slot_busy;
      default:        rd_value = tables_rd_data;
    endcase
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) rd_addr_q <= s_axil_araddr;
    if (rd_state_q == RD_DATA) begin
      rd_data_q <= rd_value;
      rd_resp_q <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
    end
    if ((rd_state_q == RD_STAT) && stats_regs_rd_valid) rd_data_q <= stats_regs_rd_data;
  end

  // Sequence the read channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q <= RD_IDLE;
    end else begin
      unique case (rd_state_q)
        RD_IDLE: if (s_axil_arvalid && s_axil_arready) rd_state_q <= RD_DATA;
        RD_DATA: rd_state_q <= (rd_sel.id == REG_STAT) ? RD_STAT : RD_RESP;
        RD_STAT: if (stats_regs_rd_valid) rd_state_q <= RD_RESP;
        RD_RESP: if (s_axil_rready) rd_state_q <= RD_IDLE;
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  // Drive the ring units
  assign regs_ctrl_enable      = ctrl_enable_q;
  assign regs_ctrl_halt        = ctrl_halt_q;
  assign regs_fetch_sq_base    = sq_base_q;
  assign regs_fetch_sq_size    = sq_size_q;
  assign regs_fetch_sq_tail    = sq_tail_q;
  assign regs_fetch_sq_weight  = sq_weight_q;
  assign regs_fetch_sq_reset   = sq_reset;
  assign regs_fetch_sq_restart = sq_restart_q;
  assign regs_cpl_base         = cq_base_q;
  assign regs_cpl_size         = cq_size_q;
  assign regs_cpl_head         = cq_head_q;
  assign regs_cpl_reset        = cq_reset;
  assign regs_cpl_retry        = cq_retry_q;

endmodule
