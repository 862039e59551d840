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
  output logic          [    MSG_AW-1:0] mem_wr_addr,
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

  localparam int OUT_W = 3;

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
  assign mem_wr_addr  = msg_addr(chan_info.chan_base, EDGE_W'(chan_col), chan_info.cfg.wide)
                      + MSG_AW'(chan_word_q);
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
  // One table per frame, because the former writes the table of the frame it
  // stages while both slots read the tables of their own frames in the same
  // cycle.
  logic [NUM_FRAMES-1:0][SYM_W-1:0] inv_rdata;

  assign inv_ready = 1'b1;

  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_inv
    localparam logic [FRAME_W-1:0] FRAME = FRAME_W'(f);

    logic             req;
    logic             we;
    logic [SYM_W-1:0] addr;

    always_comb begin
      we   = inv_valid && inv_frame == FRAME;
      req  = we;
      addr = inv_sym;
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (!we && inv_rd_req[s] && slot_frame[s] == FRAME) begin
          req  = 1'b1;
          addr = inv_rd_addr[s];
        end
      end
    end

    spb_ram #(
      .DEPTH(1 << SYM_W),
      .WIDTH(SYM_W)
    ) u_inv (
      .clk  (clk),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(inv_value),
      .rdata(inv_rdata[f])
    );
  end

  always_comb begin
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      inv_rd_data[s] = inv_rdata[slot_frame[s]];
    end
  end

endmodule
