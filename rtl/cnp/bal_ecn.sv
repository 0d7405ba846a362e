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
    input  logic        in_a_certain_zero,
    input  logic        in_b_certain_zero,
    input  ecn_couple_t in_a_couple,
    input  ecn_couple_t in_b_couple,
    output logic        out_certain_zero,
    output ecn_couple_t out_couple
);

  localparam int unsigned LINES = BUBBLE_ROWS + BUBBLE_COLS;
  localparam int unsigned INDEX_BITS = $clog2(T + 2);
  localparam int unsigned KEY_BITS = SUM_BITS + 1;
  localparam int unsigned QUEUE_DEPTH = (T + 1) / 2;
  localparam int unsigned COUNT_BITS = $clog2(QUEUE_DEPTH + 2);
  localparam int unsigned COUPLE_BITS = $bits(ecn_couple_t);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [KEY_BITS-1:0] key_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  typedef struct packed {
    logic                valid;
    logic [SUM_BITS-1:0] sum;
    logic [GF_BITS-1:0]  sym;
  } cell_t;

  logic                                     arrive_active_q;
  index_t                                   arrive_index_q;
  logic                                     arrive_active;
  index_t                                   arrive_index;
  ecn_couple_t [          T-1:0]            a_buffer_q;
  ecn_couple_t [          T-1:0]            b_buffer_q;
  logic                                     a_certain_zero_q;
  logic                                     b_certain_zero_q;
  logic                                     select_active;
  index_t      [      LINES-1:0]            line_index_q;
  index_t      [      LINES-1:0]            line_index_next;
  ecn_couple_t [      LINES-1:0]            line_base;
  ecn_couple_t [      LINES-1:0]            line_head_fetch;
  ecn_couple_t [      LINES-1:0]            line_next_fetch;
  cell_t       [      LINES-1:0]            head;
  cell_t       [      LINES-1:0]            next;
  logic        [      LINES-1:0]            head_has;
  logic        [      LINES-1:0]            next_has;
  logic        [      LINES-1:0]            head_ready;
  logic        [      LINES-1:0]            next_ready;
  key_t        [      LINES-1:0]            head_key;
  key_t        [      LINES-1:0]            next_key;
  logic        [      LINES-1:0]            first_pick;
  logic        [      LINES-1:0][LINES-1:0] second_if;
  logic        [      LINES-1:0]            second_pick;
  logic                                     first_blocked;
  logic                                     second_blocked;
  logic                                     second_any;
  logic                                     select_first;
  logic                                     select_second;
  cell_t                                    first_cell;
  cell_t                                    second_cell;
  logic                                     first_kept;
  logic                                     second_kept;
  logic        [    GF_SIZE-1:0]            used_q;
  logic        [BUBBLE_ROWS-1:0]            emit_line_q;
  logic                                     emit_start;
  logic                                     emit_active_q;
  index_t                                   emit_index_q;
  logic                                     emit_active;
  index_t                                   emit_index;
  logic                                     emit_pass_q;
  logic                                     emit_pass;
  ecn_couple_t                              pass_couple;
  ecn_couple_t                              pass_delayed;
  ecn_couple_t [QUEUE_DEPTH-1:0]            queue_q;
  count_t                                   queue_count_q;
  count_t                                   queue_count;
  count_t                                   queue_total;
  ecn_couple_t [            1:0]            new_couple;
  ecn_couple_t [  QUEUE_DEPTH:0]            combined;
  logic                                     emit_take;
  logic                                     out_certain_zero_q;
  logic                                     out_valid_q;
  logic        [   LLR_BITS-1:0]            out_llr_q;
  logic        [    GF_BITS-1:0]            out_sym_q;

  // Read a stream position, from the port while it arrives
  function automatic ecn_couple_t read_stream(ecn_couple_t [T-1:0] buffer, ecn_couple_t port,
                                              index_t at_port, index_t index);
    if (index == at_port) return port;
    if (index >= index_t'(T)) return '0;
    return buffer[index];
  endfunction

  function automatic cell_t make_cell(ecn_couple_t base, ecn_couple_t fetch);
    return
    '{
        valid: base.valid && fetch.valid,
        sum: SUM_BITS'(base.llr) + SUM_BITS'(fetch.llr),
        sym: base.sym ^ fetch.sym
    }
    ;
  endfunction

  function automatic ecn_couple_t kept_couple(logic [SUM_BITS-1:0] sum, logic [GF_BITS-1:0] sym);
    logic [LLR_BITS-1:0] llr;
    llr = (sum > SUM_BITS'(LLR_MAX)) ? LLR_BITS'(LLR_MAX) : sum[LLR_BITS-1:0];
    return '{valid: 1'b1, llr: llr, sym: sym};
  endfunction

  // Smallest key, earlier line first
  function automatic logic [LINES-1:0] first_smallest(key_t [LINES-1:0] keys);
    logic [LINES-1:0] pick;
    for (int l = 0; l < LINES; l++) begin
      pick[l] = 1'b1;
      for (int m = 0; m < LINES; m++) begin
        if (m < l && keys[l] >= keys[m]) pick[l] = 1'b0;
        if (m > l && keys[l] > keys[m]) pick[l] = 1'b0;
      end
    end
    return pick;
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

  // Store both streams
  always_ff @(posedge clk) begin
    for (int n = 0; n < T; n++) begin
      if (arrive_active && arrive_index == index_t'(n)) begin
        a_buffer_q[n] <= in_a_couple;
        b_buffer_q[n] <= in_b_couple;
      end
    end
  end

  // Hold the certain-zero flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_certain_zero_q <= 1'b0;
      b_certain_zero_q <= 1'b0;
    end else if (in_start) begin
      a_certain_zero_q <= in_a_certain_zero;
      b_certain_zero_q <= in_b_certain_zero;
    end
  end

  // Column 0 has no arrived head before cycle BUBBLE_ROWS, so nothing is selected earlier.
  assign select_active = arrive_active && (arrive_index >= index_t'(BUBBLE_ROWS));

  // Read line heads and successors
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      if (l < BUBBLE_ROWS) begin
        line_base[l] = read_stream(a_buffer_q, in_a_couple, arrive_index, index_t'(l));
        line_head_fetch[l] = read_stream(b_buffer_q, in_b_couple, arrive_index, line_index_q[l]);
        line_next_fetch[l] =
            read_stream(b_buffer_q, in_b_couple, arrive_index, line_index_q[l] + 1'b1);
      end else begin
        line_base[l] =
            read_stream(b_buffer_q, in_b_couple, arrive_index, index_t'(l - BUBBLE_ROWS));
        line_head_fetch[l] = read_stream(a_buffer_q, in_a_couple, arrive_index, line_index_q[l]);
        line_next_fetch[l] =
            read_stream(a_buffer_q, in_a_couple, arrive_index, line_index_q[l] + 1'b1);
      end
      head[l]       = make_cell(line_base[l], line_head_fetch[l]);
      next[l]       = make_cell(line_base[l], line_next_fetch[l]);
      head_has[l]   = (line_index_q[l] < index_t'(T));
      next_has[l]   = (line_index_q[l] < index_t'(T - 1));
      head_ready[l] = (line_index_q[l] <= arrive_index);
      next_ready[l] = (line_index_q[l] < arrive_index);
      head_key[l]   = {!head_has[l], head[l].sum};
      next_key[l]   = {!next_has[l], next[l].sum};
    end
  end

  // Pick the first cell
  assign first_pick    = first_smallest(head_key);
  assign first_blocked = |(head_has & ~head_ready);
  assign select_first  = select_active && !first_blocked && (|head_has);

  // Pick the second cell for every possible first line, then choose
  always_comb begin
    key_t [LINES-1:0] key;
    for (int p = 0; p < LINES; p++) begin
      key = head_key;
      key[p] = next_key[p];
      second_if[p] = first_smallest(key);
    end
  end

  always_comb begin
    second_pick    = '0;
    second_blocked = 1'b0;
    second_any     = 1'b0;
    for (int p = 0; p < LINES; p++) begin
      if (first_pick[p]) begin
        second_pick    = second_if[p];
        second_blocked = next_has[p] && !next_ready[p];
        second_any     = next_has[p] || |(head_has & ~(LINES'(1) << p));
      end
    end
  end

  assign select_second = select_first && !second_blocked && second_any;

  // Select cells
  always_comb begin
    first_cell  = '0;
    second_cell = '0;
    for (int l = 0; l < LINES; l++) begin
      if (first_pick[l]) first_cell = first_cell | head[l];
      if (second_pick[l]) second_cell = second_cell | (first_pick[l] ? next[l] : head[l]);
    end
  end

  // Keep cells with new symbols
  assign first_kept = select_first && first_cell.valid && !used_q[first_cell.sym];
  assign second_kept = select_second && second_cell.valid && !used_q[second_cell.sym] &&
      !(first_kept && (second_cell.sym == first_cell.sym));

  always_ff @(posedge clk) begin
    if (in_start) begin
      used_q <= '0;
    end else if (select_first) begin
      used_q <= used_q | (first_kept ? (GF_SIZE'(1) << first_cell.sym) : '0) |
          (second_kept ? (GF_SIZE'(1) << second_cell.sym) : '0);
    end
  end

  // Advance the chosen lines, by two when both picks hit one line
  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      line_index_next[l] = line_index_q[l] + index_t'(first_pick[l] && select_first) +
          index_t'(second_pick[l] && select_second);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_index_q <= '0;
    end else if (in_start) begin
      for (int l = 0; l < LINES; l++) begin
        line_index_q[l] <= (l < BUBBLE_ROWS) ? '0 : index_t'(BUBBLE_ROWS);
      end
    end else if (select_first) begin
      line_index_q <= line_index_next;
    end
  end

  // Emit position k in cycle k + BUBBLE_ROWS, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) emit_line_q <= '0;
    else emit_line_q <= BUBBLE_ROWS'({emit_line_q, in_start});
  end

  assign emit_start  = emit_line_q[BUBBLE_ROWS-1];
  assign emit_active = emit_start || emit_active_q;
  assign emit_index  = emit_start ? '0 : emit_index_q;
  assign emit_pass   = emit_start ? (a_certain_zero_q || b_certain_zero_q) : emit_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_active_q <= 1'b0;
      emit_index_q  <= '0;
      emit_pass_q   <= 1'b0;
    end else if (emit_active) begin
      emit_active_q <= (emit_index != index_t'(T - 1));
      emit_index_q  <= emit_index + 1'b1;
      emit_pass_q   <= emit_pass;
    end
  end

  // Delay the other stream when one input is certain-zero
  assign pass_couple = (in_start ? in_a_certain_zero : a_certain_zero_q) ? in_b_couple : in_a_couple;

  bal_cnp_delay #(
      .WIDTH(COUPLE_BITS),
      .DELAY(BUBBLE_ROWS)
  ) u_pass (
      .clk     (clk),
      .in_data (pass_couple),
      .out_data(pass_delayed)
  );

  // Queue kept cells
  assign queue_count = emit_start ? '0 : queue_count_q;
  assign new_couple[0] = first_kept ? kept_couple(
      first_cell.sum, first_cell.sym
  ) : kept_couple(
      second_cell.sum, second_cell.sym
  );

  assign new_couple[1] = kept_couple(second_cell.sum, second_cell.sym);
  assign queue_total = queue_count + count_t'(first_kept) + count_t'(second_kept);
  assign emit_take = (queue_total != '0);

  always_comb begin
    for (int n = 0; n <= QUEUE_DEPTH; n++) begin
      if (n < QUEUE_DEPTH && count_t'(n) < queue_count) combined[n] = queue_q[n];
      else if (count_t'(n) == queue_count) combined[n] = new_couple[0];
      else combined[n] = new_couple[1];
    end
  end

  // Cells beyond the depth are never emitted, because no more positions remain.
  always_ff @(posedge clk) begin
    if (emit_active) begin
      for (int n = 0; n < QUEUE_DEPTH; n++) begin
        queue_q[n] <= emit_take ? combined[n+1] : combined[n];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (emit_active) begin
      if (queue_total - count_t'(emit_take) > count_t'(QUEUE_DEPTH)) begin
        queue_count_q <= count_t'(QUEUE_DEPTH);
      end else begin
        queue_count_q <= queue_total - count_t'(emit_take);
      end
    end
  end

  // Register the output position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (emit_active) begin
      if (emit_pass) out_valid_q <= pass_delayed.valid;
      else if (emit_take) out_valid_q <= combined[0].valid;
      else out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_active) begin
      if (emit_pass) begin
        out_llr_q <= pass_delayed.llr;
        out_sym_q <= pass_delayed.sym;
      end else if (emit_take) begin
        out_llr_q <= combined[0].llr;
        out_sym_q <= combined[0].sym;
      end else begin
        out_llr_q <= (emit_index == '0) ? '0 : out_llr_q;
        out_sym_q <= '0;
      end
    end
  end

  // Register the result flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_certain_zero_q <= 1'b0;
    else if (emit_start) out_certain_zero_q <= a_certain_zero_q && b_certain_zero_q;
  end

  assign out_certain_zero = out_certain_zero_q;
  assign out_couple       = '{valid: out_valid_q, llr: out_llr_q, sym: out_sym_q};

endmodule
