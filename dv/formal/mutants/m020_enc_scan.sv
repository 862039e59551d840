// =============================================================================
// m020_enc_scan.sv : encoder scan miter for mutant M020
// =============================================================================

// The original and the mutant share every input and their first state. The
// edges that the scan takes carry columns below N_MAX (COL_INDEX), and no
// column appears twice in a row (SHARED_COL), which is checked on the edges
// as they pass stage 2. A job starts only once the edges of the one before
// have left stage 2, as the encoder starts a scan after the last row of the
// previous scan is written. A parity edge then never meets the row's tracked
// pivot column again, where the two pivot compares differ.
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
  // Start and legal input
  // ---------------------------------------------------------------------------
  localparam int COLUMNS = 1 << COL_W;

  logic               first_q = 1'b1;
  logic [COLUMNS-1:0] row_seen_q;    // columns of the open row at stage 2

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_seen_q <= '0;
    end else if (u_gold.s2_valid_q) begin
      if (u_gold.s2_last_q) begin
        row_seen_q <= '0;
      end else begin
        row_seen_q[u_gold.s2_col_q] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (u_gold.take) begin
      assume (u_gold.take_edge.col < COL_W'(N_MAX));
    end
    if (u_gold.s2_valid_q) begin
      assume (!row_seen_q[u_gold.s2_col_q]);
    end
    if (start) begin
      assume (!u_gold.s1_valid_q && !u_gold.s2_valid_q);
    end
  end

  // ---------------------------------------------------------------------------
  // State of both copies
  // ---------------------------------------------------------------------------
  `define SAME(name) (u_gold.name == u_mut.name)

  logic job_same;
  logic stage_same;
  logic final_same;
  logic [1:0]                  word_same;
  logic [SYM_WORDS-1:0]        sym_same;
  logic [ENC_PAR_DEPTH-1:0]    par_same;
  logic [ENC_ROWQ_DEPTH-1:0]   rowq_same;

  assign job_same   = `SAME(active_q) && `SAME(copy_q) && `SAME(k_q) && `SAME(req_left_q) && `SAME(rsp_left_q)
                   && `SAME(req_addr_q) && `SAME(outstanding_q) && `SAME(word_wr_q) && `SAME(word_rd_q)
                   && `SAME(word_count_q) && `SAME(rel_valid) && `SAME(edges_left_q) && `SAME(edge_idx_q);
  assign stage_same = `SAME(s1_valid_q) && `SAME(s1_last_q) && `SAME(s1_col_q) && `SAME(s1_coef_q)
                   && `SAME(s1_link_q) && `SAME(s1_idx_q) && `SAME(u_sym_ram.rdata)
                   && `SAME(s2_valid_q) && `SAME(s2_last_q) && `SAME(s2_col_q) && `SAME(s2_coef_q)
                   && `SAME(s2_link_q) && `SAME(s2_idx_q) && `SAME(s2_info_q)
                   && `SAME(track_valid_q) && `SAME(track_q)
                   && `SAME(s3_valid_q) && `SAME(s3_last_q) && `SAME(s3_coef_q) && `SAME(s3_sym_q)
                   && `SAME(s3_pivot_q)
                   && `SAME(s4_valid_q) && `SAME(s4_last_q) && `SAME(s4_product_q) && `SAME(s4_pivot_coef_q)
                   && `SAME(s4_pivot_edge_q) && `SAME(s4_pivot_link_q) && `SAME(s4_pivot_count_q)
                   && `SAME(s4_pivot_col_q) && `SAME(sum_q) && `SAME(row_q);
  assign final_same = `SAME(u_final.par_wr_q) && `SAME(u_final.par_rd_q) && `SAME(u_final.par_count_q)
                   && `SAME(u_final.rowq_wr_q) && `SAME(u_final.rowq_rd_q) && `SAME(u_final.rowq_look_q)
                   && `SAME(u_final.rowq_count_q) && `SAME(u_final.rowq_unlooked_q)
                   && `SAME(u_final.active_q) && `SAME(u_final.rows_q) && `SAME(u_final.rows_done_q)
                   && `SAME(u_final.fin_pos_q) && `SAME(u_final.fin_edge_q) && `SAME(u_final.fin_row_q)
                   && `SAME(u_final.fin_par_q) && `SAME(u_final.fin_row_idx_q) && `SAME(u_final.fin_sum_q)
                   && `SAME(u_final.fin_pivot_col_q) && `SAME(u_final.fin_pivot_edge_q)
                   && `SAME(u_final.fin_pivot_link_q) && `SAME(u_final.fin_inv_q)
                   && `SAME(u_final.col_we) && `SAME(u_final.edge_we) && `SAME(u_final.acc_we)
                   && `SAME(u_final.edge_addr) && `SAME(u_final.edge_wdata) && `SAME(u_final.col_addr)
                   && `SAME(u_final.col_wdata) && `SAME(u_final.acc_row) && `SAME(u_final.acc_wdata);

  for (genvar i = 0; i < 2; i++) begin : g_word
    assign word_same[i] = `SAME(word_q[i]);
  end

  for (genvar i = 0; i < SYM_WORDS; i++) begin : g_sym
    assign sym_same[i] = `SAME(u_sym_ram.g_register.mem[i]);
  end

  for (genvar i = 0; i < ENC_PAR_DEPTH; i++) begin : g_par
    assign par_same[i] = `SAME(u_final.par_q[i]);
  end

  for (genvar i = 0; i < ENC_ROWQ_DEPTH; i++) begin : g_rowq
    assign rowq_same[i] = `SAME(u_final.rowq_q[i]) && `SAME(u_final.rowq_coef_q[i]);
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (job_same && stage_same && final_same && word_same == '1 && sym_same == '1 && par_same == '1
              && rowq_same == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and lemmas
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold == mutant);
    assert (job_same);
    assert (stage_same);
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
