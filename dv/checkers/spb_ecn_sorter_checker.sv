// =============================================================================
// spb_ecn_sorter_checker.sv : sorter list and context hand-over checks
// =============================================================================

module spb_ecn_sorter_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
#(
  parameter int TAG_BITS = 8
) (
  input logic clk,
  input logic rst_n,

  input logic                    load_valid,
  input logic                    load_ready,
  input logic                    result_valid,
  input logic                    result_ready,
  input spb_msg_t                result_msg,
  input logic     [TAG_BITS-1:0] result_tag,

  input logic                                      busy_q,
  input spb_ecn_cell_t [ECN_CELLS-1:0]             cell_q,
  input logic          [ECN_CELLS-1:0][COST_W-1:0] b_cost_q,
  input logic          [     NM_W-1:0]             nm_q,
  input logic          [          1:0]             flight_q,
  input logic                                      collect_done_q,
  input logic                                      dup_valid_q2,
  input logic                                      dup_first_q2,
  input logic                                      move
);

  // ---------------------------------------------------------------------------
  // List shape
  // ---------------------------------------------------------------------------
  // Valid cells form a prefix in cost order, and every cell's cost and
  // precomputed next costs agree with the B operand it points at.
  logic list_ordered;
  logic list_costs;

  always_comb begin
    list_ordered = cell_q[0].valid;
    list_costs   = 1'b1;
    for (int k = 0; k < ECN_CELLS; k++) begin
      int col;
      col = int'(cell_q[k].col);
      if (k + 1 < ECN_CELLS && cell_q[(k+1)%ECN_CELLS].valid) begin
        list_ordered = list_ordered && cell_q[k].valid && (cell_q[k].cost <= cell_q[(k+1)%ECN_CELLS].cost);
      end
      if (cell_q[k].valid) begin
        list_costs = list_costs && (col < int'(nm_q))
                     && (cell_q[k].cost == SUM_W'(cell_q[k].row_cost) + SUM_W'(b_cost_q[col]))
                     && (cell_q[k].next_ok == (col + 1 < int'(nm_q)))
                     && (cell_q[k].after_ok == (col + 2 < int'(nm_q)));
        if (cell_q[k].next_ok) begin
          list_costs = list_costs && (cell_q[k].next_cost
                                      == SUM_W'(cell_q[k].row_cost) + SUM_W'(b_cost_q[(col + 1) % ECN_CELLS]));
        end
        if (cell_q[k].after_ok) begin
          list_costs = list_costs && (cell_q[k].after_cost == b_cost_q[(col+2)%ECN_CELLS]);
        end
      end
    end
  end

  a_list_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> list_ordered)
  else $error("sorter list empty or out of cost order");

  a_list_costs :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> list_costs)
  else $error("sorter cell costs disagree with the operands");

  // ---------------------------------------------------------------------------
  // Steps in flight and hand-over
  // ---------------------------------------------------------------------------
  a_flight :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q <= 2'd2)
  else $error("sorter holds more than two steps");

  a_collect_free :
  assert property (@(posedge clk) disable iff (!rst_n) dup_valid_q2 && dup_first_q2 && collect_done_q |-> move)
  else $error("sorter step overwrites a result not yet handed on");

  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && !load_ready |=> load_valid)
  else $error("sorter load withdrawn");

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !result_ready |=> result_valid && $stable(
      result_msg
  ) && $stable(
      result_tag
  ))
  else $error("sorter result changed while stalled");

  a_result_counted :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> flight_q != '0)
  else $error("sorter result without a step in flight");

endmodule
