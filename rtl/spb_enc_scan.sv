// =============================================================================
// spb_enc_scan.sv : encoder scan pass over the edge table
// =============================================================================

// One edge per cycle in stored order. Information edges add h.c to their row's
// sum and parity edges go to the finalize queue. The pivot of a row, its
// largest parity column, is tracked as the row's edges pass.
module spb_enc_scan
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job
  input  logic                  start,
  input  logic [    COPY_W-1:0] start_copy,
  input  logic [EDGE_CNT_W-1:0] start_edges,
  input  logic [     COL_W-1:0] start_k,
  input  logic [     ROW_W-1:0] start_rows,
  input  logic                  go,           // information symbols written
  input  logic                  gf256,
  input  logic [    POLY_W-1:0] poly,
  output logic                  done,

  // Edge-table read port
  output logic                         et_req_valid,
  input  logic                         et_req_ready,
  output logic           [ COPY_W-1:0] et_req_copy,
  output logic           [ETAB_AW-1:0] et_req_addr,
  input  logic                         et_rsp_valid,
  input  spb_etab_word_t               et_rsp_data,

  // Copy release
  output logic rel_valid,

  // Symbol words from the intake
  input logic                   sym_we,
  input logic [SYM_WORD_AW-1:0] sym_addr,
  input logic [ SYM_WORD_W-1:0] sym_wdata,

  // Pivot inverses
  output logic             lookup_valid,
  input  logic             lookup_ready,
  output logic [SYM_W-1:0] lookup_sym,
  input  logic             lookup_rsp_valid,
  output logic             lookup_rsp_ready,
  input  logic [SYM_W-1:0] lookup_rsp_inv,

  // Encoder tables
  output logic                          col_we,
  output logic          [ROW_IDX_W-1:0] col_addr,
  output spb_enc_col_t                  col_wdata,
  output logic                          edge_we,
  output logic          [   EDGE_W-1:0] edge_addr,
  output spb_enc_edge_t                 edge_wdata,
  output logic                          acc_we,
  output logic          [ROW_IDX_W-1:0] acc_row,
  output logic          [    SYM_W-1:0] acc_wdata
);

  localparam int WORD_DEPTH = 2;
  localparam int WORD_CNT_W = $clog2(WORD_DEPTH + 1);
  localparam int WORD_SLOT_W = $clog2(EDGES_PER_WORD);

  typedef logic [EDGES_PER_WORD-1:0][EDGE_ENTRY_W-1:0] word_entries_t;
  typedef logic [SYMS_PER_WORD-1:0][SYM_W-1:0] sym_lanes_t;

  // Largest parity column of a row so far
  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [SYM_W-1:0]  coef;
    logic [EDGE_W-1:0] edge_idx;
    logic [EDGE_W-1:0] link;
    logic [DEG_W-1:0]  count;     // parity edges of the row
  } pivot_t;

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  logic                        active_q;
  logic [COPY_W-1:0]           copy_q;
  logic [COL_W-1:0]            k_q;
  logic [ETAB_WORD_CNT_W-1:0]  req_left_q;
  logic [ETAB_WORD_CNT_W-1:0]  rsp_left_q;
  logic [ETAB_AW-1:0]          req_addr_q;
  logic [EDGE_CNT_W-1:0]       edges_left_q;
  logic [EDGE_W-1:0]           edge_idx_q;
  logic                        finish;

  assign done = finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      copy_q <= start_copy;
      k_q    <= start_k;
    end
  end

  // ---------------------------------------------------------------------------
  // Edge-table reads
  // ---------------------------------------------------------------------------
  // Responses come without a ready, so a request goes out only while the word
  // queue has room for it and for every response still on its way.
  word_entries_t               word_q [WORD_DEPTH];
  logic                        word_wr_q;
  logic                        word_rd_q;
  logic [WORD_CNT_W-1:0]       word_count_q;
  logic [WORD_CNT_W-1:0]       outstanding_q;
  logic                        req_fire;
  logic                        word_pop;

  assign et_req_valid = active_q && req_left_q != '0 && word_count_q + outstanding_q < WORD_CNT_W'(unsigned'(WORD_DEPTH));
  assign et_req_copy  = copy_q;
  assign et_req_addr  = req_addr_q;
  assign req_fire     = et_req_valid && et_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_left_q    <= '0;
      rsp_left_q    <= '0;
      outstanding_q <= '0;
      word_wr_q     <= 1'b0;
      word_rd_q     <= 1'b0;
      word_count_q  <= '0;
      rel_valid     <= 1'b0;
    end else begin
      rel_valid <= et_rsp_valid && rsp_left_q == ETAB_WORD_CNT_W'(1'b1);
      if (start) begin
        req_left_q    <= ETAB_WORD_CNT_W'((start_edges + EDGE_CNT_W'(unsigned'(EDGES_PER_WORD - 1))) >> WORD_SLOT_W);
        rsp_left_q    <= ETAB_WORD_CNT_W'((start_edges + EDGE_CNT_W'(unsigned'(EDGES_PER_WORD - 1))) >> WORD_SLOT_W);
        outstanding_q <= '0;
        word_wr_q     <= 1'b0;
        word_rd_q     <= 1'b0;
        word_count_q  <= '0;
      end else begin
        if (req_fire) begin
          req_left_q <= req_left_q - ETAB_WORD_CNT_W'(1'b1);
        end
        if (et_rsp_valid) begin
          rsp_left_q <= rsp_left_q - ETAB_WORD_CNT_W'(1'b1);
          word_wr_q  <= !word_wr_q;
        end
        if (word_pop) begin
          word_rd_q <= !word_rd_q;
        end
        outstanding_q <= outstanding_q + WORD_CNT_W'(req_fire) - WORD_CNT_W'(et_rsp_valid);
        word_count_q  <= word_count_q + WORD_CNT_W'(et_rsp_valid) - WORD_CNT_W'(word_pop);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      req_addr_q <= '0;
    end else if (req_fire) begin
      req_addr_q <= req_addr_q + ETAB_AW'(1'b1);
    end
    if (et_rsp_valid) begin
      word_q[word_wr_q] <= word_entries_t'(et_rsp_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Edge select
  // ---------------------------------------------------------------------------
  logic                  s1_valid_q;
  logic                  s2_valid_q;
  logic                  s3_valid_q;
  logic                  s4_valid_q;
  logic                  s1_last_q;
  logic                  s2_last_q;
  logic                  s3_last_q;
  logic                  s4_last_q;
  logic                  s2_parity;
  logic [ENC_PAR_AW:0]  par_count;
  logic [ENC_ROWQ_AW:0] rowq_count;
  logic [ENC_ROWQ_AW:0] rows_in_flight;
  logic                  take;
  spb_edge_t             take_edge;

  assign take_edge      = spb_edge_t'(word_q[word_rd_q][edge_idx_q[WORD_SLOT_W-1:0]]);
  assign rows_in_flight = (ENC_ROWQ_AW+1)'(s1_last_q) + (ENC_ROWQ_AW+1)'(s2_last_q)
                        + (ENC_ROWQ_AW+1)'(s3_last_q) + (ENC_ROWQ_AW+1)'(s4_last_q);
  assign take           = active_q && go && word_count_q != '0 && edges_left_q != '0
                       && par_count + (ENC_PAR_AW+1)'(s1_valid_q) + (ENC_PAR_AW+1)'(s2_parity)
                          < (ENC_PAR_AW+1)'(unsigned'(ENC_PAR_DEPTH))
                       && rowq_count + rows_in_flight < (ENC_ROWQ_AW+1)'(unsigned'(ENC_ROWQ_DEPTH));
  assign word_pop       = take && (edge_idx_q[WORD_SLOT_W-1:0] == WORD_SLOT_W'(unsigned'(EDGES_PER_WORD - 1))
                                   || edges_left_q == EDGE_CNT_W'(1'b1));

  always_ff @(posedge clk) begin
    if (start) begin
      edges_left_q <= start_edges;
      edge_idx_q   <= '0;
    end else if (take) begin
      edges_left_q <= edges_left_q - EDGE_CNT_W'(1'b1);
      edge_idx_q   <= edge_idx_q + EDGE_W'(1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: information symbol read
  // ---------------------------------------------------------------------------
  logic [COL_W-1:0]  s1_col_q;
  logic [SYM_W-1:0]  s1_coef_q;
  logic [EDGE_W-1:0] s1_link_q;
  logic [EDGE_W-1:0] s1_idx_q;
  logic [SYM_WORD_W-1:0] sym_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= take;
      s1_last_q  <= take && take_edge.row_last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_col_q  <= take_edge.col;
      s1_coef_q <= take_edge.coef;
      s1_link_q <= take_edge.link;
      s1_idx_q  <= edge_idx_q;
    end
  end

  spb_ram #(
    .DEPTH(SYM_WORDS),
    .WIDTH(SYM_WORD_W)
  ) u_sym_ram (
    .clk  (clk),
    .req  (sym_we || s1_valid_q),
    .we   (sym_we),
    .addr (sym_we ? sym_addr : s1_col_q[COL_W-1:$clog2(SYMS_PER_WORD)]),
    .wdata(sym_wdata),
    .rdata(sym_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 2: symbol select, pivot search, parity queue
  // ---------------------------------------------------------------------------
  logic [COL_W-1:0]  s2_col_q;
  logic [SYM_W-1:0]  s2_coef_q;
  logic [EDGE_W-1:0] s2_link_q;
  logic [EDGE_W-1:0] s2_idx_q;
  logic              s2_info_q;
  logic [SYM_W-1:0]  s2_sym;
  spb_enc_par_t      s2_par;
  sym_lanes_t        sym_lanes;

  logic              track_valid_q;
  pivot_t            track_q;
  pivot_t            track_next;
  logic              track_better;

  assign s2_parity    = s2_valid_q && !s2_info_q;
  assign s2_par       = '{edge_idx: s2_idx_q, coef: s2_coef_q, link: s2_link_q};
  assign sym_lanes    = sym_lanes_t'(sym_rdata);
  assign s2_sym       = sym_lanes[s2_col_q[$clog2(SYMS_PER_WORD)-1:0]];
  assign track_better = !track_valid_q || s2_col_q > track_q.col;

  always_comb begin
    track_next       = track_q;
    track_next.count = track_q.count + DEG_W'(s2_parity);
    if (s2_parity && track_better) begin
      track_next.col      = s2_col_q;
      track_next.coef     = s2_coef_q;
      track_next.edge_idx = s2_idx_q;
      track_next.link     = s2_link_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q    <= 1'b0;
      s2_last_q     <= 1'b0;
      track_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_last_q  <= s1_last_q;
      if (s2_last_q) begin
        track_valid_q <= 1'b0;
      end else if (s2_parity) begin
        track_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_col_q  <= s1_col_q;
      s2_coef_q <= s1_coef_q;
      s2_link_q <= s1_link_q;
      s2_idx_q  <= s1_idx_q;
      s2_info_q <= s1_col_q < k_q;
    end
    if (start || s2_last_q) begin
      track_q.count <= '0;
    end else if (s2_valid_q) begin
      track_q <= track_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: product h.c
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0] s3_coef_q;
  logic [SYM_W-1:0] s3_sym_q;
  pivot_t           s3_pivot_q;
  logic [SYM_W-1:0] s3_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_last_q  <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_last_q  <= s2_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_coef_q <= s2_coef_q;
      s3_sym_q  <= s2_info_q ? s2_sym : '0;
    end
    if (s2_last_q) begin
      s3_pivot_q <= track_next;
    end
  end

  spb_gf_mul u_sum_mul (
    .gf256  (gf256),
    .poly   (poly),
    .a      (s3_coef_q),
    .b      (s3_sym_q),
    .product(s3_product)
  );

  // ---------------------------------------------------------------------------
  // Stage 4: row sums
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0]     s4_product_q;
  logic [SYM_W-1:0]     s4_pivot_coef_q;
  logic [EDGE_W-1:0]    s4_pivot_edge_q;
  logic [EDGE_W-1:0]    s4_pivot_link_q;
  logic [DEG_W-1:0]     s4_pivot_count_q;
  logic [ROW_IDX_W-1:0] s4_pivot_col_q;
  logic [SYM_W-1:0]     sum_q;
  logic [ROW_IDX_W-1:0] row_q;
  spb_enc_row_t         row_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s4_last_q  <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
      s4_last_q  <= s3_last_q;
    end
  end

  assign row_data = '{
          row: row_q,
          sum: sum_q ^ s4_product_q,
          pivot_col: s4_pivot_col_q,
          pivot_edge: s4_pivot_edge_q,
          pivot_link: s4_pivot_link_q,
          count: s4_pivot_count_q
      };

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_product_q <= s3_product;
    end
    if (s3_last_q) begin
      s4_pivot_coef_q  <= s3_pivot_q.coef;
      s4_pivot_edge_q  <= s3_pivot_q.edge_idx;
      s4_pivot_link_q  <= s3_pivot_q.link;
      s4_pivot_count_q <= s3_pivot_q.count;
      s4_pivot_col_q   <= ROW_IDX_W'(s3_pivot_q.col - k_q);
    end
    if (start) begin
      sum_q <= '0;
      row_q <= '0;
    end else if (s4_valid_q) begin
      sum_q <= s4_last_q ? '0 : sum_q ^ s4_product_q;
      if (s4_last_q) begin
        row_q <= row_q + ROW_IDX_W'(1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row finalize
  // ---------------------------------------------------------------------------
  spb_enc_final u_final (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .start_rows      (start_rows),
    .gf256           (gf256),
    .poly            (poly),
    .done            (finish),
    .par_push        (s2_parity),
    .par_data        (s2_par),
    .par_count       (par_count),
    .row_push        (s4_valid_q && s4_last_q),
    .row_data        (row_data),
    .row_coef        (s4_pivot_coef_q),
    .row_count       (rowq_count),
    .lookup_valid    (lookup_valid),
    .lookup_ready    (lookup_ready),
    .lookup_sym      (lookup_sym),
    .lookup_rsp_valid(lookup_rsp_valid),
    .lookup_rsp_ready(lookup_rsp_ready),
    .lookup_rsp_inv  (lookup_rsp_inv),
    .col_we          (col_we),
    .col_addr        (col_addr),
    .col_wdata       (col_wdata),
    .edge_we         (edge_we),
    .edge_addr       (edge_addr),
    .edge_wdata      (edge_wdata),
    .acc_we          (acc_we),
    .acc_row         (acc_row),
    .acc_wdata       (acc_wdata)
  );

endmodule
