// Symbol LLR generator

module bal_llr_gen
  import bal_pkg::*;
  import bal_core_pkg::*;
#(
    parameter int unsigned NM = 16,
    parameter int unsigned SYMS = SYMS_PER_CYCLE,
    localparam int unsigned LATENCY = LLR_GEN_LATENCY
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           in_valid,
    input  logic [SYMS-1:0][GF_BITS-1:0][BIT_LLR_BITS-1:0] in_bit_llr,
    output logic                                           out_valid,
    output couple_t [SYMS-1:0][NM-1:0]                     out_message
);

  localparam int unsigned LIST = 16;
  localparam int unsigned WIDE_BITS = 8;
  localparam int unsigned MAG_BITS = BIT_LLR_BITS;
  // The empty flip and the six single flips never saturate
  localparam int unsigned SAT_PICKS = NM - GF_BITS - 1;
  localparam int unsigned PICK_STAGES = 5;
  localparam int unsigned PICKS_PER_STAGE = 2;
  localparam int unsigned PICK_SLOTS = PICK_STAGES * PICKS_PER_STAGE;

  // Full-width sum and symbol, ordered by both
  typedef struct packed {
    logic [WIDE_BITS-1:0] sum;
    logic [GF_BITS-1:0]   sym;
  } elem_t;

  typedef elem_t [LIST-1:0] list_t;

  // Compare-exchange of two entries, lower element first
  function automatic list_t exchange(list_t v, int low, int high);
    list_t r;
    r = v;
    if ({v[low].sum, v[low].sym} > {v[high].sum, v[high].sym}) begin
      r[low]  = v[high];
      r[high] = v[low];
    end
    return r;
  endfunction

  // Half-cleaner levels of a bitonic merge over the first n entries
  function automatic list_t bitonic_levels(list_t v, int n, int first, int count);
    list_t r;
    int    stride;
    r = v;
    for (int level = 0; level < 5; level++) begin
      stride = n >> (level + 1);
      if ((level >= first) && (level < first + count) && (stride > 0)) begin
        for (int i = 0; i < LIST; i++) begin
          if ((i < n) && ((i & stride) == 0) && (i + stride < n)) r = exchange(r, i, i + stride);
        end
      end
    end
    return r;
  endfunction

  // Bitonic sequence from a list and its copy with one more bit flipped
  function automatic list_t join_shifted(list_t a, int size, logic [MAG_BITS-1:0] mag, int bit_index);
    list_t r;
    elem_t b;
    r = a;
    for (int i = 0; i < LIST; i++) begin
      if (i < size) begin
        b     = a[size-1-i];
        b.sum = b.sum + WIDE_BITS'(mag);
        b.sym = b.sym ^ (GF_BITS'(1) << bit_index);
        if (2 * size <= LIST) begin
          r[size+i] = b;
        end else if ({b.sum, b.sym} < {a[i].sum, a[i].sym}) begin
          r[i] = b;
        end
      end
    end
    return r;
  endfunction

  // Remaining saturated symbols and the picks so far
  typedef struct packed {
    logic [GF_SIZE-1:0]                 mask;
    logic [PICK_SLOTS-1:0][GF_BITS-1:0] picks;
  } pick_t;

  // Take the next saturated symbols by index, PICKS_PER_STAGE a stage
  function automatic pick_t pick_saturated(logic [GF_SIZE-1:0] mask, logic [PICK_SLOTS-1:0][GF_BITS-1:0] picks,
                                     int stage);
    pick_t r;
    r.mask  = mask;
    r.picks = picks;
    for (int k = 0; k < PICKS_PER_STAGE; k++) begin
      if ((stage - 1) * PICKS_PER_STAGE + k < SAT_PICKS) begin
        for (int x = GF_SIZE - 1; x >= 0; x--) begin
          if (r.mask[x]) r.picks[(stage-1)*PICKS_PER_STAGE+k] = GF_BITS'(x);
        end
        r.mask = r.mask & ~(GF_SIZE'(1) << r.picks[(stage-1)*PICKS_PER_STAGE+k]);
      end
    end
    return r;
  endfunction

  // Valid pipeline
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_q[LATENCY-1];

  for (genvar s = 0; s < SYMS; s++) begin : g_sym

    logic [GF_BITS-1:0][MAG_BITS-1:0] mag;
    logic [GF_BITS-1:0]               hard;

    logic [GF_BITS-1:0][MAG_BITS-1:0] mag_s1;
    logic [GF_BITS-1:0]               hard_s1;
    logic [GF_BITS-1:2][MAG_BITS-1:0] mag_s2;
    logic [GF_BITS-1:3][MAG_BITS-1:0] mag_s3;
    logic [GF_BITS-1:4][MAG_BITS-1:0] mag_s4;
    logic [GF_BITS-1:4][MAG_BITS-1:0] mag_s5;
    logic [MAG_BITS-1:0]              mag_s6;
    logic [MAG_BITS-1:0]              mag_s7;

    list_t list_s2;
    list_t list_s3;
    list_t list_s4;
    list_t list_s5;
    list_t list_s6;
    list_t list_s7;
    list_t list_s8;
    list_t list_s9;

    logic [15:0][WIDE_BITS-1:0] low_sum_s2;
    logic [3:0][WIDE_BITS-1:0]  high_sum_s2;
    logic [GF_BITS-1:0]         hard_s2;
    logic [GF_SIZE-1:0]         saturated_s3;

    logic [GF_SIZE-1:0]                 mask_pick [1:PICK_STAGES];
    logic [PICK_SLOTS-1:0][GF_BITS-1:0] picks     [1:PICK_STAGES];
    logic [PICK_SLOTS-1:0][GF_BITS-1:0]               picks_s9;

    couple_t [NM-1:0] message_q;

    // Take magnitudes and hard bits
    always_comb begin
      for (int i = 0; i < GF_BITS; i++) begin
        hard[i] = in_bit_llr[s][i][BIT_LLR_BITS-1];
        mag[i]  = hard[i] ? MAG_BITS'(-in_bit_llr[s][i]) : in_bit_llr[s][i];
      end
    end

    // Every stage is enabled by its valid bit, so an idle generator holds
    // its registers and the simulator skips the stage logic.
    always_ff @(posedge clk) begin
      if (in_valid) begin
        mag_s1  <= mag;
        hard_s1 <= hard;
      end
    end

    // Build the lists of bits 0 and 1
    always_ff @(posedge clk) begin
      list_t one;
      if (valid_q[0]) begin
        one = '0;
        one[0].sum = '0;
        one[0].sym = hard_s1;
        one[1].sum = WIDE_BITS'(mag_s1[0]);
        one[1].sym = hard_s1 ^ GF_BITS'(1);
        one = exchange(one, 0, 1);
        list_s2 <= bitonic_levels(join_shifted(one, 2, mag_s1[1], 1), 4, 0, 2);
        mag_s2  <= mag_s1[GF_BITS-1:2];
      end
    end

    // Add bit 2
    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        list_s3 <= bitonic_levels(join_shifted(list_s2, 4, mag_s2[2], 2), 8, 0, 3);
        mag_s3  <= mag_s2[GF_BITS-1:3];
      end
    end

    // Add bit 3 over two stages
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        list_s4 <= bitonic_levels(join_shifted(list_s3, 8, mag_s3[3], 3), 16, 0, 2);
        mag_s4  <= mag_s3[GF_BITS-1:4];
      end
      if (valid_q[3]) begin
        list_s5 <= bitonic_levels(list_s4, 16, 2, 2);
        mag_s5  <= mag_s4;
      end
    end

    // Add bit 4 and keep the sixteen lowest
    always_ff @(posedge clk) begin
      if (valid_q[4]) begin
        list_s6 <= bitonic_levels(join_shifted(list_s5, 16, mag_s5[4], 4), 16, 0, 1);
        mag_s6  <= mag_s5[5];
      end
      if (valid_q[5]) begin
        list_s7 <= bitonic_levels(list_s6, 16, 1, 3);
        mag_s7  <= mag_s6;
      end
    end

    // Add bit 5 and keep the sixteen lowest
    always_ff @(posedge clk) begin
      if (valid_q[6]) list_s8 <= bitonic_levels(join_shifted(list_s7, 16, mag_s7, 5), 16, 0, 1);
      if (valid_q[7]) list_s9 <= bitonic_levels(list_s8, 16, 1, 3);
    end

    // Form the subset sums of the low and high bits
    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        for (int d = 0; d < 16; d++) begin
          low_sum_s2[d] <= (d[0] ? WIDE_BITS'(mag_s1[0]) : '0) + (d[1] ? WIDE_BITS'(mag_s1[1]) : '0) +
                           (d[2] ? WIDE_BITS'(mag_s1[2]) : '0) + (d[3] ? WIDE_BITS'(mag_s1[3]) : '0);
        end
        for (int d = 0; d < 4; d++) begin
          high_sum_s2[d] <= (d[0] ? WIDE_BITS'(mag_s1[4]) : '0) + (d[1] ? WIDE_BITS'(mag_s1[5]) : '0);
        end
        hard_s2 <= hard_s1;
      end
    end

    // Mark saturated symbols in symbol order
    always_ff @(posedge clk) begin
      logic [GF_BITS-1:0] flips;
      if (valid_q[1]) begin
        for (int x = 0; x < GF_SIZE; x++) begin
          flips = GF_BITS'(x) ^ hard_s2;
          saturated_s3[x] <= (low_sum_s2[flips[3:0]] + high_sum_s2[flips[5:4]]) >= WIDE_BITS'(LLR_MAX);
        end
      end
    end

    // Pick the saturated symbols with the smallest index
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        mask_pick[1] <= saturated_s3;
        picks[1]     <= '0;
      end
    end

    for (genvar stage = 1; stage <= PICK_STAGES; stage++) begin : g_pick
      if (stage < PICK_STAGES) begin : g_stage
        always_ff @(posedge clk) begin
          if (valid_q[stage+2]) begin
            {mask_pick[stage+1], picks[stage+1]} <= pick_saturated(mask_pick[stage], picks[stage], stage);
          end
        end
      end else begin : g_last
        always_ff @(posedge clk) begin
          // The mask left after the last picks is not needed
          /* verilator lint_off UNUSEDSIGNAL */
          pick_t last;
          /* verilator lint_on UNUSEDSIGNAL */
          if (valid_q[stage+2]) begin
            last = pick_saturated(mask_pick[stage], picks[stage], stage);
            picks_s9 <= last.picks;
          end
        end
      end
    end

    // Unsaturated couples first, then saturated ones by symbol
    always_ff @(posedge clk) begin
      int unsaturated;
      if (valid_q[8]) begin
        unsaturated = 0;
        for (int i = 0; i < NM; i++) begin
          if (list_s9[i].sum < WIDE_BITS'(LLR_MAX)) begin
            unsaturated = i + 1;
            message_q[i].llr <= list_s9[i].sum[LLR_BITS-1:0];
            message_q[i].sym <= list_s9[i].sym;
          end else begin
            message_q[i].llr <= LLR_BITS'(LLR_MAX);
            message_q[i].sym <= picks_s9[i-unsaturated];
          end
        end
      end
    end

    assign out_message[s] = message_q;

  end

endmodule
