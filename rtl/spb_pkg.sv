// =============================================================================
// spb_pkg.sv : shared parameters, types and encodings
// =============================================================================

package spb_pkg;

  // ---------------------------------------------------------------------------
  // Block sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_LANES = 8;  // FB units, rows per layer at most
  localparam int LANE_IDX_W = $clog2(NUM_LANES);  // lane of a row within its layer
  localparam int NM_MAX = 32;  // largest n_m
  localparam int NM_MIN = 8;
  localparam int N_MAX = 682;  // symbols per codeword
  localparam int CODE_BITS_MAX = 4096;  // N.m at most
  localparam int M_MAX = 512;  // rows per profile
  localparam int L_MAX = 512;  // layers per profile
  localparam int E_MAX = 2728;  // edges per profile copy
  localparam int ROW_DEG_MIN = 2;
  localparam int ROW_DEG_MAX = 12;
  localparam int COL_DEG_MAX = 4;
  localparam int NUM_SLOTS = 8;
  localparam int NUM_COPIES = 2 * NUM_SLOTS;
  localparam int NUM_HARQ = 16;
  localparam int NUM_RINGS = 4;
  localparam int DEP_DEPTH = 4;  // hazard mask span, layers of a frame in flight
  localparam int FORMER_LANES = 8;
  localparam int VN_PER_LANE = 4;
  localparam int ECN_PER_LANE = 6;
  localparam int ITER_LIMIT_MAX = 63;
  localparam int NUM_DEC_SLOTS = 2;  // frames decoding at once

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int SYM_W = 8;
  localparam int COST_W = 7;
  localparam int COST_MAX = (1 << COST_W) - 1;
  localparam int SUM_W = COST_W + 1;  // sum of two costs
  localparam int ENTRY_W = SYM_W + COST_W;
  localparam int POLY_W = 9;
  localparam int GF64_DEGREE = 6;  // m of GF(64)
  localparam int GF256_DEGREE = 8;  // m of GF(256)
  localparam int FIELD_M_W = 4;
  localparam int COL_W = 10;
  localparam int ROW_W = 10;  // row count 0..M_MAX
  localparam int LAYER_W = 10;  // layer count 0..L_MAX
  localparam int LAYER_IDX_W = 9;  // layer index 0..L_MAX-1
  localparam int EDGE_W = 12;
  localparam int EDGE_CNT_W = 12;
  localparam int NM_W = 6;
  localparam int BUDGET_W = 7;
  localparam int ITER_W = 6;
  localparam int SLOT_W = 3;
  localparam int COPY_W = 4;  // {slot, copy bit}
  localparam int GEN_W = 8;
  localparam int REF_W = 8;
  localparam int TAG_W = 16;
  localparam int SEQ_W = 16;
  localparam int HARQ_W = 4;
  localparam int RV_W = 2;
  localparam int RING_W = 2;
  localparam int LLR_W = 8;
  localparam int DEG_W = 4;  // row degree 0..12
  localparam int CWT_W = 3;  // column weight 0..4
  localparam int CAUSE_W = 4;

  // ---------------------------------------------------------------------------
  // Profile edge table: one RAM per copy, eight 32-bit entries per word
  // ---------------------------------------------------------------------------
  localparam int EDGE_ENTRY_W = 32;
  localparam int ETAB_WORD_W = 256;
  localparam int EDGES_PER_WORD = ETAB_WORD_W / EDGE_ENTRY_W;
  localparam int ETAB_DEPTH = 384;
  localparam int ETAB_AW = 9;
  localparam int ETAB_EDGE_WORDS = (E_MAX + EDGES_PER_WORD - 1) / EDGES_PER_WORD;  // 341

  // Derived words behind the edges
  localparam int CWT_PER_WORD = ETAB_WORD_W / 2;  // 2-bit weight-1 codes
  localparam int ETAB_CWT_BASE = 344;
  localparam int ETAB_CWT_WORDS = (N_MAX + CWT_PER_WORD - 1) / CWT_PER_WORD;  // 6
  localparam int MASKS_PER_WORD = ETAB_WORD_W / DEP_DEPTH;  // 64 layers
  localparam int ETAB_MASK_BASE = 352;
  localparam int ETAB_MASK_WORDS = L_MAX / MASKS_PER_WORD;  // 8

  typedef struct packed {
    logic [EDGE_W-1:0] link;        // next edge of the same column, derived
    logic              layer_last;  // last edge of the last row of a layer
    logic              row_last;    // last edge of a row
    logic [SYM_W-1:0]  coef;
    logic [COL_W-1:0]  col;
  } spb_edge_t;

  localparam int EDGE_SW_BITS = COL_W + SYM_W + 2;  // bits 19:0 written by software

  typedef logic [ETAB_WORD_W-1:0] spb_etab_word_t;

  // ---------------------------------------------------------------------------
  // Profile header
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [FIELD_M_W-1:0]      m;
    logic [POLY_W-1:0]         poly;
    logic [COL_W-1:0]          n;
    logic [ROW_W-1:0]          mrows;
    logic [NM_W-1:0]           nm;
    logic [BUDGET_W-1:0]       budget;
    logic [COST_W-1:0]         offset;
    logic [ITER_W-1:0]         iter_limit;
    logic [3:0][COL_W-1:0]     punct;       // punctured parity columns per RV
    logic [EDGE_CNT_W-1:0]     edges;
    logic                      encodable;
  } spb_prof_hdr_t;

  // Values filled in by validation
  typedef struct packed {
    logic [LAYER_W-1:0]        layers;
    logic [COL_W-1:0]          k;           // n - mrows
  } spb_prof_derived_t;

  typedef enum logic [CAUSE_W-1:0] {
    PROF_OK          = 4'd0,
    PROF_FIELD       = 4'd1,   // m is neither 6 nor 8
    PROF_POLY        = 4'd2,   // wrong degree or not primitive
    PROF_LENGTH      = 4'd3,   // N = 0, N > N_MAX or N.m > 4,096
    PROF_HEADER      = 4'd4,   // M, n_m, budget, iteration limit or punctured counts out of range
    PROF_EDGE_COUNT  = 4'd5,   // edge count 0 or above E_MAX
    PROF_COL_INDEX   = 4'd6,   // column index >= N
    PROF_COEF        = 4'd7,   // zero coefficient or coefficient >= q
    PROF_ROW_WEIGHT  = 4'd8,   // row of fewer than 2 or more than 12 edges
    PROF_ROW_COUNT   = 4'd9,   // rows in the table differ from M
    PROF_LAYER       = 4'd10,  // more than 8 rows, open layer or layers above L_MAX
    PROF_SHARED_COL  = 4'd11,  // a column appears twice in one layer
    PROF_COL_WEIGHT  = 4'd12,  // column of weight 0 or above 4
    PROF_PIVOT       = 4'd13   // encodable profile without a unique pivot per row
  } spb_prof_cause_e;

  // Shadow content state
  typedef enum logic [1:0] {
    SHADOW_DIRTY      = 2'd0,  // written since the last validation, or never validated
    SHADOW_VALIDATING = 2'd1,
    SHADOW_GOOD       = 2'd2,
    SHADOW_BAD        = 2'd3
  } spb_shadow_state_e;

  typedef enum logic [1:0] {
    SLOT_CMD_NONE     = 2'd0,
    SLOT_CMD_VALIDATE = 2'd1,
    SLOT_CMD_COMMIT   = 2'd2
  } spb_slot_cmd_e;

  // ---------------------------------------------------------------------------
  // Messages
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SYM_W-1:0]  sym;
    logic [COST_W-1:0] cost;     // 0 is the most reliable
  } spb_entry_t;

  // entry[0] is the most reliable entry
  typedef struct packed {
    spb_entry_t [NM_MAX-1:0] entry;
    logic [COST_W-1:0]       comp;
  } spb_msg_t;

  localparam int MSG_W = $bits(spb_msg_t);

  // Candidate of a VN step or a decision, and its operands
  typedef struct packed {
    logic             valid;
    logic [SYM_W-1:0] sym;
    logic [SUM_W-1:0] cost;
  } spb_cand_t;

  // Candidate cost is base plus other, or base plus the compensation
  typedef struct packed {
    logic              valid;
    logic [SYM_W-1:0]  sym;
    logic [COST_W-1:0] base;
    logic [COST_W-1:0] other;
    logic              use_comp;
  } spb_cand_operand_t;

  // ---------------------------------------------------------------------------
  // GF(64) and GF(256) arithmetic
  // ---------------------------------------------------------------------------
  // Symbols of GF(64) sit in the low six bits with the top two bits zero. The
  // polynomial passes without its x^m term.

  // Symbol times x, reduced once
  function automatic logic [SYM_W-1:0] spb_gf_times_x(input logic [SYM_W-1:0] value, input logic gf256,
                                                      input logic [SYM_W-1:0] poly);
    logic             carry;
    logic [SYM_W-1:0] shifted;
    logic [SYM_W-1:0] reduce;
    carry   = gf256 ? value[GF256_DEGREE-1] : value[GF64_DEGREE-1];
    shifted = gf256 ? {value[SYM_W-2:0], 1'b0} : SYM_W'({value[GF64_DEGREE-2:0], 1'b0});
    reduce  = gf256 ? poly : SYM_W'(poly[GF64_DEGREE-1:0]);
    return carry ? (shifted ^ reduce) : shifted;
  endfunction

  // Product of two symbols
  function automatic logic [SYM_W-1:0] spb_gf_multiply(input logic [SYM_W-1:0] a, input logic [SYM_W-1:0] b,
                                                       input logic gf256, input logic [SYM_W-1:0] poly);
    logic [SYM_W-1:0] power;
    logic [SYM_W-1:0] b_field;
    logic [SYM_W-1:0] product;
    power   = gf256 ? a : SYM_W'(a[GF64_DEGREE-1:0]);
    b_field = gf256 ? b : SYM_W'(b[GF64_DEGREE-1:0]);
    product = '0;
    for (int k = 0; k < SYM_W; k++) begin
      product = b_field[k] ? (product ^ power) : product;
      power   = spb_gf_times_x(power, gf256, poly);
    end
    return product;
  endfunction

  // ---------------------------------------------------------------------------
  // Message memory
  // ---------------------------------------------------------------------------
  localparam int MSG_WORD_W = 256;
  localparam int ENTRIES_PER_WORD = 16;
  localparam int MSG_BANKS = 8;
  localparam int MSG_BANK_DEPTH = 1024;
  localparam int MSG_WORDS = MSG_BANKS * MSG_BANK_DEPTH;  // 8,192
  localparam int MSG_AW = 13;
  localparam int MSG_BANK_AW = 10;
  localparam int MSG_PAGE_WORDS = 256;
  localparam int MSG_PAGES = MSG_WORDS / MSG_PAGE_WORDS;  // 32
  localparam int MSG_PAGE_W = 5;
  localparam int MSG_PAGE_AW = 8;  // word of a page
  localparam int MSG_FRAME_PAGES = 27;  // (682 + 2,728).2 words

  typedef logic [MSG_WORD_W-1:0] spb_msg_word_t;

  // ---------------------------------------------------------------------------
  // Frame configuration carried by every issue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  gf256;       // 0 GF(64), 1 GF(256)
    logic [POLY_W-1:0]     poly;
    logic [NM_W-1:0]       nm;
    logic                  wide;        // n_m above 16, two words per message
    logic [BUDGET_W-1:0]   budget;
    logic [COST_W-1:0]     offset;
  } spb_frame_cfg_t;

  // Engine settings, a subset of the frame configuration
  typedef struct packed {
    logic                  gf256;
    logic [NM_W-1:0]       nm;
    logic [BUDGET_W-1:0]   budget;
    logic [COST_W-1:0]     offset;
  } spb_engine_cfg_t;

  // Frames in the core: staging, two decoding, finished and waiting for output
  localparam int NUM_FRAMES = 8;
  localparam int FRAME_W = 3;

  // Message address of a requester: frame, page of the frame, word of the page
  localparam int MSG_VA_W = FRAME_W + MSG_AW;

  // Position of one edge in the layer pipeline
  typedef struct packed {
    logic [FRAME_W-1:0]    frame;
    logic [LAYER_IDX_W-1:0] layer;
    logic [ITER_W-1:0]     iter;
    logic [LANE_IDX_W-1:0] lane;        // row within the layer
    logic [DEG_W-1:0]      pos;         // edge position within the row
    logic                  pos_last;    // last edge of the row
    logic [EDGE_W-1:0]     edge_id;
    logic [COL_W-1:0]      col;
    logic [SYM_W-1:0]      coef;
    logic [SYM_W-1:0]      coef_inv;
  } spb_edge_tag_t;

  localparam int EDGE_TAG_W = $bits(spb_edge_tag_t);

  // Tag of one variable node engine step: the edge tag and whether the step
  // is the last of its edge
  typedef struct packed {
    logic          final_step;
    spb_edge_tag_t edge_tag;
  } spb_vn_step_tag_t;

  localparam int VN_STEP_TAG_W = $bits(spb_vn_step_tag_t);

  // ---------------------------------------------------------------------------
  // Jobs and completions
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ST_CONVERGED   = 2'd0,
    ST_FAILED      = 2'd1,
    ST_ABORTED     = 2'd2,
    ST_BAD_PROFILE = 2'd3
  } spb_status_e;

  typedef enum logic [CAUSE_W-1:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_PROFILE_BAD   = 4'd1,   // active copy failed validation
    CAUSE_NOT_COMMITTED = 4'd2,   // slot never committed since reset
    CAUSE_LENGTH        = 4'd3,   // burst or buffer length disagrees
    CAUSE_SW_ABORT      = 4'd4,
    CAUSE_AXI_READ      = 4'd5,
    CAUSE_AXI_WRITE     = 4'd6,
    CAUSE_NOT_ENCODABLE = 4'd7    // encode job on a profile without pivots
  } spb_cause_e;

  typedef enum logic {
    OP_DECODE = 1'b0,
    OP_ENCODE = 1'b1
  } spb_op_e;

  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    spb_op_e               op;
    logic [RING_W-1:0]     ring;
    logic [TAG_W-1:0]      tag;
    logic [SLOT_W-1:0]     slot;
    logic [COPY_W-1:0]     copy;
    logic [GEN_W-1:0]      gen;
    logic                  copy_ok;     // committed and validated good
    spb_cause_e            copy_cause;
    logic [RV_W-1:0]       rv;
    logic [HARQ_W-1:0]     harq;
    logic                  new_data;
  } spb_job_t;

  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic [RING_W-1:0]     ring;
    logic [TAG_W-1:0]      tag;
    spb_status_e           status;
    logic [ITER_W-1:0]     iters;
    logic [GEN_W-1:0]      gen;
    spb_cause_e            cause;
    logic                  harq_erased; // combined with an erased buffer
    spb_op_e               op;
    logic [SLOT_W-1:0]     slot;
  } spb_cpl_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam int APB_AW = 12;

  localparam logic [APB_AW-1:0] REG_ID = 12'h000;
  localparam logic [APB_AW-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_AW-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_AW-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_AW-1:0] REG_SHADOW_FREE = 12'h018;
  localparam logic [APB_AW-1:0] REG_VALIDATE_DONE = 12'h01C;
  localparam logic [APB_AW-1:0] REG_ABORT = 12'h020;
  localparam logic [APB_AW-1:0] REG_ACCEPTED = 12'h024;
  localparam logic [APB_AW-1:0] REG_COMPLETED = 12'h028;
  localparam logic [APB_AW-1:0] REG_ERROR_INFO = 12'h02C;

  localparam logic [APB_AW-1:0] REG_SLOT_BASE = 12'h100;
  localparam int SLOT_STRIDE = 'h40;
  localparam logic [5:0] SLOT_CMD = 6'h00;
  localparam logic [5:0] SLOT_STATUS = 6'h04;
  localparam logic [5:0] SLOT_REFCNT = 6'h08;
  localparam logic [5:0] SLOT_FIELD = 6'h0C;
  localparam logic [5:0] SLOT_SIZE = 6'h10;
  localparam logic [5:0] SLOT_DECODE = 6'h14;
  localparam logic [5:0] SLOT_PUNCT01 = 6'h18;
  localparam logic [5:0] SLOT_PUNCT23 = 6'h1C;
  localparam logic [5:0] SLOT_EDGES = 6'h20;
  localparam logic [5:0] SLOT_EDGE_PTR = 6'h24;
  localparam logic [5:0] SLOT_EDGE_DATA = 6'h28;
  localparam logic [5:0] SLOT_LAYERS = 6'h2C;

  localparam logic [APB_AW-1:0] REG_RING_BASE = 12'h400;
  localparam int RING_STRIDE = 'h40;
  localparam logic [5:0] RING_SQ_BASE_LO = 6'h00;
  localparam logic [5:0] RING_SQ_BASE_HI = 6'h04;
  localparam logic [5:0] RING_SQ_SIZE = 6'h08;
  localparam logic [5:0] RING_SQ_TAIL = 6'h0C;
  localparam logic [5:0] RING_SQ_HEAD = 6'h10;
  localparam logic [5:0] RING_CQ_BASE_LO = 6'h14;
  localparam logic [5:0] RING_CQ_BASE_HI = 6'h18;
  localparam logic [5:0] RING_CQ_SIZE = 6'h1C;
  localparam logic [5:0] RING_CQ_HEAD = 6'h20;
  localparam logic [5:0] RING_CQ_TAIL = 6'h24;
  localparam logic [5:0] RING_CTRL = 6'h28;
  localparam logic [5:0] RING_STATUS = 6'h2C;

  // Internal register bus from spb_regs to the units that own registers. A request
  // is held until the response handshake; responses may take several cycles.
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [APB_AW-1:0] addr;
    logic [31:0]       wdata;
  } spb_rbus_req_t;

  typedef struct packed {
    logic              ready;   // request done this cycle
    logic [31:0]       rdata;
    logic              err;     // complete with PSLVERR
  } spb_rbus_rsp_t;

  localparam int NUM_ETAB_PORTS = 3;  // scheduler frame slots 0 and 1, encoder
  localparam int NUM_REL_PORTS = 2;  // decoder core, encoder

  localparam logic [31:0] SPB_ID_VALUE = 32'h5350_4231;
  localparam logic [15:0] SPB_VERSION_VALUE = 16'h0100;

  // Interrupt causes (bit positions of IRQ_STATUS)
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_SHADOW_FREE = 1;
  localparam int IRQ_VALIDATE_DONE = 2;
  localparam int IRQ_DESC_ERROR = 3;
  localparam int IRQ_CPL_ERROR = 4;
  localparam int IRQ_BURST_ERROR = 5;
  localparam int IRQ_DATA_ERROR = 6;
  localparam int IRQ_W = 7;

  // ---------------------------------------------------------------------------
  // Offload descriptor and completion record
  // ---------------------------------------------------------------------------
  localparam int AXI_AW = 40;
  localparam int AXI_DW = 128;
  localparam int AXI_IDW = 4;
  localparam int DESC_BYTES = 32;
  localparam int CPL_BYTES = 16;
  localparam int RING_LOG2_MAX = 12;
  localparam int CQ_DEPTH = 16;  // jobs one ring may have in flight

  typedef struct packed {
    logic [23:0]         harq_addr_hi_rsvd;
    logic [7:0]          harq_addr_hi;
    logic [31:0]         harq_addr_lo;
    logic [23:0]         out_addr_hi_rsvd;
    logic [7:0]          out_addr_hi;
    logic [31:0]         out_addr_lo;
    logic [15:0]         length_rsvd;
    logic [15:0]         length;        // bytes of the LLR or info buffer
    logic [23:0]         in_addr_hi_rsvd;
    logic [7:0]          in_addr_hi;
    logic [31:0]         in_addr_lo;
    logic [TAG_W-1:0]    tag;
    logic [4:0]          rsvd0;
    logic                new_data;
    logic [HARQ_W-1:0]   harq;
    logic [RV_W-1:0]     rv;
    logic [SLOT_W-1:0]   slot;
    spb_op_e             op;
  } spb_desc_t;

  typedef struct packed {
    logic [30:0]         rsvd3;
    logic                phase;
    logic [15:0]         rsvd2;
    logic [SEQ_W-1:0]    seq;
    logic [22:0]         rsvd1;
    logic [SLOT_W-1:0]   slot;
    spb_op_e             op;
    logic                harq_erased;
    spb_cause_e          cause;
    logic [GEN_W-1:0]    gen;
    logic [ITER_W-1:0]   iters;
    spb_status_e         status;
    logic [TAG_W-1:0]    tag;
  } spb_cpl_rec_t;

  // ---------------------------------------------------------------------------
  // Inline streams
  // ---------------------------------------------------------------------------
  localparam int AXIS_DW = 64;
  localparam int AXIS_USER_W = 48;
  localparam int LLRS_PER_BEAT = AXIS_DW / LLR_W;
  localparam int LLR_CNT_W = 13;

  typedef struct packed {
    logic [8:0]            rsvd;
    logic [LLR_CNT_W-1:0]  llr_count;
    logic                  new_data;
    logic [HARQ_W-1:0]     harq;
    logic [RV_W-1:0]       rv;
    logic [SLOT_W-1:0]     slot;
    logic [TAG_W-1:0]      tag;
  } spb_burst_hdr_t;

  typedef struct packed {
    logic [10:0]           rsvd;
    logic [LLR_CNT_W-1:0]  info_bits;
    logic [SLOT_W-1:0]     slot;
    logic                  harq_erased;
    spb_cause_e            cause;
    logic [GEN_W-1:0]      gen;
    logic [ITER_W-1:0]     iters;
    spb_status_e           status;
    logic [TAG_W-1:0]      tag;
  } spb_out_hdr_t;

endpackage
