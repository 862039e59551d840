// =============================================================================
// spb_vn_engine.sv : elementary variable node step
// =============================================================================

module spb_vn_engine
  import spb_pkg::*;
#(
  parameter int TAG_BITS = VN_STEP_TAG_W
) (
  input logic clk,
  input logic rst_n,

  input  logic                           in_valid,
  output logic                           in_ready,
  input  spb_msg_t                       in_a,
  input  spb_msg_t                       in_b,
  input  spb_engine_cfg_t                in_cfg,
  input  logic            [TAG_BITS-1:0] in_tag,

  output logic                    out_valid,
  input  logic                    out_ready,
  output spb_msg_t                out_msg,
  output logic     [TAG_BITS-1:0] out_tag
);

  localparam int CELLS = NM_MAX + 1;
  localparam int SLOTS = 2;

  localparam logic [NM_W-1:0] NM_ONE = NM_W'(1);
  localparam logic [NM_W-1:0] NM_TWO = NM_W'(2);

  // ---------------------------------------------------------------------------
  // Output hold
  // ---------------------------------------------------------------------------
  // The engine freezes one cycle after the output is refused. Results are at
  // least n_m cycles apart, so the output register is always empty when the
  // next result is written, and no ready path reaches the pipeline enables.
  logic stall_q;
  logic advance;

  assign advance = !stall_q;

  // ---------------------------------------------------------------------------
  // Step context
  // ---------------------------------------------------------------------------
  spb_entry_t [NM_MAX-1:0] ctx_a_entry_q;
  spb_entry_t [NM_MAX-1:0] ctx_b_entry_q;
  logic [COST_W-1:0]       ctx_a_comp_q;
  logic [COST_W-1:0]       ctx_b_comp_q;
  logic [NM_MAX-1:0]       ctx_b_live_q;
  logic [NM_MAX-1:0]       ctx_b_listed_q;
  logic [NM_W-1:0]         ctx_nm_q;
  logic [COST_W-1:0]       ctx_offset_q;
  logic [TAG_BITS-1:0]     ctx_tag_q;
  logic [NM_W-1:0]         ctx_a_left_q;
  logic [NM_W-1:0]         ctx_pairs_left_q;
  logic                    ctx_first_q;

  logic ctx_busy;
  logic ctx_last;
  logic ctx_feed;
  logic in_accept;

  assign ctx_busy  = ctx_pairs_left_q != '0;
  assign ctx_last  = ctx_pairs_left_q == NM_ONE;
  assign ctx_feed  = ctx_busy && advance;
  assign in_ready  = advance && (!ctx_busy || ctx_last);
  assign in_accept = in_valid && in_ready;

  // ---------------------------------------------------------------------------
  // Pair selection and symbol compare
  // ---------------------------------------------------------------------------
  // Candidates are taken two at a time in listed order: A entries, then B
  // entries. With odd n_m one pair holds the last A entry and the first B
  // entry.
  logic [SLOTS-1:0]             slot_is_a;
  logic [1:0]                   b_used;
  logic                         slot_mixed;
  spb_entry_t [SLOTS-1:0]       slot_entry;
  logic [SLOTS-1:0][NM_MAX-1:0] match;
  logic [SLOTS-1:0][NM_MAX-1:0] look_match_q1;
  logic                         look_mixed_q1;
  logic [NM_MAX-1:0]            listed_late;
  logic [NM_MAX-1:0]            listed_now;
  logic [SLOTS-1:0]             slot_b_listed;
  logic [SLOTS-1:0]             slot_valid;

  assign slot_is_a[0] = ctx_a_left_q != '0;
  assign slot_is_a[1] = ctx_a_left_q[NM_W-1:1] != '0;
  assign slot_mixed   = slot_is_a == 2'b01;

  always_comb begin
    case (slot_is_a)
      2'b11:   b_used = 2'd0;
      2'b01:   b_used = 2'd1;
      default: b_used = 2'd2;
    endcase
  end

  assign slot_entry[0] = slot_is_a[0] ? ctx_a_entry_q[0] : ctx_b_entry_q[0];
  assign slot_entry[1] = slot_is_a[1] ? ctx_a_entry_q[1]
                       : slot_is_a[0] ? ctx_b_entry_q[0]
                       :                ctx_b_entry_q[1];

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      for (int k = 0; k < NM_MAX; k++) begin
        match[j][k] = ctx_busy && slot_is_a[j] && ctx_b_live_q[k] && (ctx_a_entry_q[j].sym == ctx_b_entry_q[k].sym);
      end
    end
  end

  // Matches reach the listed flags one pair late. Only a mixed pair shifts B
  // while A entries are compared, so its matches move down one entry.
  assign listed_late = look_mixed_q1 ? (look_match_q1[0] >> 1) : (look_match_q1[0] | look_match_q1[1]);
  assign listed_now  = ctx_b_listed_q | listed_late;

  assign slot_b_listed[0] = listed_now[0];
  assign slot_b_listed[1] = slot_is_a[0] ? listed_now[0] : listed_now[1];

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      slot_valid[j] = ctx_feed && (slot_is_a[j] || !slot_b_listed[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Context registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_a_left_q     <= '0;
      ctx_pairs_left_q <= '0;
      ctx_first_q      <= 1'b0;
    end else if (in_accept) begin
      ctx_a_left_q     <= in_cfg.nm;
      ctx_pairs_left_q <= in_cfg.nm;
      ctx_first_q      <= 1'b1;
    end else if (ctx_feed) begin
      ctx_a_left_q     <= slot_is_a[1] ? ctx_a_left_q - NM_TWO : '0;
      ctx_pairs_left_q <= ctx_pairs_left_q - NM_ONE;
      ctx_first_q      <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      ctx_a_entry_q  <= in_a.entry;
      ctx_b_entry_q  <= in_b.entry;
      ctx_a_comp_q   <= in_a.comp;
      ctx_b_comp_q   <= in_b.comp;
      ctx_nm_q       <= in_cfg.nm;
      ctx_offset_q   <= in_cfg.offset;
      ctx_tag_q      <= in_tag;
      ctx_b_listed_q <= '0;
      for (int k = 0; k < NM_MAX; k++) begin
        ctx_b_live_q[k] <= k < int'(in_cfg.nm);
      end
    end else if (ctx_feed) begin
      ctx_a_entry_q <= ctx_a_entry_q >> (2 * ENTRY_W);
      case (b_used)
        2'd0: begin
          ctx_b_entry_q  <= ctx_b_entry_q;
          ctx_b_listed_q <= listed_now;
        end
        2'd1: begin
          ctx_b_entry_q  <= ctx_b_entry_q >> ENTRY_W;
          ctx_b_listed_q <= listed_now >> 1;
        end
        default: begin
          ctx_b_entry_q  <= ctx_b_entry_q >> (2 * ENTRY_W);
          ctx_b_listed_q <= listed_now >> 2;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: compare results
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0]             look_is_a_q1;
  logic [SLOTS-1:0]             look_valid_q1;
  spb_entry_t [SLOTS-1:0]       look_entry_q1;
  logic [COST_W-1:0]            look_a_comp_q1;
  logic [COST_W-1:0]            look_b_comp_q1;
  logic                         look_first_q1;
  logic                         look_last_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_match_q1 <= '0;
      look_is_a_q1  <= '0;
      look_valid_q1 <= '0;
      look_mixed_q1 <= 1'b0;
      look_first_q1 <= 1'b0;
      look_last_q1  <= 1'b0;
    end else if (advance) begin
      look_match_q1 <= match;
      look_is_a_q1  <= slot_is_a;
      look_valid_q1 <= slot_valid;
      look_mixed_q1 <= ctx_feed && slot_mixed;
      look_first_q1 <= ctx_feed && ctx_first_q;
      look_last_q1  <= ctx_feed && ctx_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      look_entry_q1  <= slot_entry;
      look_a_comp_q1 <= ctx_a_comp_q;
      look_b_comp_q1 <= ctx_b_comp_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Matched costs
  // ---------------------------------------------------------------------------
  // The B costs are read from the context one cycle after the compare. Only a
  // mixed pair has shifted B in between, by one entry, and the entry it
  // shifted out is the B candidate of that pair.
  logic [NM_MAX-1:0]            aligned_match;
  logic [SLOTS-1:0]             hit;
  logic [SLOTS-1:0][COST_W-1:0] found_cost;
  spb_cand_operand_t [SLOTS-1:0] look_operand;

  assign aligned_match = look_mixed_q1 ? (look_match_q1[0] >> 1) : look_match_q1[0];

  always_comb begin
    found_cost[0] = (look_mixed_q1 && look_match_q1[0][0]) ? look_entry_q1[1].cost : '0;
    found_cost[1] = '0;
    for (int k = 0; k < NM_MAX; k++) begin
      found_cost[0] |= aligned_match[k] ? ctx_b_entry_q[k].cost : '0;
      found_cost[1] |= look_match_q1[1][k] ? ctx_b_entry_q[k].cost : '0;
    end

    for (int j = 0; j < SLOTS; j++) begin
      hit[j] = |look_match_q1[j];

      look_operand[j].sym = look_entry_q1[j].sym;
      if (look_is_a_q1[j]) begin
        look_operand[j].valid    = look_valid_q1[j];
        look_operand[j].base     = look_entry_q1[j].cost;
        look_operand[j].other    = found_cost[j];
        look_operand[j].use_comp = !hit[j];
      end else begin
        look_operand[j].valid    = look_valid_q1[j];
        look_operand[j].base     = look_a_comp_q1;
        look_operand[j].other    = look_entry_q1[j].cost;
        look_operand[j].use_comp = 1'b0;
      end
    end

    // The B entry of a mixed pair also drops on a match in its own pair
    if (look_mixed_q1 && look_match_q1[0][0]) begin
      look_operand[1].valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: operands
  // ---------------------------------------------------------------------------
  spb_cand_operand_t [SLOTS-1:0] op_operand_q2;
  logic [COST_W-1:0]             op_b_comp_q2;
  logic                          op_first_q2;
  logic                          op_last_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_operand_q2 <= '0;
      op_first_q2   <= 1'b0;
      op_last_q2    <= 1'b0;
    end else if (advance) begin
      op_operand_q2 <= look_operand;
      op_first_q2   <= look_first_q1;
      op_last_q2    <= look_last_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      op_b_comp_q2 <= look_b_comp_q1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: candidate costs
  // ---------------------------------------------------------------------------
  spb_cand_t [SLOTS-1:0] cost_cand;
  spb_cand_t [SLOTS-1:0] cost_cand_q3;
  logic              cost_first_q3;
  logic              cost_last_q3;

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      cost_cand[j].valid = op_operand_q2[j].valid;
      cost_cand[j].sym   = op_operand_q2[j].sym;
      cost_cand[j].cost  = SUM_W'(op_operand_q2[j].base)
                         + SUM_W'(op_operand_q2[j].use_comp ? op_b_comp_q2
                                                            : op_operand_q2[j].other);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_cand_q3  <= '0;
      cost_first_q3 <= 1'b0;
      cost_last_q3  <= 1'b0;
    end else if (advance) begin
      cost_cand_q3  <= cost_cand;
      cost_first_q3 <= op_first_q2;
      cost_last_q3  <= op_last_q2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: pair order
  // ---------------------------------------------------------------------------
  // The second candidate goes first only on a strictly lower cost, so equal
  // costs keep their listed order.
  logic  pair_swap;
  spb_cand_t pair_low_q4;
  spb_cand_t pair_high_q4;
  logic  pair_first_q4;
  logic  pair_last_q4;

  assign pair_swap = cost_cand_q3[1].valid && (!cost_cand_q3[0].valid || cost_cand_q3[1].cost < cost_cand_q3[0].cost);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_low_q4   <= '0;
      pair_high_q4  <= '0;
      pair_first_q4 <= 1'b0;
      pair_last_q4  <= 1'b0;
    end else if (advance) begin
      pair_low_q4   <= pair_swap ? cost_cand_q3[1] : cost_cand_q3[0];
      pair_high_q4  <= pair_swap ? cost_cand_q3[0] : cost_cand_q3[1];
      pair_first_q4 <= cost_first_q3;
      pair_last_q4  <= cost_last_q3;
    end
  end

  // ---------------------------------------------------------------------------
  // Sorter insert
  // ---------------------------------------------------------------------------
  // Each cell compares itself with both new candidates. A candidate goes after
  // every cell of lower or equal cost, so the list stays stable. Cells pushed
  // past the last one are dropped, which keeps the best n_m + 1 candidates.
  logic [CELLS-1:0]             cell_valid_q;
  logic [CELLS-1:0][SUM_W-1:0]  cell_cost_q;
  logic [CELLS-1:0][SYM_W-1:0]  cell_sym_q;

  logic [CELLS-1:0]             cell_held;
  logic [CELLS-1:0]             before_low;
  logic [CELLS-1:0]             before_high;
  logic [CELLS-1:0]             cell_valid_next;
  logic [CELLS-1:0][SUM_W-1:0]  cell_cost_next;
  logic [CELLS-1:0][SYM_W-1:0]  cell_sym_next;

  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      cell_held[i]   = cell_valid_q[i] && !pair_first_q4;
      before_low[i]  = !pair_low_q4.valid
                    || (cell_held[i] && cell_cost_q[i] <= pair_low_q4.cost);
      before_high[i] = !pair_high_q4.valid
                    || (cell_held[i] && cell_cost_q[i] <= pair_high_q4.cost);
    end

    for (int i = 0; i < CELLS; i++) begin
      if (before_low[i]) begin
        cell_valid_next[i] = cell_held[i];
        cell_cost_next[i]  = cell_cost_q[i];
        cell_sym_next[i]   = cell_sym_q[i];
      end else if (i == 0 || before_low[(i==0)?0 : i-1]) begin
        cell_valid_next[i] = 1'b1;
        cell_cost_next[i]  = pair_low_q4.cost;
        cell_sym_next[i]   = pair_low_q4.sym;
      end else if (before_high[(i==0)?0 : i-1]) begin
        cell_valid_next[i] = cell_held[(i == 0) ? 0 : i-1];
        cell_cost_next[i]  = cell_cost_q[(i == 0) ? 0 : i-1];
        cell_sym_next[i]   = cell_sym_q[(i == 0) ? 0 : i-1];
      end else if (i == 1 || before_high[(i<2)?0 : i-2]) begin
        cell_valid_next[i] = 1'b1;
        cell_cost_next[i]  = pair_high_q4.cost;
        cell_sym_next[i]   = pair_high_q4.sym;
      end else begin
        cell_valid_next[i] = cell_held[(i < 2) ? 0 : i-2];
        cell_cost_next[i]  = cell_cost_q[(i < 2) ? 0 : i-2];
        cell_sym_next[i]   = cell_sym_q[(i < 2) ? 0 : i-2];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_q <= '0;
    end else if (advance) begin
      cell_valid_q <= cell_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      cell_cost_q <= cell_cost_next;
      cell_sym_q  <= cell_sym_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Step fields
  // ---------------------------------------------------------------------------
  // The context keeps a step until its last pair, at least NM_MIN - 1 cycles
  // after the first, so the sorter copies the step fields from it when the
  // first pair arrives.
  logic [NM_W-1:0]     step_nm_q;
  logic [COST_W-1:0]   step_offset_q;
  logic [SUM_W-1:0]    step_comp_sum_q;
  logic [TAG_BITS-1:0] step_tag_q;
  logic                step_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_done_q <= 1'b0;
    end else if (advance) begin
      step_done_q <= pair_last_q4;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && pair_first_q4) begin
      step_nm_q       <= ctx_nm_q;
      step_offset_q   <= ctx_offset_q;
      step_comp_sum_q <= SUM_W'(ctx_a_comp_q) + SUM_W'(ctx_b_comp_q);
      step_tag_q      <= ctx_tag_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  spb_entry_t [NM_MAX-1:0] norm_entry;
  logic [SUM_W-1:0]        norm_next;
  logic [SUM_W-1:0]        norm_diff [NM_MAX];

  always_comb begin
    for (int k = 0; k < NM_MAX; k++) begin
      norm_diff[k]        = cell_cost_q[k] - cell_cost_q[0];
      norm_entry[k].sym   = cell_sym_q[k];
      norm_entry[k].cost  = norm_diff[k][SUM_W-1] ? COST_W'(COST_MAX)
                                                  : norm_diff[k][COST_W-1:0];
    end
  end

  assign norm_next = cell_valid_q[step_nm_q] ? cell_cost_q[step_nm_q] : step_comp_sum_q;

  // ---------------------------------------------------------------------------
  // Output register and compensation
  // ---------------------------------------------------------------------------
  // Entries and tag are written when the sorter is done, the compensation one
  // cycle later, and the result is valid after that.
  logic [SUM_W-1:0]   comp_spread_q;
  logic [COST_W-1:0]  comp_offset_q;
  logic               comp_pending_q;
  logic [SUM_W:0]     comp_sum;
  logic               out_pop;

  assign comp_sum = (SUM_W+1)'(comp_spread_q) + (SUM_W+1)'(comp_offset_q);
  assign out_pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_pending_q <= 1'b0;
      out_valid      <= 1'b0;
      stall_q        <= 1'b0;
    end else begin
      if (advance) begin
        comp_pending_q <= step_done_q;
      end
      if (advance && comp_pending_q) begin
        out_valid <= 1'b1;
      end else if (out_pop) begin
        out_valid <= 1'b0;
      end
      stall_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && step_done_q) begin
      out_msg.entry <= norm_entry;
      out_tag       <= step_tag_q;
      comp_spread_q <= norm_next - cell_cost_q[0];
      comp_offset_q <= step_offset_q;
    end
    if (advance && comp_pending_q) begin
      out_msg.comp <= (comp_sum[SUM_W:COST_W] != '0) ? COST_W'(COST_MAX) : comp_sum[COST_W-1:0];
    end
  end

endmodule
