// Code slot staging registers

module bal_code_stage
  import bal_pkg::*;
  import bal_host_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               regs_stage_wr_valid,
    input  stage_field_e                       regs_stage_wr_field,
    input  logic                               regs_stage_wr_row,
    input  logic         [STAGE_WORD_BITS-1:0] regs_stage_wr_word,
    input  logic         [ AXIL_DATA_BITS-1:0] regs_stage_wr_data,
    output code_slot_t                         stage_regs_code,
    output logic                               stage_regs_ok
);

  logic [        Z_BITS-1:0]                                    staged_z_q;
  logic [               4:0]                                    staged_dc_q;
  logic [  SYM_IDX_BITS-1:0]                                    staged_shortening_q;
  logic [     ITER_BITS-1:0]                                    staged_iter_limit_q;
  logic [      LLR_BITS-1:0]                                    staged_vnp_offset_q;
  logic [LLR_TABLE_BITS-1:0]                                    staged_hard_table_q;
  logic [          ROWS-1:0][INFO_COLS_MAX-1:0][SHIFT_BITS-1:0] staged_shift_q;
  logic [          ROWS-1:0][       DC_MAX-1:0][   GF_BITS-1:0] staged_coef_q;
  logic                                                         staged_geometry_ok_q;
  logic [          ROWS-1:0][       DC_MAX-1:0]                 staged_coef_ok_q;
  logic [          ROWS-1:0][INFO_COLS_MAX-1:0]                 staged_shift_ok_q;
  logic [  SYM_IDX_BITS+1:0]                                    staged_info_symbols_q;
  logic                                                         staged_ok_q;

  // Stage code slot fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_z_q          <= '0;
      staged_dc_q         <= '0;
      staged_shortening_q <= '0;
      staged_iter_limit_q <= '0;
      staged_vnp_offset_q <= '0;
      staged_hard_table_q <= '0;
      staged_shift_q      <= '0;
      staged_coef_q       <= '0;
    end else if (regs_stage_wr_valid) begin
      unique case (regs_stage_wr_field)
        STAGE_GEOMETRY: begin
          staged_z_q          <= regs_stage_wr_data[7:0];
          staged_dc_q         <= regs_stage_wr_data[12:8];
          staged_shortening_q <= regs_stage_wr_data[26:16];
        end
        STAGE_DECODE: begin
          staged_iter_limit_q <= regs_stage_wr_data[5:0];
          staged_vnp_offset_q <= regs_stage_wr_data[13:8];
          staged_hard_table_q <= regs_stage_wr_data[20:16];
        end
        STAGE_SHIFT: begin
          for (int i = 0; i < 4; i++) begin
            if (4 * int'(regs_stage_wr_word) + i < INFO_COLS_MAX) begin
              staged_shift_q[regs_stage_wr_row][4*regs_stage_wr_word+i] <= regs_stage_wr_data[8*i+:SHIFT_BITS];
            end
          end
        end
        STAGE_COEF: begin
          for (int i = 0; i < 4; i++) begin
            staged_coef_q[regs_stage_wr_row][4*regs_stage_wr_word+i] <= regs_stage_wr_data[8*i+:GF_BITS];
          end
        end
      endcase
    end
  end

  // Check the staged code, first per column then as a whole
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_geometry_ok_q  <= 1'b0;
      staged_coef_ok_q      <= '0;
      staged_shift_ok_q     <= '0;
      staged_info_symbols_q <= '0;
      staged_ok_q           <= 1'b0;
    end else begin
      staged_geometry_ok_q <= (staged_z_q[3:0] == 4'd0) && (staged_z_q != '0) && (staged_z_q <= Z_BITS'(Z_MAX)) &&
                           (staged_dc_q >= 5'(DC_MIN)) && (staged_dc_q <= 5'(DC_MAX)) &&
                           (10'(staged_dc_q) * 10'(staged_z_q[7:4]) <= 10'(N_MAX / 16)) &&
                           (staged_iter_limit_q != '0);
      staged_info_symbols_q <= (SYM_IDX_BITS + 2)'({
        (10'(staged_dc_q) - 10'd2) * 10'(staged_z_q[7:4]), 4'b0000
      });
      for (int r = 0; r < ROWS; r++) begin
        for (int b = 0; b < DC_MAX; b++) begin
          staged_coef_ok_q[r][b] <= (5'(b) >= staged_dc_q) || (staged_coef_q[r][b] != '0);
        end
        for (int b = 0; b < INFO_COLS_MAX; b++) begin
          staged_shift_ok_q[r][b] <= (5'(b + 2) >= staged_dc_q) || (Z_BITS'(staged_shift_q[r][b]) < staged_z_q);
        end
      end
      staged_ok_q <= staged_geometry_ok_q && (&staged_coef_ok_q) && (&staged_shift_ok_q) &&
                  ((SYM_IDX_BITS + 2)'(staged_shortening_q) < staged_info_symbols_q);
    end
  end

  // Present the staged code as a slot
  always_comb begin
    stage_regs_code            = '0;
    stage_regs_code.valid      = 1'b1;
    stage_regs_code.z          = staged_z_q;
    stage_regs_code.dc         = staged_dc_q;
    stage_regs_code.shortening = staged_shortening_q;
    stage_regs_code.iter_limit = staged_iter_limit_q;
    stage_regs_code.vnp_offset = staged_vnp_offset_q;
    stage_regs_code.hard_table = staged_hard_table_q;
    stage_regs_code.shift      = staged_shift_q;
    stage_regs_code.coef       = staged_coef_q;
  end

  assign stage_regs_ok = staged_ok_q;

endmodule
