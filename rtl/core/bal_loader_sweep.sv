// Loader bank-order sweep and intrinsic writes

module bal_loader_sweep
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD),
    localparam int unsigned NM = build_nm(BUILD),
    localparam int unsigned ROW_BITS = build_row_bits(BUILD),
    localparam int unsigned ADDR_BITS = build_intrinsic_addr_bits(BUILD),
    localparam int unsigned GROUP_BITS = $clog2(build_groups(BUILD)),
    localparam int unsigned LANE_BITS = GF_BITS * REGION_BITS + 1
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  sweep_start,
    input  logic       [GROUPS_PER_FRAME_BITS-1:0]                sweep_groups,
    input  logic       [            BANK_BITS-1:0]                sweep_banks,
    input  llr_table_t                                            sweep_table,
    input  logic       [   INTRINSIC_BUF_BITS-1:0]                sweep_intrinsic_buf,
    input  logic       [         DEC_BUF_BITS-1:0]                sweep_dec_buf,
    input  logic                                                  sweep_abort,
    output logic                                                  sweep_done,
    output logic                                                  group_rd_enable,
    output logic       [           GROUP_BITS-1:0]                group_rd_addr,
    input  logic       [                    P-1:0][LANE_BITS-1:0] group_rd_data,
    output logic                                                  load_intrinsic_wr_valid,
    output logic       [   INTRINSIC_BUF_BITS-1:0]                load_intrinsic_wr_buf,
    output logic       [                BANKS-1:0]                load_intrinsic_wr_bank_en,
    output logic       [                BANKS-1:0][ADDR_BITS-1:0] load_intrinsic_wr_addr,
    output couple_t    [                BANKS-1:0][        P-1:0] load_intrinsic_wr_data,
    output logic                                                  load_channel_hd_wr_valid,
    output logic       [         DEC_BUF_BITS-1:0]                load_channel_hd_wr_buf,
    output logic       [            BANK_BITS-1:0]                load_channel_hd_wr_bank,
    output logic       [             ROW_BITS-1:0]                load_channel_hd_wr_row,
    output logic       [                    P-1:0][  GF_BITS-1:0] load_channel_hd_wr_data
);

  localparam int unsigned G = build_groups_per_bank(BUILD);
  localparam int unsigned GEN_LANES = SYMS_PER_CYCLE;
  localparam int unsigned HALVES = (P > GEN_LANES) ? P / GEN_LANES : 1;
  localparam int unsigned HALF_LANES = (P > GEN_LANES) ? GEN_LANES : P;
  localparam int unsigned SLOTS = (BUILD == BUILD_LARGE) ? 8 : 12;
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned LIFETIME = HALVES + NM;
  localparam int unsigned LIFE_BITS = $clog2(LIFETIME + 1);
  localparam int unsigned HALF_BITS = (HALVES > 1) ? $clog2(HALVES) : 1;
  localparam int unsigned NM_BITS = $clog2(NM);
  localparam int unsigned GENERATOR_LATENCY = LLR_GEN_LATENCY;
  localparam int unsigned OUTSTANDING_BITS = GROUP_BITS + 1;

  // Group travelling with the generator
  typedef struct packed {
    logic                  valid;
    logic [HALF_BITS-1:0]  half;
    logic [SLOT_BITS-1:0]  slot;
    logic [BANK_BITS-1:0]  bank;
    logic [ROW_BITS-1:0]   row;
    logic [HALF_LANES-1:0] known_zero;
  } tag_t;

  // Issue state
  logic                                                                 issue_active_q;
  logic    [             ROW_BITS-1:0]                                  issue_row_q;
  logic    [            BANK_BITS-1:0]                                  issue_bank_q;
  logic    [            HALF_BITS-1:0]                                  issue_gap_q;
  logic    [                SLOTS-1:0][LIFE_BITS-1:0]                   slot_busy_q;
  logic    [     OUTSTANDING_BITS-1:0]                                  outstanding_q;
  logic    [GROUPS_PER_FRAME_BITS-1:0]                                  issue_group;
  logic                                                                 issue_exists;
  logic    [            SLOT_BITS-1:0]                                  issue_slot;
  logic                                                                 issue_fire;
  logic                                                                 issue_step;
  logic                                                                 issue_last;
  logic                                                                 drain_finish_any;
  logic    [                SLOTS-1:0]                                  drain_finish;
  logic                                                                 done_armed_q;

  // Read and lookup stages
  logic                                                                 read_valid_q;
  logic    [            SLOT_BITS-1:0]                                  read_slot_q;
  logic    [            BANK_BITS-1:0]                                  read_bank_q;
  logic    [             ROW_BITS-1:0]                                  read_row_q;
  logic                                                                 look_valid_q;
  logic    [            SLOT_BITS-1:0]                                  look_slot_q;
  logic    [            BANK_BITS-1:0]                                  look_bank_q;
  logic    [             ROW_BITS-1:0]                                  look_row_q;
  logic    [                    P-1:0][  GF_BITS-1:0][BIT_LLR_BITS-1:0] look_llr_q;
  logic    [                    P-1:0]                                  look_known_zero_q;
  logic    [                    P-1:0][  GF_BITS-1:0][BIT_LLR_BITS-1:0] look_llr;
  logic    [                    P-1:0][  GF_BITS-1:0]                   look_hard;
  logic    [                    P-1:0][  GF_BITS-1:0]                   look_hard_q;

  // Generator feed
  logic                                                                 feed_active_q;
  logic    [            HALF_BITS-1:0]                                  feed_half_q;
  logic                                                                 feed_valid;
  logic    [            HALF_BITS-1:0]                                  feed_half;
  logic    [           HALF_LANES-1:0][  GF_BITS-1:0][BIT_LLR_BITS-1:0] feed_llr;
  tag_t                                                                 feed_tag;
  tag_t    [    GENERATOR_LATENCY-1:0]                                  tag_q;
  tag_t                                                                 generator_tag;
  // Only lane 0's valid is read, because every lane has the same latency.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [           HALF_LANES-1:0]                                  lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                 generator_valid;
  couple_t [           HALF_LANES-1:0][       NM-1:0]                   generator_message;

  // Slot buffers
  couple_t [                SLOTS-1:0][        P-1:0]                   slot_head;
  logic    [                SLOTS-1:0]                                  slot_active_q;
  logic    [                SLOTS-1:0][BANK_BITS-1:0]                   slot_bank_q;
  logic    [                SLOTS-1:0][ ROW_BITS-1:0]                   slot_row_q;
  logic    [                SLOTS-1:0][  NM_BITS-1:0]                   slot_word_q;

  // Map banks to slots
  function automatic logic [SLOT_BITS-1:0] bank_slot(logic [BANK_BITS-1:0] bank);
    if (bank >= BANK_BITS'(2 * SLOTS)) return SLOT_BITS'(bank - BANK_BITS'(2 * SLOTS));
    else if (bank >= BANK_BITS'(SLOTS)) return SLOT_BITS'(bank - BANK_BITS'(SLOTS));
    else return SLOT_BITS'(bank);
  endfunction

  // Visit rows across banks
  assign issue_group = GROUPS_PER_FRAME_BITS'({issue_bank_q, issue_row_q});
  assign issue_exists = (issue_group < sweep_groups);
  assign issue_slot = bank_slot(issue_bank_q);
  assign issue_step   = issue_active_q && (issue_gap_q == '0) && (!issue_exists || (slot_busy_q[issue_slot] == '0));
  assign issue_fire = issue_step && issue_exists && !sweep_abort;
  assign issue_last   = issue_step && (issue_row_q == ROW_BITS'(G - 1)) &&
                        (issue_bank_q == sweep_banks - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_row_q    <= '0;
      issue_bank_q   <= '0;
      issue_gap_q    <= '0;
    end else if (sweep_start) begin
      issue_active_q <= 1'b1;
      issue_row_q    <= '0;
      issue_bank_q   <= '0;
      issue_gap_q    <= '0;
    end else if (issue_active_q) begin
      if (sweep_abort || issue_last) issue_active_q <= 1'b0;
      if (issue_fire) issue_gap_q <= HALF_BITS'(HALVES - 1);
      else if (issue_gap_q != '0) issue_gap_q <= issue_gap_q - 1'b1;
      if (issue_step) begin
        if (issue_bank_q == sweep_banks - 1'b1) begin
          issue_bank_q <= '0;
          issue_row_q  <= issue_row_q + 1'b1;
        end else begin
          issue_bank_q <= issue_bank_q + 1'b1;
        end
      end
    end
  end

  // Hold slots until drained
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q   <= '0;
      outstanding_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (issue_fire && (issue_slot == SLOT_BITS'(s))) slot_busy_q[s] <= LIFE_BITS'(LIFETIME - 1);
        else if (slot_busy_q[s] != '0) slot_busy_q[s] <= slot_busy_q[s] - 1'b1;
      end
      if (issue_fire && !drain_finish_any) outstanding_q <= outstanding_q + 1'b1;
      else if (!issue_fire && drain_finish_any) outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Finish when drained
  assign sweep_done = done_armed_q && !issue_active_q && (outstanding_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_armed_q <= 1'b0;
    else if (sweep_start) done_armed_q <= 1'b1;
    else if (sweep_done) done_armed_q <= 1'b0;
  end

  // Read the group's counts
  assign group_rd_enable = issue_fire;
  assign group_rd_addr   = GROUP_BITS'(issue_group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      look_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue_fire;
      look_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      read_slot_q <= issue_slot;
      read_bank_q <= issue_bank_q;
      read_row_q  <= issue_row_q;
    end
  end

  // Map counts to bit LLRs
  always_comb begin
    for (int l = 0; l < P; l++) begin
      for (int i = 0; i < GF_BITS; i++) begin
        look_llr[l][i]  = sweep_table[group_rd_data[l][i*REGION_BITS+:REGION_BITS]];
        look_hard[l][i] = look_llr[l][i][BIT_LLR_BITS-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      look_slot_q <= read_slot_q;
      look_bank_q <= read_bank_q;
      look_row_q  <= read_row_q;
      look_llr_q  <= look_llr;
      look_hard_q <= look_hard;
      for (int l = 0; l < P; l++) look_known_zero_q[l] <= group_rd_data[l][LANE_BITS-1];
    end
  end

  // Write the channel hard symbols
  always_comb begin
    load_channel_hd_wr_valid = look_valid_q;
    load_channel_hd_wr_buf   = sweep_dec_buf;
    load_channel_hd_wr_bank  = look_bank_q;
    load_channel_hd_wr_row   = look_row_q;
    for (int l = 0; l < P; l++)
    load_channel_hd_wr_data[l] = look_known_zero_q[l] ? '0 : look_hard_q[l];
  end

  // Feed the generator one half group a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active_q <= 1'b0;
      feed_half_q   <= '0;
    end else if (look_valid_q && (HALVES > 1)) begin
      feed_active_q <= 1'b1;
      feed_half_q   <= HALF_BITS'(1);
    end else if (feed_active_q) begin
      feed_active_q <= (feed_half_q != HALF_BITS'(HALVES - 1));
      feed_half_q   <= feed_half_q + 1'b1;
    end
  end

  assign feed_valid = look_valid_q || feed_active_q;
  assign feed_half  = look_valid_q ? '0 : feed_half_q;

  always_comb begin
    feed_llr       = '0;
    feed_tag       = '0;
    feed_tag.valid = feed_valid;
    feed_tag.half  = feed_half;
    feed_tag.slot  = look_slot_q;
    feed_tag.bank  = look_bank_q;
    feed_tag.row   = look_row_q;
    for (int i = 0; i < HALF_LANES; i++) begin
      feed_llr[i]            = look_llr_q[int'(feed_half)*HALF_LANES+i];
      feed_tag.known_zero[i] = look_known_zero_q[int'(feed_half)*HALF_LANES+i];
    end
  end

  // Generate each lane's messages in its own instance
  // One lane per instance lets synthesis map the lane once for every copy.
  for (genvar i = 0; i < HALF_LANES; i++) begin : g_llr_gen
    bal_llr_gen #(
        .NM  (NM),
        .SYMS(1)
    ) u_llr_gen (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (feed_valid),
        .in_bit_llr (feed_llr[i]),
        .out_valid  (lane_valid[i]),
        .out_message(generator_message[i])
    );
  end

  assign generator_valid = lane_valid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_q <= '0;
    else tag_q <= {tag_q[GENERATOR_LATENCY-2:0], feed_tag};
  end

  assign generator_tag = tag_q[GENERATOR_LATENCY-1];

  // Fill the slot, substituting certain zeros
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot

    couple_t [P-1:0][NM-1:0] message_q;

    always_ff @(posedge clk) begin
      if (generator_valid && generator_tag.valid && (generator_tag.slot == SLOT_BITS'(s))) begin
        // Enable each lane by its own half, because a lane index computed from
        // the half makes every write span the whole slot in synthesis.
        for (int l = 0; l < P; l++) begin
          if (int'(generator_tag.half) == l / HALF_LANES) begin
            for (int n = 0; n < NM; n++) begin
              if (generator_tag.known_zero[l%HALF_LANES]) begin
                message_q[l][n].llr <= (n == 0) ? '0 : LLR_BITS'(LLR_MAX);
                message_q[l][n].sym <= GF_BITS'(n);
              end else begin
                message_q[l][n] <= generator_message[l%HALF_LANES][n];
              end
            end
          end
        end
      end else if (slot_active_q[s]) begin
        for (int l = 0; l < P; l++) begin
          for (int n = 0; n < NM - 1; n++) message_q[l][n] <= message_q[l][n+1];
        end
      end
    end

    for (genvar l = 0; l < P; l++) begin : g_lane
      assign slot_head[s][l] = message_q[l][0];
    end

  end

  // Drain one word a cycle into the slot's bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active_q <= '0;
      slot_word_q   <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (generator_valid && generator_tag.valid && (generator_tag.slot == SLOT_BITS'(s)) && (generator_tag.half == HALF_BITS'(HALVES - 1))) begin
          slot_active_q[s] <= 1'b1;
          slot_word_q[s]   <= '0;
        end else if (slot_active_q[s]) begin
          slot_word_q[s] <= slot_word_q[s] + 1'b1;
          if (drain_finish[s]) slot_active_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (generator_valid && generator_tag.valid && (generator_tag.slot == SLOT_BITS'(s))) begin
        slot_bank_q[s] <= generator_tag.bank;
        slot_row_q[s]  <= generator_tag.row;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      drain_finish[s] = slot_active_q[s] && (slot_word_q[s] == NM_BITS'(NM - 1));
    end
    drain_finish_any = |drain_finish;
  end

  // Route slots to banks
  always_comb begin
    logic [SLOT_BITS-1:0] s;
    load_intrinsic_wr_buf = sweep_intrinsic_buf;
    for (int j = 0; j < BANKS; j++) begin
      s = bank_slot(BANK_BITS'(j));
      load_intrinsic_wr_bank_en[j] = slot_active_q[s] && (slot_bank_q[s] == BANK_BITS'(j));
      load_intrinsic_wr_addr[j]    = ADDR_BITS'(slot_row_q[s]) * ADDR_BITS'(NM) + ADDR_BITS'(slot_word_q[s]);
      for (int l = 0; l < P; l++) load_intrinsic_wr_data[j][l] = slot_head[s][l];
    end
    load_intrinsic_wr_valid = |load_intrinsic_wr_bank_en;
  end

endmodule
