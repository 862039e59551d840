// =============================================================================
// spb_ecn_sorter_out_checker.sv : sorter result order and list invariant
// =============================================================================

module spb_ecn_sorter_out_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                load_valid,
  input logic                load_ready,
  input logic     [NM_W-1:0] load_nm,
  input logic                result_valid,
  input logic                result_ready,
  input spb_msg_t            result_msg,

  input logic                                      busy_q,
  input spb_ecn_cell_t [ECN_CELLS-1:0]             cell_q,
  input logic          [ECN_CELLS-1:0][COST_W-1:0] b_cost_q,
  input logic          [     NM_W-1:0]             nm_q
);

  // ---------------------------------------------------------------------------
  // n_m of each step in flight
  // ---------------------------------------------------------------------------
  // At most two steps are in flight, so two places suffice.
  logic [1:0][NM_W-1:0] nm_queue_q;
  logic                 nm_write_q;
  logic                 nm_read_q;
  logic [NM_W-1:0]      result_nm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nm_write_q <= 1'b0;
      nm_read_q  <= 1'b0;
    end else begin
      if (load_valid && load_ready) begin
        nm_write_q <= !nm_write_q;
      end
      if (result_valid && result_ready) begin
        nm_read_q <= !nm_read_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid && load_ready) begin
      nm_queue_q[nm_write_q] <= load_nm;
    end
  end

  assign result_nm = nm_queue_q[nm_read_q];

  // ---------------------------------------------------------------------------
  // Result over its first n_m entries
  // ---------------------------------------------------------------------------
  logic result_sorted;
  logic result_distinct;
  logic result_comp;

  always_comb begin
    result_sorted   = 1'b1;
    result_distinct = 1'b1;
    result_comp     = 1'b1;
    for (int k = 0; k < NM_MAX; k++) begin
      if (k + 1 < int'(result_nm) && result_msg.entry[k+1].cost < result_msg.entry[k].cost) begin
        result_sorted = 1'b0;
      end
      for (int l = k + 1; l < NM_MAX; l++) begin
        if (l < int'(result_nm) && result_msg.entry[k].sym == result_msg.entry[l].sym) begin
          result_distinct = 1'b0;
        end
      end
      if (k + 1 == int'(result_nm) && result_msg.comp < result_msg.entry[k].cost) begin
        result_comp = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate list
  // ---------------------------------------------------------------------------
  // Valid cells form a prefix in cost order. Each cell's costs agree with the
  // B costs it points at, and those are in order over the first n_m. A busy
  // list is never empty.
  logic list_ordered;
  logic list_costs;
  logic b_ordered;

  always_comb begin
    list_ordered = 1'b1;
    list_costs   = 1'b1;
    b_ordered    = 1'b1;
    for (int k = 0; k < ECN_CELLS; k++) begin
      if (k + 1 < ECN_CELLS && cell_q[(k + 1) % ECN_CELLS].valid
          && !(cell_q[k].valid && cell_q[k].cost <= cell_q[(k + 1) % ECN_CELLS].cost)) begin
        list_ordered = 1'b0;
      end
      if (cell_q[k].valid) begin
        if (!(int'(cell_q[k].col) < int'(nm_q)
              && cell_q[k].cost == SUM_W'(cell_q[k].row_cost) + SUM_W'(b_cost_q[cell_q[k].col])
              && cell_q[k].next_ok == (int'(cell_q[k].col) + 1 < int'(nm_q))
              && cell_q[k].after_ok == (int'(cell_q[k].col) + 2 < int'(nm_q)))) begin
          list_costs = 1'b0;
        end
        if (cell_q[k].next_ok
            && cell_q[k].next_cost != SUM_W'(cell_q[k].row_cost) + SUM_W'(b_cost_q[ECN_INDEX_W'(cell_q[k].col + 1'b1)])) begin
          list_costs = 1'b0;
        end
        if (cell_q[k].after_ok && cell_q[k].after_cost != b_cost_q[ECN_INDEX_W'(cell_q[k].col+2'd2)]) begin
          list_costs = 1'b0;
        end
      end
      if (k + 1 < int'(nm_q) && b_cost_q[(k+1)%ECN_CELLS] < b_cost_q[k]) begin
        b_ordered = 1'b0;
      end
    end
  end

  // Simulation properties; the formal flow reads only the one-expression
  // properties at the end, as FORMAL is defined there.
`ifndef FORMAL

  a_result_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_sorted)
  else $error("sorter result costs decrease within n_m %0d", result_nm);

  a_result_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_distinct)
  else $error("sorter result repeats a symbol within n_m %0d", result_nm);

  a_result_comp :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_comp)
  else $error("sorter compensation below entry %0d", int'(result_nm) - 1);

  a_list_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> list_ordered && list_costs && b_ordered)
  else $error("sorter list out of order or off its operands");

  a_list_live :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> cell_q[0].valid)
  else $error("sorter list empty while the step runs");

`endif

  // ---------------------------------------------------------------------------
  // Properties for formal proof, one expression each
  // ---------------------------------------------------------------------------
  fv_result_sorted :
  assert property (@(posedge clk) !rst_n || !result_valid || result_sorted);

  fv_result_distinct :
  assert property (@(posedge clk) !rst_n || !result_valid || result_distinct);

  fv_result_comp :
  assert property (@(posedge clk) !rst_n || !result_valid || result_comp);

  fv_list_ordered :
  assert property (@(posedge clk) !rst_n || !busy_q || list_ordered);

  fv_list_costs :
  assert property (@(posedge clk) !rst_n || !busy_q || list_costs);

  fv_b_ordered :
  assert property (@(posedge clk) !rst_n || !busy_q || b_ordered);

  fv_list_live :
  assert property (@(posedge clk) !rst_n || !busy_q || cell_q[0].valid);

endmodule
