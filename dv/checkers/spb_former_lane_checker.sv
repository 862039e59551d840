// =============================================================================
// spb_former_lane_checker.sv : assertions of a former lane
// =============================================================================

module spb_former_lane_checker
  import spb_pkg::*;
  import spb_former_pkg::*;
(
  input logic                             clk,
  input logic                             rst_n,
  input logic                             load_valid,
  input logic                             load_ready,
  input logic                             msg_valid,
  input logic                             msg_grant,
  input logic                             busy_q,
  input logic                             pop_last,
  input logic                             gf256,
  input spb_former_cell_t [HALF_SIZE-1:0] cell_q
);

  logic cells_sorted;
  int   cells_valid;

  always_comb begin
    cells_sorted = cell_q[0].valid;
    cells_valid  = 0;
    for (int k = 0; k < HALF_SIZE; k++) begin
      if (cell_q[k].valid) begin
        cells_valid = cells_valid + 1;
      end
      if (k > 0 && cell_q[k].valid && !(cell_q[k-1].valid && cell_q[k-1].cost <= cell_q[k].cost)) begin
        cells_sorted = 1'b0;
      end
    end
  end

  // The grant never gates a load, because a lane on its last pop is never
  // holding a finished message.
  a_last_pop_free :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && pop_last |-> !msg_valid);

  a_cells_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_q |-> cells_sorted && cells_valid <= (gf256 ? HALF_SIZE : HALF_SIZE / 2));

  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_grant |=> msg_valid);

  a_load_offer :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> load_ready);

endmodule
