// Decode engine slot definitions

package bal_slot_pkg;

  import bal_pkg::*;
  import bal_core_pkg::*;

  // Extra bank geometry
  localparam int unsigned GROUP_ROW_BITS = 4;
  localparam int unsigned PHASES_MAX = 4;
  localparam int unsigned PHASE_BITS = 2;
  localparam int unsigned ROTATION_BITS = 4;
  localparam int unsigned GROUP_BITS = 7;
  localparam int unsigned COLUMN_BITS = 5;
  localparam int unsigned SLOT_BITS = 6;

  // Slots in flight
  localparam int unsigned SLOT_TAGS = 8;
  localparam int unsigned SLOT_TAG_BITS = 3;

  // Decoding frames per core
  localparam int unsigned FRAMES = 2;

  // Column placement in a slot
  typedef struct packed {
    logic                      used;
    logic [BANK_BITS-1:0]      bank;
    logic [GROUP_ROW_BITS-1:0] row;
    logic [PHASE_BITS-1:0]     phase;
    logic [ROTATION_BITS-1:0]  rotation;
  } slot_col_t;

  // Column beyond dc, parked on a bank number that no bank decoder matches
  localparam slot_col_t SLOT_COL_UNUSED = '{
      used: 1'b0,
      bank: BANK_BITS'(BANKS),
      row: '0,
      phase: '0,
      rotation: '0
  };

  // Per-slot context
  typedef struct packed {
    logic                          frame;
    logic [INTRINSIC_BUF_BITS-1:0] intrinsic_buf;
    logic [DEC_BUF_BITS-1:0]       dec_buf;
    logic                          row;
    logic                          no_message;
    logic [PHASE_BITS-1:0]         phases_m1;
    logic [DC_BITS-1:0]            dc;
    logic [LLR_BITS-1:0]           offset;
  } slot_t;

  // Slot issue request
  typedef struct packed {
    logic                                     frame;
    logic [INTRINSIC_BUF_BITS-1:0]            intrinsic_buf;
    logic [DEC_BUF_BITS-1:0]                  dec_buf;
    logic                                     row;
    logic                                     no_message;
    logic [SLOT_BITS-1:0]                     slot;
    logic [Z_BITS-1:0]                        z;
    logic [DC_BITS-1:0]                       dc;
    logic [SYM_IDX_BITS-1:0]                  shortening;
    logic [LLR_BITS-1:0]                      offset;
    logic [INFO_COLS_MAX-1:0][SHIFT_BITS-1:0] shift;
    logic [DC_MAX-1:0][GF_BITS-1:0]           coef;
  } slot_req_t;

  // Cycles between slot starts for a slot read in a given number of phases
  function automatic int unsigned slot_period(int unsigned nm, int unsigned phases);
    int unsigned stretched;
    int unsigned writes;
    stretched = nm + 4 + (phases - 1) * nm;
    writes = (2 * phases - 1) * nm;
    return (stretched > writes) ? stretched : writes;
  endfunction

  // True when some legal code places a group of column c in bank b
  function automatic bit bank_reachable(int unsigned lanes, int unsigned c, int unsigned b);
    int unsigned groups_per_bank;
    int unsigned width;
    int unsigned first_dc;
    bit reachable;
    groups_per_bank = BANK_DEPTH_SYMBOLS / lanes;
    reachable = 1'b0;
    first_dc = (c + 1 > DC_MIN) ? c + 1 : DC_MIN;
    for (int unsigned z = 16; z <= Z_MAX; z += 16) begin
      for (int unsigned dc = first_dc; dc <= DC_MAX; dc++) begin
        if (dc * z <= N_MAX) begin
          width = z / lanes;
          if ((c * width) / groups_per_bank <= b && b <= (c * width + width - 1) / groups_per_bank) begin
            reachable = 1'b1;
          end
        end
      end
    end
    return reachable;
  endfunction

  typedef logic [DC_MAX-1:0][BANKS-1:0] bank_map_t;

  // Crossbar column-to-bank pairs
  function automatic bank_map_t bank_reach_table(int unsigned lanes);
    bank_map_t table_bits;
    for (int unsigned c = 0; c < DC_MAX; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        table_bits[c][b] = bank_reachable(lanes, c, b);
      end
    end
    return table_bits;
  endfunction

endpackage
