// =============================================================================
// spb_fb_unit.sv : forward-backward check node of one lane
// =============================================================================

// Every message of a row in flight (inputs U, forward and backward partials F
// and B, middle outputs V) sits in one slot pool and is found by its key
// {row, kind, index}. Rows issue their steps in schedule order, oldest row
// first, and a row never issues to an engine before every older row has issued
// all its steps there. Slots are taken when a message arrives, freed when its
// second reader issues or when it is sent out.
module spb_fb_unit
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,

  input  logic            in_valid,
  output logic            in_ready,
  input  spb_msg_t        in_msg,
  input  spb_engine_cfg_t in_cfg,
  input  spb_edge_tag_t   in_tag,

  output logic            out_valid,
  input  logic            out_ready,
  output spb_msg_t        out_msg,
  output spb_edge_tag_t   out_tag
);

  // The unit has no parameters, so that a simulation build can compile it once
  // for all lanes.
  localparam int ROWS       = FB_ROWS;
  localparam int SLOTS      = FB_SLOTS;
  localparam int TAGS       = FB_TAGS;
  localparam int ROW_ID_W   = $clog2(ROWS);
  localparam int ROW_CNT_W  = $clog2(ROWS + 1);
  localparam int POOL_W     = $clog2(SLOTS);
  localparam int POOL_CNT_W = $clog2(SLOTS + 1);
  localparam int TAG_PTR_W  = $clog2(TAGS);
  localparam int TAG_CNT_W  = $clog2(TAGS + 1);
  localparam int KINDS      = 4;
  localparam int MARKS      = 1 << FB_INDEX_W;

  // Slots a younger row must leave free: the oldest row can then always
  // finish, whatever the younger rows hold, because it never holds more than
  // FB_ROW_PEAK slots at once. The checks read a count one cycle old, which
  // younger rows may have lowered by two since, hence the extra two slots.
  localparam logic [POOL_CNT_W:0]   RESERVE_RESULT = (POOL_CNT_W + 1)'(FB_ROW_PEAK + 3);
  localparam logic [POOL_CNT_W:0]   RESERVE_INPUT  = (POOL_CNT_W + 1)'(FB_ROW_PEAK + 4);
  localparam logic [POOL_CNT_W-1:0] SLOT_TOTAL     = POOL_CNT_W'(SLOTS);
  localparam logic [POOL_CNT_W-1:0] POOL_ONE       = POOL_CNT_W'(1);
  localparam logic [ROW_CNT_W-1:0]  ROW_TOTAL      = ROW_CNT_W'(ROWS);
  localparam logic [TAG_CNT_W-1:0]  TAG_TOTAL      = TAG_CNT_W'(TAGS);
  localparam logic [DEG_W-1:0]      DEG_ONE        = DEG_W'(1);
  localparam logic [DEG_W-1:0]      DEG_TWO        = DEG_W'(2);
  localparam logic [FB_INDEX_W-1:0] INDEX_ONE      = FB_INDEX_W'(1);

  typedef struct packed {
    logic [ROW_ID_W-1:0] row;
    spb_fb_msg_id_t      id;
  } key_t;

  localparam int KEY_W = $bits(key_t);

  // Row and tag pointers wrap by overflow
  if ((ROWS & (ROWS - 1)) != 0 || (TAGS & (TAGS - 1)) != 0) begin : g_size_check
    $error("spb_fb_unit: ROWS and TAGS must be powers of two");
  end
  if (SLOTS < FB_ROW_PEAK + 4 || TAGS < ROW_DEG_MAX) begin : g_room_check
    $error("spb_fb_unit: too few slots or tags for a row of degree 12");
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  spb_msg_t        [SLOTS-1:0]                  slot_msg_q;
  key_t            [SLOTS-1:0]                  slot_key_q;
  logic            [SLOTS-1:0]                  slot_used_q;
  logic            [POOL_CNT_W-1:0]             free_count_q;

  logic            [ROWS-1:0]                   row_active_q;
  logic            [ROWS-1:0]                   row_open_q;
  logic            [ROWS-1:0][DEG_W-1:0]        row_edges_q;
  spb_engine_cfg_t [ROWS-1:0]                   row_cfg_q;
  logic            [ROWS-1:0][FB_STEP_W-1:0]    row_ptr_q;
  spb_fb_step_t    [ROWS-1:0]                   row_step_q;
  logic            [ROWS-1:0][KINDS-1:0][MARKS-1:0] row_issued_q;
  logic            [ROWS-1:0][KINDS-1:0][MARKS-1:0] row_done_q;
  logic            [ROWS-1:0][POOL_CNT_W-1:0]   row_held_q;

  logic            [ROW_ID_W-1:0]               row_head_q;
  logic            [ROW_ID_W-1:0]               row_tail_q;
  logic            [ROW_CNT_W-1:0]              row_count_q;
  logic                                         open_valid_q;
  logic            [ROW_ID_W-1:0]               open_row_q;

  spb_edge_tag_t   [TAGS-1:0]                   tag_mem_q;
  logic            [TAG_PTR_W-1:0]              tag_write_q;
  logic            [TAG_PTR_W-1:0]              tag_read_q;
  logic            [TAG_CNT_W-1:0]              tag_count_q;

  // Free slots plus those of the oldest row, the share the oldest row can
  // count on
  logic            [POOL_CNT_W-1:0]             head_held;
  logic            [POOL_CNT_W:0]               spare;
  logic                                         young_result_ok_q;
  logic                                         young_input_ok_q;

  assign head_held = (row_count_q != '0) ? row_held_q[row_head_q] : '0;
  assign spare     = (POOL_CNT_W + 1)'(free_count_q) + (POOL_CNT_W + 1)'(head_held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      young_result_ok_q <= 1'b0;
      young_input_ok_q  <= 1'b0;
    end else begin
      young_result_ok_q <= spare >= RESERVE_RESULT;
      young_input_ok_q  <= spare >= RESERVE_INPUT;
    end
  end

  // ---------------------------------------------------------------------------
  // Free slot search
  // ---------------------------------------------------------------------------
  // The input takes the lowest free slot and the write-back the highest, so the
  // two never collide while two slots are free.
  logic [POOL_W-1:0] in_slot;
  logic [POOL_W-1:0] wb_slot;

  always_comb begin
    in_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_used_q[s]) begin
        in_slot = POOL_W'(s);
      end
    end
    wb_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_used_q[s]) begin
        wb_slot = POOL_W'(s);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  logic                in_new_row;
  logic [ROW_ID_W-1:0] in_row;
  logic [DEG_W-1:0]    in_index;
  logic                in_oldest;
  logic                in_room;
  logic                in_take;
  logic                in_close;
  spb_fb_step_t        in_first_step;

  assign in_new_row = !open_valid_q;
  assign in_row     = in_new_row ? row_tail_q : open_row_q;
  assign in_index   = in_new_row ? '0 : row_edges_q[open_row_q];
  assign in_oldest  = in_new_row ? (row_count_q == '0) : (open_row_q == row_head_q);

  // An open oldest row is alone in the unit, so no write-back competes for
  // its slot.
  assign in_room    = in_oldest ? (free_count_q != '0)
                                : (young_input_ok_q && (free_count_q > POOL_ONE));
  assign in_ready   = in_room && (tag_count_q != TAG_TOTAL)
                      && (!in_new_row || (row_count_q != ROW_TOTAL));
  assign in_take    = in_valid && in_ready;
  assign in_close   = in_take && in_tag.pos_last;

  spb_fb_sched_rom u_first_step (
    .degree (in_index + DEG_ONE),
    .index  ('0),
    .step   (in_first_step)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  localparam int ENGINE_TAG_W = KEY_W;

  logic     [FB_ENGINES-1:0]                   engine_in_valid;
  logic     [FB_ENGINES-1:0]                   engine_in_ready;
  logic     [FB_ENGINES-1:0]                   engine_out_valid;
  logic     [FB_ENGINES-1:0]                   engine_out_ready;
  spb_msg_t [FB_ENGINES-1:0]                   engine_out_msg;
  key_t     [FB_ENGINES-1:0]                   engine_out_key;
  spb_msg_t                                    issue_a;
  spb_msg_t                                    issue_b;
  key_t                                        issue_key;

  logic                    sel_valid_q;
  logic [ROW_ID_W-1:0]     sel_row_q;
  spb_fb_msg_id_t          sel_id_q;
  logic [FB_ENGINE_W-1:0]  sel_engine_q;
  spb_fb_msg_id_t          sel_a_q;
  spb_fb_msg_id_t          sel_b_q;
  logic                    sel_free_a_q;
  logic                    sel_free_b_q;
  spb_engine_cfg_t         sel_cfg_q;

  assign issue_key = '{row: sel_row_q, id: sel_id_q};

  for (genvar e = 0; e < FB_ENGINES; e++) begin : g_engine
    localparam logic [FB_ENGINE_W-1:0] ENGINE = FB_ENGINE_W'(e);

    assign engine_in_valid[e] = sel_valid_q && (sel_engine_q == ENGINE);

    spb_ecn #(
      .TAG_BITS (ENGINE_TAG_W)
    ) u_ecn (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (engine_in_valid[e]),
      .in_ready  (engine_in_ready[e]),
      .in_a      (issue_a),
      .in_b      (issue_b),
      .in_cfg    (sel_cfg_q),
      .in_tag    (issue_key),
      .out_valid (engine_out_valid[e]),
      .out_ready (engine_out_ready[e]),
      .out_msg   (engine_out_msg[e]),
      .out_tag   (engine_out_key[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Step selection
  // ---------------------------------------------------------------------------
  // An engine counts as free when its input stage is empty or emptying and no
  // selected step is already on its way to it. The input stage is filled only
  // from here, so a selected step is always accepted in the next cycle.
  spb_fb_step_t [ROWS-1:0]  row_next_step;
  logic [FB_ENGINES-1:0]    engine_free;
  logic [ROWS-1:0]          row_ready;
  logic                     sel_accept;
  logic                     sel_advance;
  logic                     pick_valid;
  logic [ROW_ID_W-1:0]      pick_row;
  logic [FB_ENGINES-1:0]    ahead;
  logic                     pick;

  for (genvar r = 0; r < ROWS; r++) begin : g_row_rom
    spb_fb_sched_rom u_next_step (
      .degree (row_edges_q[r]),
      .index  (row_ptr_q[r] + FB_STEP_W'(1'b1)),
      .step   (row_next_step[r])
    );
  end

  assign sel_accept  = sel_valid_q && engine_in_ready[sel_engine_q];
  assign sel_advance = !sel_valid_q || sel_accept;

  always_comb begin
    for (int e = 0; e < FB_ENGINES; e++) begin
      engine_free[e] = engine_in_ready[e] && !(sel_valid_q && (int'(sel_engine_q) == e));
    end
  end

  // A operand: U_0 or F_(k-1) for F and V steps, U_k for B steps.
  // B operand: U_k for F steps, U_(dc-1) or B_(k+1) for B and V steps.
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      spb_fb_kind_e          kind;
      logic [FB_INDEX_W-1:0] k;
      logic                  a_ready;
      logic                  b_ready;
      kind    = row_step_q[r].kind;
      k       = row_step_q[r].index;
      a_ready = (kind == FB_B) || (k == INDEX_ONE) || row_done_q[r][FB_F][k - INDEX_ONE];
      b_ready = (kind == FB_F) || (k + INDEX_ONE == row_edges_q[r] - DEG_ONE)
                || row_done_q[r][FB_B][k + INDEX_ONE];
      row_ready[r] = row_active_q[r] && !row_open_q[r] && row_step_q[r].valid && a_ready && b_ready
                     && engine_free[row_step_q[r].engine];
    end
  end

  // Oldest ready row whose engine no older row still needs
  always_comb begin
    pick_valid = 1'b0;
    pick_row   = '0;
    ahead      = '0;
    for (int n = 0; n < ROWS; n++) begin
      logic [ROW_ID_W-1:0] r;
      r = row_head_q + ROW_ID_W'(unsigned'(n));
      if (!pick_valid && row_ready[r] && !ahead[row_step_q[r].engine]) begin
        pick_valid = 1'b1;
        pick_row   = r;
      end
      if (row_active_q[r]) begin
        ahead = ahead | row_step_q[r].engines_left;
      end
    end
  end

  assign pick = pick_valid && sel_advance;

  // Operands of the picked step. Each operand has exactly two readers, and its
  // slot is freed when the second one issues. The other reader of an operand
  // is always the step of the same index and the third kind.
  spb_fb_kind_e          pick_kind;
  logic [FB_INDEX_W-1:0] pick_index;
  logic [DEG_W-1:0]      pick_degree;
  spb_fb_msg_id_t        pick_a;
  spb_fb_msg_id_t        pick_b;
  spb_fb_kind_e          pick_partner_a;
  spb_fb_kind_e          pick_partner_b;

  assign pick_kind   = row_step_q[pick_row].kind;
  assign pick_index  = row_step_q[pick_row].index;
  assign pick_degree = row_edges_q[pick_row];

  always_comb begin
    logic [FB_INDEX_W-1:0] k;
    k = pick_index;

    if (pick_kind == FB_B) begin
      pick_a = '{kind: FB_U, index: k};
    end else if (k == INDEX_ONE) begin
      pick_a = '{kind: FB_U, index: '0};
    end else begin
      pick_a = '{kind: FB_F, index: k - INDEX_ONE};
    end

    if (pick_kind == FB_F) begin
      pick_b = '{kind: FB_U, index: k};
    end else if (k + INDEX_ONE == pick_degree - DEG_ONE) begin
      pick_b = '{kind: FB_U, index: pick_degree - DEG_ONE};
    end else begin
      pick_b = '{kind: FB_B, index: k + INDEX_ONE};
    end

    if (pick_kind == FB_F) begin
      pick_partner_a = FB_V;
      pick_partner_b = FB_B;
    end else if (pick_kind == FB_B) begin
      pick_partner_a = FB_F;
      pick_partner_b = FB_V;
    end else begin
      pick_partner_a = FB_F;
      pick_partner_b = FB_B;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else if (sel_advance) begin
      sel_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      sel_row_q    <= pick_row;
      sel_id_q     <= '{kind: pick_kind, index: pick_index};
      sel_engine_q <= row_step_q[pick_row].engine;
      sel_a_q      <= pick_a;
      sel_b_q      <= pick_b;
      sel_free_a_q <= row_issued_q[pick_row][pick_partner_a][pick_index];
      sel_free_b_q <= row_issued_q[pick_row][pick_partner_b][pick_index];
      sel_cfg_q    <= row_cfg_q[pick_row];
    end
  end

  // ---------------------------------------------------------------------------
  // Operand read
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] hit_a;
  logic [SLOTS-1:0] hit_b;
  logic             free_a;
  logic             free_b;

  always_comb begin
    issue_a = '0;
    issue_b = '0;
    for (int s = 0; s < SLOTS; s++) begin
      hit_a[s] = slot_used_q[s] && (slot_key_q[s] == key_t'{row: sel_row_q, id: sel_a_q});
      hit_b[s] = slot_used_q[s] && (slot_key_q[s] == key_t'{row: sel_row_q, id: sel_b_q});
      issue_a  = issue_a | (hit_a[s] ? slot_msg_q[s] : spb_msg_t'('0));
      issue_b  = issue_b | (hit_b[s] ? slot_msg_q[s] : spb_msg_t'('0));
    end
  end

  assign free_a = sel_accept && sel_free_a_q;
  assign free_b = sel_accept && sel_free_b_q;

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------
  // A younger row's result waits while the pool is down to the reserve. The
  // oldest row's results always go in: no younger step sits ahead of them in
  // any engine, because engines take rows in order.
  logic [FB_ENGINES-1:0]   wb_allow;
  logic [FB_ENGINES-1:0]   wb_grant;
  logic                    wb_take;
  key_t                    wb_key;
  spb_msg_t                wb_msg;

  always_comb begin
    for (int e = 0; e < FB_ENGINES; e++) begin
      wb_allow[e] = engine_out_valid[e] && (free_count_q != '0)
                    && ((engine_out_key[e].row == row_head_q) || young_result_ok_q);
    end
    wb_grant = wb_allow & (~wb_allow + FB_ENGINES'(1'b1));
    wb_key   = '0;
    wb_msg   = '0;
    for (int e = 0; e < FB_ENGINES; e++) begin
      wb_key = wb_key | (wb_grant[e] ? engine_out_key[e] : key_t'('0));
      wb_msg = wb_msg | (wb_grant[e] ? engine_out_msg[e] : spb_msg_t'('0));
    end
  end

  assign engine_out_ready = wb_grant;
  assign wb_take          = wb_grant != '0;

  // ---------------------------------------------------------------------------
  // Output selection
  // ---------------------------------------------------------------------------
  // V_0 is B_1 and V_(dc-1) is F_(dc-2). A row of degree 2 swaps its inputs.
  logic [ROW_ID_W-1:0]   out_row_q;
  logic [DEG_W-1:0]      out_index_q;
  logic                  out_sel_valid_q;
  logic [ROW_ID_W-1:0]   out_sel_row_q;
  spb_fb_msg_id_t        out_sel_id_q;
  logic                  out_sel_last_q;
  logic                  out_valid_q;
  spb_msg_t              out_msg_q;
  spb_edge_tag_t         out_tag_q;

  logic [DEG_W-1:0]      out_degree;
  spb_fb_msg_id_t        out_id;
  logic                  out_last;
  logic                  out_found;
  logic                  out_load;
  logic                  out_sel_advance;
  logic                  out_next;

  assign out_degree = row_edges_q[out_row_q];
  assign out_last   = out_index_q == out_degree - DEG_ONE;

  always_comb begin
    if (out_degree == DEG_TWO) begin
      out_id = '{kind: FB_U, index: (out_index_q == '0) ? INDEX_ONE : '0};
    end else if (out_index_q == '0) begin
      out_id = '{kind: FB_B, index: INDEX_ONE};
    end else if (out_last) begin
      out_id = '{kind: FB_F, index: out_degree - DEG_TWO};
    end else begin
      out_id = '{kind: FB_V, index: out_index_q};
    end
  end

  assign out_found       = row_active_q[out_row_q] && !row_open_q[out_row_q]
                           && ((out_id.kind == FB_U) || row_done_q[out_row_q][out_id.kind][out_id.index]);
  assign out_load        = out_sel_valid_q && (!out_valid_q || out_ready);
  assign out_sel_advance = !out_sel_valid_q || out_load;
  assign out_next        = out_found && out_sel_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_row_q       <= '0;
      out_index_q     <= '0;
      out_sel_valid_q <= 1'b0;
    end else begin
      if (out_sel_advance) begin
        out_sel_valid_q <= out_found;
      end
      if (out_next) begin
        out_index_q <= out_last ? '0 : out_index_q + DEG_ONE;
        if (out_last) begin
          out_row_q <= out_row_q + ROW_ID_W'(1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_next) begin
      out_sel_row_q  <= out_row_q;
      out_sel_id_q   <= out_id;
      out_sel_last_q <= out_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Output read
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0] hit_out;
  spb_msg_t         out_read;

  always_comb begin
    out_read = '0;
    for (int s = 0; s < SLOTS; s++) begin
      hit_out[s] = slot_used_q[s] && (slot_key_q[s] == key_t'{row: out_sel_row_q, id: out_sel_id_q});
      out_read   = out_read | (hit_out[s] ? slot_msg_q[s] : spb_msg_t'('0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_load || (out_valid_q && !out_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_msg_q <= out_read;
      out_tag_q <= tag_mem_q[tag_read_q];
    end
  end

  assign out_valid = out_valid_q;
  assign out_msg   = out_msg_q;
  assign out_tag   = out_tag_q;

  // ---------------------------------------------------------------------------
  // Slot pool
  // ---------------------------------------------------------------------------
  logic [POOL_CNT_W-1:0] free_count_next;

  assign free_count_next = free_count_q - POOL_CNT_W'(in_take) - POOL_CNT_W'(wb_take)
                           + POOL_CNT_W'(free_a) + POOL_CNT_W'(free_b) + POOL_CNT_W'(out_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q  <= '0;
      free_count_q <= SLOT_TOTAL;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if ((in_take && (int'(in_slot) == s)) || (wb_take && (int'(wb_slot) == s))) begin
          slot_used_q[s] <= 1'b1;
        end else if ((free_a && hit_a[s]) || (free_b && hit_b[s]) || (out_load && hit_out[s])) begin
          slot_used_q[s] <= 1'b0;
        end
      end
      free_count_q <= free_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (in_take && (int'(in_slot) == s)) begin
        slot_msg_q[s] <= in_msg;
        slot_key_q[s] <= '{row: in_row, id: '{kind: FB_U, index: in_index}};
      end else if (wb_take && (int'(wb_slot) == s)) begin
        slot_msg_q[s] <= wb_msg;
        slot_key_q[s] <= wb_key;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  logic retire;

  assign retire = out_load && out_sel_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_active_q <= '0;
      row_open_q   <= '0;
      row_held_q   <= '0;
      row_step_q   <= '0;
      row_head_q   <= '0;
      row_tail_q   <= '0;
      row_count_q  <= '0;
      open_valid_q <= 1'b0;
      open_row_q   <= '0;
      row_issued_q <= '0;
      row_done_q   <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        row_held_q[r] <= row_held_q[r]
                         + POOL_CNT_W'(in_take && (int'(in_row) == r))
                         + POOL_CNT_W'(wb_take && (int'(wb_key.row) == r))
                         - POOL_CNT_W'(free_a && (int'(sel_row_q) == r))
                         - POOL_CNT_W'(free_b && (int'(sel_row_q) == r))
                         - POOL_CNT_W'(out_load && (int'(out_sel_row_q) == r));
      end

      // Arrival
      if (in_take) begin
        if (in_new_row) begin
          row_active_q[in_row] <= 1'b1;
          row_issued_q[in_row] <= '0;
          row_done_q[in_row]   <= '0;
          row_tail_q           <= row_tail_q + ROW_ID_W'(1'b1);
        end
        row_open_q[in_row] <= !in_tag.pos_last;
        open_valid_q       <= !in_tag.pos_last;
        open_row_q         <= in_row;
        if (in_close) begin
          row_step_q[in_row] <= in_first_step;
        end
      end

      // Issue
      if (pick) begin
        row_step_q[pick_row] <= row_next_step[pick_row];
        row_issued_q[pick_row][pick_kind][pick_index] <= 1'b1;
      end

      // Write-back
      if (wb_take) begin
        row_done_q[wb_key.row][wb_key.id.kind][wb_key.id.index] <= 1'b1;
      end

      // Retirement
      if (retire) begin
        row_active_q[row_head_q] <= 1'b0;
        row_head_q               <= row_head_q + ROW_ID_W'(1'b1);
      end

      row_count_q <= row_count_q + ROW_CNT_W'(in_take && in_new_row) - ROW_CNT_W'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      row_edges_q[in_row] <= in_index + DEG_ONE;
      if (in_new_row) begin
        row_cfg_q[in_row] <= in_cfg;
      end
      if (in_close) begin
        row_ptr_q[in_row] <= '0;
      end
    end
    if (pick) begin
      row_ptr_q[pick_row] <= row_ptr_q[pick_row] + FB_STEP_W'(1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Edge tags in arrival order
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_q <= '0;
      tag_read_q  <= '0;
      tag_count_q <= '0;
    end else begin
      if (in_take) begin
        tag_write_q <= tag_write_q + TAG_PTR_W'(1'b1);
      end
      if (out_load) begin
        tag_read_q <= tag_read_q + TAG_PTR_W'(1'b1);
      end
      tag_count_q <= tag_count_q + TAG_CNT_W'(in_take) - TAG_CNT_W'(out_load);
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      tag_mem_q[tag_write_q] <= in_tag;
    end
  end

endmodule
