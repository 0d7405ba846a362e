// Slot address generator

module bal_addr_gen
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          ctrl_addr_req_valid,
    input  slot_req_t                                     ctrl_addr_req,
    output logic                                          addr_slot_valid,
    output slot_t                                         addr_slot,
    output slot_col_t [DC_MAX-1:0]                        addr_slot_col,
    output logic      [DC_MAX-1:0][build_cnps(BUILD)-1:0] addr_slot_known_zero,
    output logic      [DC_MAX-1:0][          GF_BITS-1:0] addr_slot_coef
);

  localparam int unsigned P = build_cnps(BUILD);
  localparam int unsigned LANE_BITS = $clog2(P);
  localparam int unsigned G = BANK_DEPTH_SYMBOLS / P;
  localparam int unsigned G_BITS = $clog2(G);
  localparam int unsigned U_BITS = Z_BITS;
  localparam int unsigned W_BITS = Z_BITS - LANE_BITS;
  localparam int unsigned TH_BITS = SYM_IDX_BITS + 2;

  typedef logic signed [TH_BITS-1:0] threshold_t;

  // Request stage
  logic                                            valid_s1;
  slot_req_t                                       req_s1;
  logic       [    DC_MAX-1:0][        U_BITS-1:0] offset_s1;
  threshold_t                                      remaining_s1;
  logic       [    DC_MAX-1:0][        U_BITS-1:0] offset_next;
  logic       [    DC_MAX-1:0][    SHIFT_BITS-1:0] shift_next;

  // Lane quotient stage
  logic                                            valid_s2;
  slot_req_t                                       req_s2;
  logic       [    DC_MAX-1:0][        U_BITS-1:0] offset_s2;
  logic       [    DC_MAX-1:0][             P-1:0] above_s2;
  threshold_t [    DC_MAX-1:0]                     threshold_s2;

  // Group stage
  logic                                            valid_s3;
  slot_req_t                                       req_s3;
  logic       [    DC_MAX-1:0][     LANE_BITS-1:0] rotation_s3;
  logic       [    DC_MAX-1:0][        W_BITS-1:0] group_s3;
  threshold_t [    DC_MAX-1:0]                     threshold_s3;
  logic       [    DC_MAX-1:0][     LANE_BITS-1:0] rotation_next;
  logic       [    DC_MAX-1:0][        W_BITS-1:0] group_next;

  // Bank stage, where the shifts and lifting size are no longer read
  logic                                            valid_s4;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_req_t                                       req_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    DC_MAX-1:0][     LANE_BITS-1:0] rotation_s4;
  logic       [    DC_MAX-1:0][     BANK_BITS-1:0] bank_s4;
  logic       [    DC_MAX-1:0][GROUP_ROW_BITS-1:0] row_s4;
  logic       [    DC_MAX-1:0][             P-1:0] known_zero_s4;
  logic       [    DC_MAX-1:0][     BANK_BITS-1:0] bank_next;
  logic       [    DC_MAX-1:0][GROUP_ROW_BITS-1:0] row_next;
  logic       [    DC_MAX-1:0][             P-1:0] known_zero_next;

  // Phase stage
  logic       [    DC_MAX-1:0][    PHASE_BITS-1:0] phase_next;
  logic       [PHASE_BITS-1:0]                     phases_m1_next;

  logic       [    W_BITS-1:0]                     width_s1;
  logic       [    W_BITS-1:0]                     width_s2;
  logic       [    W_BITS-1:0]                     width_s3;

  assign width_s1 = W_BITS'(req_s1.z >> LANE_BITS);
  assign width_s2 = W_BITS'(req_s2.z >> LANE_BITS);
  assign width_s3 = W_BITS'(req_s3.z >> LANE_BITS);

  // Pick every column's shift, staircase columns fixed
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      if (c == int'(ctrl_addr_req.dc) - 1) begin
        shift_next[c] = ctrl_addr_req.row ? '0 : SHIFT_BITS'(ctrl_addr_req.z - 1'b1);
      end else if (c < int'(ctrl_addr_req.dc) - 2 && c < INFO_COLS_MAX) begin
        shift_next[c] = ctrl_addr_req.shift[c];
      end else begin
        shift_next[c] = '0;
      end
    end
  end

  // Fold slot plus shift into one lifting period
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      logic [U_BITS-1:0] sum;
      sum = U_BITS'(ctrl_addr_req.slot) + U_BITS'(shift_next[c]);
      offset_next[c] = (sum >= ctrl_addr_req.z) ? sum - ctrl_addr_req.z : sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      addr_slot_valid <= 1'b0;
    end else begin
      valid_s1 <= ctrl_addr_req_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      addr_slot_valid <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_addr_req_valid) begin
      req_s1 <= ctrl_addr_req;
      offset_s1 <= offset_next;
      remaining_s1 <= (threshold_t'(ctrl_addr_req.dc) - threshold_t'(2)) * threshold_t'(ctrl_addr_req.z)
                      - threshold_t'(ctrl_addr_req.shortening);
    end
  end

  // Compare against group multiples
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      req_s2 <= req_s1;
      offset_s2 <= offset_s1;
      for (int c = 0; c < DC_MAX; c++) begin
        above_s2[c][0] <= 1'b1;
        for (int m = 1; m < P; m++) begin
          above_s2[c][m] <= offset_s1[c] >= U_BITS'(m) * U_BITS'(width_s1);
        end
        threshold_s2[c] <= remaining_s1 - threshold_t'(c) * threshold_t'(req_s1.z);
      end
    end
  end

  // Split rotation and group
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      logic [U_BITS-1:0] base;
      rotation_next[c] = '0;
      base = '0;
      for (int m = 1; m < P; m++) begin
        if (above_s2[c][m]) begin
          rotation_next[c] = LANE_BITS'(m);
          base = U_BITS'(m) * U_BITS'(width_s2);
        end
      end
      group_next[c] = W_BITS'(offset_s2[c] - base);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      req_s3 <= req_s2;
      rotation_s3 <= rotation_next;
      group_s3 <= group_next;
      threshold_s3 <= threshold_s2;
    end
  end

  // Place groups, flag shortened lanes
  always_comb begin
    for (int c = 0; c < DC_MAX; c++) begin
      logic [GROUP_BITS+1:0] group_index;
      group_index = (GROUP_BITS + 2)'(c) * (GROUP_BITS + 2)'(width_s3) + (GROUP_BITS + 2)'(group_s3[c]);
      bank_next[c] = BANK_BITS'(group_index >> G_BITS);
      row_next[c] = GROUP_ROW_BITS'(group_index[G_BITS-1:0]);
      for (int l = 0; l < P; l++) begin
        known_zero_next[c][l] = (c < int'(req_s3.dc) - 2)
            && (threshold_t'(l) * threshold_t'(width_s3) + threshold_t'(group_s3[c]) >= threshold_s3[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      req_s4 <= req_s3;
      rotation_s4 <= rotation_s3;
      bank_s4 <= bank_next;
      row_s4 <= row_next;
      known_zero_s4 <= known_zero_next;
    end
  end

  // Order columns that share a bank, lowest column first
  always_comb begin
    phases_m1_next = '0;
    for (int c = 0; c < DC_MAX; c++) begin
      phase_next[c] = '0;
      for (int d = 1; d < PHASES_MAX; d++) begin
        if (c >= d && c < int'(req_s4.dc) && bank_s4[c-d] == bank_s4[c]) begin
          phase_next[c] = phase_next[c] + 1'b1;
        end
      end
      if (phase_next[c] > phases_m1_next) phases_m1_next = phase_next[c];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      addr_slot.frame <= req_s4.frame;
      addr_slot.intrinsic_buf <= req_s4.intrinsic_buf;
      addr_slot.dec_buf <= req_s4.dec_buf;
      addr_slot.row <= req_s4.row;
      addr_slot.no_message <= req_s4.no_message;
      addr_slot.phases_m1 <= phases_m1_next;
      addr_slot.dc <= req_s4.dc;
      addr_slot.offset <= req_s4.offset;
      for (int c = 0; c < DC_MAX; c++) begin
        if (c < int'(req_s4.dc)) begin
          addr_slot_col[c].used <= 1'b1;
          addr_slot_col[c].bank <= bank_s4[c];
          addr_slot_col[c].row <= row_s4[c];
          addr_slot_col[c].phase <= phase_next[c];
          addr_slot_col[c].rotation <= ROTATION_BITS'(rotation_s4[c]);
        end else begin
          addr_slot_col[c] <= SLOT_COL_UNUSED;
        end
      end
      addr_slot_known_zero <= known_zero_s4;
      addr_slot_coef <= req_s4.coef;
    end
  end

endmodule
