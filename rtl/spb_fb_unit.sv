// =============================================================================
// spb_fb_unit.sv : forward-backward check node of one lane
// =============================================================================

// Every edge in flight holds a message store slot from its arrival until its
// row retires. The messages of index k of a row (input U, forward and backward
// partials F and B, middle output V) sit in the slot of edge k, in the bank of
// their kind. Rows issue their steps in schedule order, oldest row first, and
// a row never issues to an engine before every older row has issued all its
// steps there.
module spb_fb_unit
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic            in_valid,
  output logic            in_ready,
  input  spb_msg_t        in_msg,
  input  spb_engine_cfg_t in_cfg,
  input  spb_edge_tag_t   in_tag,

  output logic          out_valid,
  input  logic          out_ready,
  output spb_msg_t      out_msg,
  output spb_edge_tag_t out_tag
);

  // The unit has no parameters, so that a simulation build can compile it once
  // for all lanes.

  // ---------------------------------------------------------------------------
  // Row records
  // ---------------------------------------------------------------------------
  logic            [FB_INDEX_W-1:0]               in_index;
  logic            [ FB_SLOT_W-1:0]               in_slot;
  logic                                           in_row_room;
  logic                                           in_tag_room;
  logic                                           in_busy;
  logic                                           in_take;

  logic            [FB_ROWS-1:0]                  row_active_q;
  logic            [FB_ROWS-1:0]                  row_open_q;
  logic            [FB_ROWS-1:0][DEG_W-1:0]       row_edges_q;
  spb_engine_cfg_t [FB_ROWS-1:0]                  row_cfg_q;
  spb_fb_step_t    [FB_ROWS-1:0]                  row_step_q;
  logic [FB_ROWS-1:0][FB_KINDS-1:0][FB_MARKS-1:0] row_done_q;
  logic            [FB_ROWS-1:0][FB_SLOT_W-1:0]   row_base_q;
  logic            [FB_ROW_W-1:0]                 row_head_q;

  logic                                           pick;
  logic            [FB_ROW_W-1:0]                 pick_row;
  logic                                           result_take;
  spb_fb_key_t                                    result_key;
  logic                                           retire;

  spb_fb_rows u_rows (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_take     (in_take),
    .in_last     (in_tag.pos_last),
    .in_cfg      (in_cfg),
    .in_index    (in_index),
    .in_slot     (in_slot),
    .in_row_room (in_row_room),
    .pick        (pick),
    .pick_row    (pick_row),
    .wb_take     (result_take),
    .wb_key      (result_key),
    .retire      (retire),
    .row_active_q(row_active_q),
    .row_open_q  (row_open_q),
    .row_edges_q (row_edges_q),
    .row_cfg_q   (row_cfg_q),
    .row_step_q  (row_step_q),
    .row_done_q  (row_done_q),
    .row_base_q  (row_base_q),
    .row_head_q  (row_head_q)
  );

  // ---------------------------------------------------------------------------
  // Step pick
  // ---------------------------------------------------------------------------
  logic            [FB_ENGINES-1:0]  engine_ready_ahead;
  logic                              sel_valid_q;
  logic                              sel_wide;
  logic            [FB_ROW_W-1:0]    sel_row_q;
  spb_fb_msg_id_t                    sel_a_q;
  spb_fb_msg_id_t                    sel_b_q;
  logic            [FB_SLOT_W-1:0]   sel_a_slot;
  logic            [FB_SLOT_W-1:0]   sel_b_slot;
  logic                              op_valid_q;
  logic            [FB_ENGINE_W-1:0] op_engine_q;
  spb_fb_key_t                       op_key_q;
  spb_engine_cfg_t                   op_cfg_q;

  spb_fb_pick u_pick (
    .clk               (clk),
    .rst_n             (rst_n),
    .row_active_q      (row_active_q),
    .row_open_q        (row_open_q),
    .row_edges_q       (row_edges_q),
    .row_cfg_q         (row_cfg_q),
    .row_step_q        (row_step_q),
    .row_done_q        (row_done_q),
    .row_base_q        (row_base_q),
    .row_head_q        (row_head_q),
    .engine_ready_ahead(engine_ready_ahead),
    .pick              (pick),
    .pick_row          (pick_row),
    .sel_valid_q       (sel_valid_q),
    .sel_wide          (sel_wide),
    .sel_row_q         (sel_row_q),
    .sel_a_q           (sel_a_q),
    .sel_b_q           (sel_b_q),
    .sel_a_slot        (sel_a_slot),
    .sel_b_slot        (sel_b_slot),
    .op_valid_q        (op_valid_q),
    .op_engine_q       (op_engine_q),
    .op_key_q          (op_key_q),
    .op_cfg_q          (op_cfg_q)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  logic        [FB_ENGINES-1:0] engine_in_valid;
  // A step goes to an engine only after the engine has announced that it will
  // take it, so the engine's ready is read only by the bound checker.
  logic        [FB_ENGINES-1:0] engine_in_ready;
  logic        [FB_ENGINES-1:0] engine_out_valid;
  logic        [FB_ENGINES-1:0] engine_out_ready;
  spb_msg_t    [FB_ENGINES-1:0] engine_out_msg;
  spb_fb_key_t [FB_ENGINES-1:0] engine_out_key;
  spb_msg_t                     op_a_q;
  spb_msg_t                     op_b_q;

  for (genvar e = 0; e < FB_ENGINES; e++) begin : g_engine
    spb_ecn #(
      .TAG_BITS(FB_KEY_W)
    ) u_ecn (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (engine_in_valid[e]),
      .in_ready      (engine_in_ready[e]),
      .in_ready_ahead(engine_ready_ahead[e]),
      .in_a          (op_a_q),
      .in_b          (op_b_q),
      .in_cfg        (op_cfg_q),
      .in_tag        (op_key_q),
      .out_valid     (engine_out_valid[e]),
      .out_ready     (engine_out_ready[e]),
      .out_msg       (engine_out_msg[e]),
      .out_tag       (engine_out_key[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Input take, write-back and store addresses
  // ---------------------------------------------------------------------------
  logic                  wb_valid_q;
  logic                  wb_high_q;
  logic                  wb_wide_q;
  logic [FB_ROW_W-1:0]   wb_row_q;
  spb_fb_kind_e          wb_bank_q;
  logic [FB_INDEX_W-1:0] wb_index_q;
  logic [FB_SLOT_W-1:0]  wb_slot_q;
  spb_msg_t              wb_msg_q;
  logic                  in_wide;
  logic [FB_INDEX_W-1:0] out_index;
  logic [FB_SLOT_W-1:0]  out_slot;
  logic                  head_wide;

  spb_fb_writeback u_writeback (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_take         (in_take),
    .in_nm           (in_cfg.nm),
    .in_wide         (in_wide),
    .in_row_room     (in_row_room),
    .in_tag_room     (in_tag_room),
    .in_busy         (in_busy),
    .row_edges_q     (row_edges_q),
    .row_cfg_q       (row_cfg_q),
    .row_base_q      (row_base_q),
    .row_head_q      (row_head_q),
    .op_engine_q     (op_engine_q),
    .op_valid_q      (op_valid_q),
    .engine_in_valid (engine_in_valid),
    .engine_out_valid(engine_out_valid),
    .engine_out_ready(engine_out_ready),
    .engine_out_msg  (engine_out_msg),
    .engine_out_key  (engine_out_key),
    .result_take     (result_take),
    .result_key      (result_key),
    .wb_valid_q      (wb_valid_q),
    .wb_high_q       (wb_high_q),
    .wb_wide_q       (wb_wide_q),
    .wb_row_q        (wb_row_q),
    .wb_bank_q       (wb_bank_q),
    .wb_index_q      (wb_index_q),
    .wb_slot_q       (wb_slot_q),
    .wb_msg_q        (wb_msg_q),
    .out_index       (out_index),
    .out_slot        (out_slot),
    .head_wide       (head_wide)
  );

  // ---------------------------------------------------------------------------
  // Message store
  // ---------------------------------------------------------------------------
  logic                  out_read;
  logic                  out_read_high_q;
  logic                  out_from_input;
  spb_msg_t              out_read_msg;
  logic                  out_port_busy;

  spb_fb_store u_store (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_write      (in_take),
    .in_wide       (in_wide),
    .in_slot       (in_slot),
    .in_msg        (in_msg),
    .in_busy       (in_busy),
    .wb_write      (wb_valid_q),
    .wb_wide       (wb_wide_q),
    .wb_high       (wb_high_q),
    .wb_bank       (wb_bank_q),
    .wb_slot       (wb_slot_q),
    .wb_msg        (wb_msg_q),
    .sel_valid     (sel_valid_q),
    .sel_wide      (sel_wide),
    .sel_a_kind    (sel_a_q.kind),
    .sel_b_kind    (sel_b_q.kind),
    .sel_a_slot    (sel_a_slot),
    .sel_b_slot    (sel_b_slot),
    .op_a_q        (op_a_q),
    .op_b_q        (op_b_q),
    .out_read      (out_read),
    .out_read_high (out_read_high_q),
    .out_wide      (head_wide),
    .out_from_input(out_from_input),
    .out_slot      (out_slot),
    .out_read_msg  (out_read_msg),
    .out_port_busy (out_port_busy)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  spb_fb_out u_out (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_take        (in_take),
    .in_tag         (in_tag),
    .in_tag_room    (in_tag_room),
    .row_active_q   (row_active_q),
    .row_open_q     (row_open_q),
    .row_edges_q    (row_edges_q),
    .row_done_q     (row_done_q),
    .row_head_q     (row_head_q),
    .head_wide      (head_wide),
    .out_read       (out_read),
    .out_read_high_q(out_read_high_q),
    .out_from_input (out_from_input),
    .out_index      (out_index),
    .out_read_msg   (out_read_msg),
    .out_port_busy  (out_port_busy),
    .wb_valid_q     (wb_valid_q),
    .wb_bank_q      (wb_bank_q),
    .wb_row_q       (wb_row_q),
    .wb_index_q     (wb_index_q),
    .retire         (retire),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_msg        (out_msg),
    .out_tag        (out_tag)
  );

endmodule
