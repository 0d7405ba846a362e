// Lane rotator

module bal_rotate #(
    parameter int unsigned LANES = 16,
    parameter int unsigned WIDTH = 12,
    parameter bit          BACK  = 1'b0
) (
    input logic [$clog2(LANES)-1:0] amount,
    input logic [LANES-1:0][WIDTH-1:0] in_lanes,
    output logic [LANES-1:0][WIDTH-1:0] out_lanes
);

  localparam int unsigned LEVELS = $clog2(LANES);

  logic [LEVELS:0][LANES-1:0][WIDTH-1:0] level_lanes;

  assign level_lanes[0] = in_lanes;

  // Rotate by powers of two
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned STEP = 1 << level;
      localparam int unsigned SOURCE = BACK ? (lane + LANES - STEP) % LANES : (lane + STEP) % LANES;
      assign level_lanes[level+1][lane] = amount[level] ? level_lanes[level][SOURCE]
                                                        : level_lanes[level][lane];
    end
  end

  assign out_lanes = level_lanes[LEVELS];

endmodule
