// Symbol LLR generator

module bal_llr_gen
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter int unsigned NM = 16,
    parameter int unsigned SYMS = SYMS_PER_CYCLE,
    localparam int unsigned LATENCY = LLR_GEN_LATENCY
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              in_valid,
    input  logic    [SYMS-1:0][GF_BITS-1:0][BIT_LLR_BITS-1:0] in_bit_llr,
    output logic                                              out_valid,
    output couple_t [SYMS-1:0][     NM-1:0]                   out_message
);

  localparam int unsigned LIST = 16;
  localparam int unsigned LIST_S2 = 4;
  localparam int unsigned LIST_S3 = 8;
  localparam int unsigned WIDE_BITS = 8;
  localparam int unsigned ELEMENT_BITS = WIDE_BITS + GF_BITS;
  localparam int unsigned MAGNITUDE_BITS = BIT_LLR_BITS;
  // The empty flip and the six single flips never saturate.
  localparam int unsigned SATURATED_PICKS = NM - GF_BITS - 1;
  localparam int unsigned PICK_STAGES = 5;
  localparam int unsigned PICKS_PER_STAGE = 2;
  localparam int unsigned PICK_SLOTS = PICK_STAGES * PICKS_PER_STAGE;

  // Full-width sum and symbol, ordered by both
  typedef struct packed {
    logic [WIDE_BITS-1:0] sum;
    logic [GF_BITS-1:0]   sym;
  } element_t;

  // Lower element in entry 0
  typedef element_t [1:0] pair_t;

  // Compare-exchange of two elements
  function automatic pair_t order(element_t first, element_t second);
    return (first > second) ? {first, second} : {second, first};
  endfunction

  // Element with one more flip
  function automatic element_t add_flip(element_t base, logic [MAGNITUDE_BITS-1:0] magnitude,
                                        logic [GF_BITS-1:0] flip);
    return '{sum: base.sum + WIDE_BITS'(magnitude), sym: base.sym ^ flip};
  endfunction

  // Symbols whose index has bit b set, one mask per bit
  function automatic logic [GF_BITS-1:0][GF_SIZE-1:0] index_masks();
    for (int b = 0; b < GF_BITS; b++) begin
      for (int x = 0; x < GF_SIZE; x++) index_masks[b][x] = x[b];
    end
  endfunction

  localparam logic [GF_BITS-1:0][GF_SIZE-1:0] INDEX_MASK = index_masks();

  // Index of the set bit of a one-hot mask, zero for an empty one
  function automatic logic [GF_BITS-1:0] one_hot_index(logic [GF_SIZE-1:0] one_hot);
    for (int b = 0; b < GF_BITS; b++) one_hot_index[b] = |(one_hot & INDEX_MASK[b]);
  endfunction

  // Valid pipeline
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];

  for (genvar s = 0; s < SYMS; s++) begin : g_sym

    logic     [       GF_BITS-1:0][MAGNITUDE_BITS-1:0] magnitude;
    logic     [       GF_BITS-1:0]                     hard;

    logic     [       GF_BITS-1:0][MAGNITUDE_BITS-1:0] magnitude_s1;
    logic     [       GF_BITS-1:0]                     hard_s1;
    logic     [       GF_BITS-1:2][MAGNITUDE_BITS-1:0] magnitude_s2;
    logic     [       GF_BITS-1:3][MAGNITUDE_BITS-1:0] magnitude_s3;
    logic     [       GF_BITS-1:4][MAGNITUDE_BITS-1:0] magnitude_s4;
    logic     [       GF_BITS-1:4][MAGNITUDE_BITS-1:0] magnitude_s5;
    logic     [MAGNITUDE_BITS-1:0]                     magnitude_s6;
    logic     [MAGNITUDE_BITS-1:0]                     magnitude_s7;

    element_t                                          list_s2            [  LIST_S2-1:0];
    element_t                                          list_s3            [  LIST_S3-1:0];
    element_t                                          list_s4            [     LIST-1:0];
    element_t                                          list_s5            [     LIST-1:0];
    element_t                                          list_s6            [     LIST-1:0];
    element_t                                          list_s7            [     LIST-1:0];
    element_t                                          list_s8            [     LIST-1:0];
    element_t                                          list_s9            [     LIST-1:0];

    element_t                                          empty_s1;
    element_t                                          flip_s1;
    element_t                                          pair_s1            [          1:0];
    element_t                                          join_s1            [  LIST_S2-1:0];
    element_t                                          join_s2            [  LIST_S3-1:0];
    element_t                                          join_s3            [     LIST-1:0];
    element_t                                          join_s5            [     LIST-1:0];
    element_t                                          join_s7            [     LIST-1:0];

    element_t                                          merged_s1          [  LIST_S2-1:0];
    element_t                                          merged_s2          [  LIST_S3-1:0];
    element_t                                          merged_s3          [     LIST-1:0];
    element_t                                          merged_s4          [     LIST-1:0];
    element_t                                          merged_s5          [     LIST-1:0];
    element_t                                          merged_s6          [     LIST-1:0];
    element_t                                          merged_s7          [     LIST-1:0];
    element_t                                          merged_s8          [     LIST-1:0];

    logic     [     WIDE_BITS-1:0]                     low_sum_s2         [         15:0];
    logic     [     WIDE_BITS-1:0]                     high_sum_s2        [          3:0];
    logic     [       GF_BITS-1:0]                     hard_s2;
    logic     [       GF_SIZE-1:0]                     saturated_s3;

    logic     [       GF_SIZE-1:0]                     mask_pick          [1:PICK_STAGES];
    logic     [    PICK_SLOTS-1:0][       GF_BITS-1:0] picks              [1:PICK_STAGES];
    logic     [    PICK_SLOTS-1:0][       GF_BITS-1:0] picks_s9;

    logic     [            NM-1:0]                     saturated_s9;
    logic     [            NM-1:0]                     first_saturated_s9;

    couple_t  [            NM-1:0]                     message_q;

    // Take magnitudes and hard bits
    always_comb begin
      for (int i = 0; i < GF_BITS; i++) begin
        hard[i]      = in_bit_llr[s][i][BIT_LLR_BITS-1];
        magnitude[i] = hard[i] ? MAGNITUDE_BITS'(-in_bit_llr[s][i]) : in_bit_llr[s][i];
      end
    end

    // Every stage is enabled by its valid bit, so an idle generator holds
    // its registers.
    always_ff @(posedge clk) begin
      if (in_valid) begin
        magnitude_s1 <= magnitude;
        hard_s1      <= hard;
      end
    end

    // Order the empty flip and bit 0
    assign empty_s1 = '{sum: '0, sym: hard_s1};
    assign flip_s1 = '{sum: WIDE_BITS'(magnitude_s1[0]), sym: hard_s1 ^ GF_BITS'(1)};
    assign {pair_s1[1], pair_s1[0]} = order(empty_s1, flip_s1);

    // Join bit 1 and merge four
    for (genvar i = 0; i < 2; i++) begin : g_join_s1
      assign join_s1[i]   = pair_s1[i];
      assign join_s1[2+i] = add_flip(pair_s1[1-i], magnitude_s1[1], GF_BITS'(1 << 1));
    end

    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST_S2),
        .FIRST_LEVEL (0),
        .LEVELS      (2)
    ) u_merge_s1 (
        .in_list (join_s1),
        .out_list(merged_s1)
    );

    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        list_s2      <= merged_s1;
        magnitude_s2 <= magnitude_s1[GF_BITS-1:2];
      end
    end

    // Join bit 2 and merge eight
    for (genvar i = 0; i < LIST_S2; i++) begin : g_join_s2
      assign join_s2[i] = list_s2[i];
      assign join_s2[LIST_S2+i] = add_flip(list_s2[LIST_S2-1-i], magnitude_s2[2], GF_BITS'(1 << 2));
    end

    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST_S3),
        .FIRST_LEVEL (0),
        .LEVELS      (3)
    ) u_merge_s2 (
        .in_list (join_s2),
        .out_list(merged_s2)
    );

    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        list_s3      <= merged_s2;
        magnitude_s3 <= magnitude_s2[GF_BITS-1:3];
      end
    end

    // Join bit 3 and merge sixteen over two stages
    for (genvar i = 0; i < LIST_S3; i++) begin : g_join_s3
      assign join_s3[i] = list_s3[i];
      assign join_s3[LIST_S3+i] = add_flip(list_s3[LIST_S3-1-i], magnitude_s3[3], GF_BITS'(1 << 3));
    end

    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST),
        .FIRST_LEVEL (0),
        .LEVELS      (2)
    ) u_merge_s3 (
        .in_list (join_s3),
        .out_list(merged_s3)
    );

    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        list_s4      <= merged_s3;
        magnitude_s4 <= magnitude_s3[GF_BITS-1:4];
      end
    end

    // Finish the merge of sixteen
    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST),
        .FIRST_LEVEL (2),
        .LEVELS      (2)
    ) u_merge_s4 (
        .in_list (list_s4),
        .out_list(merged_s4)
    );

    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        list_s5      <= merged_s4;
        magnitude_s5 <= magnitude_s4;
      end
    end

    // Join bit 4 keeping the lower of each pair, then merge sixteen
    for (genvar i = 0; i < LIST; i++) begin : g_join_s5
      element_t flipped;
      assign flipped    = add_flip(list_s5[LIST-1-i], magnitude_s5[4], GF_BITS'(1 << 4));
      assign join_s5[i] = (flipped < list_s5[i]) ? flipped : list_s5[i];
    end

    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST),
        .FIRST_LEVEL (0),
        .LEVELS      (1)
    ) u_merge_s5 (
        .in_list (join_s5),
        .out_list(merged_s5)
    );

    always_ff @(posedge clk) begin
      if (valid_q[4]) begin
        list_s6      <= merged_s5;
        magnitude_s6 <= magnitude_s5[5];
      end
    end

    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST),
        .FIRST_LEVEL (1),
        .LEVELS      (3)
    ) u_merge_s6 (
        .in_list (list_s6),
        .out_list(merged_s6)
    );

    always_ff @(posedge clk) begin
      if (valid_q[5]) begin
        list_s7      <= merged_s6;
        magnitude_s7 <= magnitude_s6;
      end
    end

    // Join bit 5 keeping the lower of each pair, then merge sixteen
    for (genvar i = 0; i < LIST; i++) begin : g_join_s7
      element_t flipped;
      assign flipped    = add_flip(list_s7[LIST-1-i], magnitude_s7, GF_BITS'(1 << 5));
      assign join_s7[i] = (flipped < list_s7[i]) ? flipped : list_s7[i];
    end

    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST),
        .FIRST_LEVEL (0),
        .LEVELS      (1)
    ) u_merge_s7 (
        .in_list (join_s7),
        .out_list(merged_s7)
    );

    always_ff @(posedge clk) begin
      if (valid_q[6]) list_s8 <= merged_s7;
    end

    bal_llr_merge #(
        .ELEMENT_BITS(ELEMENT_BITS),
        .LIST        (LIST),
        .FIRST_LEVEL (1),
        .LEVELS      (3)
    ) u_merge_s8 (
        .in_list (list_s8),
        .out_list(merged_s8)
    );

    always_ff @(posedge clk) begin
      if (valid_q[7]) list_s9 <= merged_s8;
    end

    // Form low and high subset sums
    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        for (int d = 0; d < 16; d++) begin
          low_sum_s2[d] <= (d[0] ? WIDE_BITS'(magnitude_s1[0]) : '0) + (d[1] ? WIDE_BITS'(magnitude_s1[1]) : '0) +
                           (d[2] ? WIDE_BITS'(magnitude_s1[2]) : '0) + (d[3] ? WIDE_BITS'(magnitude_s1[3]) : '0);
        end
        for (int d = 0; d < 4; d++) begin
          high_sum_s2[d] <= (d[0] ? WIDE_BITS'(magnitude_s1[4]) : '0) + (d[1] ? WIDE_BITS'(magnitude_s1[5]) : '0);
        end
        hard_s2 <= hard_s1;
      end
    end

    // Mark saturated symbols
    always_ff @(posedge clk) begin
      logic [GF_BITS-1:0] flips;
      if (valid_q[1]) begin
        for (int x = 0; x < GF_SIZE; x++) begin
          flips = GF_BITS'(x) ^ hard_s2;
          saturated_s3[x] <= (low_sum_s2[flips[3:0]] + high_sum_s2[flips[5:4]]) >= WIDE_BITS'(LLR_MAX);
        end
      end
    end

    // Pick lowest-index saturated symbols
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        mask_pick[1] <= saturated_s3;
        picks[1]     <= '0;
      end
    end

    for (genvar stage = 1; stage <= PICK_STAGES; stage++) begin : g_pick
      localparam int unsigned FIRST_SLOT = (stage - 1) * PICKS_PER_STAGE;

      logic [   GF_SIZE-1:0]              remaining  [PICKS_PER_STAGE+1];
      logic [   GF_BITS-1:0]              taken      [  PICKS_PER_STAGE];
      logic [PICK_SLOTS-1:0][GF_BITS-1:0] picks_next;

      assign remaining[0] = mask_pick[stage];

      // Take and clear lowest symbol
      for (genvar k = 0; k < PICKS_PER_STAGE; k++) begin : g_take
        if (FIRST_SLOT + k < SATURATED_PICKS) begin : g_used
          logic [GF_SIZE-1:0] lowest;
          assign lowest         = remaining[k] & (~remaining[k] + GF_SIZE'(1));
          assign remaining[k+1] = remaining[k] & ~lowest;
          assign taken[k]       = one_hot_index(lowest);
        end else begin : g_unused
          assign remaining[k+1] = remaining[k];
          assign taken[k]       = picks[stage][FIRST_SLOT+k];
        end
      end

      for (genvar slot = 0; slot < PICK_SLOTS; slot++) begin : g_slot
        if ((slot >= FIRST_SLOT) && (slot < FIRST_SLOT + PICKS_PER_STAGE)) begin : g_new
          assign picks_next[slot] = taken[slot-FIRST_SLOT];
        end else begin : g_old
          assign picks_next[slot] = picks[stage][slot];
        end
      end

      if (stage < PICK_STAGES) begin : g_stage
        always_ff @(posedge clk) begin
          if (valid_q[stage+2]) begin
            mask_pick[stage+1] <= remaining[PICKS_PER_STAGE];
            picks[stage+1]     <= picks_next;
          end
        end
      end else begin : g_last
        always_ff @(posedge clk) begin
          if (valid_q[stage+2]) picks_s9 <= picks_next;
        end
      end
    end

    // Find the saturation point
    for (genvar i = 0; i < NM; i++) begin : g_saturated
      assign saturated_s9[i] = list_s9[i].sum >= WIDE_BITS'(LLR_MAX);
      if (i == 0) begin : g_head
        assign first_saturated_s9[i] = saturated_s9[i];
      end else begin : g_tail
        assign first_saturated_s9[i] = saturated_s9[i] && !saturated_s9[i-1];
      end
    end

    // Unsaturated couples first, then saturated ones by symbol
    // A saturated entry takes pick k when its run of saturated entries
    // started k places before it.
    always_ff @(posedge clk) begin
      logic [GF_BITS-1:0] sym;
      logic               run;
      if (valid_q[8]) begin
        for (int i = 0; i < NM; i++) begin
          if (!saturated_s9[i]) begin
            message_q[i].llr <= LLR_BITS'(list_s9[i].sum);
            message_q[i].sym <= list_s9[i].sym;
          end else begin
            sym = '0;
            run = 1'b1;
            for (int k = 0; (k <= i) && (k < PICK_SLOTS); k++) begin
              run = run && saturated_s9[i-k];
              if (run && first_saturated_s9[i-k]) sym = picks_s9[k];
            end
            message_q[i].llr <= LLR_BITS'(LLR_MAX);
            message_q[i].sym <= sym;
          end
        end
      end
    end

    assign out_message[s] = message_q;

  end

endmodule
