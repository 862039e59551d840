// =============================================================================
// spb_former_lane.sv : pop-push sorter of one former lane
// =============================================================================

// The sorter holds one candidate per low-half row, head first. A cell keeps
// the cost of its next column and the high cost two columns on, so the pushed
// candidate is ready at the pop and the loop is one compare and one mux.
// A symbol takes n_m + 1 pops, and the next symbol loads on the last pop.
module spb_former_lane
  import spb_pkg::*;
  import spb_former_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Symbol record
  input  logic            load_valid,
  output logic            load_ready,
  input  spb_former_sym_t load_sym,

  // Completed message
  output logic            msg_valid,
  input  logic            msg_grant,
  output spb_former_out_t msg_data
);

  function automatic logic [COST_W-1:0] saturate(logic [PAIR_COST_W-1:0] cost);
    return (cost[PAIR_COST_W-1:COST_W] != '0) ? '1 : cost[COST_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Lane state
  // ---------------------------------------------------------------------------
  logic                               busy_q;
  logic             [POP_W-1:0]       pop_q;
  spb_former_meta_t                   meta_q;
  spb_former_cell_t [HALF_SIZE-1:0]   cell_q;
  spb_half_cost_t   [HALF_SIZE-1:0]   high_cost_q;
  spb_half_t        [HALF_SIZE-1:0]   low_value_q;
  spb_half_t        [HALF_SIZE-1:0]   high_value_q;

  logic                               pop_valid_q;
  logic                               pop_final_q;
  logic             [COST_W-1:0]      pop_cost_q;
  spb_half_t                          pop_row_q;
  spb_half_t                          pop_column_q;
  logic             [ENTRY_IDX_W-1:0] pop_index_q;
  logic             [FRAME_W-1:0]     pop_frame_q;
  logic             [COL_W-1:0]       pop_col_q;
  logic             [COST_W-1:0]      pop_comp_q;
  spb_entry_t       [NM_MAX-1:0]      entry_q;

  logic                               stall;
  logic                               pop_fire;
  logic                               pop_last;
  logic                               load_fire;

  assign msg_valid  = pop_valid_q && pop_final_q;
  assign stall      = msg_valid && !msg_grant;
  assign pop_fire   = busy_q && !stall;
  assign pop_last   = pop_q == meta_q.nm;

  // A lane is never stalled on its last pop (the stall holds the pop after a
  // final one), so loading does not wait for the grant.
  assign load_ready = !busy_q || pop_last;
  assign load_fire  = load_valid && load_ready;

  // ---------------------------------------------------------------------------
  // Pop and push
  // ---------------------------------------------------------------------------
  spb_former_cell_t                 head;
  spb_former_cell_t                 pushed;
  spb_former_cell_t [HALF_SIZE-1:0] rest;
  spb_former_cell_t [HALF_SIZE-1:0] inserted;
  spb_former_cell_t [HALF_SIZE-1:0] loaded;
  logic             [HALF_SIZE-1:0] behind;
  spb_half_cost_t                   skip_next;
  spb_half_t                        last_push_column;

  // A pop pushes the next column while that column is below the half size
  assign head             = cell_q[0];
  assign last_push_column = meta_q.gf256 ? HALF_BITS'(HALF_SIZE - 2) : HALF_BITS'(HALF_SIZE / 2 - 2);

  always_comb begin
    skip_next = '0;
    for (int c = 0; c + 3 < HALF_SIZE; c++) begin
      if (head.column == HALF_BITS'(unsigned'(c))) begin
        skip_next = high_cost_q[c+3];
      end
    end
  end

  always_comb begin
    pushed.valid     = head.valid;
    pushed.cost      = head.next_cost;
    pushed.next_cost = {1'b0, head.row_cost} + {1'b0, head.skip_cost};
    pushed.row_cost  = head.row_cost;
    pushed.skip_cost = skip_next;
    pushed.row       = head.row;
    pushed.column    = head.column + HALF_BITS'(1'b1);
    pushed.more      = head.column < last_push_column;
  end

  // The pushed candidate goes behind every candidate of lower or equal cost.
  always_comb begin
    for (int k = 0; k < HALF_SIZE; k++) begin
      rest[k]   = (k + 1 < HALF_SIZE) ? cell_q[k + 1] : '0;
      behind[k] = rest[k].valid && rest[k].cost <= pushed.cost;
    end
    for (int k = 0; k < HALF_SIZE; k++) begin
      if (!head.more || behind[k]) begin
        inserted[k] = rest[k];
      end else if (k == 0) begin
        inserted[k] = pushed;
      end else if (behind[k-1]) begin
        inserted[k] = pushed;
      end else begin
        inserted[k] = rest[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < HALF_SIZE; k++) begin
      loaded[k].valid     = load_sym.meta.gf256 || k < HALF_SIZE / 2;
      loaded[k].cost      = load_sym.first_cost[k];
      loaded[k].next_cost = load_sym.second_cost[k];
      loaded[k].row_cost  = load_sym.low_cost[k];
      loaded[k].skip_cost = load_sym.high_cost[2];
      loaded[k].row       = HALF_BITS'(unsigned'(k));
      loaded[k].column    = '0;
      loaded[k].more      = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      pop_q       <= '0;
      pop_valid_q <= 1'b0;
      pop_final_q <= 1'b0;
    end else begin
      if (load_fire) begin
        busy_q <= 1'b1;
        pop_q  <= '0;
      end else if (pop_fire) begin
        if (pop_last) begin
          busy_q <= 1'b0;
        end else begin
          pop_q <= pop_q + POP_W'(1'b1);
        end
      end
      if (!stall) begin
        pop_valid_q <= pop_fire;
        pop_final_q <= pop_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter cells and symbol tables
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (load_fire) begin
      cell_q       <= loaded;
      meta_q       <= load_sym.meta;
      high_cost_q  <= load_sym.high_cost;
      low_value_q  <= load_sym.low_value;
      high_value_q <= load_sym.high_value;
    end else if (pop_fire) begin
      cell_q <= inserted;
    end
  end

  // ---------------------------------------------------------------------------
  // Pop register
  // ---------------------------------------------------------------------------
  logic [COST_W-1:0] head_cost;
  logic [COST_W:0]   comp_sum;
  logic [COST_W-1:0] comp_next;

  // Compensation of the final pop, sat(sat(cost) + offset)
  assign head_cost = saturate(head.cost);
  assign comp_sum  = {1'b0, head_cost} + {1'b0, meta_q.offset};
  assign comp_next = comp_sum[COST_W] ? '1 : comp_sum[COST_W-1:0];

  always_ff @(posedge clk) begin
    if (pop_fire) begin
      pop_cost_q   <= head_cost;
      pop_row_q    <= head.row;
      pop_column_q <= head.column;
      pop_index_q  <= pop_q[ENTRY_IDX_W-1:0];
      pop_frame_q  <= meta_q.frame;
      pop_col_q    <= meta_q.col;
      pop_comp_q   <= comp_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Message entries
  // ---------------------------------------------------------------------------
  spb_half_t        pop_low_value;
  spb_half_t        pop_high_value;
  logic [SYM_W-1:0] pop_sym;

  assign pop_low_value  = low_value_q[pop_row_q];
  assign pop_high_value = high_value_q[pop_column_q];
  assign pop_sym        = meta_q.gf256 ? {pop_high_value, pop_low_value}
                                       : {2'b00, pop_high_value[2:0], pop_low_value[2:0]};

  always_ff @(posedge clk) begin
    if (pop_valid_q && !pop_final_q) begin
      entry_q[pop_index_q].sym  <= pop_sym;
      entry_q[pop_index_q].cost <= pop_cost_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Completed message
  // ---------------------------------------------------------------------------
  always_comb begin
    msg_data.frame     = pop_frame_q;
    msg_data.col       = pop_col_q;
    msg_data.best      = entry_q[0].sym;
    msg_data.msg.entry = entry_q;
    msg_data.msg.comp  = pop_comp_q;
  end

endmodule
