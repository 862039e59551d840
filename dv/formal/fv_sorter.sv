// =============================================================================
// fv_sorter.sv : one sorter context fed valid messages at n_m = 8
// =============================================================================

// Operands are free valid messages over GF(64) at n_m = 8 with costs up to
// 15, the budget anywhere from n_m to 2.n_m and the offset free. With
// SATURATE the symbols are those of GF(256) and the costs run up to
// COST_MAX, so sums of two costs saturate too.
module fv_sorter
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input  logic                clk,
  input  logic                load_valid,
  input  spb_msg_t            load_a,
  input  spb_msg_t            load_b,
  input  logic [NM_W-1:0]     load_nm,
  input  logic [BUDGET_W-1:0] load_budget,
  input  logic [COST_W-1:0]   load_offset,
  input  logic                result_ready
);

  localparam int TAG_BITS  = 2;
  localparam int FV_NM     = 8;
`ifdef SATURATE
  localparam int COST_TOP  = COST_MAX;
  localparam int SYM_LIMIT = 256;
`else
  localparam int COST_TOP  = 15;
  localparam int SYM_LIMIT = 64;
`endif

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic start_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  assign rst_n = !start_q;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                load_ready;
  logic                result_valid;
  spb_msg_t            result_msg;
  logic [TAG_BITS-1:0] result_tag;

  spb_ecn_sorter #(
    .TAG_BITS (TAG_BITS)
  ) u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .load_valid       (load_valid),
    .load_ready       (load_ready),
    .load_ready_ahead (),
    .load_a           (load_a),
    .load_b           (load_b),
    .load_nm          (load_nm),
    .load_budget      (load_budget),
    .load_offset      (load_offset),
    .load_tag         ('0),
    .result_valid     (result_valid),
    .result_ready     (result_ready),
    .result_msg       (result_msg),
    .result_tag       (result_tag)
  );

  // ---------------------------------------------------------------------------
  // Valid operands
  // ---------------------------------------------------------------------------
  // Over the first n_m entries: costs in order from 0, symbols distinct and
  // in the field, compensation no better than the last entry.
  function automatic logic message_ok(input spb_msg_t msg);
    logic ok;
    ok = msg.entry[0].cost == '0 && msg.comp >= msg.entry[FV_NM-1].cost
      && int'(msg.comp) <= COST_TOP;
    for (int k = 0; k < FV_NM; k++) begin
      if (int'(msg.entry[k].sym) >= SYM_LIMIT || int'(msg.entry[k].cost) > COST_TOP) begin
        ok = 1'b0;
      end
      if (k > 0 && msg.entry[k].cost < msg.entry[k - 1].cost) begin
        ok = 1'b0;
      end
      for (int l = k + 1; l < FV_NM; l++) begin
        if (msg.entry[k].sym == msg.entry[l].sym) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  logic load_ok;

  assign load_ok = !load_valid
                || (int'(load_nm) == FV_NM
                    && int'(load_budget) >= FV_NM && int'(load_budget) <= 2 * FV_NM
                    && message_ok(load_a) && message_ok(load_b));

  m_load_ok: assume property (@(posedge clk) load_ok);

  // Held while waiting
  logic                wait_q;
  spb_msg_t            a_q;
  spb_msg_t            b_q;
  logic [BUDGET_W-1:0] budget_q;
  logic [COST_W-1:0]   offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= load_valid && !load_ready;
    end
  end

  always_ff @(posedge clk) begin
    a_q      <= load_a;
    b_q      <= load_b;
    budget_q <= load_budget;
    offset_q <= load_offset;
  end

  m_load_held: assume property (@(posedge clk)
    !wait_q || (load_valid && load_a == a_q && load_b == b_q && load_budget == budget_q
                && load_offset == offset_q));

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  // Every register that holds an n_m holds 8 once loaded.
  logic nm_held;

  assign nm_held = (!u_dut.busy_q || int'(u_dut.nm_q) == FV_NM)
                && (!u_dut.pop_valid_q1 || int'(u_dut.pop_nm_q1) == FV_NM)
                && (!u_dut.dup_valid_q2 || int'(u_dut.dup_nm_q2) == FV_NM);

  fv_nm_held: assert property (@(posedge clk) !rst_n || nm_held);

  // Steps in flight and the n_m queue of the result checker. A step counts
  // from its load, through collection, to the result register.
  logic       flight_held;
  logic       step_pending;
  logic [1:0] steps_held;

  always_comb begin
    step_pending = (u_dut.busy_q && u_dut.fresh_q) || (u_dut.pop_valid_q1 && u_dut.pop_first_q1)
                || (u_dut.dup_valid_q2 && u_dut.dup_first_q2);
    steps_held   = 2'(u_dut.result_valid_q) + 2'(u_dut.collect_done_q) + 2'(u_dut.collect_active_q)
                 + 2'(step_pending);
    flight_held  = u_dut.flight_q <= 2'd2
               && u_dut.flight_q == steps_held
               && (u_dut.u_ecn_sorter_out_checker.nm_write_q ^ u_dut.u_ecn_sorter_out_checker.nm_read_q)
                  == u_dut.flight_q[0]
               && (u_dut.flight_q == '0
                   || int'(u_dut.u_ecn_sorter_out_checker.nm_queue_q[u_dut.u_ecn_sorter_out_checker.nm_read_q]) == FV_NM)
               && (u_dut.flight_q != 2'd2
                   || int'(u_dut.u_ecn_sorter_out_checker.nm_queue_q[!u_dut.u_ecn_sorter_out_checker.nm_read_q]) == FV_NM)
               && (!u_dut.result_valid_q || u_dut.flight_q != '0);
  end

  fv_flight_held: assert property (@(posedge clk) !rst_n || flight_held);

  // Collected entries: costs in order up to the compensation, symbols
  // distinct, and the fill above them rising and apart from them.
  logic [COST_W:0] collect_top;
  logic            collect_ok;

  always_comb begin
    int count;
    count       = int'(u_dut.collect_count_q);
    collect_top = (count == 0) ? '0 : {1'b0, u_dut.collect_cost_q[(count + ECN_CELLS - 1) % ECN_CELLS]};
    collect_ok  = !(u_dut.collect_active_q || u_dut.collect_done_q)
               || (count >= 1 && count <= FV_NM
                   && {1'b0, u_dut.collect_comp_q} >= collect_top
                   && u_dut.collect_last_q >= (SUM_W + 1)'(collect_top)
                   && !(u_dut.collect_active_q && u_dut.collect_done_q)
                   && !(u_dut.collect_active_q && count == FV_NM));
    for (int k = 0; k < FV_NM; k++) begin
      if (k + 1 < count && u_dut.collect_cost_q[k + 1] < u_dut.collect_cost_q[k]) begin
        collect_ok = 1'b0;
      end
      if (k >= count && k + 1 < FV_NM && u_dut.collect_sym_q[k + 1] <= u_dut.collect_sym_q[k]) begin
        collect_ok = 1'b0;
      end
      for (int l = 0; l < FV_NM; l++) begin
        if (l < k && k < count && u_dut.collect_sym_q[k] == u_dut.collect_sym_q[l]) begin
          collect_ok = 1'b0;
        end
        if (k >= count && l < count && u_dut.collect_sym_q[k] == u_dut.collect_sym_q[l]) begin
          collect_ok = 1'b0;
        end
      end
    end
    if (!(u_dut.collect_active_q || u_dut.collect_done_q)) begin
      collect_ok = 1'b1;
    end
  end

  fv_collect_ok: assert property (@(posedge clk) !rst_n || collect_ok);

  // Pops of a step leave in cost order: the head is no cheaper than the pop
  // before it, and each record no cheaper than the one ahead of it.
  logic pops_ordered;

  always_comb begin
    int count;
    count        = int'(u_dut.collect_count_q);
    pops_ordered = 1'b1;
    if (u_dut.busy_q && !u_dut.fresh_q && !u_dut.stop_hit && u_dut.pop_valid_q1
        && u_dut.cell_q[0].cost < u_dut.pop_cost_q1) begin
      pops_ordered = 1'b0;
    end
    if (u_dut.pop_valid_q1 && !u_dut.pop_first_q1 && u_dut.dup_valid_q2
        && ((SUM_W + 1)'(u_dut.pop_cost_q1) + (SUM_W + 1)'(u_dut.pop_offset_q1) < u_dut.dup_last_q2
            || u_dut.sat_cost({1'b0, u_dut.pop_cost_q1}) < u_dut.dup_cost_q2)) begin
      pops_ordered = 1'b0;
    end
    if (u_dut.dup_valid_q2 && !u_dut.dup_first_q2 && u_dut.collect_active_q && count >= 1
        && (u_dut.dup_cost_q2 < collect_top[COST_W-1:0] || u_dut.dup_last_q2 < u_dut.collect_last_q)) begin
      pops_ordered = 1'b0;
    end
    if (u_dut.dup_valid_q2 && u_dut.dup_last_q2 < (SUM_W + 1)'(u_dut.dup_cost_q2)) begin
      pops_ordered = 1'b0;
    end
  end

  fv_pops_ordered: assert property (@(posedge clk) !rst_n || pops_ordered);

  // Duplicate marks: the present set holds every symbol of the step already
  // past the first stage, so a record kept is new to the collected entries.
  logic present_ok;

  always_comb begin
    int count;
    count      = int'(u_dut.collect_count_q);
    present_ok = 1'b1;
    if (u_dut.pop_valid_q1 && !u_dut.pop_first_q1) begin
      if (u_dut.dup_valid_q2 && !u_dut.present_q[u_dut.dup_sym_q2]) begin
        present_ok = 1'b0;
      end
      for (int i = 0; i < FV_NM; i++) begin
        if (u_dut.collect_active_q && i < count && !u_dut.present_q[u_dut.collect_sym_q[i]]) begin
          present_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < FV_NM; i++) begin
      if (u_dut.dup_valid_q2 && !u_dut.dup_first_q2 && u_dut.collect_active_q && !u_dut.dup_drop_q2
          && i < count && u_dut.collect_sym_q[i] == u_dut.dup_sym_q2) begin
        present_ok = 1'b0;
      end
    end
  end

  fv_present_ok: assert property (@(posedge clk) !rst_n || present_ok);

  // Epochs: a record behind the running step carries the other epoch, and
  // the stop names the step being collected, whose epoch is kept here.
  logic collect_epoch_q;

  always_ff @(posedge clk) begin
    if (u_dut.take && u_dut.dup_first_q2) begin
      collect_epoch_q <= u_dut.dup_epoch_q2;
    end
  end

  // Step boundaries: a first record reaches an idle collector, and the record
  // ahead of a first pop ends its own step.
  logic steps_apart;

  assign steps_apart = (!(u_dut.dup_valid_q2 && u_dut.dup_first_q2) || !u_dut.collect_active_q)
                    && (!(u_dut.pop_valid_q1 && u_dut.pop_first_q1 && u_dut.dup_valid_q2) || u_dut.dup_end_q2)
                    && (!(u_dut.busy_q && u_dut.fresh_q && u_dut.pop_valid_q1) || u_dut.pop_last_q1)
                    && (!u_dut.collect_active_q
                        || (u_dut.busy_q && !u_dut.fresh_q && u_dut.epoch_q == collect_epoch_q)
                        || (u_dut.pop_valid_q1 && !u_dut.pop_first_q1 && u_dut.pop_epoch_q1 == collect_epoch_q)
                        || (u_dut.dup_valid_q2 && !u_dut.dup_first_q2 && u_dut.dup_epoch_q2 == collect_epoch_q));

  fv_steps_apart: assert property (@(posedge clk) !rst_n || steps_apart);

  // Pops of a step are consecutive, at least n_m - 1 of them follow the
  // first, and the epoch of each record is the one of its step.
  logic pops_chained;

  assign pops_chained = (!u_dut.busy_q || int'(u_dut.left_q) < 2 * FV_NM)
                     && (!(u_dut.busy_q && u_dut.fresh_q) || int'(u_dut.left_q) >= FV_NM - 1)
                     && (!(u_dut.busy_q && !u_dut.fresh_q)
                         || (u_dut.pop_valid_q1 && !u_dut.pop_last_q1 && u_dut.pop_epoch_q1 == u_dut.epoch_q))
                     && (!(u_dut.pop_valid_q1 && !u_dut.pop_last_q1)
                         || (u_dut.busy_q && !u_dut.fresh_q && u_dut.pop_epoch_q1 == u_dut.epoch_q))
                     && (!(u_dut.pop_valid_q1 && u_dut.pop_first_q1)
                         || (!u_dut.pop_last_q1 && int'(u_dut.left_q) >= FV_NM - 2))
                     && (!(u_dut.dup_valid_q2 && u_dut.dup_first_q2)
                         || (u_dut.pop_valid_q1 && !u_dut.pop_first_q1 && u_dut.pop_epoch_q1 == u_dut.dup_epoch_q2))
                     && (!(u_dut.dup_valid_q2 && u_dut.dup_end_q2 && u_dut.pop_valid_q1) || u_dut.pop_first_q1)
                     && (!(u_dut.pop_valid_q1 && !u_dut.pop_first_q1 && u_dut.dup_valid_q2)
                         || (!u_dut.dup_end_q2 && u_dut.dup_epoch_q2 == u_dut.pop_epoch_q1))
                     && (!(u_dut.dup_valid_q2 && !u_dut.dup_end_q2 && !u_dut.pop_valid_q1)
                         || !u_dut.collect_active_q);

  fv_pops_chained: assert property (@(posedge clk) !rst_n || pops_chained);

  logic epochs_ok;

  assign epochs_ok = (!(u_dut.pop_valid_q1 && u_dut.pop_last_q1)
                      || u_dut.busy_q == (u_dut.epoch_q != u_dut.pop_epoch_q1))
                  && (!(u_dut.pop_valid_q1 && u_dut.pop_last_q1 && u_dut.busy_q) || u_dut.fresh_q)
                  && (!(u_dut.dup_valid_q2 && !(u_dut.pop_valid_q1 && !u_dut.pop_first_q1))
                      || u_dut.busy_q == (u_dut.epoch_q != u_dut.dup_epoch_q2))
                  && (!(u_dut.dup_valid_q2 && !u_dut.dup_first_q2 && u_dut.collect_active_q)
                      || u_dut.dup_epoch_q2 == collect_epoch_q)
                  && (!u_dut.stop_q || u_dut.stop_epoch_q == collect_epoch_q)
                  && (!(u_dut.stop_q && u_dut.stop_epoch_q == u_dut.epoch_q) || !u_dut.busy_q || !u_dut.fresh_q)
                  && (!(u_dut.collect_active_q && u_dut.busy_q && u_dut.epoch_q == collect_epoch_q)
                      || !u_dut.fresh_q);

  fv_epochs_ok: assert property (@(posedge clk) !rst_n || epochs_ok);

  // Pops taken from each row of A in the running step. A valid cell is the
  // next candidate of its row, so a row still holding candidates has a cell,
  // and the pops of a step stay below the largest budget. The list then
  // cannot run dry.
  localparam int ROW_POPS_W = 5;

  logic [FV_NM-1:0][ROW_POPS_W-1:0] row_pops_q;
  logic [ROW_POPS_W+3:0]            pops_total;
  logic                             rows_ok;

  always_ff @(posedge clk) begin
    if (u_dut.load) begin
      row_pops_q <= '0;
    end else if (u_dut.pop && u_dut.cell_q[0].valid && int'(u_dut.cell_q[0].row) < FV_NM) begin
      row_pops_q[u_dut.cell_q[0].row[2:0]] <= row_pops_q[u_dut.cell_q[0].row[2:0]] + ROW_POPS_W'(1);
    end
  end

  always_comb begin
    pops_total = '0;
    rows_ok    = 1'b1;
    for (int r = 0; r < FV_NM; r++) begin
      logic held;
      held       = 1'b0;
      pops_total = pops_total + (ROW_POPS_W + 4)'(row_pops_q[r]);
      for (int k = 0; k < FV_NM; k++) begin
        if (u_dut.cell_q[k].valid && int'(u_dut.cell_q[k].row) == r) begin
          held = 1'b1;
        end
      end
      if (int'(row_pops_q[r]) > FV_NM || (int'(row_pops_q[r]) < FV_NM) != held) begin
        rows_ok = 1'b0;
      end
    end
    for (int k = 0; k < ECN_CELLS; k++) begin
      if (u_dut.cell_q[k].valid) begin
        if (k >= FV_NM || int'(u_dut.cell_q[k].row) >= FV_NM
            || row_pops_q[u_dut.cell_q[k].row[2:0]] != ROW_POPS_W'(u_dut.cell_q[k].col)) begin
          rows_ok = 1'b0;
        end
        for (int l = k + 1; l < FV_NM; l++) begin
          if (u_dut.cell_q[l].valid && u_dut.cell_q[l].row == u_dut.cell_q[k].row) begin
            rows_ok = 1'b0;
          end
        end
      end
    end
    if (int'(pops_total) + int'(u_dut.left_q) >= 2 * FV_NM) begin
      rows_ok = 1'b0;
    end
    if (!u_dut.busy_q) begin
      rows_ok = 1'b1;
    end
  end

  fv_rows_ok: assert property (@(posedge clk) !rst_n || rows_ok);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
`ifndef SATURATE
  c_result: cover property (@(posedge clk) rst_n && result_valid && result_ready);

  c_two_results: cover property (@(posedge clk)
    rst_n && result_valid && u_dut.u_ecn_sorter_out_checker.nm_read_q);

  // A duplicate dropped, and a result short of n_m entries that takes fill
  c_duplicate: cover property (@(posedge clk) rst_n && u_dut.take && u_dut.dup_drop_q2);

  c_fill: cover property (@(posedge clk) rst_n && u_dut.move && int'(u_dut.collect_count_q) < FV_NM);
`else
  // A candidate on the list whose sum of costs is past COST_MAX, and a
  // result whose last entry and compensation sit at COST_MAX
  logic cell_past_max;

  always_comb begin
    cell_past_max = 1'b0;
    for (int k = 0; k < FV_NM; k++) begin
      if (u_dut.cell_q[k].valid && u_dut.cell_q[k].cost > SUM_W'(COST_MAX)) begin
        cell_past_max = 1'b1;
      end
    end
  end

  c_cell_past_max: cover property (@(posedge clk) rst_n && u_dut.busy_q && cell_past_max);

  c_result_saturated: cover property (@(posedge clk)
    rst_n && result_valid && result_msg.entry[FV_NM-1].cost == COST_W'(COST_MAX)
    && result_msg.comp == COST_W'(COST_MAX) && result_msg.entry[0].cost < COST_W'(COST_MAX));

  // A result entry with a symbol outside GF(64)
  c_result_wide_symbol: cover property (@(posedge clk)
    rst_n && result_valid && int'(result_msg.entry[0].sym) >= 64);
`endif

endmodule
