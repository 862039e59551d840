// =============================================================================
// spb_ecn_sorter.sv : one sorter context of the check engine
// =============================================================================

module spb_ecn_sorter
  import spb_pkg::*;
  import spb_cn_pkg::*;
#(
  parameter int TAG_BITS = FB_KEY_W
) (
  input logic clk,
  input logic rst_n,

  input  logic                    load_valid,
  output logic                    load_ready,
  output logic                    load_ready_ahead,
  input  spb_msg_t                load_a,
  input  spb_msg_t                load_b,
  input  logic     [    NM_W-1:0] load_nm,
  input  logic     [BUDGET_W-1:0] load_budget,
  input  logic     [  COST_W-1:0] load_offset,
  input  logic     [TAG_BITS-1:0] load_tag,

  output logic                    result_valid,
  input  logic                    result_ready,
  output spb_msg_t                result_msg,
  output logic     [TAG_BITS-1:0] result_tag
);

  localparam int CELLS = ECN_CELLS;
  localparam int INDEX_W = ECN_INDEX_W;
  localparam int COUNT_W = INDEX_W + 1;
  localparam int SYMS = 1 << SYM_W;

  localparam logic [NM_W-1:0] NM_ONE = NM_W'(1);
  localparam logic [NM_W-1:0] NM_TWO = NM_W'(2);
  localparam logic [INDEX_W:0] AFTER_STEP = (INDEX_W + 1)'(3);
  localparam logic [SUM_W:0] SAT_LIMIT = (SUM_W + 1)'(COST_MAX);
  localparam logic [SYMS-1:0] SYM_ONE = SYMS'(1);
  localparam logic [BUDGET_W-1:0] LEFT_AHEAD = BUDGET_W'(ECN_LOAD_AHEAD);

  function automatic logic [COST_W-1:0] sat_cost(input logic [SUM_W:0] value);
    return (value > SAT_LIMIT) ? COST_W'(COST_MAX) : value[COST_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Step state
  // ---------------------------------------------------------------------------
  logic                           busy_q;
  logic                           fresh_q;
  logic                           epoch_q;
  logic [BUDGET_W-1:0]            left_q;
  logic [NM_W-1:0]                nm_q;
  logic [COST_W-1:0]              offset_q;
  logic [SUM_W-1:0]               bound_a_q;
  logic [SUM_W-1:0]               bound_b_q;
  spb_ecn_cell_t [CELLS-1:0]      cell_q;
  logic [CELLS-1:0][SYM_W-1:0]    a_sym_q;
  logic [CELLS-1:0][SYM_W-1:0]    b_sym_q;
  logic [CELLS-1:0][COST_W-1:0]   b_cost_q;

  logic                           stop_q;
  logic                           stop_epoch_q;
  logic [1:0]                     flight_q;

  logic                           stop_hit;
  logic                           pop;
  logic                           pop_last;
  logic                           load;

  assign stop_hit   = stop_q && (stop_epoch_q == epoch_q);
  assign pop        = busy_q && !stop_hit;
  assign pop_last   = pop && (left_q == '0);
  assign load_ready = (!busy_q || stop_hit || pop_last) && (flight_q != 2'd2);
  assign load       = load_valid && load_ready;

  // Ready again within ECN_LOAD_AHEAD cycles unless a step is loaded first:
  // a running step pops once a cycle until its budget is spent, and only a
  // load raises the count of steps in flight.
  assign load_ready_ahead = (flight_q != 2'd2)
                            && (!busy_q || stop_hit || (left_q <= LEFT_AHEAD));

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------
  spb_ecn_cell_t [CELLS-1:0] init;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      init[i].valid      = i < int'(load_nm);
      init[i].cost       = SUM_W'(load_a.entry[i].cost) + SUM_W'(load_b.entry[0].cost);
      init[i].row        = INDEX_W'(i);
      init[i].col        = '0;
      init[i].row_cost   = load_a.entry[i].cost;
      init[i].next_cost  = SUM_W'(load_a.entry[i].cost) + SUM_W'(load_b.entry[1].cost);
      init[i].next_ok    = load_nm > NM_ONE;
      init[i].after_cost = load_b.entry[2].cost;
      init[i].after_ok   = load_nm > NM_TWO;
    end
  end

  // ---------------------------------------------------------------------------
  // Pop and push
  // ---------------------------------------------------------------------------
  // Critical loop: the pushed cost is cell_q[0].next_cost, a register. It fans
  // out to every cell, each cell makes one 8-bit compare against it, and a
  // three-way mux (keep, take the right neighbour, take the pushed candidate)
  // closes back into the cell. The pushed candidate's own next cost is an add
  // of two head fields beside the compare, and its further B cost a read of
  // b_cost_q by the head column, so neither lies on the compare path.
  spb_ecn_cell_t                  head;
  spb_ecn_cell_t                  pushed;
  logic                           push;
  logic [INDEX_W:0]               after_index;
  logic [CELLS:0]                 stay;
  spb_ecn_cell_t [CELLS-1:0]      shifted;

  assign head        = cell_q[0];
  assign push        = head.valid && head.next_ok;
  assign after_index = {1'b0, head.col} + AFTER_STEP;

  always_comb begin
    pushed.valid      = 1'b1;
    pushed.cost       = head.next_cost;
    pushed.row        = head.row;
    pushed.col        = head.col + INDEX_W'(1'b1);
    pushed.row_cost   = head.row_cost;
    pushed.next_cost  = SUM_W'(head.row_cost) + SUM_W'(head.after_cost);
    pushed.next_ok    = head.after_ok;
    pushed.after_cost = b_cost_q[after_index[INDEX_W-1:0]];
    pushed.after_ok   = after_index < nm_q;
  end

  // stay[k]: cell k keeps its place ahead of the pushed candidate
  always_comb begin
    stay = '0;
    for (int k = 1; k < CELLS; k++) begin
      stay[k] = cell_q[k].valid && (cell_q[k].cost <= pushed.cost);
    end
  end

  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      if (!push || stay[k+1]) begin
        shifted[k] = (k + 1 < CELLS) ? cell_q[(k+1)%CELLS] : '0;
      end else if (k == 0 || stay[k]) begin
        shifted[k] = pushed;
      end else begin
        shifted[k] = cell_q[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      fresh_q <= 1'b0;
      epoch_q <= 1'b0;
      left_q  <= '0;
    end else if (load) begin
      busy_q  <= 1'b1;
      fresh_q <= 1'b1;
      epoch_q <= !epoch_q;
      left_q  <= load_budget - BUDGET_W'(1'b1);
    end else begin
      if (stop_hit || pop_last) begin
        busy_q <= 1'b0;
      end
      if (pop) begin
        fresh_q <= 1'b0;
        left_q  <= left_q - BUDGET_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cell_q    <= init;
      nm_q      <= load_nm;
      offset_q  <= load_offset;
      bound_a_q <= SUM_W'(load_a.entry[0].cost) + SUM_W'(load_b.comp);
      bound_b_q <= SUM_W'(load_a.comp) + SUM_W'(load_b.entry[0].cost);
      for (int i = 0; i < CELLS; i++) begin
        a_sym_q[i]  <= load_a.entry[i].sym;
        b_sym_q[i]  <= load_b.entry[i].sym;
        b_cost_q[i] <= load_b.entry[i].cost;
      end
    end else if (pop) begin
      cell_q <= shifted;
    end
  end

  // ---------------------------------------------------------------------------
  // Popped candidate
  // ---------------------------------------------------------------------------
  // Besides the pop itself, each record carries the head cost after its push
  // and the two input bounds of the step, so the compensation value of
  // whichever pop ends the step is at hand.
  logic               pop_valid_q1;
  logic [SYM_W-1:0]   pop_sym_q1;
  logic [SUM_W-1:0]   pop_cost_q1;
  logic [SUM_W-1:0]   pop_head_q1;
  logic [SUM_W-1:0]   pop_bound_a_q1;
  logic [SUM_W-1:0]   pop_bound_b_q1;
  logic               pop_first_q1;
  logic               pop_last_q1;
  logic               pop_epoch_q1;
  logic [NM_W-1:0]    pop_nm_q1;
  logic [COST_W-1:0]  pop_offset_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid_q1 <= 1'b0;
    end else begin
      pop_valid_q1 <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      pop_sym_q1     <= a_sym_q[head.row] ^ b_sym_q[head.col];
      pop_cost_q1    <= head.cost;
      pop_head_q1    <= shifted[0].cost;
      pop_bound_a_q1 <= bound_a_q;
      pop_bound_b_q1 <= bound_b_q;
      pop_first_q1   <= fresh_q;
      pop_last_q1    <= left_q == '0;
      pop_epoch_q1   <= epoch_q;
      pop_nm_q1      <= nm_q;
      pop_offset_q1  <= offset_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Duplicate check
  // ---------------------------------------------------------------------------
  // The compensation base is the least of the head cost and the two input
  // bounds. The offset is added to all three beside the compares, so the
  // stage stays one add and a mux deep.
  logic [SYMS-1:0]   present_q;
  logic [SYMS-1:0]   present_base;
  logic              dup;
  logic [SUM_W:0]    head_offset;
  logic [SUM_W:0]    bound_a_offset;
  logic [SUM_W:0]    bound_b_offset;
  logic [SUM_W:0]    least_offset;

  logic              dup_valid_q2;
  logic [SYM_W-1:0]  dup_sym_q2;
  logic [COST_W-1:0] dup_cost_q2;
  logic [SUM_W:0]    dup_least_q2;
  logic [SUM_W:0]    dup_last_q2;
  logic              dup_drop_q2;
  logic              dup_first_q2;
  logic              dup_end_q2;
  logic              dup_epoch_q2;
  logic [NM_W-1:0]   dup_nm_q2;

  assign present_base   = pop_first_q1 ? '0 : present_q;
  assign dup            = present_base[pop_sym_q1];
  assign head_offset    = (SUM_W + 1)'(pop_head_q1) + (SUM_W + 1)'(pop_offset_q1);
  assign bound_a_offset = (SUM_W + 1)'(pop_bound_a_q1) + (SUM_W + 1)'(pop_offset_q1);
  assign bound_b_offset = (SUM_W + 1)'(pop_bound_b_q1) + (SUM_W + 1)'(pop_offset_q1);

  always_comb begin
    if ((pop_head_q1 <= pop_bound_a_q1) && (pop_head_q1 <= pop_bound_b_q1)) begin
      least_offset = head_offset;
    end else if (pop_bound_a_q1 <= pop_bound_b_q1) begin
      least_offset = bound_a_offset;
    end else begin
      least_offset = bound_b_offset;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid_q1) begin
      present_q <= present_base | (SYM_ONE << pop_sym_q1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dup_valid_q2 <= 1'b0;
    end else begin
      dup_valid_q2 <= pop_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid_q1) begin
      dup_sym_q2   <= pop_sym_q1;
      dup_cost_q2  <= sat_cost({1'b0, pop_cost_q1});
      dup_least_q2 <= least_offset;
      dup_last_q2  <= (SUM_W + 1)'(pop_cost_q1) + (SUM_W + 1)'(pop_offset_q1);
      dup_drop_q2  <= dup;
      dup_first_q2 <= pop_first_q1;
      dup_end_q2   <= pop_last_q1;
      dup_epoch_q2 <= pop_epoch_q1;
      dup_nm_q2    <= pop_nm_q1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output collection and fill
  // ---------------------------------------------------------------------------
  // Slots at and above the output count hold the lowest symbols not yet in the
  // output, in order, so the fill is already in place when the step ends.
  // Appending symbol s shifts each fill slot up by one unless its lower
  // neighbour is at or above s, which removes s from the fill list. The
  // compensation value follows every record and the result takes the one
  // of the record that ends the step.
  logic                          collect_active_q;
  logic                          collect_done_q;
  logic [COUNT_W-1:0]            collect_count_q;
  logic [CELLS-1:0][SYM_W-1:0]   collect_sym_q;
  logic [CELLS-1:0][COST_W-1:0]  collect_cost_q;
  logic [SUM_W:0]                collect_last_q;
  logic [COST_W-1:0]             collect_comp_q;

  logic                          take;
  logic                          append;
  logic                          finish;
  logic [COUNT_W-1:0]            base_count;
  logic [CELLS-1:0][SYM_W-1:0]   base_sym;
  logic [CELLS-1:0][SYM_W-1:0]   next_sym;
  logic [SUM_W:0]                last_offset;
  logic [SUM_W:0]                peak_offset;
  logic                          result_take;
  logic                          move;

  assign take        = dup_valid_q2 && (dup_first_q2 || collect_active_q);
  assign append      = take && !dup_drop_q2;
  assign base_count  = dup_first_q2 ? '0 : collect_count_q;
  assign finish      = take && ((append && (base_count + COUNT_W'(1'b1) == dup_nm_q2))
                                || dup_end_q2);
  assign last_offset = append ? dup_last_q2 : collect_last_q;
  assign peak_offset = (dup_least_q2 >= last_offset) ? dup_least_q2 : last_offset;

  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      base_sym[k] = dup_first_q2 ? SYM_W'(k) : collect_sym_q[k];
    end
  end

  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      if (k < int'(base_count)) begin
        next_sym[k] = base_sym[k];
      end else if (k == int'(base_count)) begin
        next_sym[k] = append ? dup_sym_q2 : base_sym[k];
      end else begin
        next_sym[k] = (append && (base_sym[(k + CELLS - 1) % CELLS] < dup_sym_q2))
                      ? base_sym[(k + CELLS - 1) % CELLS] : base_sym[k];
      end
    end
  end

  assign result_take = result_valid && result_ready;
  assign move        = collect_done_q && (!result_valid || result_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_active_q <= 1'b0;
      collect_done_q   <= 1'b0;
      stop_q           <= 1'b0;
      stop_epoch_q     <= 1'b0;
    end else begin
      if (take) begin
        collect_active_q <= !finish;
      end
      collect_done_q <= finish || (collect_done_q && !move);
      stop_q         <= finish;
      stop_epoch_q   <= dup_epoch_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      collect_count_q <= base_count + COUNT_W'(append);
      collect_sym_q   <= next_sym;
      collect_last_q  <= last_offset;
      collect_comp_q  <= sat_cost(peak_offset);
      if (append) begin
        collect_cost_q[base_count[INDEX_W-1:0]] <= dup_cost_q2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result and tag queue
  // ---------------------------------------------------------------------------
  logic                result_valid_q;
  spb_msg_t            result_msg_q;
  logic [TAG_BITS-1:0] tag_q [2];
  logic                tag_write_q;
  logic                tag_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      flight_q       <= '0;
      tag_write_q    <= 1'b0;
      tag_read_q     <= 1'b0;
    end else begin
      result_valid_q <= move || (result_valid_q && !result_ready);
      flight_q       <= flight_q + 2'(load) - 2'(result_take);
      if (load) begin
        tag_write_q <= !tag_write_q;
      end
      if (result_take) begin
        tag_read_q <= !tag_read_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      for (int k = 0; k < CELLS; k++) begin
        result_msg_q.entry[k].sym  <= collect_sym_q[k];
        result_msg_q.entry[k].cost <= (k < int'(collect_count_q)) ? collect_cost_q[k] : collect_comp_q;
      end
      result_msg_q.comp <= collect_comp_q;
    end
    if (load) begin
      tag_q[tag_write_q] <= load_tag;
    end
  end

  assign result_valid = result_valid_q;
  assign result_msg   = result_msg_q;
  assign result_tag   = tag_q[tag_read_q];

endmodule
