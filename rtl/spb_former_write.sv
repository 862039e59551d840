// =============================================================================
// spb_former_write.sv : channel message writes and inverse tables
// =============================================================================

module spb_former_write
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input spb_frame_info_t [NUM_FRAMES-1:0] frame_info,

  // Former channel messages
  input  logic                   chan_valid,
  output logic                   chan_ready,
  input  logic     [FRAME_W-1:0] chan_frame,
  input  logic     [  COL_W-1:0] chan_col,
  input  spb_msg_t               chan_msg,

  // Former write port of the message memory
  output logic                           mem_wr_valid,
  input  logic                           mem_wr_ready,
  output logic          [  MSG_VA_W-1:0] mem_wr_addr,
  output spb_msg_word_t                  mem_wr_data,
  output logic          [ WR_USER_W-1:0] mem_wr_user,
  input  logic                           mem_wr_done,
  input  logic          [ WR_USER_W-1:0] mem_wr_done_user,
  output logic          [NUM_FRAMES-1:0] former_idle,

  // Former inverse table
  input  logic               inv_valid,
  output logic               inv_ready,
  input  logic [FRAME_W-1:0] inv_frame,
  input  logic [  SYM_W-1:0] inv_sym,
  input  logic [  SYM_W-1:0] inv_value,

  // Inverse look-up of the issue stages
  input  logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input  logic [NUM_DEC_SLOTS-1:0]              inv_rd_req,
  input  logic [NUM_DEC_SLOTS-1:0][  SYM_W-1:0] inv_rd_addr,
  output logic [NUM_DEC_SLOTS-1:0][  SYM_W-1:0] inv_rd_data
);

  // A channel write is counted from its request until the message memory
  // reports it done, which happens once it leaves the port's request queue.
  localparam int OUT_W = 3;

  if (MSG_IN_DEPTH >= (1 << OUT_W)) begin : g_out_w_bad
    $error("spb_former_write: OUT_W must count the MSG_IN_DEPTH writes of the message memory port");
  end

  // ---------------------------------------------------------------------------
  // Channel messages, one or two words each
  // ---------------------------------------------------------------------------
  logic                             chan_word_q;
  logic                             chan_last_word;
  spb_frame_info_t                  chan_info;
  logic [NUM_FRAMES-1:0][OUT_W-1:0] former_out_q;

  assign chan_info      = frame_info[chan_frame];
  assign chan_last_word = !chan_info.cfg.wide || chan_word_q;

  assign mem_wr_valid = chan_valid;
  assign mem_wr_addr  = {chan_frame, msg_word_addr(chan_info.chan_base, EDGE_W'(chan_col), chan_info.cfg.wide, chan_word_q)};
  assign mem_wr_data  = msg_to_word(chan_msg, chan_word_q);
  assign mem_wr_user  = WR_USER_W'(chan_frame);
  assign chan_ready   = mem_wr_ready && chan_last_word;

  // Writes of each frame still on their way
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_word_q  <= 1'b0;
      former_out_q <= '0;
    end else begin
      if (mem_wr_valid && mem_wr_ready) begin
        chan_word_q <= !chan_last_word;
      end
      for (int f = 0; f < NUM_FRAMES; f++) begin
        former_out_q[f] <= former_out_q[f]
          + OUT_W'(mem_wr_valid && mem_wr_ready && chan_frame == FRAME_W'(unsigned'(f)))
          - OUT_W'(mem_wr_done && mem_wr_done_user[FRAME_W-1:0] == FRAME_W'(unsigned'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FRAMES; f++) begin
      former_idle[f] = (former_out_q[f] == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Inverse tables
  // ---------------------------------------------------------------------------
  // The tables of all frames share one RAM, with the frame in the address and
  // eight inverses per word. Each slot reads from its own copy, because both
  // slots look up an inverse in the same cycle. The former delivers the
  // inverses in symbol order, so a word is written when its last symbol
  // arrives. Symbol 0 has no inverse and is never looked up.
  localparam int INV_SYMS = 8;
  localparam int INV_SEL_W = $clog2(INV_SYMS);
  localparam int INV_AW = FRAME_W + SYM_W - INV_SEL_W;
  localparam int INV_WORD_W = INV_SYMS * SYM_W;
  localparam logic [INV_SEL_W-1:0] INV_LAST = INV_SEL_W'(INV_SYMS - 1);

  typedef logic [INV_SYMS-1:0][SYM_W-1:0] inv_word_t;

  inv_word_t                                    inv_merge_q;
  inv_word_t                                    inv_wr_word;
  logic                                         inv_wr;
  logic      [INV_AW-1:0]                       inv_wr_addr;
  logic      [NUM_DEC_SLOTS-1:0][INV_WORD_W-1:0] inv_rd_word;
  logic      [NUM_DEC_SLOTS-1:0][INV_SEL_W-1:0] inv_sel_q;

  assign inv_ready   = 1'b1;
  assign inv_wr      = inv_valid && (inv_sym[INV_SEL_W-1:0] == INV_LAST);
  assign inv_wr_addr = {inv_frame, inv_sym[SYM_W-1:INV_SEL_W]};

  always_comb begin
    inv_wr_word                              = inv_merge_q;
    inv_wr_word[inv_sym[INV_SEL_W-1:0]]      = inv_value;
  end

  always_ff @(posedge clk) begin
    if (inv_valid) begin
      inv_merge_q[inv_sym[INV_SEL_W-1:0]] <= inv_value;
    end
  end

  for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_inv
    spb_ram_1r1w #(
      .DEPTH(NUM_FRAMES << (SYM_W - INV_SEL_W)),
      .WIDTH(INV_WORD_W)
    ) u_inv (
      .clk    (clk),
      .rd_req (inv_rd_req[s]),
      .rd_addr({slot_frame[s], inv_rd_addr[s][SYM_W-1:INV_SEL_W]}),
      .rd_data(inv_rd_word[s]),
      .wr_req (inv_wr),
      .wr_addr(inv_wr_addr),
      .wr_data(INV_WORD_W'(inv_wr_word))
    );

    always_ff @(posedge clk) begin
      if (inv_rd_req[s]) begin
        inv_sel_q[s] <= inv_rd_addr[s][INV_SEL_W-1:0];
      end
    end

    assign inv_rd_data[s] = inv_rd_word[s][{inv_sel_q[s], {$clog2(SYM_W) {1'b0}}}+:SYM_W];
  end

endmodule
