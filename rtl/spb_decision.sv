// =============================================================================
// spb_decision.sv : decision symbol of one edge
// =============================================================================

module spb_decision
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic            in_valid,
  output logic            in_ready,
  input  spb_msg_t        in_u,
  input  spb_msg_t        in_c2v,
  input  spb_engine_cfg_t in_cfg,
  input  spb_edge_tag_t   in_tag,

  output logic                      out_valid,
  input  logic                      out_ready,
  output logic          [SYM_W-1:0] out_sym,
  output spb_edge_tag_t             out_tag
);

  localparam int SLOTS = 8;
  localparam int CHUNKS = NM_MAX / SLOTS;
  localparam int CHUNK_W = $clog2(CHUNKS);

  localparam logic [NM_W-1:0] NM_SLOTS = NM_W'(SLOTS);

  typedef struct packed {
    logic [SYM_W-1:0]    sym;
    spb_edge_tag_t       tag;
  } result_t;

  // Candidate y follows x in listed order, so it wins only on a lower cost
  function automatic spb_cand_t pick(spb_cand_t x, spb_cand_t y);
    return (y.valid && (!x.valid || y.cost < x.cost)) ? y : x;
  endfunction

  // Candidate and operand fields without their valid bits
  typedef struct packed {
    logic [SYM_W-1:0] sym;
    logic [SUM_W-1:0] cost;
  } cand_data_t;

  typedef struct packed {
    logic [SYM_W-1:0]  sym;
    logic [COST_W-1:0] base;
    logic [COST_W-1:0] other;
    logic              use_comp;
  } operand_data_t;

  function automatic spb_cand_t cand_of(logic valid, cand_data_t data);
    return '{valid: valid, sym: data.sym, cost: data.cost};
  endfunction

  // ---------------------------------------------------------------------------
  // Output buffer status
  // ---------------------------------------------------------------------------
  logic [1:0] out_count_q;
  logic       advance;

  assign advance = !out_count_q[1];

  // ---------------------------------------------------------------------------
  // Edge context
  // ---------------------------------------------------------------------------
  // Each cycle looks up the next eight U entries in C2V and takes the C2V
  // entries of the same indices.
  spb_entry_t [NM_MAX-1:0] ctx_u_entry_q;
  spb_entry_t [NM_MAX-1:0] ctx_c_entry_q;
  logic [COST_W-1:0]       ctx_u_comp_q;
  logic [COST_W-1:0]       ctx_c_comp_q;
  logic [NM_MAX-1:0]       ctx_c_live_q;
  spb_edge_tag_t           ctx_tag_q;
  logic [NM_W-1:0]         ctx_left_q;
  logic [CHUNK_W-1:0]      ctx_chunk_q;
  logic                    ctx_first_q;

  logic ctx_busy;
  logic ctx_last;
  logic ctx_feed;
  logic in_accept;

  assign ctx_busy  = ctx_left_q != '0;
  assign ctx_last  = ctx_left_q <= NM_SLOTS;
  assign ctx_feed  = ctx_busy && advance;
  assign in_ready  = advance && (!ctx_busy || ctx_last);
  assign in_accept = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_left_q  <= '0;
      ctx_chunk_q <= '0;
      ctx_first_q <= 1'b0;
    end else if (in_accept) begin
      ctx_left_q  <= in_cfg.nm;
      ctx_chunk_q <= '0;
      ctx_first_q <= 1'b1;
    end else if (ctx_feed) begin
      ctx_left_q  <= ctx_last ? '0 : ctx_left_q - NM_SLOTS;
      ctx_chunk_q <= ctx_chunk_q + 1'b1;
      ctx_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      ctx_u_entry_q <= in_u.entry;
      ctx_c_entry_q <= in_c2v.entry;
      ctx_u_comp_q  <= in_u.comp;
      ctx_c_comp_q  <= in_c2v.comp;
      ctx_tag_q     <= in_tag;
      for (int k = 0; k < NM_MAX; k++) begin
        ctx_c_live_q[k] <= k < int'(in_cfg.nm);
      end
    end else if (ctx_feed) begin
      ctx_u_entry_q <= ctx_u_entry_q >> (SLOTS * ENTRY_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Symbol compare
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0]             slot_live;
  logic [SLOTS-1:0][NM_MAX-1:0] match;
  spb_entry_t [SLOTS-1:0]       c_chunk;

  always_comb begin
    c_chunk = ctx_c_entry_q[SLOTS-1:0];
    for (int c = 1; c < CHUNKS; c++) begin
      if (int'(ctx_chunk_q) == c) begin
        c_chunk = ctx_c_entry_q[c*SLOTS+:SLOTS];
      end
    end

    for (int i = 0; i < SLOTS; i++) begin
      slot_live[i] = ctx_feed && (i < int'(ctx_left_q));
      for (int k = 0; k < NM_MAX; k++) begin
        match[i][k] = ctx_c_live_q[k] && (ctx_u_entry_q[i].sym == ctx_c_entry_q[k].sym);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: compare results
  // ---------------------------------------------------------------------------
  // The C2V costs are copied beside the match bits, because the next edge can
  // load the context while the last chunk of this one is still in stage 1.
  logic [SLOTS-1:0][NM_MAX-1:0]  look_match_q1;
  logic [SLOTS-1:0]              look_live_q1;
  spb_entry_t [SLOTS-1:0]        look_u_entry_q1;
  spb_entry_t [SLOTS-1:0]        look_c_entry_q1;
  logic [NM_MAX-1:0][COST_W-1:0] look_c_cost_q1;
  logic [COST_W-1:0]             look_u_comp_q1;
  logic [COST_W-1:0]             look_c_comp_q1;
  logic                          look_first_q1;
  logic                          look_last_q1;
  spb_edge_tag_t                 look_tag_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_live_q1  <= '0;
      look_first_q1 <= 1'b0;
      look_last_q1  <= 1'b0;
    end else if (advance) begin
      look_live_q1  <= slot_live;
      look_first_q1 <= ctx_feed && ctx_first_q;
      look_last_q1  <= ctx_feed && ctx_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      look_u_comp_q1 <= ctx_u_comp_q;
      look_c_comp_q1 <= ctx_c_comp_q;
    end
    if (advance && ctx_feed) begin
      look_match_q1   <= match;
      look_u_entry_q1 <= ctx_u_entry_q[SLOTS-1:0];
      look_c_entry_q1 <= c_chunk;
      for (int k = 0; k < NM_MAX; k++) begin
        look_c_cost_q1[k] <= ctx_c_entry_q[k].cost;
      end
    end
    if (advance && ctx_feed && ctx_last) begin
      look_tag_q1 <= ctx_tag_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Matched costs
  // ---------------------------------------------------------------------------
  // A C2V entry whose symbol U also lists is kept: its cost is never below
  // that of the U candidate of the same symbol, which comes first in listed
  // order, so it cannot change the decision.
  logic [SLOTS-1:0]              hit;
  logic [SLOTS-1:0][COST_W-1:0]  found_cost;
  operand_data_t [SLOTS-1:0]     u_operand;
  cand_data_t [SLOTS-1:0]        c_operand;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      found_cost[i] = '0;
      for (int k = 0; k < NM_MAX; k++) begin
        found_cost[i] |= look_match_q1[i][k] ? look_c_cost_q1[k] : '0;
      end
      hit[i] = |look_match_q1[i];

      u_operand[i].sym      = look_u_entry_q1[i].sym;
      u_operand[i].base     = look_u_entry_q1[i].cost;
      u_operand[i].other    = found_cost[i];
      u_operand[i].use_comp = !hit[i];

      c_operand[i].sym   = look_c_entry_q1[i].sym;
      c_operand[i].cost  = SUM_W'(look_c_entry_q1[i].cost);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: operands
  // ---------------------------------------------------------------------------
  // From here on only the valid bits are reset. The costs and symbols of an
  // invalid candidate are never chosen, and leaving them out of the reset
  // keeps the reset net small.
  logic [SLOTS-1:0]         op_valid_q2;
  operand_data_t [SLOTS-1:0] op_u_q2;
  cand_data_t [SLOTS-1:0]   op_c_q2;
  logic [COST_W-1:0]        op_u_comp_q2;
  logic [COST_W-1:0]        op_c_comp_q2;
  logic                     op_first_q2;
  logic                     op_last_q2;
  spb_edge_tag_t            op_tag_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q2 <= '0;
      op_first_q2 <= 1'b0;
      op_last_q2  <= 1'b0;
    end else if (advance) begin
      op_valid_q2 <= look_live_q1;
      op_first_q2 <= look_first_q1;
      op_last_q2  <= look_last_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < SLOTS; i++) begin
        op_u_q2[i] <= u_operand[i];
        op_c_q2[i] <= c_operand[i];
      end
      op_u_comp_q2 <= look_u_comp_q1;
      op_c_comp_q2 <= look_c_comp_q1;
    end
    if (advance && look_last_q1) begin
      op_tag_q2 <= look_tag_q1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: candidate costs
  // ---------------------------------------------------------------------------
  cand_data_t [SLOTS-1:0] cost_u;
  cand_data_t [SLOTS-1:0] cost_c;
  logic [SLOTS-1:0]       cost_valid_q3;
  cand_data_t [SLOTS-1:0] cost_u_q3;
  cand_data_t [SLOTS-1:0] cost_c_q3;
  logic                   cost_first_q3;
  logic                   cost_last_q3;
  spb_edge_tag_t          cost_tag_q3;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      cost_u[i].sym  = op_u_q2[i].sym;
      cost_u[i].cost = SUM_W'(op_u_q2[i].base)
                     + SUM_W'(op_u_q2[i].use_comp ? op_c_comp_q2 : op_u_q2[i].other);

      cost_c[i].sym  = op_c_q2[i].sym;
      cost_c[i].cost = SUM_W'(op_u_comp_q2) + op_c_q2[i].cost;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_valid_q3 <= '0;
      cost_first_q3 <= 1'b0;
      cost_last_q3  <= 1'b0;
    end else if (advance) begin
      cost_valid_q3 <= op_valid_q2;
      cost_first_q3 <= op_first_q2;
      cost_last_q3  <= op_last_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      cost_u_q3 <= cost_u;
      cost_c_q3 <= cost_c;
    end
    if (advance && op_last_q2) begin
      cost_tag_q3 <= op_tag_q2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 to 6: minimum trees
  // ---------------------------------------------------------------------------
  spb_cand_t [3:0]      tree_u4;
  spb_cand_t [3:0]      tree_c4;
  spb_cand_t [1:0]      tree_u5;
  spb_cand_t [1:0]      tree_c5;
  spb_cand_t            tree_u6;
  spb_cand_t            tree_c6;
  logic [3:0]           tree_u_valid_q4;
  logic [3:0]           tree_c_valid_q4;
  cand_data_t [3:0]     tree_u_q4;
  cand_data_t [3:0]     tree_c_q4;
  logic [1:0]           tree_u_valid_q5;
  logic [1:0]           tree_c_valid_q5;
  cand_data_t [1:0]     tree_u_q5;
  cand_data_t [1:0]     tree_c_q5;
  logic                 tree_u_valid_q6;
  logic                 tree_c_valid_q6;
  cand_data_t           tree_u_q6;
  cand_data_t           tree_c_q6;
  logic [6:4]           tree_first_q;
  logic [6:4]           tree_last_q;
  spb_edge_tag_t        tree_tag_q4;
  spb_edge_tag_t        tree_tag_q5;
  spb_edge_tag_t        tree_tag_q6;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      tree_u4[i] = pick(cand_of(cost_valid_q3[2*i], cost_u_q3[2*i]),
                        cand_of(cost_valid_q3[2*i+1], cost_u_q3[2*i+1]));
      tree_c4[i] = pick(cand_of(cost_valid_q3[2*i], cost_c_q3[2*i]),
                        cand_of(cost_valid_q3[2*i+1], cost_c_q3[2*i+1]));
    end
    for (int i = 0; i < 2; i++) begin
      tree_u5[i] = pick(cand_of(tree_u_valid_q4[2*i], tree_u_q4[2*i]),
                        cand_of(tree_u_valid_q4[2*i+1], tree_u_q4[2*i+1]));
      tree_c5[i] = pick(cand_of(tree_c_valid_q4[2*i], tree_c_q4[2*i]),
                        cand_of(tree_c_valid_q4[2*i+1], tree_c_q4[2*i+1]));
    end
    tree_u6 = pick(cand_of(tree_u_valid_q5[0], tree_u_q5[0]), cand_of(tree_u_valid_q5[1], tree_u_q5[1]));
    tree_c6 = pick(cand_of(tree_c_valid_q5[0], tree_c_q5[0]), cand_of(tree_c_valid_q5[1], tree_c_q5[1]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_u_valid_q4 <= '0;
      tree_c_valid_q4 <= '0;
      tree_u_valid_q5 <= '0;
      tree_c_valid_q5 <= '0;
      tree_u_valid_q6 <= 1'b0;
      tree_c_valid_q6 <= 1'b0;
      tree_first_q    <= '0;
      tree_last_q     <= '0;
    end else if (advance) begin
      for (int i = 0; i < 4; i++) begin
        tree_u_valid_q4[i] <= tree_u4[i].valid;
        tree_c_valid_q4[i] <= tree_c4[i].valid;
      end
      for (int i = 0; i < 2; i++) begin
        tree_u_valid_q5[i] <= tree_u5[i].valid;
        tree_c_valid_q5[i] <= tree_c5[i].valid;
      end
      tree_u_valid_q6 <= tree_u6.valid;
      tree_c_valid_q6 <= tree_c6.valid;
      tree_first_q    <= {tree_first_q[5:4], cost_first_q3};
      tree_last_q     <= {tree_last_q[5:4], cost_last_q3};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int i = 0; i < 4; i++) begin
        tree_u_q4[i] <= '{sym: tree_u4[i].sym, cost: tree_u4[i].cost};
        tree_c_q4[i] <= '{sym: tree_c4[i].sym, cost: tree_c4[i].cost};
      end
      for (int i = 0; i < 2; i++) begin
        tree_u_q5[i] <= '{sym: tree_u5[i].sym, cost: tree_u5[i].cost};
        tree_c_q5[i] <= '{sym: tree_c5[i].sym, cost: tree_c5[i].cost};
      end
      tree_u_q6 <= '{sym: tree_u6.sym, cost: tree_u6.cost};
      tree_c_q6 <= '{sym: tree_c6.sym, cost: tree_c6.cost};
    end
    if (advance && cost_last_q3) begin
      tree_tag_q4 <= cost_tag_q3;
    end
    if (advance && tree_last_q[4]) begin
      tree_tag_q5 <= tree_tag_q4;
    end
    if (advance && tree_last_q[5]) begin
      tree_tag_q6 <= tree_tag_q5;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: best over the chunks
  // ---------------------------------------------------------------------------
  spb_cand_t     chunk_u;
  spb_cand_t     chunk_c;
  spb_cand_t     best_u;
  spb_cand_t     best_c;
  logic          best_u_valid_q;
  logic          best_c_valid_q;
  cand_data_t    best_u_q;
  cand_data_t    best_c_q;
  spb_cand_t     final_u_q7;
  spb_cand_t     final_c_q7;
  logic          final_valid_q7;
  spb_edge_tag_t final_tag_q7;

  assign chunk_u = cand_of(tree_u_valid_q6, tree_u_q6);
  assign chunk_c = cand_of(tree_c_valid_q6, tree_c_q6);
  assign best_u  = tree_first_q[6] ? chunk_u : pick(cand_of(best_u_valid_q, best_u_q), chunk_u);
  assign best_c  = tree_first_q[6] ? chunk_c : pick(cand_of(best_c_valid_q, best_c_q), chunk_c);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_u_valid_q <= 1'b0;
      best_c_valid_q <= 1'b0;
      final_valid_q7 <= 1'b0;
    end else if (advance) begin
      best_u_valid_q <= best_u.valid;
      best_c_valid_q <= best_c.valid;
      final_valid_q7 <= tree_last_q[6];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      best_u_q <= '{sym: best_u.sym, cost: best_u.cost};
      best_c_q <= '{sym: best_c.sym, cost: best_c.cost};
    end
    if (advance && tree_last_q[6]) begin
      final_u_q7   <= best_u;
      final_c_q7   <= best_c;
      final_tag_q7 <= tree_tag_q6;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: U candidates against C2V candidates
  // ---------------------------------------------------------------------------
  logic    c2v_wins;
  result_t result;

  assign c2v_wins   = final_c_q7.valid
                   && (!final_u_q7.valid || final_c_q7.cost < final_u_q7.cost);
  assign result.sym = c2v_wins ? final_c_q7.sym : final_u_q7.sym;
  assign result.tag = final_tag_q7;

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  result_t out_entry_q [2];
  logic    out_head_q;
  logic    out_push;
  logic    out_pop;
  logic    out_write_index;

  assign out_push        = final_valid_q7 && advance;
  assign out_valid       = out_count_q != '0;
  assign out_pop         = out_valid && out_ready;
  assign out_write_index = out_head_q ^ out_count_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
    end else begin
      out_count_q <= out_count_q + 2'(out_push) - 2'(out_pop);
      if (out_pop) begin
        out_head_q <= !out_head_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_entry_q[out_write_index] <= result;
    end
  end

  assign out_sym = out_entry_q[out_head_q].sym;
  assign out_tag = out_entry_q[out_head_q].tag;

endmodule
