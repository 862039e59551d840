// =============================================================================
// spb_c2v_write.sv : C2V writes and result routing to the slots
// =============================================================================

module spb_c2v_write
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frames and slots
  input spb_frame_info_t [   NUM_FRAMES-1:0]              frame_info,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_start,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_renew,
  input logic            [NUM_DEC_SLOTS-1:0][SEQ_G_W-1:0] slot_next_seq,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_busy,
  input logic            [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_old_busy,
  input logic            [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_old_frame,

  // New C2V messages in the column domain
  input  logic          [NUM_LANES-1:0] c2v_valid,
  output logic          [NUM_LANES-1:0] c2v_ready,
  input  spb_msg_t      [NUM_LANES-1:0] c2v_msg,
  input  spb_edge_tag_t [NUM_LANES-1:0] c2v_tag,
  output logic          [NUM_LANES-1:0] c2v_found,

  // Lane write ports of the message memory
  output logic          [NUM_LANES-1:0]                mem_wr_valid,
  input  logic          [NUM_LANES-1:0]                mem_wr_ready,
  output logic          [NUM_LANES-1:0][ MSG_VA_W-1:0] mem_wr_addr,
  output spb_msg_word_t [NUM_LANES-1:0]                mem_wr_data,
  output logic          [NUM_LANES-1:0][WR_USER_W-1:0] mem_wr_user,
  input  logic          [NUM_LANES-1:0][WR_USER_W-1:0] mem_wr_done_user,

  // Decisions
  input  logic          [NUM_LANES-1:0][     SYM_W-1:0] dec_sym,
  input  spb_edge_tag_t [NUM_LANES-1:0]                 dec_tag,
  output logic          [NUM_LANES-1:0]                 dec_found,
  output logic          [NUM_LANES-1:0][SLOT_IDX_W-1:0] dec_slot,
  output logic          [NUM_LANES-1:0][    HOLD_W-1:0] dec_hold,
  output logic          [NUM_LANES-1:0][     POS_W-1:0] dec_pos,
  output spb_hold_t     [NUM_LANES-1:0]                 dec_data,

  // Row results
  input  logic [NUM_LANES-1:0][   FRAME_W-1:0] row_frame,
  input  logic [NUM_LANES-1:0][   LAYER_W-1:0] row_layer,
  input  logic [NUM_LANES-1:0][    ITER_W-1:0] row_iter,
  output logic [NUM_LANES-1:0]                 row_found,
  output logic [NUM_LANES-1:0][SLOT_IDX_W-1:0] row_slot,
  output logic [NUM_LANES-1:0][    HOLD_W-1:0] row_hold,

  // Finished C2V writes
  output logic [NUM_LANES-1:0][SLOT_IDX_W-1:0] wr_slot,
  output logic [NUM_LANES-1:0][    HOLD_W-1:0] wr_hold,
  output logic [NUM_LANES-1:0]                 wr_last
);

  // ---------------------------------------------------------------------------
  // Frame to slot
  // ---------------------------------------------------------------------------
  // A sealed frame still retiring keeps its slot
  typedef struct packed {
    logic                  found;
    logic [SLOT_IDX_W-1:0] slot;
  } slot_match_t;

  function automatic slot_match_t slot_of(
      input logic [FRAME_W-1:0] frame, input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] frames,
      input logic [NUM_DEC_SLOTS-1:0] busy, input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] old_frames,
      input logic [NUM_DEC_SLOTS-1:0] old_busy);
    slot_match_t match;
    match = '0;
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      if ((busy[s] && frames[s] == frame) || (old_busy[s] && old_frames[s] == frame)) begin
        match.found = 1'b1;
        match.slot  = SLOT_IDX_W'(unsigned'(s));
      end
    end
    return match;
  endfunction

  // ---------------------------------------------------------------------------
  // Layer to hold slot
  // ---------------------------------------------------------------------------
  // Hold slot of a frame's first layer, since the sequence runs on in a slot
  logic [NUM_FRAMES-1:0][HOLD_W-1:0] frame_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_base_q <= '0;
    end else begin
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (slot_start[s]) begin
          frame_base_q[slot_frame[s]] <= slot_renew[s] ? slot_next_seq[s][HOLD_W-1:0] : '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decisions and row results
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      spb_frame_info_t dec_info;
      spb_frame_info_t row_info;
      slot_match_t     dec_match;
      slot_match_t     row_match;
      dec_info  = frame_info[dec_tag[l].frame];
      row_info  = frame_info[row_frame[l]];
      dec_match = slot_of(dec_tag[l].frame, slot_frame, slot_busy, slot_old_frame, slot_old_busy);
      row_match = slot_of(row_frame[l], slot_frame, slot_busy, slot_old_frame, slot_old_busy);

      dec_found[l]    = dec_match.found;
      dec_slot[l]     = dec_match.slot;
      dec_hold[l]     = hold_index(dec_tag[l].iter[HOLD_W-1:0], dec_tag[l].layer[HOLD_W-1:0],
                                   dec_info.layers[HOLD_W-1:0]) + frame_base_q[dec_tag[l].frame];
      dec_pos[l]      = dec_tag[l].pos;
      dec_data[l].col = dec_tag[l].col;
      dec_data[l].sym = dec_sym[l];

      row_found[l] = row_match.found;
      row_slot[l]  = row_match.slot;
      row_hold[l]  = hold_index(row_iter[l][HOLD_W-1:0], row_layer[l][HOLD_W-1:0],
                                row_info.layers[HOLD_W-1:0]) + frame_base_q[row_frame[l]];

      {wr_slot[l], wr_hold[l], wr_last[l]} = mem_wr_done_user[l];
    end
  end

  // ---------------------------------------------------------------------------
  // C2V writes, one or two words per message
  // ---------------------------------------------------------------------------
  // Each lane's write goes through a two-entry queue, so that no path runs from
  // the lane inputs to the message memory port and ready stays registered.
  typedef struct packed {
    logic [MSG_VA_W-1:0]  addr;
    spb_msg_word_t        data;
    logic [WR_USER_W-1:0] user;
  } write_t;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic              word_q;
    logic              last_word;
    spb_frame_info_t   info;
    slot_match_t       match;
    logic [HOLD_W-1:0] hold;
    logic              push_ready;
    write_t            push_entry;
    write_t            pop_entry;

    assign info      = frame_info[c2v_tag[l].frame];
    // The field width is read only under c2v_valid, so that c2v_ready is known
    // while no message is offered.
    assign last_word = !(c2v_valid[l] && info.cfg.wide) || word_q;
    assign match     = slot_of(c2v_tag[l].frame, slot_frame, slot_busy, slot_old_frame, slot_old_busy);
    assign hold      = hold_index(c2v_tag[l].iter[HOLD_W-1:0], c2v_tag[l].layer[HOLD_W-1:0],
                                  info.layers[HOLD_W-1:0]) + frame_base_q[c2v_tag[l].frame];

    assign push_entry.addr = {c2v_tag[l].frame, msg_offset(c2v_tag[l].edge_id, info.cfg.wide, word_q)};
    assign push_entry.data = msg_to_word(c2v_msg[l], word_q);
    assign push_entry.user = {match.slot, hold, last_word};

    assign c2v_found[l] = match.found;
    assign c2v_ready[l] = push_ready && last_word;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        word_q <= 1'b0;
      end else if (c2v_valid[l] && push_ready) begin
        word_q <= !last_word;
      end
    end

    spb_core_fifo #(
      .T    (write_t),
      .DEPTH(2)
    ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(c2v_valid[l]),
      .push_ready(push_ready),
      .push_data (push_entry),
      .pop_valid (mem_wr_valid[l]),
      .pop_ready (mem_wr_ready[l]),
      .pop_data  (pop_entry)
    );

    assign mem_wr_addr[l] = pop_entry.addr;
    assign mem_wr_data[l] = pop_entry.data;
    assign mem_wr_user[l] = pop_entry.user;
  end

endmodule
