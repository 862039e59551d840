// =============================================================================
// spb_enc_final.sv : encoder row finalize and table writes
// =============================================================================

// Rows finish in the scan pass with their pivot known, and the parity edges of
// each row wait in a queue until then. The pivot coefficient of every row is
// inverted through the GF tables, and the finalize step takes one parity edge
// of the head row per cycle and writes the encoder tables:
//   column table, at pivot column - K:  pivot row, pivot edge, link of the pivot edge
//   edge table, at every other parity edge:  row, h / h(pivot), link
//   accumulator of the row:  (sum over information edges of h.c) / h(pivot)
module spb_enc_final
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job
  input  logic              start,
  input  logic [ ROW_W-1:0] start_rows,
  input  logic              gf256,
  input  logic [POLY_W-1:0] poly,
  output logic              done,

  // Parity edges and rows from the scan pass
  input  logic                         par_push,
  input  spb_enc_par_t                 par_data,
  output logic         [ ENC_PAR_AW:0] par_count,
  input  logic                         row_push,
  input  spb_enc_row_t                 row_data,
  input  logic         [    SYM_W-1:0] row_coef,   // pivot coefficient
  output logic         [ENC_ROWQ_AW:0] row_count,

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

  localparam int PAR_AW = ENC_PAR_AW;
  localparam int ROWQ_AW = ENC_ROWQ_AW;

  // ---------------------------------------------------------------------------
  // Parity queue
  // ---------------------------------------------------------------------------
  spb_enc_par_t      par_q [ENC_PAR_DEPTH];
  logic [PAR_AW-1:0] par_wr_q;
  logic [PAR_AW-1:0] par_rd_q;
  logic [PAR_AW:0]   par_count_q;
  logic              par_pop;
  spb_enc_par_t      par_head;

  assign par_head  = par_q[par_rd_q];
  assign par_count = par_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_wr_q    <= '0;
      par_rd_q    <= '0;
      par_count_q <= '0;
    end else begin
      if (par_push) begin
        par_wr_q <= par_wr_q + PAR_AW'(1'b1);
      end
      if (par_pop) begin
        par_rd_q <= par_rd_q + PAR_AW'(1'b1);
      end
      par_count_q <= par_count_q + (PAR_AW + 1)'(par_push) - (PAR_AW + 1)'(par_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (par_push) begin
      par_q[par_wr_q] <= par_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Row queue
  // ---------------------------------------------------------------------------
  spb_enc_row_t       rowq_q [ENC_ROWQ_DEPTH];
  logic [SYM_W-1:0]   rowq_coef_q [ENC_ROWQ_DEPTH];
  logic [ROWQ_AW-1:0] rowq_wr_q;
  logic [ROWQ_AW-1:0] rowq_rd_q;
  logic [ROWQ_AW-1:0] rowq_look_q;
  logic [ROWQ_AW:0]   rowq_count_q;
  logic [ROWQ_AW:0]   rowq_unlooked_q;
  logic               rowq_pop;
  logic               look_fire;
  spb_enc_row_t       rowq_head;

  assign row_count    = rowq_count_q;
  assign rowq_head    = rowq_q[rowq_rd_q];
  assign lookup_valid = rowq_unlooked_q != '0;
  assign lookup_sym   = rowq_coef_q[rowq_look_q];
  assign look_fire    = lookup_valid && lookup_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowq_wr_q       <= '0;
      rowq_rd_q       <= '0;
      rowq_look_q     <= '0;
      rowq_count_q    <= '0;
      rowq_unlooked_q <= '0;
    end else begin
      if (row_push) begin
        rowq_wr_q <= rowq_wr_q + ROWQ_AW'(1'b1);
      end
      if (rowq_pop) begin
        rowq_rd_q <= rowq_rd_q + ROWQ_AW'(1'b1);
      end
      if (look_fire) begin
        rowq_look_q <= rowq_look_q + ROWQ_AW'(1'b1);
      end
      rowq_count_q    <= rowq_count_q + (ROWQ_AW+1)'(row_push) - (ROWQ_AW+1)'(rowq_pop);
      rowq_unlooked_q <= rowq_unlooked_q + (ROWQ_AW+1)'(row_push) - (ROWQ_AW+1)'(look_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (row_push) begin
      rowq_q[rowq_wr_q]      <= row_data;
      rowq_coef_q[rowq_wr_q] <= row_coef;
    end
  end

  // ---------------------------------------------------------------------------
  // Finalize
  // ---------------------------------------------------------------------------
  // The inverse answers arrive in row order, so the waiting answer belongs to
  // the head row. It is held until the row's last parity edge is taken. The
  // queue heads are registered before the multipliers.
  logic                 active_q;
  logic [ROW_W-1:0]     rows_q;
  logic [ROW_W-1:0]     rows_done_q;
  logic [DEG_W-1:0]     fin_pos_q;
  logic                 fin_fire;
  logic                 fin_first;
  logic                 fin_last;

  logic                 fin_edge_q;
  logic                 fin_row_q;
  spb_enc_par_t         fin_par_q;
  logic [ROW_IDX_W-1:0] fin_row_idx_q;
  logic [SYM_W-1:0]     fin_sum_q;
  logic [ROW_IDX_W-1:0] fin_pivot_col_q;
  logic [EDGE_W-1:0]    fin_pivot_edge_q;
  logic [EDGE_W-1:0]    fin_pivot_link_q;
  logic [SYM_W-1:0]     fin_inv_q;
  logic [SYM_W-1:0]     fin_coef;
  logic [SYM_W-1:0]     fin_sum;

  assign fin_fire         = lookup_rsp_valid && par_count_q != '0;
  assign fin_first        = fin_pos_q == '0;
  assign fin_last         = fin_pos_q == rowq_head.count - DEG_W'(1'b1);
  assign lookup_rsp_ready = fin_fire && fin_last;
  assign par_pop          = fin_fire;
  assign rowq_pop         = fin_fire && fin_last;
  assign done             = active_q && rows_done_q == rows_q && !fin_edge_q && !fin_row_q
                         && !edge_we && !col_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      fin_pos_q   <= '0;
      rows_done_q <= '0;
      fin_edge_q  <= 1'b0;
      fin_row_q   <= 1'b0;
    end else begin
      fin_edge_q <= fin_fire && par_head.edge_idx != rowq_head.pivot_edge;
      fin_row_q  <= fin_fire && fin_first;
      if (start) begin
        active_q    <= 1'b1;
        fin_pos_q   <= '0;
        rows_done_q <= '0;
      end else begin
        if (done) begin
          active_q <= 1'b0;
        end
        if (fin_fire) begin
          fin_pos_q <= fin_last ? '0 : fin_pos_q + DEG_W'(1'b1);
          if (fin_last) begin
            rows_done_q <= rows_done_q + ROW_W'(1'b1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rows_q <= start_rows;
    end
    if (fin_fire) begin
      fin_par_q        <= par_head;
      fin_row_idx_q    <= rowq_head.row;
      fin_sum_q        <= rowq_head.sum;
      fin_pivot_col_q  <= rowq_head.pivot_col;
      fin_pivot_edge_q <= rowq_head.pivot_edge;
      fin_pivot_link_q <= rowq_head.pivot_link;
      fin_inv_q        <= lookup_rsp_inv;
    end
  end

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------
  spb_gf_mul u_coef_mul (
    .gf256  (gf256),
    .poly   (poly),
    .a      (fin_par_q.coef),
    .b      (fin_inv_q),
    .product(fin_coef)
  );

  spb_gf_mul u_row_mul (
    .gf256  (gf256),
    .poly   (poly),
    .a      (fin_sum_q),
    .b      (fin_inv_q),
    .product(fin_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_we  <= 1'b0;
      edge_we <= 1'b0;
      acc_we  <= 1'b0;
    end else begin
      col_we  <= fin_row_q;
      acc_we  <= fin_row_q;
      edge_we <= fin_edge_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fin_edge_q) begin
      edge_addr  <= fin_par_q.edge_idx;
      edge_wdata <= '{row: fin_row_idx_q, coef: fin_coef, link: fin_par_q.link};
    end
    if (fin_row_q) begin
      col_addr  <= fin_pivot_col_q;
      col_wdata <= '{row: fin_row_idx_q, pivot: fin_pivot_edge_q, first: fin_pivot_link_q};
      acc_row   <= fin_row_idx_q;
      acc_wdata <= fin_sum;
    end
  end

endmodule
