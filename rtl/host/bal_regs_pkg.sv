// Register map

package bal_regs_pkg;

  import bal_pkg::*;
  import bal_host_pkg::*;

  localparam int unsigned SHIFT_WORDS = 6;
  localparam int unsigned REG_INDEX_BITS = 5;

  // Register identifiers
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_CTRL,
    REG_STATUS,
    REG_ERR_STATUS,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_COAL_COUNT,
    REG_COAL_TIME,
    REG_ABORT,
    REG_RR_EPOCH,
    REG_RR_TIMEOUT,
    REG_LLR_BUSY,
    REG_LADDER_STG_RUNG,
    REG_LADDER_STG_TH,
    REG_LADDER_COMMIT,
    REG_LADDER_STATUS,
    REG_LADDER_RUNG,
    REG_LADDER_TH,
    REG_SQ_BASE_LO,
    REG_SQ_BASE_HI,
    REG_SQ_SIZE,
    REG_SQ_HEAD,
    REG_SQ_TAIL,
    REG_SQ_WEIGHT,
    REG_SQ_ERROR,
    REG_CQ_BASE_LO,
    REG_CQ_BASE_HI,
    REG_CQ_SIZE,
    REG_CQ_HEAD,
    REG_CQ_TAIL,
    REG_CQ_ERROR,
    REG_STAT,
    REG_STAT_CLEAR,
    REG_STG_GEOMETRY,
    REG_STG_DECODE,
    REG_STG_SHIFT,
    REG_STG_COEF,
    REG_SLOT_COMMIT,
    REG_SLOT_VALID,
    REG_SLOT_BUSY,
    REG_LLR_TABLE
  } reg_e;

  // Decoded register address
  typedef struct packed {
    reg_e                       id;
    logic [REG_INDEX_BITS-1:0]  index;
    logic                       row;
    logic [STAGE_WORD_BITS-1:0] word;
    stat_sel_t                  stat;
  } reg_sel_t;

  // Address decode
  function automatic reg_sel_t reg_decode(logic [AXIL_ADDR_BITS-1:0] addr);
    reg_sel_t sel;
    sel = '{
        id: REG_NONE,
        index: '0,
        row: 1'b0,
        word: '0,
        stat: '{group: STAT_GROUP_STATUS, default: '0}
    };
    if (addr[1:0] == 2'b00) begin
      if (addr[15:6] == 10'h000) begin
        unique case (addr[5:2])
          4'h0:    sel.id = REG_ID;
          4'h1:    sel.id = REG_BUILD;
          4'h2:    sel.id = REG_CTRL;
          4'h3:    sel.id = REG_STATUS;
          4'h4:    sel.id = REG_ERR_STATUS;
          4'h5:    sel.id = REG_IRQ_ENABLE;
          4'h6:    sel.id = REG_IRQ_STATUS;
          4'h7:    sel.id = REG_COAL_COUNT;
          4'h8:    sel.id = REG_COAL_TIME;
          4'h9:    sel.id = REG_ABORT;
          4'hA:    sel.id = REG_RR_EPOCH;
          4'hB:    sel.id = REG_RR_TIMEOUT;
          4'hC: begin
            sel.id         = REG_STAT;
            sel.stat.group = STAT_GROUP_RR_STALE;
          end
          4'hD:    sel.id = REG_LLR_BUSY;
          default: sel.id = REG_NONE;
        endcase
      end else if (addr[15:7] == 9'h002) begin
        sel.index = {3'b000, addr[6:5]};
        unique case (addr[4:2])
          3'h0: sel.id = REG_SQ_BASE_LO;
          3'h1: sel.id = REG_SQ_BASE_HI;
          3'h2: sel.id = REG_SQ_SIZE;
          3'h3: sel.id = REG_SQ_HEAD;
          3'h4: sel.id = REG_SQ_TAIL;
          3'h5: sel.id = REG_SQ_WEIGHT;
          3'h6: sel.id = REG_SQ_ERROR;
          default: sel.id = REG_NONE;
        endcase
      end else if (addr[15:5] == 11'h010) begin
        unique case (addr[4:2])
          3'h0: sel.id = REG_CQ_BASE_LO;
          3'h1: sel.id = REG_CQ_BASE_HI;
          3'h2: sel.id = REG_CQ_SIZE;
          3'h3: sel.id = REG_CQ_HEAD;
          3'h4: sel.id = REG_CQ_TAIL;
          3'h5: sel.id = REG_CQ_ERROR;
          default: sel.id = REG_NONE;
        endcase
      end else if (addr[15:6] == 10'h00C) begin
        sel.stat.high  = addr[2];
        sel.stat.core  = addr[3];
        sel.stat.index = STAT_BIN_BITS'(addr[3:2]);
        unique case (addr[5:2])
          4'h0, 4'h1, 4'h2, 4'h3: begin
            sel.id         = REG_STAT;
            sel.stat.group = STAT_GROUP_STATUS;
          end
          4'h4, 4'h5: begin
            sel.id         = REG_STAT;
            sel.stat.group = STAT_GROUP_ZERO_TO_ONE;
          end
          4'h6, 4'h7: begin
            sel.id         = REG_STAT;
            sel.stat.group = STAT_GROUP_ONE_TO_ZERO;
          end
          4'h8, 4'h9, 4'hA, 4'hB: begin
            sel.id         = REG_STAT;
            sel.stat.group = STAT_GROUP_CORE_BUSY;
          end
          4'hC:    sel.id = REG_STAT_CLEAR;
          default: sel.id = REG_NONE;
        endcase
      end else if (addr[15:7] == 9'h008) begin
        sel.word = addr[4:2];
        unique case (addr[6:5])
          2'b00:   if (addr[4:2] != 3'h7) sel.id = REG_LADDER_STG_RUNG;
          2'b01: begin
            unique case (addr[4:2])
              3'h0, 3'h1: sel.id = REG_LADDER_STG_TH;
              3'h2: sel.id = REG_LADDER_COMMIT;
              3'h3: sel.id = REG_LADDER_STATUS;
              default: sel.id = REG_NONE;
            endcase
          end
          2'b10:   if (addr[4:2] != 3'h7) sel.id = REG_LADDER_RUNG;
          default: if (addr[4:3] == 2'b00) sel.id = REG_LADDER_TH;
        endcase
      end else if (addr[15:6] == 10'h040) begin
        unique case (addr[5:2])
          4'h0: sel.id = REG_STG_GEOMETRY;
          4'h1: sel.id = REG_STG_DECODE;
          default: sel.id = REG_NONE;
        endcase
      end else if (addr[15:6] == 10'h041 || addr[15:6] == 10'h042) begin
        sel.row  = addr[5];
        sel.word = addr[4:2];
        if (addr[4:2] < 3'(SHIFT_WORDS)) begin
          sel.id = addr[7] ? REG_STG_COEF : REG_STG_SHIFT;
        end
      end else if (addr[15:4] == 12'h110) begin
        unique case (addr[3:2])
          2'h0: sel.id = REG_SLOT_COMMIT;
          2'h1: sel.id = REG_SLOT_VALID;
          2'h2: sel.id = REG_SLOT_BUSY;
          default: sel.id = REG_NONE;
        endcase
      end else if (addr[15:8] == 8'h20) begin
        sel.id    = REG_LLR_TABLE;
        sel.index = addr[7:3];
        sel.word  = {2'b00, addr[2]};
      end else if (addr[15:9] == 7'h18) begin
        sel.id         = REG_STAT;
        sel.stat.group = STAT_GROUP_HISTOGRAM;
        sel.stat.core  = addr[8];
        sel.stat.index = addr[7:2];
      end
    end
    return sel;
  endfunction

endpackage
