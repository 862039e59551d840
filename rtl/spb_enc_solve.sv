// =============================================================================
// spb_enc_solve.sv : encoder solve pass, one parity column per cycle
// =============================================================================

// Column j takes the accumulator of its pivot row r, which holds
//   acc(r) = h(r, pivot)^-1 . sum over the other edges of r of h(r, v).c(v),
// the scaled coefficients and the scaled systematic sum from the scan pass
// having folded in the division. c(j) is then pushed into every other row r'
// of the column as acc(r') ^= g(r', j).c(j), with g the scaled coefficient.
//
// A slot is one push. A column of weight w takes max(1, w - 1) slots, so the
// weight-2 columns of the E2RC structure take one cycle each. Slots move down
// a pipeline that never stalls:
//   walk    column record, then the column's other edges along the links
//   read 1  eight accumulators around the pivot row
//   read 2  the pivot row's accumulator
//   loop    c(j), and the push of this slot through the one multiplier
//
// The accumulators are flops, 4,096 bits. Per cycle the loop reads one pivot
// row and read-modify-writes another, more than a one-port RAM gives. A push
// is therefore an in-place XOR with a decoded row enable and needs no read
// port, and the only read (the pivot row) is a two-stage mux. A push that
// lands while its row is in the read stages is XORed into the read copy too,
// and the bypass into the loop register covers the push of the same cycle.
module spb_enc_solve
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Job
  input logic              start,
  input logic [ ROW_W-1:0] start_rows,
  input logic [ COL_W-1:0] start_punct,
  input logic              gf256,
  input logic [POLY_W-1:0] poly,

  // Encoder tables from the scan pass
  input logic                          col_we,
  input logic          [ROW_IDX_W-1:0] col_addr,
  input spb_enc_col_t                  col_wdata,
  input logic                          edge_we,
  input logic          [   EDGE_W-1:0] edge_addr,
  input spb_enc_edge_t                 edge_wdata,
  input logic                          acc_we,
  input logic          [ROW_IDX_W-1:0] acc_row,
  input logic          [    SYM_W-1:0] acc_wdata,

  // Transmitted parity symbols in column order
  output logic             sym_valid,
  output logic [SYM_W-1:0] sym_data,
  output logic             sym_last
);

  localparam int COLQ_DEPTH = 4;
  localparam int COLQ_AW = $clog2(COLQ_DEPTH);
  localparam int LANE_AW = $clog2(SYMS_PER_WORD);

  typedef logic [SYMS_PER_WORD-1:0][SYM_W-1:0] block_t;

  typedef struct packed {
    spb_enc_col_t         rec;
    logic                 single;     // weight 1, no push
    logic                 send;       // not punctured
    logic                 last_col;
  } colq_t;

  typedef struct packed {
    logic                 first;      // first slot of its column
    logic                 push;
    logic [ROW_IDX_W-1:0] row;        // pivot row of the column
    logic [ROW_IDX_W-1:0] target;     // row pushed into
    logic [SYM_W-1:0]     coef;
    logic                 send;
    logic                 last_col;
  } slot_t;

  // Loop stage, without the pivot row
  typedef struct packed {
    logic                 first;
    logic                 push;
    logic [ROW_IDX_W-1:0] target;
    logic [SYM_W-1:0]     coef;
    logic                 send;
    logic                 last_col;
  } loop_slot_t;

  // ---------------------------------------------------------------------------
  // Column records
  // ---------------------------------------------------------------------------
  logic                 active_q;
  logic [ROW_W-1:0]     rows_q;
  logic [ROW_W-1:0]     punct_q;
  logic [ROW_W-1:0]     col_idx_q;
  logic                 col_pending_q;
  logic                 col_send_q;
  logic                 col_last_q;
  logic                 col_read;
  spb_enc_col_t         col_rdata;

  colq_t                colq_q [COLQ_DEPTH];
  logic [COLQ_AW-1:0]   colq_wr_q;
  logic [COLQ_AW-1:0]   colq_rd_q;
  logic [COLQ_AW:0]     colq_count_q;
  logic                 colq_pop;
  colq_t                colq_head;

  logic                 loop_valid_q;
  loop_slot_t           loop_q;

  assign col_read  = active_q && col_idx_q != rows_q
                  && colq_count_q + (COLQ_AW+1)'(col_pending_q) < (COLQ_AW+1)'(unsigned'(COLQ_DEPTH));
  assign colq_head = colq_q[colq_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      col_pending_q <= 1'b0;
      colq_wr_q     <= '0;
      colq_rd_q     <= '0;
      colq_count_q  <= '0;
    end else begin
      col_pending_q <= col_read;
      if (start) begin
        active_q <= 1'b1;
      end else if (col_read && col_idx_q == rows_q - ROW_W'(1'b1)) begin
        active_q <= 1'b0;
      end
      if (col_pending_q) begin
        colq_wr_q <= colq_wr_q + COLQ_AW'(1'b1);
      end
      if (colq_pop) begin
        colq_rd_q <= colq_rd_q + COLQ_AW'(1'b1);
      end
      colq_count_q <= colq_count_q + (COLQ_AW + 1)'(col_pending_q) - (COLQ_AW + 1)'(colq_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      rows_q    <= start_rows;
      punct_q   <= start_punct;
      col_idx_q <= '0;
    end else if (col_read) begin
      col_idx_q  <= col_idx_q + ROW_W'(1'b1);
      col_send_q <= col_idx_q >= punct_q;
      col_last_q <= col_idx_q == rows_q - ROW_W'(1'b1);
    end
    if (col_pending_q) begin
      colq_q[colq_wr_q] <= '{
          rec: col_rdata,
          single: col_rdata.first == col_rdata.pivot,
          send: col_send_q,
          last_col: col_last_q
      };
    end
  end

  spb_ram #(
    .DEPTH(M_MAX),
    .WIDTH(ENC_COL_W)
  ) u_col_ram (
    .clk  (clk),
    .req  (col_we || col_read),
    .we   (col_we),
    .addr (col_we ? col_addr : col_idx_q[ROW_IDX_W-1:0]),
    .wdata(col_wdata),
    .rdata(col_rdata)
  );

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  // The read data of the edge RAM gives the next link, so the read address of
  // the next cycle comes from the read data of this one.
  logic                 walk_valid_q;
  logic                 walk_read_q;      // an edge read is on its way
  logic                 walk_first_q;
  logic [ROW_IDX_W-1:0] walk_row_q;
  logic [EDGE_W-1:0]    walk_pivot_q;
  logic                 walk_send_q;
  logic                 walk_last_col_q;
  spb_enc_edge_t        edge_rdata;
  logic                 walk_last;
  logic                 walk_next;
  logic                 walk_follow;
  logic                 walk_load;
  logic                 edge_read;
  logic [EDGE_W-1:0]    edge_read_addr;
  slot_t                walk_slot;

  assign walk_last   = !walk_read_q || edge_rdata.link == walk_pivot_q;
  assign walk_next   = !walk_valid_q || walk_last;
  assign walk_follow = walk_valid_q && !walk_last;
  assign walk_load   = walk_next && colq_count_q != '0;
  assign colq_pop    = walk_load;
  assign edge_read   = walk_follow || (walk_load && !colq_head.single);
  assign edge_read_addr = walk_follow ? edge_rdata.link : colq_head.rec.first;

  always_comb begin
    walk_slot.first    = walk_first_q;
    walk_slot.push     = walk_read_q;
    walk_slot.row      = walk_row_q;
    walk_slot.target   = edge_rdata.row;
    walk_slot.coef     = edge_rdata.coef;
    walk_slot.send     = walk_send_q;
    walk_slot.last_col = walk_last_col_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      walk_read_q  <= 1'b0;
      walk_first_q <= 1'b0;
    end else if (walk_follow) begin
      walk_first_q <= 1'b0;
    end else begin
      walk_valid_q <= walk_load;
      walk_read_q  <= walk_load && !colq_head.single;
      walk_first_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_load) begin
      walk_row_q      <= colq_head.rec.row;
      walk_pivot_q    <= colq_head.rec.pivot;
      walk_send_q     <= colq_head.send;
      walk_last_col_q <= colq_head.last_col;
    end
  end

  spb_ram #(
    .DEPTH(E_MAX),
    .WIDTH(ENC_EDGE_W)
  ) u_edge_ram (
    .clk  (clk),
    .req  (edge_we || edge_read),
    .we   (edge_we),
    .addr (edge_we ? edge_addr : edge_read_addr),
    .wdata(edge_wdata),
    .rdata(edge_rdata)
  );

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0]     acc_q [M_MAX];
  logic                 push_en;
  logic [SYM_W-1:0]     push_value;
  logic                 acc_en;
  logic [ROW_IDX_W-1:0] acc_target;
  logic [SYM_W-1:0]     acc_keep;
  logic [SYM_W-1:0]     acc_data;

  assign push_en    = loop_valid_q && loop_q.push;
  assign acc_en     = acc_we || push_en;
  assign acc_target = acc_we ? acc_row : loop_q.target;
  assign acc_keep   = acc_we ? '0 : '1;
  assign acc_data   = acc_we ? acc_wdata : push_value;

  always_ff @(posedge clk) begin
    for (int row = 0; row < M_MAX; row++) begin
      if (acc_en && acc_target == ROW_IDX_W'(unsigned'(row))) begin
        acc_q[row] <= (acc_q[row] & acc_keep) ^ acc_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pivot read
  // ---------------------------------------------------------------------------
  logic                 slot_valid_q;
  slot_t                slot_q;
  logic                 read_valid_q;
  slot_t                read_q;
  block_t               read_block_q;
  logic                 pick_valid_q;
  slot_t                pick_q;
  logic [SYM_W-1:0]     pick_value_q;
  block_t               block_rd;
  block_t               block_merged;
  logic [SYM_W-1:0]     pick_merged;

  always_comb begin
    for (int lane = 0; lane < SYMS_PER_WORD; lane++) begin
      block_rd[lane] = acc_q[{slot_q.row[ROW_IDX_W-1:LANE_AW], LANE_AW'(lane)}];
    end
    block_merged = block_rd;
    if (push_en && loop_q.target[ROW_IDX_W-1:LANE_AW] == slot_q.row[ROW_IDX_W-1:LANE_AW]) begin
      block_merged[loop_q.target[LANE_AW-1:0]] = block_rd[loop_q.target[LANE_AW-1:0]] ^ push_value;
    end
  end

  assign pick_merged = read_block_q[read_q.row[LANE_AW-1:0]]
                     ^ ((push_en && loop_q.target == read_q.row) ? push_value : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
      pick_valid_q <= 1'b0;
      loop_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= walk_valid_q;
      read_valid_q <= slot_valid_q;
      pick_valid_q <= read_valid_q;
      loop_valid_q <= pick_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid_q) begin
      slot_q <= walk_slot;
    end
    if (slot_valid_q) begin
      read_q       <= slot_q;
      read_block_q <= block_merged;
    end
    if (read_valid_q) begin
      pick_q       <= read_q;
      pick_value_q <= pick_merged;
    end
    if (pick_valid_q) begin
      loop_q <= '{
          first: pick_q.first,
          push: pick_q.push,
          target: pick_q.target,
          coef: pick_q.coef,
          send: pick_q.send,
          last_col: pick_q.last_col
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0] value_q;

  spb_gf_mul u_push_mul (
    .gf256  (gf256),
    .poly   (poly),
    .a      (loop_q.coef),
    .b      (value_q),
    .product(push_value)
  );

  always_ff @(posedge clk) begin
    if (pick_valid_q && pick_q.first) begin
      value_q <= pick_value_q ^ ((push_en && loop_q.target == pick_q.row) ? push_value : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Parity symbols out
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_valid <= 1'b0;
    end else begin
      sym_valid <= loop_valid_q && loop_q.first && loop_q.send;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_valid_q && loop_q.first) begin
      sym_data <= value_q;
      sym_last <= loop_q.last_col;
    end
  end

endmodule
