// =============================================================================
// spb_fb_unit_checker.sv : forward-backward unit protocol and pool checks
// =============================================================================

module spb_fb_unit_checker
  import spb_pkg::*;
  import spb_cn_pkg::*;
#(
  parameter int ROWS  = 8,
  parameter int SLOTS = 48,
  parameter int TAGS  = 32
) (
  input logic                                  clk,
  input logic                                  rst_n,

  input logic                                  in_valid,
  input logic                                  in_ready,
  input spb_msg_t                              in_msg,
  input spb_engine_cfg_t                       in_cfg,
  input spb_edge_tag_t                         in_tag,
  input logic                                  out_valid,
  input logic                                  out_ready,
  input spb_msg_t                              out_msg,
  input spb_edge_tag_t                         out_tag,

  input logic                                  in_take,
  input logic                                  in_new_row,
  input logic [DEG_W-1:0]                      in_index,
  input logic [$clog2(SLOTS)-1:0]              in_slot,
  input logic                                  wb_take,
  input logic [$clog2(SLOTS)-1:0]              wb_slot,
  input logic [SLOTS-1:0]                      slot_used_q,
  input logic [$clog2(SLOTS+1)-1:0]            free_count_q,
  input logic [$clog2(SLOTS+1):0]              spare,
  input logic [SLOTS-1:0]                      hit_a,
  input logic [SLOTS-1:0]                      hit_b,
  input logic [SLOTS-1:0]                      hit_out,
  input logic                                  sel_valid_q,
  input logic                                  sel_accept,
  input logic                                  out_load,
  input logic                                  retire,
  input logic [$clog2(ROWS)-1:0]               out_sel_row_q,
  input logic [$clog2(ROWS)-1:0]               row_head_q,
  input logic [$clog2(ROWS)-1:0]               open_row_q,
  input logic [$clog2(ROWS+1)-1:0]             row_count_q,
  input logic [ROWS-1:0]                       row_active_q,
  input logic [ROWS-1:0]                       row_open_q,
  input logic [ROWS-1:0][DEG_W-1:0]            row_edges_q,
  input spb_engine_cfg_t [ROWS-1:0]            row_cfg_q,
  input logic [ROWS-1:0][$clog2(SLOTS+1)-1:0]  row_held_q,
  input logic [$clog2(TAGS+1)-1:0]             tag_count_q
);

  localparam int POOL_CNT_W = $clog2(SLOTS + 1);
  localparam int DEPTH      = 64;

  // ---------------------------------------------------------------------------
  // Message invariants
  // ---------------------------------------------------------------------------
  function automatic logic valid_msg(input spb_msg_t msg, input int nm);
    for (int k = 1; k < NM_MAX; k++) begin
      if (k < nm && msg.entry[k].cost < msg.entry[k - 1].cost) begin
        return 1'b0;
      end
    end
    for (int i = 0; i < NM_MAX; i++) begin
      for (int j = i + 1; j < NM_MAX; j++) begin
        if (j < nm && msg.entry[i].sym == msg.entry[j].sym) begin
          return 1'b0;
        end
      end
    end
    return msg.comp >= msg.entry[nm - 1].cost;
  endfunction

  // Settings of the edges in flight, one per edge in arrival order
  spb_engine_cfg_t  cfg_queue [DEPTH];
  logic [5:0]       queue_write_q;
  logic [5:0]       queue_read_q;
  logic             out_take;
  logic             out_ok;

  assign out_take = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
    end else begin
      if (in_take) begin
        cfg_queue[queue_write_q] <= in_cfg;
        queue_write_q            <= queue_write_q + 6'd1;
      end
      if (out_take) begin
        queue_read_q <= queue_read_q + 6'd1;
      end
    end
  end

  assign out_ok = valid_msg(out_msg, int'(cfg_queue[queue_read_q].nm));

  // ---------------------------------------------------------------------------
  // Pool bookkeeping
  // ---------------------------------------------------------------------------
  logic [POOL_CNT_W-1:0] free_slots;
  logic [POOL_CNT_W-1:0] held_total;
  logic                  held_bounded;

  always_comb begin
    free_slots   = '0;
    held_total   = '0;
    held_bounded = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      free_slots = free_slots + POOL_CNT_W'(!slot_used_q[s]);
    end
    for (int r = 0; r < ROWS; r++) begin
      held_total = held_total + row_held_q[r];
      if (row_active_q[r] && !row_open_q[r]) begin
        held_bounded = held_bounded && (int'(row_held_q[r]) <= 2 * int'(row_edges_q[r]) - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes and rows
  // ---------------------------------------------------------------------------
  a_in_hold: assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(in_msg) && $stable(in_cfg) && $stable(in_tag))
    else $error("fb input changed while stalled");

  a_out_hold: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(out_msg) && $stable(out_tag))
    else $error("fb output changed while stalled");

  a_in_msg: assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> valid_msg(in_msg, int'(in_cfg.nm)) && (in_msg.entry[0].cost == '0))
    else $error("fb input is not a valid message with entry 0 at cost 0");

  a_out_msg: assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_ok)
    else $error("fb output is not a valid message");

  a_row_pos: assert property (@(posedge clk) disable iff (!rst_n)
    in_take |-> in_tag.pos == in_index)
    else $error("fb edge position out of order");

  a_row_degree: assert property (@(posedge clk) disable iff (!rst_n)
    in_take |-> (in_tag.pos_last ? (int'(in_index) >= 1) : (int'(in_index) < ROW_DEG_MAX - 1)))
    else $error("fb row degree outside 2 to 12");

  a_row_cfg: assert property (@(posedge clk) disable iff (!rst_n)
    in_take && !in_new_row |-> in_cfg == row_cfg_q[open_row_q])
    else $error("fb settings change within a row");

  a_row_count: assert property (@(posedge clk) disable iff (!rst_n)
    int'(row_count_q) <= ROWS)
    else $error("fb row records overflow");

  a_retire_head: assert property (@(posedge clk) disable iff (!rst_n)
    out_load |-> out_sel_row_q == row_head_q)
    else $error("fb output from a row that is not the oldest");

  a_retire_clean: assert property (@(posedge clk) disable iff (!rst_n)
    retire |-> int'(row_held_q[row_head_q]) == 1)
    else $error("fb row retires with slots still held");

  a_issue_taken: assert property (@(posedge clk) disable iff (!rst_n)
    sel_valid_q |-> sel_accept)
    else $error("fb selected step not taken by its engine at once");

  // ---------------------------------------------------------------------------
  // Slots and tag queue
  // ---------------------------------------------------------------------------
  a_free_count: assert property (@(posedge clk) disable iff (!rst_n)
    free_slots == free_count_q && int'(held_total) == SLOTS - int'(free_count_q))
    else $error("fb slot counts disagree");

  // Each property holds one implication: Verilator drops the disable clause of
  // a property that joins implications with 'and', so those fire in reset.
  a_alloc_input: assert property (@(posedge clk) disable iff (!rst_n)
    in_take |-> !slot_used_q[in_slot])
    else $error("fb input takes a used slot");

  a_alloc_result: assert property (@(posedge clk) disable iff (!rst_n)
    wb_take |-> !slot_used_q[wb_slot] && !(in_take && (in_slot == wb_slot)))
    else $error("fb result takes a used slot");

  a_read_operand: assert property (@(posedge clk) disable iff (!rst_n)
    sel_valid_q |-> $onehot(hit_a) && $onehot(hit_b))
    else $error("fb operand found %0d and %0d times in the pool", $countones(hit_a), $countones(hit_b));

  a_read_output: assert property (@(posedge clk) disable iff (!rst_n)
    out_load |-> $onehot(hit_out))
    else $error("fb output found %0d times in the pool", $countones(hit_out));

  a_reserve: assert property (@(posedge clk) disable iff (!rst_n)
    int'(spare) >= FB_ROW_PEAK)
    else $error("fb pool below the reserve of the oldest row");

  a_row_peak: assert property (@(posedge clk) disable iff (!rst_n)
    held_bounded)
    else $error("fb row holds more slots than its peak");

  a_tag_room: assert property (@(posedge clk) disable iff (!rst_n)
    in_take |-> int'(tag_count_q) < TAGS)
    else $error("fb tag queue overflow");

  a_tag_present: assert property (@(posedge clk) disable iff (!rst_n)
    out_load |-> tag_count_q != '0)
    else $error("fb tag queue underflow");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready);

  c_out_backpressure: cover property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready);

  c_rows_full: cover property (@(posedge clk) disable iff (!rst_n)
    int'(row_count_q) == ROWS);

endmodule
