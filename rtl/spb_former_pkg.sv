// =============================================================================
// spb_former_pkg.sv : symbol former types
// =============================================================================

package spb_former_pkg;

  import spb_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int HALF_BITS = SYM_W / 2;  // bits of a half symbol, GF(256)
  localparam int HALF_SIZE = 1 << HALF_BITS;  // half list entries, GF(256)
  localparam int MAG_W = LLR_W - 1;  // LLR magnitude
  localparam int HALF_COST_W = MAG_W + 2;  // four magnitudes, up to 508
  localparam int HALF_KEY_W = HALF_COST_W + 1;  // {unused value, cost}
  localparam int PAIR_COST_W = HALF_COST_W + 1;  // low plus high, up to 1,016
  localparam int POP_W = NM_W;  // pop index 0 to n_m
  localparam int ENTRY_IDX_W = $clog2(NM_MAX);

  typedef logic [HALF_BITS-1:0] spb_half_t;
  typedef logic [HALF_COST_W-1:0] spb_half_cost_t;
  typedef logic [PAIR_COST_W-1:0] spb_pair_cost_t;

  // ---------------------------------------------------------------------------
  // Symbol record from the front end to a lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [COL_W-1:0]   col;
    logic               gf256;
    logic [NM_W-1:0]    nm;
    logic [COST_W-1:0]  offset;
  } spb_former_meta_t;

  // Half lists sorted by cost and value, and the load costs of every row
  typedef struct packed {
    spb_former_meta_t                  meta;
    spb_half_cost_t [HALF_SIZE-1:0]    low_cost;
    spb_half_t      [HALF_SIZE-1:0]    low_value;
    spb_half_cost_t [HALF_SIZE-1:0]    high_cost;
    spb_half_t      [HALF_SIZE-1:0]    high_value;
    spb_pair_cost_t [HALF_SIZE-1:0]    first_cost;    // low[i] + high[0]
    spb_pair_cost_t [HALF_SIZE-1:0]    second_cost;   // low[i] + high[1]
  } spb_former_sym_t;

  // ---------------------------------------------------------------------------
  // Lane sorter cell, one candidate of a low-half row
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic           valid;
    spb_pair_cost_t cost;         // low[row] + high[column]
    spb_pair_cost_t next_cost;    // low[row] + high[column + 1]
    spb_half_cost_t row_cost;     // low[row]
    spb_half_cost_t skip_cost;    // high[column + 2]
    spb_half_t      row;
    spb_half_t      column;
    logic           more;         // column + 1 below the half size
  } spb_former_cell_t;

  // ---------------------------------------------------------------------------
  // Completed channel message
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [COL_W-1:0]   col;
    logic [SYM_W-1:0]   best;
    spb_msg_t           msg;
  } spb_former_out_t;

endpackage
