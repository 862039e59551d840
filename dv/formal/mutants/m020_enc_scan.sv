// =============================================================================
// m020_enc_scan.sv : encoder scan miter for mutant M020
// =============================================================================

// The original and the mutant share every input and start from a reset, with
// the registers outside the reset free in each copy. The inputs keep the
// rules of the encoder and its tables listed below. No column appears twice
// in a row, so a parity edge never meets the row's tracked pivot column
// again, where the two pivot compares differ, and a job starts with stage 2
// empty, so the tracked pivot never holds a column of the job before. The
// outputs are proved equal by k-induction from the reset (depth in
// m020.sby).
module m020_enc_scan
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   start,
  input  logic [COPY_W-1:0]      start_copy,
  input  logic [EDGE_CNT_W-1:0]  start_edges,
  input  logic [COL_W-1:0]       start_k,
  input  logic [ROW_W-1:0]       start_rows,
  input  logic                   go,
  input  logic                   gf256,
  input  logic [POLY_W-1:0]      poly,
  input  logic                   et_req_ready,
  input  logic                   et_rsp_valid,
  input  spb_etab_word_t         et_rsp_data,
  input  logic                   sym_we,
  input  logic [SYM_WORD_AW-1:0] sym_addr,
  input  logic [SYM_WORD_W-1:0]  sym_wdata,
  input  logic                   lookup_ready,
  input  logic                   lookup_rsp_valid,
  input  logic [SYM_W-1:0]       lookup_rsp_inv
);

  typedef struct packed {
    logic                 done;
    logic                 et_req_valid;
    logic [COPY_W-1:0]    et_req_copy;
    logic [ETAB_AW-1:0]   et_req_addr;
    logic                 rel_valid;
    logic                 lookup_valid;
    logic [SYM_W-1:0]     lookup_sym;
    logic                 lookup_rsp_ready;
    logic                 col_we;
    logic [ROW_IDX_W-1:0] col_addr;
    spb_enc_col_t         col_wdata;
    logic                 edge_we;
    logic [EDGE_W-1:0]    edge_addr;
    spb_enc_edge_t        edge_wdata;
    logic                 acc_we;
    logic [ROW_IDX_W-1:0] acc_row;
    logic [SYM_W-1:0]     acc_wdata;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  spb_enc_scan u_gold (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (start),
    .start_copy       (start_copy),
    .start_edges      (start_edges),
    .start_k          (start_k),
    .start_rows       (start_rows),
    .go               (go),
    .gf256            (gf256),
    .poly             (poly),
    .done             (gold.done),
    .et_req_valid     (gold.et_req_valid),
    .et_req_ready     (et_req_ready),
    .et_req_copy      (gold.et_req_copy),
    .et_req_addr      (gold.et_req_addr),
    .et_rsp_valid     (et_rsp_valid),
    .et_rsp_data      (et_rsp_data),
    .rel_valid        (gold.rel_valid),
    .sym_we           (sym_we),
    .sym_addr         (sym_addr),
    .sym_wdata        (sym_wdata),
    .lookup_valid     (gold.lookup_valid),
    .lookup_ready     (lookup_ready),
    .lookup_sym       (gold.lookup_sym),
    .lookup_rsp_valid (lookup_rsp_valid),
    .lookup_rsp_ready (gold.lookup_rsp_ready),
    .lookup_rsp_inv   (lookup_rsp_inv),
    .col_we           (gold.col_we),
    .col_addr         (gold.col_addr),
    .col_wdata        (gold.col_wdata),
    .edge_we          (gold.edge_we),
    .edge_addr        (gold.edge_addr),
    .edge_wdata       (gold.edge_wdata),
    .acc_we           (gold.acc_we),
    .acc_row          (gold.acc_row),
    .acc_wdata        (gold.acc_wdata)
  );

  spb_enc_scan_mutant u_mut (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (start),
    .start_copy       (start_copy),
    .start_edges      (start_edges),
    .start_k          (start_k),
    .start_rows       (start_rows),
    .go               (go),
    .gf256            (gf256),
    .poly             (poly),
    .done             (mutant.done),
    .et_req_valid     (mutant.et_req_valid),
    .et_req_ready     (et_req_ready),
    .et_req_copy      (mutant.et_req_copy),
    .et_req_addr      (mutant.et_req_addr),
    .et_rsp_valid     (et_rsp_valid),
    .et_rsp_data      (et_rsp_data),
    .rel_valid        (mutant.rel_valid),
    .sym_we           (sym_we),
    .sym_addr         (sym_addr),
    .sym_wdata        (sym_wdata),
    .lookup_valid     (mutant.lookup_valid),
    .lookup_ready     (lookup_ready),
    .lookup_sym       (mutant.lookup_sym),
    .lookup_rsp_valid (lookup_rsp_valid),
    .lookup_rsp_ready (mutant.lookup_rsp_ready),
    .lookup_rsp_inv   (lookup_rsp_inv),
    .col_we           (mutant.col_we),
    .col_addr         (mutant.col_addr),
    .col_wdata        (mutant.col_wdata),
    .edge_we          (mutant.edge_we),
    .edge_addr        (mutant.edge_addr),
    .edge_wdata       (mutant.edge_wdata),
    .acc_we           (mutant.acc_we),
    .acc_row          (mutant.acc_row),
    .acc_wdata        (mutant.acc_wdata)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle and the rules of the encoder
  // ---------------------------------------------------------------------------
  localparam int COLUMNS = 1 << COL_W;
  localparam int GAP_TOP = 3;
  localparam int WORD_SLOTS = 2;
  localparam int SYM_SHIFT = $clog2(SYMS_PER_WORD);

  logic                 first_q = 1'b1;
  logic [COLUMNS-1:0]   row_seen_q;     // columns of the open row at stage 2
  logic                 busy_q;         // from a start to its done
  logic [1:0]           since_done_q;   // cycles after the last done, held at 3
  logic                 started_q;
  logic                 req_q1;         // edge-table requests one and two cycles ago
  logic                 req_q2;
  logic [2:0]           lookups_q;      // inverses asked for and not yet taken
  logic [SYM_WORDS-1:0] written_q;      // symbol words written since the reset
  logic                 lookup_fire;
  logic                 answer_fire;

  assign lookup_fire = gold.lookup_valid && lookup_ready;
  assign answer_fire = lookup_rsp_valid && gold.lookup_rsp_ready;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_seen_q   <= '0;
      busy_q       <= 1'b0;
      since_done_q <= 2'(GAP_TOP);
      started_q    <= 1'b0;
      req_q1       <= 1'b0;
      req_q2       <= 1'b0;
      lookups_q    <= '0;
      written_q    <= '0;
    end else begin
      if (u_gold.s2_valid_q) begin
        if (u_gold.s2_last_q) begin
          row_seen_q <= '0;
        end else begin
          row_seen_q[u_gold.s2_col_q] <= 1'b1;
        end
      end
      if (start) begin
        busy_q    <= 1'b1;
        started_q <= 1'b1;
      end else if (gold.done) begin
        busy_q <= 1'b0;
      end
      if (gold.done) begin
        since_done_q <= '0;
      end else if (since_done_q != 2'(GAP_TOP)) begin
        since_done_q <= since_done_q + 2'd1;
      end
      req_q1    <= gold.et_req_valid && et_req_ready;
      req_q2    <= req_q1;
      lookups_q <= lookups_q + 3'(lookup_fire) - 3'(answer_fire);
      if (sym_we) begin
        written_q[sym_addr] <= 1'b1;
      end
    end
  end

  // A job starts only after the one before is done and two cycles have
  // passed, as the encoder starts its scan at least five cycles after the
  // last done (proved in enc_start.sby). The edge table answers every request
  // two cycles later, and the GF tables answer only inverses asked for. The
  // taken edges carry columns below N_MAX (COL_INDEX) and no column twice in
  // a row (SHARED_COL), and every row holds a parity edge, its pivot, as an
  // encodable profile has. An information column's symbol word is written before
  // the scan reads it, and not in the same cycle.
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    if (start) begin
      assume (!busy_q && since_done_q >= 2'd2);
    end
    assume (et_rsp_valid == req_q2);
    if (lookup_rsp_valid) begin
      assume (lookups_q != '0);
    end
    if (u_gold.take) begin
      assume (u_gold.take_edge.col < COL_W'(N_MAX));
    end
    if (u_gold.s2_valid_q) begin
      assume (!row_seen_q[u_gold.s2_col_q]);
    end
    if (u_gold.s2_valid_q && u_gold.s2_last_q) begin
      assume (u_gold.track_valid_q || u_gold.s2_parity);
    end
    if (u_gold.s1_valid_q && u_gold.s1_col_q < u_gold.k_q) begin
      assume (!sym_we && written_q[u_gold.s1_col_q[COL_W-1:SYM_SHIFT]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // Handshakes and write enables always agree, data while it is valid
  always_comb begin
    assert (gold.done == mutant.done);
    assert (gold.et_req_valid == mutant.et_req_valid);
    assert (gold.rel_valid == mutant.rel_valid);
    assert (gold.lookup_valid == mutant.lookup_valid);
    assert (gold.lookup_rsp_ready == mutant.lookup_rsp_ready);
    assert (gold.col_we == mutant.col_we);
    assert (gold.edge_we == mutant.edge_we);
    assert (gold.acc_we == mutant.acc_we);
    if (gold.et_req_valid) begin
      assert (gold.et_req_copy == mutant.et_req_copy);
      assert (gold.et_req_addr == mutant.et_req_addr);
    end
    if (gold.lookup_valid) begin
      assert (gold.lookup_sym == mutant.lookup_sym);
    end
    if (gold.col_we) begin
      assert (gold.col_addr == mutant.col_addr);
      assert (gold.col_wdata == mutant.col_wdata);
    end
    if (gold.edge_we) begin
      assert (gold.edge_addr == mutant.edge_addr);
      assert (gold.edge_wdata == mutant.edge_wdata);
    end
    if (gold.acc_we) begin
      assert (gold.acc_row == mutant.acc_row);
      assert (gold.acc_wdata == mutant.acc_wdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // The reset registers agree from the reset. Every other register agrees
  // wherever it holds live data: a job's fields once a job has started, a
  // stage's fields while the stage holds an edge or a row end, and the queue
  // entries between their pointers.
  `define SAME(name) (u_gold.name == u_mut.name)

  logic control_same;
  logic job_same;
  logic counts_held;
  logic stages_same;
  logic final_same;
  logic [WORD_SLOTS-1:0]     word_same;
  logic [SYM_WORDS-1:0]      sym_same;
  logic [ENC_PAR_DEPTH-1:0]  par_same;
  logic [ENC_ROWQ_DEPTH-1:0] rowq_same;

  assign control_same = `SAME(active_q) && `SAME(req_left_q) && `SAME(rsp_left_q) && `SAME(outstanding_q)
                     && `SAME(word_wr_q) && `SAME(word_rd_q) && `SAME(word_count_q) && `SAME(rel_valid)
                     && `SAME(s1_valid_q) && `SAME(s1_last_q) && `SAME(s2_valid_q) && `SAME(s2_last_q)
                     && `SAME(track_valid_q) && `SAME(s3_valid_q) && `SAME(s3_last_q)
                     && `SAME(s4_valid_q) && `SAME(s4_last_q)
                     && `SAME(u_final.par_wr_q) && `SAME(u_final.par_rd_q) && `SAME(u_final.par_count_q)
                     && `SAME(u_final.rowq_wr_q) && `SAME(u_final.rowq_rd_q) && `SAME(u_final.rowq_look_q)
                     && `SAME(u_final.rowq_count_q) && `SAME(u_final.rowq_unlooked_q)
                     && `SAME(u_final.active_q) && `SAME(u_final.rows_done_q) && `SAME(u_final.fin_pos_q)
                     && `SAME(u_final.fin_edge_q) && `SAME(u_final.fin_row_q)
                     && `SAME(u_final.col_we) && `SAME(u_final.edge_we) && `SAME(u_final.acc_we);

  assign job_same = `SAME(copy_q) && `SAME(k_q) && `SAME(req_addr_q) && `SAME(edges_left_q) && `SAME(edge_idx_q)
                 && `SAME(sum_q) && `SAME(row_q) && `SAME(track_q.count) && `SAME(u_final.rows_q);

  // Queue occupancy as the design keeps it
  always_comb begin
    int par_count;
    int rowq_count;
    int unlooked;
    int rows_in_flight;
    par_count      = int'(u_gold.u_final.par_count_q);
    rowq_count     = int'(u_gold.u_final.rowq_count_q);
    unlooked       = int'(u_gold.u_final.rowq_unlooked_q);
    rows_in_flight = int'(u_gold.s1_last_q) + int'(u_gold.s2_last_q) + int'(u_gold.s3_last_q) + int'(u_gold.s4_last_q);
    counts_held = par_count + int'(u_gold.s1_valid_q) + int'(u_gold.s2_parity) <= ENC_PAR_DEPTH
               && u_gold.u_final.par_wr_q == ENC_PAR_AW'(u_gold.u_final.par_rd_q + ENC_PAR_AW'(par_count))
               && rowq_count + rows_in_flight <= ENC_ROWQ_DEPTH
               && unlooked <= rowq_count
               && u_gold.u_final.rowq_wr_q == ENC_ROWQ_AW'(u_gold.u_final.rowq_rd_q + ENC_ROWQ_AW'(rowq_count))
               && u_gold.u_final.rowq_look_q
                  == ENC_ROWQ_AW'(u_gold.u_final.rowq_rd_q + ENC_ROWQ_AW'(rowq_count - unlooked))
               && int'(lookups_q) == rowq_count - unlooked
               && int'(u_gold.word_count_q) + int'(u_gold.outstanding_q) <= WORD_SLOTS
               && u_gold.word_wr_q == (u_gold.word_rd_q ^ u_gold.word_count_q[0])
               && int'(u_gold.outstanding_q) == int'(req_q1) + int'(req_q2)
               && busy_q == u_gold.active_q
               && busy_q == u_gold.u_final.active_q
               && (!u_gold.active_q || started_q)
               && (u_gold.active_q || since_done_q == '0 || !req_q1)
               && (u_gold.active_q || since_done_q < 2'd2 || !req_q2)
               && (u_gold.active_q || since_done_q == '0 || !u_gold.s1_valid_q)
               && (u_gold.active_q || since_done_q < 2'd2 || !u_gold.s2_valid_q)
               && (started_q || (!u_gold.s1_valid_q && !u_gold.s2_valid_q && !u_gold.s3_valid_q
                                 && !u_gold.s4_valid_q && par_count == 0 && rowq_count == 0))
               && (!u_gold.s1_last_q || u_gold.s1_valid_q) && (!u_gold.s2_last_q || u_gold.s2_valid_q)
               && (!u_gold.s3_last_q || u_gold.s3_valid_q) && (!u_gold.s4_last_q || u_gold.s4_valid_q);
  end

  assign stages_same = (!u_gold.s1_valid_q
                        || (`SAME(s1_col_q) && `SAME(s1_coef_q) && `SAME(s1_link_q) && `SAME(s1_idx_q)))
                    && (!u_gold.s2_valid_q
                        || (`SAME(s2_col_q) && `SAME(s2_coef_q) && `SAME(s2_link_q) && `SAME(s2_idx_q)
                            && `SAME(s2_info_q)))
                    && (!(u_gold.s2_valid_q && u_gold.s2_info_q) || `SAME(u_sym_ram.rdata))
                    && (!u_gold.track_valid_q || `SAME(track_q))
                    && (!u_gold.s3_valid_q || (`SAME(s3_coef_q) && `SAME(s3_sym_q)))
                    && (!u_gold.s3_last_q || `SAME(s3_pivot_q))
                    && (!u_gold.s4_valid_q || `SAME(s4_product_q))
                    && (!u_gold.s4_last_q
                        || (`SAME(s4_pivot_coef_q) && `SAME(s4_pivot_edge_q) && `SAME(s4_pivot_link_q)
                            && `SAME(s4_pivot_count_q) && `SAME(s4_pivot_col_q)));

  assign final_same = (!(u_gold.u_final.fin_edge_q || u_gold.u_final.fin_row_q)
                       || (`SAME(u_final.fin_par_q) && `SAME(u_final.fin_row_idx_q) && `SAME(u_final.fin_sum_q)
                           && `SAME(u_final.fin_pivot_col_q) && `SAME(u_final.fin_pivot_edge_q)
                           && `SAME(u_final.fin_pivot_link_q) && `SAME(u_final.fin_inv_q)))
                   && (!u_gold.u_final.edge_we || (`SAME(u_final.edge_addr) && `SAME(u_final.edge_wdata)))
                   && (!u_gold.u_final.col_we
                       || (`SAME(u_final.col_addr) && `SAME(u_final.col_wdata) && `SAME(u_final.acc_row)
                           && `SAME(u_final.acc_wdata)));

  for (genvar i = 0; i < WORD_SLOTS; i++) begin : g_word
    // Slot i is live if it lies within word_count of the read slot
    assign word_same[i] = `SAME(word_q[i])
                       || int'(u_gold.word_count_q) <= int'(1'(unsigned'(i)) ^ u_gold.word_rd_q);
  end

  for (genvar i = 0; i < SYM_WORDS; i++) begin : g_sym
    assign sym_same[i] = !written_q[i] || `SAME(u_sym_ram.g_register.mem[i]);
  end

  for (genvar i = 0; i < ENC_PAR_DEPTH; i++) begin : g_par
    assign par_same[i] = `SAME(u_final.par_q[i])
                      || int'(ENC_PAR_AW'(ENC_PAR_AW'(unsigned'(i)) - u_gold.u_final.par_rd_q))
                         >= int'(u_gold.u_final.par_count_q);
  end

  for (genvar i = 0; i < ENC_ROWQ_DEPTH; i++) begin : g_rowq
    assign rowq_same[i] = (`SAME(u_final.rowq_q[i]) && `SAME(u_final.rowq_coef_q[i]))
                       || int'(ENC_ROWQ_AW'(ENC_ROWQ_AW'(unsigned'(i)) - u_gold.u_final.rowq_rd_q))
                          >= int'(u_gold.u_final.rowq_count_q);
  end

  always_comb begin
    assert (control_same);
    assert (counts_held);
    assert (!started_q || job_same);
    assert (stages_same);
    assert (final_same);
    assert (word_same == '1);
    assert (sym_same == '1);
    assert (par_same == '1);
    assert (rowq_same == '1);
    if (u_gold.s1_valid_q) begin
      assert (u_gold.s1_col_q < COL_W'(N_MAX));
    end
    if (u_gold.track_valid_q) begin
      assert (row_seen_q[u_gold.track_q.col]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always_comb begin
    cover (u_gold.s2_parity && u_gold.track_valid_q && u_gold.s2_col_q < u_gold.track_q.col);
    cover (u_gold.s2_parity && u_gold.track_valid_q && u_gold.s2_col_q > u_gold.track_q.col && u_gold.s2_last_q);
  end

  `undef SAME

endmodule
