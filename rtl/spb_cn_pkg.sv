// =============================================================================
// spb_cn_pkg.sv : check node array internal types
// =============================================================================

package spb_cn_pkg;

  import spb_pkg::*;

  // ---------------------------------------------------------------------------
  // Sorter cell of the check engine
  // ---------------------------------------------------------------------------
  localparam int ECN_CELLS = NM_MAX;
  localparam int ECN_INDEX_W = $clog2(NM_MAX);

  // Cycles from the pick of a step in the FB unit to its load into a sorter
  localparam int ECN_LOAD_AHEAD = 3;

  // Sorter contexts of one engine, used in turn
  localparam int ECN_CONTEXTS = 2;

  // A list element is the pair (row of A, column of B). The cell also holds the
  // cost of its right neighbour in the row and the B cost one column further.
  typedef struct packed {
    logic                   valid;
    logic [SUM_W-1:0]       cost;
    logic [ECN_INDEX_W-1:0] row;
    logic [ECN_INDEX_W-1:0] col;
    logic [COST_W-1:0]      row_cost;
    logic [SUM_W-1:0]       next_cost;
    logic                   next_ok;
    logic [COST_W-1:0]      after_cost;
    logic                   after_ok;
  } spb_ecn_cell_t;

  // ---------------------------------------------------------------------------
  // Forward-backward unit
  // ---------------------------------------------------------------------------
  localparam int FB_ENGINES = ECN_PER_LANE;
  localparam int FB_ENGINE_W = $clog2(FB_ENGINES);
  localparam int FB_CHAIN_MAX = ROW_DEG_MAX - 2;  // F, B and V messages per kind
  localparam int FB_STEPS_MAX = 3 * FB_CHAIN_MAX;
  localparam int FB_STEP_W = $clog2(FB_STEPS_MAX + 1);
  localparam int FB_INDEX_W = DEG_W;  // index within a kind, 0 to 11

  // Rows in flight and edge tags of one unit
  localparam int FB_ROWS = 8;
  localparam int FB_TAGS = 32;

  // U: row input, F and B: forward and backward partial, V: middle output
  typedef enum logic [1:0] {
    FB_U = 2'd0,
    FB_F = 2'd1,
    FB_B = 2'd2,
    FB_V = 2'd3
  } spb_fb_kind_e;

  typedef struct packed {
    spb_fb_kind_e           kind;
    logic [FB_INDEX_W-1:0]  index;
  } spb_fb_msg_id_t;

  // Row records and done marks
  localparam int FB_ROW_W = $clog2(FB_ROWS);
  localparam int FB_KINDS = 4;
  localparam int FB_MARKS = 1 << FB_INDEX_W;

  // Message store slots, one per edge in flight
  localparam int FB_SLOTS = FB_TAGS;
  localparam int FB_SLOT_W = $clog2(FB_SLOTS);

  // Message store words: entries 0 to 15 and comp in the low word, entries 16
  // to 31 in the high word, which only n_m above 16 uses
  localparam int FB_NM_NARROW = 16;
  localparam int FB_WORD_W = FB_NM_NARROW * ENTRY_W + COST_W;
  localparam int FB_HIGH_W = MSG_W - FB_WORD_W;
  localparam int FB_ADDR_W = FB_SLOT_W + 1;
  localparam int FB_DEPTH = 2 * FB_SLOTS;

  // Message of a row in flight, and the tag a step carries through its engine
  typedef struct packed {
    logic [FB_ROW_W-1:0]    row;
    spb_fb_msg_id_t         id;
  } spb_fb_key_t;

  localparam int FB_KEY_W = $bits(spb_fb_key_t);

  // One step of a row schedule: the message it produces and its engine
  typedef struct packed {
    logic                   valid;
    spb_fb_kind_e           kind;
    logic [FB_INDEX_W-1:0]  index;
    logic [FB_ENGINE_W-1:0] engine;
    logic [FB_ENGINES-1:0]  engines_left;   // engines of this and every later step
  } spb_fb_step_t;

endpackage
