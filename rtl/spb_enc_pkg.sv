// =============================================================================
// spb_enc_pkg.sv : encoder sizes and table entries
// =============================================================================

package spb_enc_pkg;

  import spb_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int ROW_IDX_W = $clog2(M_MAX);  // row, or parity column j - K
  localparam int SYMS_PER_WORD = 8;
  localparam int SYM_WORD_W = SYMS_PER_WORD * SYM_W;
  localparam int SYM_WORDS = (N_MAX + SYMS_PER_WORD - 1) / SYMS_PER_WORD;
  localparam int SYM_WORD_AW = $clog2(SYM_WORDS);
  localparam int BEAT_W = AXI_DW;
  localparam int BEATS_MAX = CODE_BITS_MAX / BEAT_W;
  localparam int BEAT_AW = $clog2(BEATS_MAX);
  localparam int BEAT_CNT_W = BEAT_AW + 1;
  localparam int BIT_CNT_W = $clog2(CODE_BITS_MAX) + 1;
  localparam int ETAB_WORD_CNT_W = ETAB_AW + 1;
  localparam int ENC_PAR_DEPTH = 16;  // parity edges waiting
  localparam int ENC_PAR_AW = $clog2(ENC_PAR_DEPTH);
  localparam int ENC_ROWQ_DEPTH = 4;  // rows waiting
  localparam int ENC_ROWQ_AW = $clog2(ENC_ROWQ_DEPTH);

  // ---------------------------------------------------------------------------
  // Encoder tables
  // ---------------------------------------------------------------------------
  // Parity column j, at address j - K
  typedef struct packed {
    logic [ROW_IDX_W-1:0] row;      // pivot row
    logic [EDGE_W-1:0]    pivot;    // edge of the pivot row
    logic [EDGE_W-1:0]    first;    // link of the pivot edge
  } spb_enc_col_t;

  // Parity edge outside its row's pivot, at its edge index
  typedef struct packed {
    logic [ROW_IDX_W-1:0] row;
    logic [SYM_W-1:0]     coef;     // h(r, j) / h(r, pivot)
    logic [EDGE_W-1:0]    link;
  } spb_enc_edge_t;

  // Parity edge waiting for its row's pivot
  typedef struct packed {
    logic [EDGE_W-1:0]    edge_idx;
    logic [SYM_W-1:0]     coef;
    logic [EDGE_W-1:0]    link;
  } spb_enc_par_t;

  // Row at its last edge
  typedef struct packed {
    logic [ROW_IDX_W-1:0] row;
    logic [SYM_W-1:0]     sum;         // sum over information edges of h.c
    logic [ROW_IDX_W-1:0] pivot_col;   // pivot column - K
    logic [EDGE_W-1:0]    pivot_edge;
    logic [EDGE_W-1:0]    pivot_link;
    logic [DEG_W-1:0]     count;       // parity edges
  } spb_enc_row_t;

  localparam int ENC_COL_W = $bits(spb_enc_col_t);
  localparam int ENC_EDGE_W = $bits(spb_enc_edge_t);

endpackage
