// Elementary check node

module bal_ecn
  import bal_pkg::*;
#(
    parameter int unsigned T           = 20,
    parameter int unsigned BUBBLE_ROWS = 1,
    parameter int unsigned BUBBLE_COLS = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_start,
    input  logic        in_a_cz,
    input  logic        in_b_cz,
    input  ecn_couple_t in_a_couple,
    input  ecn_couple_t in_b_couple,
    output logic        out_cz,
    output ecn_couple_t out_couple
);

  localparam int unsigned LINES = BUBBLE_ROWS + BUBBLE_COLS;
  localparam int unsigned INDEX_BITS = $clog2(T + 2);
  localparam logic [SUM_BITS-1:0] SUM_EXHAUSTED = '1;
  localparam ecn_couple_t ZERO_COUPLE = '{valid: 1'b1, llr: '0, sym: '0};

  typedef logic [INDEX_BITS-1:0] index_t;

  typedef struct packed {
    logic                valid;
    logic [SUM_BITS-1:0] sum;
    logic [GF_BITS-1:0]  sym;
  } cell_t;

  logic                      arrive_active_q;
  index_t                    arrive_index_q;
  logic                      arrive_active;
  index_t                    arrive_index;
  ecn_couple_t               a_port;
  ecn_couple_t               b_port;
  ecn_couple_t [      T-1:0] a_buffer_q;
  ecn_couple_t [      T-1:0] b_buffer_q;
  logic                      a_cz_q;
  logic                      b_cz_q;
  logic                      a_cz_now;
  logic                      b_cz_now;
  logic                      select_start;
  logic                      select_active_q;
  index_t                    select_index_q;
  logic                      select_active;
  index_t                    select_index;
  index_t                    port_index;
  index_t      [  LINES-1:0] line_index_q;
  ecn_couple_t [  LINES-1:0] line_base;
  ecn_couple_t [  LINES-1:0] line_fetch;
  cell_t       [  LINES-1:0] head;
  cell_t                     origin;
  cell_t                     selected;
  logic        [  LINES-1:0] smallest;
  logic        [  LINES-1:0] forced;
  logic        [  LINES-1:0] chosen;
  logic                      pass_through;
  logic        [GF_SIZE-1:0] used_q;
  logic                      selected_valid;
  logic                      out_cz_q;
  ecn_couple_t               out_couple_q;

  // Read a stream position, from the port while it arrives
  function automatic ecn_couple_t read_stream(ecn_couple_t [T-1:0] buffer, ecn_couple_t port,
                                              index_t at_port, index_t index);
    if (index == at_port) return port;
    if (index >= index_t'(T)) return '0;
    return buffer[index];
  endfunction

  function automatic logic [LLR_BITS-1:0] saturate(logic [SUM_BITS-1:0] sum);
    return (sum > SUM_BITS'(LLR_MAX)) ? LLR_BITS'(LLR_MAX) : sum[LLR_BITS-1:0];
  endfunction

  // Count arriving positions
  assign arrive_active = in_start || arrive_active_q;
  assign arrive_index  = in_start ? '0 : arrive_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_active_q <= 1'b0;
      arrive_index_q  <= '0;
    end else if (arrive_active) begin
      arrive_active_q <= (arrive_index != index_t'(T - 1));
      arrive_index_q  <= arrive_index + 1'b1;
    end
  end

  // Position 0 of a certain-zero stream is taken as the zero couple, so the
  // pass-through cases reuse the line adders unchanged.
  assign a_port = (in_start && in_a_cz) ? ZERO_COUPLE : in_a_couple;
  assign b_port = (in_start && in_b_cz) ? ZERO_COUPLE : in_b_couple;

  // Store both streams
  always_ff @(posedge clk) begin
    for (int n = 0; n < T; n++) begin
      if (arrive_active && arrive_index == index_t'(n)) begin
        a_buffer_q[n] <= a_port;
        b_buffer_q[n] <= b_port;
      end
    end
  end

  // Hold the certain-zero flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_cz_q <= 1'b0;
      b_cz_q <= 1'b0;
    end else if (in_start) begin
      a_cz_q <= in_a_cz;
      b_cz_q <= in_b_cz;
    end
  end

  // Start selecting once column heads can reach A[BUBBLE_ROWS]
  if (BUBBLE_ROWS == 1) begin : g_select_now
    assign select_start = in_start;
    assign a_cz_now     = in_start ? in_a_cz : a_cz_q;
    assign b_cz_now     = in_start ? in_b_cz : b_cz_q;
  end else begin : g_select_late
    logic start_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) start_q <= 1'b0;
      else start_q <= in_start;
    end

    assign select_start = start_q;
    assign a_cz_now     = a_cz_q;
    assign b_cz_now     = b_cz_q;
  end

  // Count selections
  assign select_active = select_start || select_active_q;
  assign select_index  = select_start ? '0 : select_index_q;
  assign port_index    = select_index + index_t'(BUBBLE_ROWS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_active_q <= 1'b0;
      select_index_q  <= '0;
    end else if (select_active) begin
      select_active_q <= (select_index != index_t'(T - 1));
      select_index_q  <= select_index + 1'b1;
    end
  end

  // Form the line heads
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      if (l < BUBBLE_ROWS) begin
        line_base[l]  = read_stream(a_buffer_q, a_port, port_index, index_t'(l));
        line_fetch[l] = read_stream(b_buffer_q, b_port, port_index, line_index_q[l]);
      end else begin
        line_base[l]  = read_stream(b_buffer_q, b_port, port_index, index_t'(l - BUBBLE_ROWS));
        line_fetch[l] = read_stream(a_buffer_q, a_port, port_index, line_index_q[l]);
      end
      head[l].valid = line_base[l].valid && line_fetch[l].valid;
      head[l].sym   = line_base[l].sym ^ line_fetch[l].sym;
      if (line_index_q[l] >= index_t'(T)) head[l].sum = SUM_EXHAUSTED;
      else head[l].sum = SUM_BITS'(line_base[l].llr) + SUM_BITS'(line_fetch[l].llr);
    end
  end

  // Cell (0, 0) from the row 0 base A[0] and the column 0 base B[0]
  assign origin.valid = line_base[0].valid && line_base[BUBBLE_ROWS].valid;
  assign origin.sym   = line_base[0].sym ^ line_base[BUBBLE_ROWS].sym;
  assign origin.sum   = SUM_BITS'(line_base[0].llr) + SUM_BITS'(line_base[BUBBLE_ROWS].llr);

  // Pick the smallest head, earlier line on a tie
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      smallest[l] = 1'b1;
      for (int m = 0; m < LINES; m++) begin
        if (m < l && head[l].sum >= head[m].sum) smallest[l] = 1'b0;
        if (m > l && head[l].sum > head[m].sum) smallest[l] = 1'b0;
      end
    end
  end

  // Walk the other stream when one input is certain-zero
  always_comb begin
    forced = '0;
    if (a_cz_q) begin
      forced[0] = 1'b1;
    end else begin
      for (int r = 0; r < BUBBLE_ROWS; r++) begin
        if (select_index == index_t'(r)) forced[r] = 1'b1;
      end
      if (select_index >= index_t'(BUBBLE_ROWS)) forced[BUBBLE_ROWS] = 1'b1;
    end
  end

  assign pass_through = a_cz_q || b_cz_q;
  assign chosen       = pass_through ? forced : smallest;

  always_comb begin
    selected = '0;
    for (int l = 0; l < LINES; l++) begin
      if (chosen[l]) selected = selected | head[l];
    end
  end

  // Drop a symbol already output in this check
  assign selected_valid = selected.valid && (pass_through || !used_q[selected.sym]);

  always_ff @(posedge clk) begin
    if (select_active) begin
      if (select_index == '0) begin
        out_couple_q <= '{valid: origin.valid, llr: saturate(origin.sum), sym: origin.sym};
        used_q       <= origin.valid ? (GF_SIZE'(1) << origin.sym) : '0;
      end else begin
        out_couple_q <= '{valid: selected_valid, llr: saturate(selected.sum), sym: selected.sym};
        used_q       <= used_q | (selected.valid ? (GF_SIZE'(1) << selected.sym) : '0);
      end
    end
  end

  // Advance the chosen line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_index_q <= '0;
    end else if (select_active) begin
      for (int l = 0; l < LINES; l++) begin
        if (select_index == '0) begin
          if (l == 0) line_index_q[l] <= index_t'(1);
          else if (l < BUBBLE_ROWS) line_index_q[l] <= '0;
          else line_index_q[l] <= index_t'(BUBBLE_ROWS);
        end else if (chosen[l]) begin
          line_index_q[l] <= line_index_q[l] + 1'b1;
        end
      end
    end
  end

  // Result flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_cz_q <= 1'b0;
    else if (select_active && select_index == '0) out_cz_q <= a_cz_now && b_cz_now;
  end

  assign out_cz     = out_cz_q;
  assign out_couple = out_couple_q;

endmodule
