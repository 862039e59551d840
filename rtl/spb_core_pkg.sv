// =============================================================================
// spb_core_pkg.sv : decoder core internal types
// =============================================================================

package spb_core_pkg;

  import spb_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int SLOT_IDX_W = $clog2(NUM_DEC_SLOTS);
  localparam int HOLD_SLOTS = 2 * DEP_DEPTH;  // layers of a slot not yet retired
  localparam int HOLD_W = $clog2(HOLD_SLOTS);
  localparam int SIB_MAX = COL_DEG_MAX - 1;
  localparam int SIB_CNT_W = $clog2(COL_DEG_MAX);
  localparam int SEQ_G_W = 16;  // global layer sequence
  localparam int POS_W = 4;  // edge position in a row
  localparam int HOLD_AW = HOLD_W + POS_W;  // decision hold address
  localparam int LAYER_EDGE_W = $clog2(NUM_LANES * ROW_DEG_MAX + 1);
  localparam int ROWS_W = $clog2(NUM_LANES + 1);
  localparam int PAGE_CNT_W = MSG_PAGE_W + 1;
  localparam int DBUF_BANKS = 8;  // decision buffer, columns per word
  localparam int DBUF_BANK_W = $clog2(DBUF_BANKS);
  localparam int DBUF_AW = COL_W - DBUF_BANK_W;
  localparam int WR_USER_W = SLOT_IDX_W + HOLD_W + 1;  // C2V write: slot, hold, last word
  localparam int MSG_IN_DEPTH = 2;  // message memory request queue of each port

  // ---------------------------------------------------------------------------
  // Frame record held by the frame table
  // ---------------------------------------------------------------------------
  typedef struct packed {
    spb_frame_cfg_t          cfg;
    logic [FIELD_M_W-1:0]    m;
    logic [COPY_W-1:0]       copy;
    logic [COL_W-1:0]        n;
    logic [ROW_W-1:0]        mrows;
    logic [COL_W-1:0]        k;
    logic [EDGE_CNT_W-1:0]   edges;
    logic [LAYER_W-1:0]      layers;
    logic [ITER_W-1:0]       iter_limit;
    logic [MSG_AW-1:0]       chan_base;     // word of channel message 0 in the frame
  } spb_frame_info_t;

  // Life of a frame. The C2V group is served from the stage grant on, beside
  // the former, and its mapped mark is kept apart.
  typedef enum logic [2:0] {
    FRAME_FREE      = 3'd0,
    FRAME_CHAN_WAIT = 3'd1,
    FRAME_FORMING   = 3'd2,
    FRAME_STAGED    = 3'd3,
    FRAME_DECODE    = 3'd4,
    FRAME_DONE      = 3'd5
  } frame_state_e;

  // ---------------------------------------------------------------------------
  // Edge from the edge fetch, siblings in link order
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [ITER_W-1:0]              iter;
    logic [LAYER_W-1:0]             layer;
    logic [LANE_W-1:0]              lane;
    logic [POS_W-1:0]               pos;
    logic                           row_last;
    logic                           layer_last;
    logic [DEP_DEPTH-1:0]           mask;
    logic [EDGE_W-1:0]              edge_id;
    logic [COL_W-1:0]               col;
    logic [SYM_W-1:0]               coef;
    logic [SIB_CNT_W-1:0]           sib_count;
    logic [SIB_MAX-1:0][EDGE_W-1:0] sib;
  } spb_fetch_edge_t;

  // ---------------------------------------------------------------------------
  // Edge dispatched to a lane
  // ---------------------------------------------------------------------------
  typedef struct packed {
    spb_edge_tag_t                  tag;
    spb_engine_cfg_t                cfg;
    logic                           wide;
    logic [SIB_CNT_W-1:0]           sib_count;
    logic [MSG_AW-1:0]              chan_addr;
    logic [SIB_MAX-1:0][MSG_AW-1:0] sib_addr;
  } spb_lane_edge_t;

  // ---------------------------------------------------------------------------
  // Decision buffer word, eight consecutive columns
  // ---------------------------------------------------------------------------
  typedef logic [DBUF_BANKS-1:0][SYM_W-1:0] spb_dbuf_word_t;

  // ---------------------------------------------------------------------------
  // Decision held until its layer retires
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [COL_W-1:0] col;
    logic [SYM_W-1:0] sym;
  } spb_hold_t;

  // ---------------------------------------------------------------------------
  // Message word layout: entries 0-15 (or 16-31) and the compensation value
  // ---------------------------------------------------------------------------
  function automatic spb_msg_word_t msg_to_word(input spb_msg_t msg, input logic upper);
    spb_msg_word_t word;
    word = '0;
    for (int k = 0; k < ENTRIES_PER_WORD; k++) begin
      word[k*ENTRY_W+:ENTRY_W] = upper ? msg.entry[ENTRIES_PER_WORD+k] : msg.entry[k];
    end
    word[ENTRIES_PER_WORD*ENTRY_W+:COST_W] = msg.comp;
    return word;
  endfunction

  // Word of a message in the frame, one or two words each. Only a wide message
  // has a second word, so the word select fills the low bit.
  function automatic logic [MSG_AW-1:0] msg_offset(input logic [EDGE_W-1:0] index, input logic wide, input logic upper);
    return wide ? {index, upper} : {1'b0, index};
  endfunction

  // Word address of one word of a message behind an area base
  function automatic logic [MSG_AW-1:0] msg_word_addr(input logic [MSG_AW-1:0] base, input logic [EDGE_W-1:0] index,
                                                      input logic wide, input logic upper);
    return base + msg_offset(index, wide, upper);
  endfunction

  // Global layer sequence modulo HOLD_SLOTS, (iter.L + layer) mod 8, from the
  // low bits of the iteration, the layer and the layer count
  function automatic logic [HOLD_W-1:0] hold_index(input logic [HOLD_W-1:0] iter, input logic [HOLD_W-1:0] layer,
                                                   input logic [HOLD_W-1:0] layers);
    logic [HOLD_W-1:0] product;
    product = iter * layers;
    return product + layer;
  endfunction

endpackage
