// =============================================================================
// spb_fb_pick.sv : step pick and operand stages of the FB unit
// =============================================================================

// The stages after the pick never stall. A step is picked only when its
// engine reports that a step presented ECN_LOAD_AHEAD cycles later will be
// taken, and no other step is on its way to that engine.
module spb_fb_pick
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic            [ FB_ROWS-1:0]                              row_active_q,
  input logic            [ FB_ROWS-1:0]                              row_open_q,
  input logic            [ FB_ROWS-1:0][    DEG_W-1:0]               row_edges_q,
  input spb_engine_cfg_t [ FB_ROWS-1:0]                              row_cfg_q,
  input spb_fb_step_t    [ FB_ROWS-1:0]                              row_step_q,
  input logic            [ FB_ROWS-1:0][ FB_KINDS-1:0][FB_MARKS-1:0] row_done_q,
  input logic            [ FB_ROWS-1:0][FB_SLOT_W-1:0]               row_base_q,
  input logic            [FB_ROW_W-1:0]                              row_head_q,

  input logic [FB_ENGINES-1:0] engine_ready_ahead,

  output logic                pick,
  output logic [FB_ROW_W-1:0] pick_row,

  output logic                           sel_valid_q,
  output logic                           sel_wide,
  output logic           [ FB_ROW_W-1:0] sel_row_q,
  output spb_fb_msg_id_t                 sel_a_q,
  output spb_fb_msg_id_t                 sel_b_q,
  output logic           [FB_SLOT_W-1:0] sel_a_slot,
  output logic           [FB_SLOT_W-1:0] sel_b_slot,

  output logic                              op_valid_q,
  output logic            [FB_ENGINE_W-1:0] op_engine_q,
  output spb_fb_key_t                       op_key_q,
  output spb_engine_cfg_t                   op_cfg_q
);

  localparam logic [DEG_W-1:0] DEG_ONE = DEG_W'(1);
  localparam logic [FB_INDEX_W-1:0] INDEX_ONE = FB_INDEX_W'(1);
  localparam logic [NM_W-1:0] NM_NARROW = NM_W'(FB_NM_NARROW);

  if (ECN_LOAD_AHEAD != 3) begin : g_ahead_check
    $error("spb_fb_pick: the pipeline from pick to load is three cycles");
  end

  logic                   rd_valid_q;
  logic [FB_ENGINE_W-1:0] rd_engine_q;
  spb_fb_key_t            rd_key_q;
  spb_engine_cfg_t        rd_cfg_q;
  logic [FB_ENGINE_W-1:0] sel_engine_q;
  spb_fb_msg_id_t         sel_id_q;
  spb_engine_cfg_t        sel_cfg_q;
  logic [FB_SLOT_W-1:0]   sel_base_q;

  // ---------------------------------------------------------------------------
  // Free engines
  // ---------------------------------------------------------------------------
  logic [FB_ENGINES-1:0] engine_free;

  always_comb begin
    for (int e = 0; e < FB_ENGINES; e++) begin
      engine_free[e] = engine_ready_ahead[e]
                       && !(sel_valid_q && (int'(sel_engine_q) == e))
                       && !(rd_valid_q && (int'(rd_engine_q) == e))
                       && !(op_valid_q && (int'(op_engine_q) == e));
    end
  end

  // ---------------------------------------------------------------------------
  // Operands of each row's next step
  // ---------------------------------------------------------------------------
  // A operand: U_0 or F_(k-1) for F and V steps, U_k for B steps.
  // B operand: U_k for F steps, U_(dc-1) or B_(k+1) for B and V steps.
  spb_fb_msg_id_t [FB_ROWS-1:0] row_a;
  spb_fb_msg_id_t [FB_ROWS-1:0] row_b;
  logic           [FB_ROWS-1:0] row_operands;

  always_comb begin
    for (int r = 0; r < FB_ROWS; r++) begin
      spb_fb_kind_e          kind;
      logic [FB_INDEX_W-1:0] k;
      logic [DEG_W-1:0]      last;

      kind = row_step_q[r].kind;
      k    = row_step_q[r].index;
      last = row_edges_q[r] - DEG_ONE;

      if (kind == FB_B) begin
        row_a[r] = '{kind: FB_U, index: k};
      end else if (k == INDEX_ONE) begin
        row_a[r] = '{kind: FB_U, index: '0};
      end else begin
        row_a[r] = '{kind: FB_F, index: k - INDEX_ONE};
      end

      if (kind == FB_F) begin
        row_b[r] = '{kind: FB_U, index: k};
      end else if (k + INDEX_ONE == last) begin
        row_b[r] = '{kind: FB_U, index: last};
      end else begin
        row_b[r] = '{kind: FB_B, index: k + INDEX_ONE};
      end

      row_operands[r] = row_active_q[r] && !row_open_q[r] && row_step_q[r].valid
                        && ((row_a[r].kind == FB_U) || row_done_q[r][FB_F][row_a[r].index])
                        && ((row_b[r].kind == FB_U) || row_done_q[r][FB_B][row_b[r].index]);
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest ready row whose engine no older row still needs
  // ---------------------------------------------------------------------------
  // The age order and the engine claims of older rows come from registers
  // only, so the free-engine check is the one late input of the pick.
  logic [FB_ROWS-1:0][FB_ROW_W-1:0] age;
  logic [FB_ROWS-1:0][FB_ROWS-1:0]  older;
  logic [FB_ROWS-1:0]               blocked;
  logic [FB_ROWS-1:0]               ready;
  logic [FB_ROWS-1:0]               grant;

  always_comb begin
    for (int r = 0; r < FB_ROWS; r++) begin
      age[r] = FB_ROW_W'(unsigned'(r)) - row_head_q;
    end
    for (int j = 0; j < FB_ROWS; j++) begin
      blocked[j] = 1'b0;
      for (int i = 0; i < FB_ROWS; i++) begin
        older[j][i] = age[i] < age[j];
        if (older[j][i] && row_active_q[i] && row_step_q[i].engines_left[row_step_q[j].engine]) begin
          blocked[j] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < FB_ROWS; r++) begin
      ready[r] = row_operands[r] && !blocked[r] && engine_free[row_step_q[r].engine];
    end
    for (int j = 0; j < FB_ROWS; j++) begin
      grant[j] = ready[j] && ((ready & older[j]) == '0);
    end
  end

  assign pick = grant != '0;

  always_comb begin
    pick_row = '0;
    for (int r = 0; r < FB_ROWS; r++) begin
      pick_row = pick_row | (grant[r] ? FB_ROW_W'(unsigned'(r)) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Selection stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      rd_valid_q  <= 1'b0;
      op_valid_q  <= 1'b0;
    end else begin
      sel_valid_q <= pick;
      rd_valid_q  <= sel_valid_q;
      op_valid_q  <= rd_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      sel_row_q    <= pick_row;
      sel_id_q     <= '{kind: row_step_q[pick_row].kind, index: row_step_q[pick_row].index};
      sel_engine_q <= row_step_q[pick_row].engine;
      sel_a_q      <= row_a[pick_row];
      sel_b_q      <= row_b[pick_row];
      sel_base_q   <= row_base_q[pick_row];
      sel_cfg_q    <= row_cfg_q[pick_row];
    end
  end

  // The slot adds follow the pick register, off the path of the pick itself
  assign sel_a_slot = sel_base_q + FB_SLOT_W'(sel_a_q.index);
  assign sel_b_slot = sel_base_q + FB_SLOT_W'(sel_b_q.index);
  assign sel_wide   = sel_cfg_q.nm > NM_NARROW;

  // ---------------------------------------------------------------------------
  // Read and operand stages
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (sel_valid_q) begin
      rd_engine_q <= sel_engine_q;
      rd_key_q    <= '{row: sel_row_q, id: sel_id_q};
      rd_cfg_q    <= sel_cfg_q;
    end
    if (rd_valid_q) begin
      op_engine_q <= rd_engine_q;
      op_key_q    <= rd_key_q;
      op_cfg_q    <= rd_cfg_q;
    end
  end

endmodule
