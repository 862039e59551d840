// =============================================================================
// spb_operand_gather.sv : channel and sibling reads of one lane
// =============================================================================

module spb_operand_gather
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Lane queues of the two slots
  input  logic           [NUM_DEC_SLOTS-1:0] src_valid,
  output logic           [NUM_DEC_SLOTS-1:0] src_ready,
  input  spb_lane_edge_t [NUM_DEC_SLOTS-1:0] src_edge,

  // Message memory read port
  output logic                         rd_req_valid,
  input  logic                         rd_req_ready,
  output logic          [MSG_VA_W-1:0] rd_req_addr,
  input  logic                         rd_rsp_valid,
  output logic                         rd_rsp_ready,
  input  spb_msg_word_t                rd_rsp_data,

  // VN unit input
  output logic                            vn_valid,
  input  logic                            vn_ready,
  output spb_msg_t                        vn_channel,
  output spb_msg_t        [  SIB_MAX-1:0] vn_sibling,
  output logic            [SIB_CNT_W-1:0] vn_count,
  output spb_engine_cfg_t                 vn_cfg,
  output spb_edge_tag_t                   vn_tag
);

  // Read descriptors in flight
  localparam int DESC_DEPTH = 4;

  typedef struct packed {
    spb_edge_tag_t        tag;
    spb_engine_cfg_t      cfg;
    logic                 wide;
    logic [SIB_CNT_W-1:0] count;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Row arbitration between the slots
  // ---------------------------------------------------------------------------
  // A lane takes whole rows, alternating between the slots when both wait. The
  // choice is held from the first request of a row, so the request address
  // stays stable under backpressure.
  logic                  lock_q;
  logic [SLOT_IDX_W-1:0] lock_src_q;
  logic [SLOT_IDX_W-1:0] last_src_q;
  logic [SLOT_IDX_W-1:0] src;
  logic                  src_any;
  spb_lane_edge_t        cur;
  logic                  edge_done;

  always_comb begin
    src_any = 1'b0;
    src     = lock_src_q;
    if (!lock_q) begin
      if (src_valid[!last_src_q]) begin
        src     = !last_src_q;
        src_any = 1'b1;
      end else if (src_valid[last_src_q]) begin
        src     = last_src_q;
        src_any = 1'b1;
      end
    end else begin
      src_any = src_valid[lock_src_q];
    end
  end

  assign cur = src_edge[src];

  always_comb begin
    src_ready      = '0;
    src_ready[src] = edge_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q     <= 1'b0;
      lock_src_q <= '0;
      last_src_q <= '0;
    end else if (edge_done) begin
      lock_q     <= !cur.tag.pos_last;
      lock_src_q <= src;
      last_src_q <= src;
    end else if (rd_req_valid && !lock_q) begin
      lock_q     <= 1'b1;
      lock_src_q <= src;
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests: channel message, then siblings, one or two words each
  // ---------------------------------------------------------------------------
  logic [SIB_CNT_W-1:0] req_msg_q;
  logic                 req_word_q;
  logic                 desc_ready;
  logic                 req_fire;
  logic                 req_msg_last;
  logic                 req_word_last;
  desc_t                desc_push;

  assign req_msg_last  = (req_msg_q == cur.sib_count);
  assign req_word_last = !cur.wide || req_word_q;
  assign rd_req_valid  = src_any && desc_ready;
  assign req_fire      = rd_req_valid && rd_req_ready;
  assign edge_done     = req_fire && req_msg_last && req_word_last;

  always_comb begin
    logic [MSG_AW-1:0] base;
    base = cur.chan_addr;
    for (int k = 1; k <= SIB_MAX; k++) begin
      if (req_msg_q == SIB_CNT_W'(unsigned'(k))) begin
        base = cur.sib_addr[k-1];
      end
    end
    rd_req_addr = {cur.tag.frame, base + MSG_AW'(req_word_q)};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_msg_q  <= '0;
      req_word_q <= 1'b0;
    end else if (req_fire) begin
      if (!req_word_last) begin
        req_word_q <= 1'b1;
      end else begin
        req_word_q <= 1'b0;
        req_msg_q  <= req_msg_last ? '0 : req_msg_q + 1'b1;
      end
    end
  end

  always_comb begin
    desc_push       = '0;
    desc_push.tag   = cur.tag;
    desc_push.cfg   = cur.cfg;
    desc_push.wide  = cur.wide;
    desc_push.count = cur.sib_count;
  end

  // ---------------------------------------------------------------------------
  // Response assembly
  // ---------------------------------------------------------------------------
  logic                 desc_valid;
  desc_t                desc_head;
  spb_edge_tag_t        asm_tag_q;
  spb_engine_cfg_t      asm_cfg_q;
  logic [SIB_CNT_W-1:0] asm_count_q;
  logic                 asm_full_q;
  logic [SIB_CNT_W-1:0] rsp_msg_q;
  logic                 rsp_word_q;
  spb_msg_t [COL_DEG_MAX-1:0] asm_q;
  logic                 rsp_fire;
  logic                 rsp_msg_last;
  logic                 rsp_word_last;

  spb_core_fifo #(
    .T    (desc_t),
    .DEPTH(DESC_DEPTH)
  ) u_desc (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (1'b0),
    .push_valid(edge_done),
    .push_ready(desc_ready),
    .push_data (desc_push),
    .pop_valid (desc_valid),
    .pop_ready (rsp_fire && rsp_msg_last && rsp_word_last),
    .pop_data  (desc_head)
  );

  // The next edge may start to fill the assembly registers in the cycle in
  // which the VN unit takes the current one, because the unit samples them on
  // that same edge.
  assign rd_rsp_ready  = desc_valid && (!asm_full_q || vn_ready);
  assign rsp_fire      = rd_rsp_valid && rd_rsp_ready;
  assign rsp_msg_last  = (rsp_msg_q == desc_head.count);
  assign rsp_word_last = !desc_head.wide || rsp_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_full_q <= 1'b0;
      rsp_msg_q  <= '0;
      rsp_word_q <= 1'b0;
    end else begin
      if (rsp_fire) begin
        if (!rsp_word_last) begin
          rsp_word_q <= 1'b1;
        end else begin
          rsp_word_q <= 1'b0;
          rsp_msg_q  <= rsp_msg_last ? '0 : rsp_msg_q + 1'b1;
        end
      end
      if (rsp_fire && rsp_msg_last && rsp_word_last) begin
        asm_full_q <= 1'b1;
      end else if (vn_valid && vn_ready) begin
        asm_full_q <= 1'b0;
      end
    end
  end

  // Word 0 holds entries 0 to 15 and the compensation value, word 1 the rest
  always_ff @(posedge clk) begin
    if (rsp_fire && rsp_msg_last && rsp_word_last) begin
      asm_tag_q   <= desc_head.tag;
      asm_cfg_q   <= desc_head.cfg;
      asm_count_q <= desc_head.count;
    end
    if (rsp_fire) begin
      for (int k = 0; k < ENTRIES_PER_WORD; k++) begin
        if (rsp_word_q) begin
          asm_q[rsp_msg_q].entry[ENTRIES_PER_WORD+k] <= spb_entry_t'(rd_rsp_data[k*ENTRY_W+:ENTRY_W]);
        end else begin
          asm_q[rsp_msg_q].entry[k] <= spb_entry_t'(rd_rsp_data[k*ENTRY_W+:ENTRY_W]);
          if (!desc_head.wide) begin
            asm_q[rsp_msg_q].entry[ENTRIES_PER_WORD+k] <= '0;
          end
        end
      end
      if (!rsp_word_q) begin
        asm_q[rsp_msg_q].comp <= rd_rsp_data[ENTRIES_PER_WORD*ENTRY_W+:COST_W];
      end
    end
  end

  assign vn_valid   = asm_full_q;
  assign vn_channel = asm_q[0];
  assign vn_count   = asm_count_q;
  assign vn_cfg     = asm_cfg_q;
  assign vn_tag     = asm_tag_q;

  for (genvar k = 0; k < SIB_MAX; k++) begin : g_sibling
    assign vn_sibling[k] = asm_q[k+1];
  end

endmodule
