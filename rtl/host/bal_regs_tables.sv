// Code staging, ladder and LLR tables

module bal_regs_tables
  import bal_pkg::*;
  import bal_host_pkg::*;
  import bal_regs_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned CORES = build_cores(BUILD)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                regs_tables_wr_valid,
    input  logic                                                regs_tables_commit_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The statistics select is used by the statistics unit only
    input  reg_sel_t                                            regs_tables_wr_sel,
    input  reg_sel_t                                            regs_tables_rd_sel,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [AXIL_DATA_BITS-1:0]                     regs_tables_wr_data,
    output logic       [AXIL_DATA_BITS-1:0]                     tables_regs_rd_data,
    output code_slot_t                                          tables_regs_stage_code,
    output logic                                                tables_regs_stage_ok,
    output logic                                                tables_regs_ladder_refused,
    input  logic                                                job_table_tables_recover_busy,
    output ladder_t                                             tables_ladder,
    input  logic       [         CORES-1:0][LLR_TABLE_BITS-1:0] core_tables_table_sel,
    output llr_table_t [         CORES-1:0]                     tables_core_table
);

  logic                                                                      stage_wr_valid;
  stage_field_e                                                              stage_wr_field;
  code_slot_t                                                                stage_code;
  logic                                                                      staged_ok;

  logic          [    LLR_TABLES-1:0][        REGIONS-1:0][BIT_LLR_BITS-1:0] llr_table_q;

  logic                                                                      ladder_refused;
  logic          [         RUNGS-1:0][RUNG_READS_BITS-1:0]                   ladder_stage_reads;
  logic          [         RUNGS-1:0][ LLR_TABLE_BITS-1:0]                   ladder_stage_table;
  logic          [     READS_MAX-1:0][ RR_THRESH_BITS-1:0]                   ladder_stage_threshold;
  logic          [         RUNGS-1:0][RUNG_READS_BITS-1:0]                   ladder_active_reads;
  ladder_error_e                                                             ladder_error;
  logic          [     RUNG_BITS-1:0]                                        ladder_error_rung;
  logic          [AXIL_DATA_BITS-1:0]                                        read_value;

  // Stage code slot fields
  assign stage_wr_valid = regs_tables_wr_valid &&
      (regs_tables_wr_sel.id inside {REG_STG_GEOMETRY, REG_STG_DECODE, REG_STG_SHIFT, REG_STG_COEF});

  always_comb begin
    unique case (regs_tables_wr_sel.id)
      REG_STG_GEOMETRY: stage_wr_field = STAGE_GEOMETRY;
      REG_STG_DECODE:   stage_wr_field = STAGE_DECODE;
      REG_STG_SHIFT:    stage_wr_field = STAGE_SHIFT;
      default:          stage_wr_field = STAGE_COEF;
    endcase
  end

  bal_code_stage u_code_stage (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_stage_wr_valid(stage_wr_valid),
      .regs_stage_wr_field(stage_wr_field),
      .regs_stage_wr_row  (regs_tables_wr_sel.row),
      .regs_stage_wr_word (regs_tables_wr_sel.word),
      .regs_stage_wr_data (regs_tables_wr_data),
      .stage_regs_code    (stage_code),
      .stage_regs_ok      (staged_ok)
  );

  // Recovery ladder
  bal_ladder_table u_ladder_table (
      .clk(clk),
      .rst_n(rst_n),
      .regs_ladder_stage_rung_valid(regs_tables_wr_valid && (regs_tables_wr_sel.id == REG_LADDER_STG_RUNG)),
      .regs_ladder_stage_threshold_valid(regs_tables_wr_valid && (regs_tables_wr_sel.id == REG_LADDER_STG_TH)),
      .regs_ladder_index(regs_tables_wr_sel.word),
      .regs_ladder_data(regs_tables_wr_data),
      .regs_ladder_commit_valid(regs_tables_commit_valid && (regs_tables_wr_sel.id == REG_LADDER_COMMIT)),
      .job_table_ladder_busy(job_table_tables_recover_busy),
      .ladder_regs_commit_refused(ladder_refused),
      .ladder_regs_stage_reads(ladder_stage_reads),
      .ladder_regs_stage_table(ladder_stage_table),
      .ladder_regs_stage_threshold(ladder_stage_threshold),
      .ladder_regs_active_reads(ladder_active_reads),
      .ladder_regs_error(ladder_error),
      .ladder_regs_error_rung(ladder_error_rung),
      .ladder(tables_ladder)
  );

  // Write LLR tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_table_q <= '0;
    end else if (regs_tables_wr_valid && regs_tables_wr_sel.id == REG_LLR_TABLE) begin
      for (int i = 0; i < 4; i++) begin
        llr_table_q[regs_tables_wr_sel.index][4*regs_tables_wr_sel.word[0]+i] <= regs_tables_wr_data[8*i+:BIT_LLR_BITS];
      end
    end
  end

  for (genvar c = 0; c < CORES; c++) begin : g_table_port
    assign tables_core_table[c] = llr_table_q[core_tables_table_sel[c]];
  end

  assign tables_regs_stage_code     = stage_code;
  assign tables_regs_stage_ok       = staged_ok;
  assign tables_regs_ladder_refused = ladder_refused;

  // Read back tables
  always_comb begin
    read_value = '0;
    unique case (regs_tables_rd_sel.id)
      REG_STG_GEOMETRY: begin
        read_value[7:0]   = stage_code.z;
        read_value[12:8]  = stage_code.dc;
        read_value[26:16] = stage_code.shortening;
      end
      REG_STG_DECODE: begin
        read_value[5:0]   = stage_code.iter_limit;
        read_value[13:8]  = stage_code.vnp_offset;
        read_value[20:16] = stage_code.hard_table;
      end
      REG_STG_SHIFT: begin
        for (int i = 0; i < 4; i++) begin
          if (4 * int'(regs_tables_rd_sel.word) + i < INFO_COLS_MAX) begin
            read_value[8*i+:SHIFT_BITS] = stage_code.shift[regs_tables_rd_sel.row][4*regs_tables_rd_sel.word+i];
          end
        end
      end
      REG_STG_COEF: begin
        for (int i = 0; i < 4; i++) begin
          read_value[8*i+:GF_BITS] = stage_code.coef[regs_tables_rd_sel.row][4*regs_tables_rd_sel.word+i];
        end
      end
      REG_LADDER_STG_RUNG: begin
        read_value[RUNG_READS_BITS-1:0] = ladder_stage_reads[regs_tables_rd_sel.word];
        read_value[8+:LLR_TABLE_BITS]   = ladder_stage_table[regs_tables_rd_sel.word];
      end
      REG_LADDER_STG_TH: begin
        for (int i = 0; i < 4; i++) begin
          if (4 * int'(regs_tables_rd_sel.word[0]) + i < READS_MAX) begin
            read_value[8*i+:RR_THRESH_BITS] = ladder_stage_threshold[4*regs_tables_rd_sel.word[0]+i];
          end
        end
      end
      REG_LADDER_STATUS: begin
        read_value[RUNG_BITS-1:0] = tables_ladder.length;
        read_value[4]             = job_table_tables_recover_busy;
        read_value[10:8]          = ladder_error;
        read_value[14:12]         = ladder_error_rung;
      end
      REG_LADDER_RUNG: begin
        read_value[RUNG_READS_BITS-1:0] = ladder_active_reads[regs_tables_rd_sel.word];
        read_value[8+:LLR_TABLE_BITS]   = tables_ladder.llr_table[regs_tables_rd_sel.word];
      end
      REG_LADDER_TH: begin
        for (int i = 0; i < 4; i++) begin
          if (4 * int'(regs_tables_rd_sel.word[0]) + i < READS_MAX) begin
            read_value[8*i+:RR_THRESH_BITS] = tables_ladder.thresh[4*regs_tables_rd_sel.word[0]+i];
          end
        end
      end
      REG_LLR_TABLE: begin
        for (int i = 0; i < 4; i++) begin
          read_value[8*i+:8] =
              8'($signed(llr_table_q[regs_tables_rd_sel.index][4*regs_tables_rd_sel.word[0]+i]));
        end
      end
      default: read_value = '0;
    endcase
  end

  assign tables_regs_rd_data = read_value;

endmodule
