// Code slot table

module bal_code_table
  import bal_pkg::*;
#(
    parameter int unsigned READERS = 3,
    parameter int unsigned SLOTS   = CODE_SLOTS
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                regs_code_wr_valid,
    input  logic       [CODE_SLOT_BITS-1:0]                     regs_code_wr_slot,
    input  code_slot_t                                          regs_code_wr_data,
    output logic                                                code_regs_wr_refused,
    input  logic       [         SLOTS-1:0]                     job_table_code_slot_busy,
    output logic       [         SLOTS-1:0]                     code_slot_valid,
    output logic       [         SLOTS-1:0][LLR_TABLE_BITS-1:0] code_slot_hard_table,
    input  logic       [       READERS-1:0]                     rd_valid,
    input  logic       [       READERS-1:0][CODE_SLOT_BITS-1:0] rd_slot,
    output code_slot_t [       READERS-1:0]                     rd_data
);

  code_slot_t [SLOTS-1:0] slots;
  logic       [SLOTS-1:0] slot_valid;
  logic                   wr_enable;

  // Refuse writes to a slot that a live job names
  assign code_regs_wr_refused = job_table_code_slot_busy[regs_code_wr_slot];
  assign wr_enable            = regs_code_wr_valid && !code_regs_wr_refused;

  // Write each slot on its own decoded enable
  // Slot contents need no reset because the valid bits gate every use.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot

    logic       write;
    code_slot_t entry_q;
    logic       entry_valid_q;

    assign write = wr_enable && (regs_code_wr_slot == CODE_SLOT_BITS'(s));

    always_ff @(posedge clk) begin
      if (write) entry_q <= regs_code_wr_data;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) entry_valid_q <= 1'b0;
      else if (write) entry_valid_q <= regs_code_wr_data.valid;
    end

    assign slots[s]      = entry_q;
    assign slot_valid[s] = entry_valid_q;

  end

  assign code_slot_valid = slot_valid;

  for (genvar s = 0; s < SLOTS; s++) begin : g_hard_table
    assign code_slot_hard_table[s] = slots[s].hard_table;
  end

  // Register the read ports
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    always_ff @(posedge clk) begin
      if (rd_valid[r]) begin
        rd_data[r]       <= slots[rd_slot[r]];
        rd_data[r].valid <= slot_valid[rd_slot[r]];
      end
    end
  end

endmodule
