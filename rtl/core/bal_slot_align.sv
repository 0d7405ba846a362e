// Slot alignment and rotation into check order

module bal_slot_align
  import bal_pkg::*;
  import bal_core_pkg::*;
  import bal_slot_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int unsigned P = build_cnps(BUILD)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       vnp_align_start,
    input  couple_t   [       DC_MAX-1:0][      P-1:0] vnp_align_couple,
    output logic      [SLOT_TAG_BITS-1:0]              align_ring_tag,
    // Only the phase count and each column's phase, mark and rotation are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                                      ring_align_slot,
    input  slot_col_t [       DC_MAX-1:0]              ring_align_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [       DC_MAX-1:0][      P-1:0] ring_align_known_zero,
    input  logic      [       DC_MAX-1:0][GF_BITS-1:0] ring_align_coef,
    output logic                                       align_cnp_start,
    output logic      [       DC_MAX-1:0][GF_BITS-1:0] align_cnp_coef,
    output logic      [            P-1:0][ DC_MAX-1:0] align_cnp_certain_zero,
    output couple_t   [            P-1:0][ DC_MAX-1:0] align_cnp_couple
);

  localparam int unsigned NM = build_nm(BUILD);
  localparam int unsigned LANE_BITS = $clog2(P);
  localparam int unsigned DELAY_DEPTH = 64;
  localparam int unsigned TIME_BITS = $clog2(DELAY_DEPTH);
  localparam int unsigned COUNT_BITS = 7;
  localparam int unsigned WORD_BITS = P * $bits(couple_t);

  logic    [SLOT_TAG_BITS-1:0]                tag_q;
  logic                                       running_q;
  logic    [   COUNT_BITS-1:0]                count_q;
  logic    [   COUNT_BITS-1:0]                count;
  logic    [   COUNT_BITS-1:0]                window_first;
  logic    [   COUNT_BITS-1:0]                window_end;
  logic                                       in_window;
  logic                                       running_ahead;
  logic    [   COUNT_BITS-1:0]                count_ahead;
  logic                                       read_window_ahead;
  logic    [       DC_MAX-1:0][WORD_BITS-1:0] delayed;
  couple_t [       DC_MAX-1:0][        P-1:0] aligned;
  logic                                       first;
  couple_t [       DC_MAX-1:0][        P-1:0] rotated;
  logic    [       DC_MAX-1:0][        P-1:0] zero_rotated;

  // Column 0 is never delayed in a slot, so its first VNP result marks the slot.
  assign align_ring_tag = vnp_align_start ? tag_q + 1'b1 : tag_q;
  assign count = vnp_align_start ? '0 : count_q;
  assign window_first = COUNT_BITS'(ring_align_slot.phases_m1) * COUNT_BITS'(NM);
  assign window_end = window_first + COUNT_BITS'(NM);
  assign in_window = (vnp_align_start || running_q) && (count >= window_first) && (count < window_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '1;
      running_q <= 1'b0;
      count_q <= '0;
    end else begin
      tag_q <= align_ring_tag;
      if (vnp_align_start || running_q) begin
        count_q   <= count + 1'b1;
        running_q <= (count + 1'b1 < window_end);
      end
    end
  end

  // Look one cycle ahead at the window, for the registered delay reads
  // A slot that starts next cycle reads no delay RAM in that cycle, so the
  // look-ahead can ignore the start.
  assign running_ahead = (vnp_align_start || running_q) ? (count + 1'b1 < window_end) : running_q;
  assign count_ahead = (vnp_align_start || running_q) ? count + 1'b1 : count_q;
  assign read_window_ahead = running_ahead && (count_ahead + 1'b1 >= window_first)
                             && (count_ahead + 1'b1 < window_end);

  // Hold early phases until the last phase of the slot arrives
  for (genvar c = 0; c < DC_MAX; c++) begin : g_delay
    logic [TIME_BITS-1:0] lag;
    logic                 live;
    logic [TIME_BITS-1:0] time_q;
    logic [TIME_BITS-1:0] read_addr_q;
    logic                 read_q;

    assign live = (ring_align_col[c].phase == ring_align_slot.phases_m1);
    assign lag  = TIME_BITS'(ring_align_slot.phases_m1 - ring_align_col[c].phase) * TIME_BITS'(NM);

    // Give each delay RAM its own time count and registered read, so that
    // no count bit drives the address pins of every column.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        time_q <= '0;
        read_q <= 1'b0;
      end else begin
        time_q <= time_q + 1'b1;
        read_q <= read_window_ahead && !live;
      end
    end

    always_ff @(posedge clk) begin
      if (read_window_ahead) begin
        read_addr_q <= time_q + TIME_BITS'(2) - lag;
      end
    end

    bal_ram_1r1w #(
        .WIDTH(WORD_BITS),
        .DEPTH(DELAY_DEPTH)
    ) u_delay (
        .clk         (clk),
        .write_enable(1'b1),
        .write_addr  (time_q),
        .write_data  (vnp_align_couple[c]),
        .read_enable (read_q),
        .read_addr   (read_addr_q),
        .read_data   (delayed[c])
    );

    assign aligned[c] = live ? vnp_align_couple[c] : delayed[c];
  end

  assign first = in_window && (count == window_first);

  // Rotate lanes into check order
  for (genvar c = 0; c < DC_MAX; c++) begin : g_rotate
    bal_rotate #(
        .LANES(P),
        .WIDTH($bits(couple_t)),
        .BACK (1'b0)
    ) u_couple (
        .amount   (ring_align_col[c].rotation[LANE_BITS-1:0]),
        .in_lanes (aligned[c]),
        .out_lanes(rotated[c])
    );

    bal_rotate #(
        .LANES(P),
        .WIDTH(1),
        .BACK (1'b0)
    ) u_zero (
        .amount   (ring_align_col[c].rotation[LANE_BITS-1:0]),
        .in_lanes (ring_align_known_zero[c]),
        .out_lanes(zero_rotated[c])
    );
  end

  // Register the check node inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_cnp_start <= 1'b0;
    end else begin
      align_cnp_start <= first;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < P; i++) begin
      for (int c = 0; c < DC_MAX; c++) begin
        align_cnp_couple[i][c] <= rotated[c][i];
      end
    end
    if (first) begin
      align_cnp_coef <= ring_align_coef;
      for (int i = 0; i < P; i++) begin
        for (int c = 0; c < DC_MAX; c++) begin
          align_cnp_certain_zero[i][c] <= !ring_align_col[c].used || zero_rotated[c][i];
        end
      end
    end
  end

endmodule
