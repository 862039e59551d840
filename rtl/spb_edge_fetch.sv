// =============================================================================
// spb_edge_fetch.sv : edge words, column links and hazard masks
// =============================================================================

module spb_edge_fetch
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame control
  input  logic            start,
  input  spb_frame_info_t start_info,
  input  logic            flush,
  output logic            idle,
  output logic            drained,

  // Edge-table read port
  output logic                         et_req_valid,
  input  logic                         et_req_ready,
  output logic           [ COPY_W-1:0] et_req_copy,
  output logic           [ETAB_AW-1:0] et_req_addr,
  input  logic                         et_rsp_valid,
  input  spb_etab_word_t               et_rsp_data,

  // Edges in decoding order
  output logic            out_valid,
  input  logic            out_ready,
  output spb_fetch_edge_t out_edge
);

  localparam int LOAD_WORDS = ETAB_CWT_WORDS;
  localparam int LOAD_W = $clog2(LOAD_WORDS + 1);
  localparam int CREDITS = 4;
  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int SEL_W = $clog2(EDGES_PER_WORD);
  localparam int MASK_SEL_W = $clog2(MASKS_PER_WORD);
  localparam int CWT_SEL_W = $clog2(CWT_PER_WORD);
  localparam int CWT_AW = $clog2(ETAB_CWT_WORDS);

  localparam logic [4:0] ENTRY_SHIFT = '0;
  localparam logic [7:0] LINK_LSB = 8'(COL_W + SYM_W + 2);
  localparam logic [EDGE_CNT_W-1:0] WORD_ROUND = EDGE_CNT_W'(EDGES_PER_WORD - 1);

  localparam logic [LOAD_W-1:0] LOAD_LAST = LOAD_W'(LOAD_WORDS);
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(CREDITS);
  localparam logic [SEL_W-1:0] SEL_LAST = SEL_W'(EDGES_PER_WORD - 1);
  localparam logic [ETAB_AW-1:0] CWT_BASE = ETAB_AW'(ETAB_CWT_BASE);
  localparam logic [ETAB_AW-1:0] MASK_BASE = ETAB_AW'(ETAB_MASK_BASE);

  typedef enum logic [2:0] {
    KIND_LOAD  = 3'd0,
    KIND_WORD  = 3'd1,
    KIND_LINK1 = 3'd2,
    KIND_LINK2 = 3'd3,
    KIND_MASK  = 3'd4
  } kind_e;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_LOAD = 2'd1,
    ST_RUN  = 2'd2
  } state_e;

  typedef struct packed {
    kind_e                 kind;
    logic [MASK_SEL_W-1:0] sel;     // entry of a word, or layer of a mask word
    logic                  gen;
  } pending_t;

  typedef struct packed {
    logic [ITER_W-1:0]  iter;
    logic [LAYER_W-1:0] layer;
    logic [LANE_W-1:0]  lane;
    logic [POS_W-1:0]   pos;
    logic [EDGE_W-1:0]  edge_id;
    spb_edge_t          entry;
  } raw_edge_t;

  typedef struct packed {
    raw_edge_t            raw;
    logic [1:0]           weight_code;   // weight minus one
    logic [EDGE_W-1:0]    link2;
  } walk_edge_t;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  state_e          state_q;
  spb_frame_info_t info_q;
  logic            gen_q;
  logic [LOAD_W-1:0] load_req_q;
  logic [LOAD_W-1:0] load_rsp_q;

  logic            pend_push;
  logic            pend_ready;
  logic            word_ready;
  logic            link1_ready;
  logic            link2_ready;
  logic            mask_ready;
  logic [EDGE_W-1:0] rsp_link;
  logic [DEP_DEPTH-1:0] rsp_mask;
  logic            pend_valid;
  pending_t        pend_head;
  pending_t        pend_entry;
  logic            rsp_live;

  assign rsp_live = et_rsp_valid && pend_valid && (pend_head.gen == gen_q);
  assign rsp_link = et_rsp_data[{pend_head.sel[SEL_W-1:0], ENTRY_SHIFT} + LINK_LSB +: EDGE_W];
  assign rsp_mask = et_rsp_data[{pend_head.sel, 2'b00} +: DEP_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      gen_q      <= 1'b0;
      load_rsp_q <= '0;
    end else if (flush) begin
      state_q <= ST_IDLE;
      gen_q   <= !gen_q;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q    <= ST_LOAD;
            load_rsp_q <= '0;
          end
        end
        ST_LOAD: begin
          if (rsp_live && pend_head.kind == KIND_LOAD) begin
            load_rsp_q <= load_rsp_q + 1'b1;
            if (load_rsp_q == LOAD_LAST - 1'b1) begin
              state_q <= ST_RUN;
            end
          end
        end
        ST_RUN: begin
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start && state_q == ST_IDLE) begin
      info_q <= start_info;
    end
  end

  // ---------------------------------------------------------------------------
  // Request register and response routing
  // ---------------------------------------------------------------------------
  logic              req_valid_q;
  logic [ETAB_AW-1:0] req_addr_q;
  pending_t          req_pend_q;
  logic              req_load;

  logic              want_load;
  logic              want_word;
  logic              want_link1;
  logic              want_link2;
  logic              want_mask;
  logic              take_mask;
  logic              take_load;
  logic              take_word;
  logic              take_link1;
  logic              take_link2;
  logic [ETAB_AW-1:0] word_addr;
  logic [EDGE_W-1:0] link1_edge;
  logic [EDGE_W-1:0] link2_edge;
  logic [ETAB_AW-1:0] mask_addr;
  logic [MASK_SEL_W-1:0] mask_sel;

  assign req_load   = (!req_valid_q || et_req_ready) && pend_ready;
  assign take_link2 = req_load && want_link2;
  assign take_link1 = req_load && want_link1 && !want_link2;
  assign take_mask  = req_load && want_mask && !want_link1 && !want_link2;
  assign take_word  = req_load && want_word && !want_mask && !want_link1 && !want_link2;
  assign take_load  = req_load && want_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      load_req_q  <= '0;
    end else begin
      if (req_load) begin
        req_valid_q <= take_load || take_word || take_mask || take_link1 || take_link2;
      end
      if (start && state_q == ST_IDLE) begin
        load_req_q <= '0;
      end else if (take_load) begin
        load_req_q <= load_req_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      if (take_link2) begin
        req_addr_q      <= ETAB_AW'(link2_edge[EDGE_W-1:SEL_W]);
        req_pend_q.kind <= KIND_LINK2;
        req_pend_q.sel  <= MASK_SEL_W'(link2_edge[SEL_W-1:0]);
      end else if (take_link1) begin
        req_addr_q      <= ETAB_AW'(link1_edge[EDGE_W-1:SEL_W]);
        req_pend_q.kind <= KIND_LINK1;
        req_pend_q.sel  <= MASK_SEL_W'(link1_edge[SEL_W-1:0]);
      end else if (take_mask) begin
        req_addr_q      <= mask_addr;
        req_pend_q.kind <= KIND_MASK;
        req_pend_q.sel  <= mask_sel;
      end else if (take_word) begin
        req_addr_q      <= word_addr;
        req_pend_q.kind <= KIND_WORD;
        req_pend_q.sel  <= '0;
      end else begin
        req_addr_q      <= CWT_BASE + ETAB_AW'(load_req_q);
        req_pend_q.kind <= KIND_LOAD;
        req_pend_q.sel  <= '0;
      end
      req_pend_q.gen <= gen_q;
    end
  end

  assign et_req_valid = req_valid_q;
  assign et_req_addr  = req_addr_q;
  assign et_req_copy  = info_q.copy;
  assign pend_push    = et_req_valid && et_req_ready;
  assign pend_entry   = req_pend_q;

  // Responses return in order, two cycles after their handshake. A request
  // still waiting at a flush keeps its old generation, so its response is
  // dropped.
  spb_core_fifo #(
    .T    (pending_t),
    .DEPTH(4)
  ) u_pending (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(pend_push),
    .push_ready(pend_ready),
    .push_data (pend_entry),
    .pop_valid (pend_valid),
    .pop_ready (et_rsp_valid),
    .pop_data  (pend_head)
  );

  assign want_load = (state_q == ST_LOAD) && !flush && (load_req_q != LOAD_LAST);

  // ---------------------------------------------------------------------------
  // Edge words
  // ---------------------------------------------------------------------------
  logic [ETAB_AW-1:0]   word_next_q;
  logic [ITER_W-1:0]    word_pass_q;
  logic                 word_done_q;
  logic [CREDIT_W-1:0]  word_credit_q;
  logic                 word_pop;
  logic                 word_valid;
  spb_etab_word_t       word_head;
  logic [ETAB_AW-1:0]   word_count;

  assign word_count = ETAB_AW'((info_q.edges + WORD_ROUND) >> SEL_W);
  assign word_addr  = word_next_q;
  assign want_word  = (state_q == ST_RUN) && !flush && !word_done_q && word_ready
                   && (word_credit_q != CREDIT_FULL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_next_q   <= '0;
      word_pass_q   <= '0;
      word_done_q   <= 1'b0;
      word_credit_q <= '0;
    end else if (flush || (start && state_q == ST_IDLE)) begin
      word_next_q   <= '0;
      word_pass_q   <= '0;
      word_done_q   <= 1'b0;
      word_credit_q <= '0;
    end else begin
      if (take_word) begin
        if (word_next_q == word_count - 1'b1) begin
          word_next_q <= '0;
          word_pass_q <= word_pass_q + 1'b1;
          if (word_pass_q == info_q.iter_limit - 1'b1) begin
            word_done_q <= 1'b1;
          end
        end else begin
          word_next_q <= word_next_q + 1'b1;
        end
      end
      word_credit_q <= word_credit_q + CREDIT_W'(take_word) - CREDIT_W'(word_pop);
    end
  end

  spb_core_fifo #(
    .T    (spb_etab_word_t),
    .DEPTH(CREDITS)
  ) u_words (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (flush),
    .push_valid(rsp_live && pend_head.kind == KIND_WORD),
    .push_ready(word_ready),
    .push_data (et_rsp_data),
    .pop_valid (word_valid),
    .pop_ready (word_pop),
    .pop_data  (word_head)
  );

  // ---------------------------------------------------------------------------
  // Hazard masks
  // ---------------------------------------------------------------------------
  // The mask of every layer is read from the edge table in layer order, a few
  // layers ahead, and joins the first edge of its layer at the output.
  logic [LAYER_W-1:0]  mask_layer_q;
  logic [ITER_W-1:0]   mask_pass_q;
  logic                mask_done_q;
  logic [CREDIT_W-1:0] mask_credit_q;
  logic                mask_pop;
  logic                mask_valid;
  logic [DEP_DEPTH-1:0] mask_head;

  assign mask_addr = MASK_BASE + ETAB_AW'(mask_layer_q >> MASK_SEL_W);
  assign mask_sel  = mask_layer_q[MASK_SEL_W-1:0];
  assign want_mask = (state_q == ST_RUN) && !flush && !mask_done_q && mask_ready
                  && (mask_credit_q != CREDIT_FULL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_layer_q  <= '0;
      mask_pass_q   <= '0;
      mask_done_q   <= 1'b0;
      mask_credit_q <= '0;
    end else if (flush || (start && state_q == ST_IDLE)) begin
      mask_layer_q  <= '0;
      mask_pass_q   <= '0;
      mask_done_q   <= 1'b0;
      mask_credit_q <= '0;
    end else begin
      if (take_mask) begin
        if (mask_layer_q == info_q.layers - 1'b1) begin
          mask_layer_q <= '0;
          mask_pass_q  <= mask_pass_q + 1'b1;
          if (mask_pass_q == info_q.iter_limit - 1'b1) begin
            mask_done_q <= 1'b1;
          end
        end else begin
          mask_layer_q <= mask_layer_q + 1'b1;
        end
      end
      mask_credit_q <= mask_credit_q + CREDIT_W'(take_mask) - CREDIT_W'(mask_pop);
    end
  end

  spb_core_fifo #(
    .T    (logic [DEP_DEPTH-1:0]),
    .DEPTH(CREDITS)
  ) u_masks (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (flush),
    .push_valid(rsp_live && pend_head.kind == KIND_MASK),
    .push_ready(mask_ready),
    .push_data (rsp_mask),
    .pop_valid (mask_valid),
    .pop_ready (mask_pop),
    .pop_data  (mask_head)
  );

  // ---------------------------------------------------------------------------
  // Edge extraction
  // ---------------------------------------------------------------------------
  logic [EDGE_W-1:0]  ext_edge_q;
  logic [ITER_W-1:0]  ext_iter_q;
  logic [LAYER_W-1:0] ext_layer_q;
  logic [LANE_W-1:0]  ext_lane_q;
  logic [POS_W-1:0]   ext_pos_q;
  logic               ext_done_q;
  spb_edge_t          ext_entry;
  logic               ext_fire;
  logic               ext_table_end;

  logic               s1_valid_q;
  raw_edge_t          s1_q;
  logic               s1_take;

  assign ext_entry     = spb_edge_t'(word_head[{ext_edge_q[SEL_W-1:0], ENTRY_SHIFT} +: EDGE_ENTRY_W]);
  assign ext_table_end = (ext_edge_q == info_q.edges - 1'b1);
  assign ext_fire      = (state_q == ST_RUN) && !flush && !ext_done_q && word_valid
                      && (!s1_valid_q || s1_take);
  assign word_pop      = ext_fire && (ext_table_end || ext_edge_q[SEL_W-1:0] == SEL_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_edge_q  <= '0;
      ext_iter_q  <= '0;
      ext_layer_q <= '0;
      ext_lane_q  <= '0;
      ext_pos_q   <= '0;
      ext_done_q  <= 1'b0;
    end else if (flush || (start && state_q == ST_IDLE)) begin
      ext_edge_q  <= '0;
      ext_iter_q  <= '0;
      ext_layer_q <= '0;
      ext_lane_q  <= '0;
      ext_pos_q   <= '0;
      ext_done_q  <= 1'b0;
    end else if (ext_fire) begin
      if (ext_table_end) begin
        ext_edge_q  <= '0;
        ext_iter_q  <= ext_iter_q + 1'b1;
        ext_layer_q <= '0;
        ext_lane_q  <= '0;
        ext_pos_q   <= '0;
        if (ext_iter_q == info_q.iter_limit - 1'b1) begin
          ext_done_q <= 1'b1;
        end
      end else begin
        ext_edge_q <= ext_edge_q + 1'b1;
        if (ext_entry.layer_last) begin
          ext_layer_q <= ext_layer_q + 1'b1;
          ext_lane_q  <= '0;
          ext_pos_q   <= '0;
        end else if (ext_entry.row_last) begin
          ext_lane_q <= ext_lane_q + 1'b1;
          ext_pos_q  <= '0;
        end else begin
          ext_pos_q <= ext_pos_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column weights
  // ---------------------------------------------------------------------------
  // The weight words are loaded from the edge table when the frame starts.
  // The look-up is answered in the cycle after the extraction and the weight
  // is kept in s1 while the stage waits.
  spb_etab_word_t      weight_rd_data;
  logic                s1_fresh_q;
  logic [1:0]          s1_weight_q;
  logic [1:0]          s1_weight;

  spb_ram_1r1w #(
    .DEPTH(ETAB_CWT_WORDS),
    .WIDTH(ETAB_WORD_W)
  ) u_weights (
    .clk    (clk),
    .rd_req (ext_fire),
    .rd_addr(CWT_AW'(ext_entry.col >> CWT_SEL_W)),
    .rd_data(weight_rd_data),
    .wr_req (rsp_live && pend_head.kind == KIND_LOAD),
    .wr_addr(load_rsp_q[CWT_AW-1:0]),
    .wr_data(et_rsp_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_fresh_q <= 1'b0;
    end else begin
      s1_fresh_q <= ext_fire;
    end
  end

  assign s1_weight = s1_fresh_q ? weight_rd_data[{s1_q.entry.col[CWT_SEL_W-1:0], 1'b0}+:2] : s1_weight_q;

  always_ff @(posedge clk) begin
    if (s1_fresh_q) begin
      s1_weight_q <= s1_weight;
    end
  end

  // ---------------------------------------------------------------------------
  // First link request
  // ---------------------------------------------------------------------------
  logic                 s1_need;
  logic [CREDIT_W-1:0]  link1_credit_q;
  logic                 qa_ready;
  walk_edge_t           qa_push;
  logic                 link1_pop;

  assign s1_need    = s1_weight[1];
  assign link1_edge = s1_q.entry.link;
  assign want_link1 = s1_valid_q && s1_need && qa_ready && !flush && link1_ready
                   && (link1_credit_q != CREDIT_FULL);
  assign s1_take    = s1_valid_q && qa_ready && (!s1_need || take_link1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (flush) begin
      s1_valid_q <= 1'b0;
    end else if (ext_fire) begin
      s1_valid_q <= 1'b1;
    end else if (s1_take) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ext_fire) begin
      s1_q.iter    <= ext_iter_q;
      s1_q.layer   <= ext_layer_q;
      s1_q.lane    <= ext_lane_q;
      s1_q.pos     <= ext_pos_q;
      s1_q.edge_id <= ext_edge_q;
      s1_q.entry   <= ext_entry;
    end
  end

  always_comb begin
    qa_push             = '0;
    qa_push.raw         = s1_q;
    qa_push.weight_code = s1_weight;
  end

  // ---------------------------------------------------------------------------
  // Link walk, first step
  // ---------------------------------------------------------------------------
  logic               qa_valid;
  walk_edge_t         qa_head;
  logic               qa_pop;
  logic               link1_valid;
  logic [EDGE_W-1:0]  link1_head;
  logic               qa_need2;
  logic [CREDIT_W-1:0] link2_credit_q;
  logic               qb_ready;
  walk_edge_t         qb_push;
  logic               link2_pop;

  spb_core_fifo #(
    .T    (walk_edge_t),
    .DEPTH(CREDITS)
  ) u_walk1 (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (flush),
    .push_valid(s1_take),
    .push_ready(qa_ready),
    .push_data (qa_push),
    .pop_valid (qa_valid),
    .pop_ready (qa_pop),
    .pop_data  (qa_head)
  );

  spb_core_fifo #(
    .T    (logic [EDGE_W-1:0]),
    .DEPTH(CREDITS)
  ) u_link1 (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (flush),
    .push_valid(rsp_live && pend_head.kind == KIND_LINK1),
    .push_ready(link1_ready),
    .push_data (rsp_link),
    .pop_valid (link1_valid),
    .pop_ready (link1_pop),
    .pop_data  (link1_head)
  );

  assign qa_need2   = (qa_head.weight_code == 2'd3);
  assign link2_edge = link1_head;
  assign want_link2 = qa_valid && qa_head.weight_code[1] && link1_valid && qa_need2 && qb_ready
                   && !flush && link2_ready && (link2_credit_q != CREDIT_FULL);
  assign qa_pop     = qa_valid && qb_ready && !flush
                   && (!qa_head.weight_code[1] || (link1_valid && (!qa_need2 || take_link2)));
  assign link1_pop  = qa_pop && qa_head.weight_code[1];

  always_comb begin
    qb_push       = qa_head;
    qb_push.link2 = qa_head.weight_code[1] ? link1_head : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link1_credit_q <= '0;
      link2_credit_q <= '0;
    end else if (flush) begin
      link1_credit_q <= '0;
      link2_credit_q <= '0;
    end else begin
      link1_credit_q <= link1_credit_q + CREDIT_W'(take_link1) - CREDIT_W'(link1_pop);
      link2_credit_q <= link2_credit_q + CREDIT_W'(take_link2) - CREDIT_W'(link2_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Link walk, second step
  // ---------------------------------------------------------------------------
  logic              qb_valid;
  walk_edge_t        qb_head;
  logic              qb_pop;
  logic              link2_valid;
  logic [EDGE_W-1:0] link2_head;
  logic              out_room;
  spb_fetch_edge_t   out_push;
  logic              qb_first;

  spb_core_fifo #(
    .T    (walk_edge_t),
    .DEPTH(CREDITS)
  ) u_walk2 (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (flush),
    .push_valid(qa_pop),
    .push_ready(qb_ready),
    .push_data (qb_push),
    .pop_valid (qb_valid),
    .pop_ready (qb_pop),
    .pop_data  (qb_head)
  );

  spb_core_fifo #(
    .T    (logic [EDGE_W-1:0]),
    .DEPTH(CREDITS)
  ) u_link2 (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (flush),
    .push_valid(rsp_live && pend_head.kind == KIND_LINK2),
    .push_ready(link2_ready),
    .push_data (rsp_link),
    .pop_valid (link2_valid),
    .pop_ready (link2_pop),
    .pop_data  (link2_head)
  );

  assign qb_first  = (qb_head.raw.lane == '0) && (qb_head.raw.pos == '0);
  assign qb_pop    = qb_valid && out_room && !flush
                  && ((qb_head.weight_code != 2'd3) || link2_valid)
                  && (!qb_first || mask_valid);
  assign link2_pop = qb_pop && (qb_head.weight_code == 2'd3);
  assign mask_pop  = qb_pop && qb_first;

  // Siblings in link order; the first iteration keeps only earlier edges
  always_comb begin
    logic [SIB_MAX-1:0][EDGE_W-1:0] chain;
    logic [SIB_CNT_W-1:0]           kept;
    chain[0] = qb_head.raw.entry.link;
    chain[1] = qb_head.link2;
    chain[2] = link2_head;
    kept     = '0;

    out_push            = '0;
    out_push.iter       = qb_head.raw.iter;
    out_push.layer      = qb_head.raw.layer;
    out_push.lane       = qb_head.raw.lane;
    out_push.pos        = qb_head.raw.pos;
    out_push.row_last   = qb_head.raw.entry.row_last;
    out_push.layer_last = qb_head.raw.entry.layer_last;
    out_push.mask       = qb_first ? mask_head : '0;
    out_push.edge_id    = qb_head.raw.edge_id;
    out_push.col        = qb_head.raw.entry.col;
    out_push.coef       = qb_head.raw.entry.coef;
    for (int k = 0; k < SIB_MAX; k++) begin
      if ((SIB_CNT_W'(unsigned'(k)) < qb_head.weight_code)
          && ((qb_head.raw.iter != '0) || (chain[k] < qb_head.raw.edge_id))) begin
        out_push.sib[kept] = chain[k];
        kept               = kept + 1'b1;
      end
    end
    out_push.sib_count = kept;
  end

  spb_core_fifo #(
    .T    (spb_fetch_edge_t),
    .DEPTH(2)
  ) u_out (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (flush),
    .push_valid(qb_pop),
    .push_ready(out_room),
    .push_data (out_push),
    .pop_valid (out_valid),
    .pop_ready (out_ready),
    .pop_data  (out_edge)
  );

  assign idle    = (state_q == ST_IDLE) && !pend_valid && !req_valid_q;
  assign drained = (state_q == ST_RUN) && ext_done_q && !s1_valid_q && !qa_valid && !qb_valid && !out_valid;

endmodule
