// =============================================================================
// spb_sym_former_checker.sv : assertions of the symbol former
// =============================================================================

module spb_sym_former_checker
  import spb_pkg::*;
  import spb_check_pkg::*;
(
  input logic                                    clk,
  input logic                                    rst_n,
  input logic                                    frame_valid,
  input logic                                    frame_ready,
  input logic     [      FRAME_W-1:0]            frame_id,
  input logic                                    frame_gf256,
  input logic     [       POLY_W-1:0]            frame_poly,
  input logic     [         NM_W-1:0]            frame_nm,
  input logic     [       COST_W-1:0]            frame_offset,
  input logic     [        COL_W-1:0]            frame_n,
  input logic                                    llr_valid,
  input logic                                    llr_ready,
  input logic     [LLRS_PER_BEAT-1:0][LLR_W-1:0] llr_data,
  input logic                                    llr_last,
  input logic                                    llr_abort,
  input logic                                    inv_valid,
  input logic                                    inv_ready,
  input logic     [      FRAME_W-1:0]            inv_frame,
  input logic     [        SYM_W-1:0]            inv_sym,
  input logic     [        SYM_W-1:0]            inv_value,
  input logic                                    inv_last,
  input logic                                    msg_valid,
  input logic                                    msg_ready,
  input logic     [      FRAME_W-1:0]            msg_frame,
  input logic     [        COL_W-1:0]            msg_col,
  input spb_msg_t                                msg_data,
  input logic     [        SYM_W-1:0]            msg_best,
  input logic                                    done_valid,
  input logic                                    done_ready,
  input logic     [      FRAME_W-1:0]            done_frame,
  input logic                                    done_abort,
  input logic                                    done_bad_poly
);

  // ---------------------------------------------------------------------------
  // Frames in flight, by frame id
  // ---------------------------------------------------------------------------
  logic [NUM_FRAMES-1:0]             open_q;
  logic [NUM_FRAMES-1:0]             cfg_gf256_q;
  logic [NUM_FRAMES-1:0][NM_W-1:0]   cfg_nm_q;
  logic [NUM_FRAMES-1:0][COL_W-1:0]  cfg_n_q;
  logic [NUM_FRAMES-1:0][COL_W-1:0]  sent_q;
  logic [NUM_FRAMES-1:0][N_MAX-1:0]  seen_q;
  logic [NUM_FRAMES-1:0][SYM_W-1:0]  inv_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (done_valid && done_ready) begin
        open_q[done_frame] <= 1'b0;
      end
      if (frame_valid && frame_ready) begin
        open_q[frame_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_valid && frame_ready) begin
      cfg_gf256_q[frame_id] <= frame_gf256;
      cfg_nm_q[frame_id]    <= frame_nm;
      cfg_n_q[frame_id]     <= frame_n;
      sent_q[frame_id]      <= '0;
      seen_q[frame_id]      <= '0;
      inv_next_q[frame_id]  <= SYM_W'(1'b1);
    end
    if (msg_valid && msg_ready) begin
      sent_q[msg_frame]          <= sent_q[msg_frame] + COL_W'(1'b1);
      seen_q[msg_frame][msg_col] <= 1'b1;
    end
    if (inv_valid && inv_ready) begin
      inv_next_q[inv_frame] <= inv_next_q[inv_frame] + SYM_W'(1'b1);
    end
  end

  logic [SYM_W-1:0] inv_top;
  logic [SYM_W-1:0] done_top;

  assign inv_top  = cfg_gf256_q[inv_frame] ? 8'hFF : 8'h3F;
  assign done_top = cfg_gf256_q[done_frame] ? 8'hFF : 8'h3F;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_frame_hold:
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && !frame_ready |=> frame_valid && $stable(
      frame_id
  ) && $stable(
      frame_gf256
  ) && $stable(
      frame_poly
  ) && $stable(
      frame_nm
  ) && $stable(
      frame_offset
  ) && $stable(
      frame_n
  ));

  a_frame_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_ready |-> !open_q[frame_id] && nm_ok(
      frame_nm
  ));

  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_ready |=> llr_valid && $stable(
      llr_data
  ) && $stable(
      llr_last
  ) && $stable(
      llr_abort
  ));

  a_inv_hold :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid && !inv_ready |=> inv_valid && $stable(
      inv_frame
  ) && $stable(
      inv_sym
  ) && $stable(
      inv_value
  ) && $stable(
      inv_last
  ));

  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready |=> msg_valid && $stable(
      msg_frame
  ) && $stable(
      msg_col
  ) && $stable(
      msg_data
  ) && $stable(
      msg_best
  ));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=> done_valid && $stable(
      done_frame
  ) && $stable(
      done_abort
  ) && $stable(
      done_bad_poly
  ));

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  a_msg_valid :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> open_q[msg_frame] && msg_ok(
      msg_data, cfg_nm_q[msg_frame], cfg_gf256_q[msg_frame]
  ));

  a_msg_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_valid |-> msg_data.entry[0].cost == '0 && msg_best == msg_data.entry[0].sym);

  a_msg_column_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_valid |-> msg_col < cfg_n_q[msg_frame] && !seen_q[msg_frame][msg_col]);

  a_inv_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    inv_valid |-> open_q[inv_frame] && inv_sym == inv_next_q[inv_frame]
                  && inv_last == (inv_sym == inv_top));

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid |-> open_q[done_frame] && sent_q[done_frame] == cfg_n_q[done_frame]
                   && inv_next_q[done_frame] == done_top + SYM_W'(1'b1));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_frame_gf64 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_ready && !frame_gf256);

  c_frame_gf256 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_ready && frame_gf256);

  c_frame_nm8 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_ready && frame_nm == NM_W'(8));

  c_frame_nm32 :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_ready && frame_nm == NM_W'(32));

  c_llr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) llr_valid && !llr_ready);

  c_msg_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) msg_valid && !msg_ready);

  c_done_abort :
  cover property (@(posedge clk) disable iff (!rst_n) done_valid && done_ready && done_abort);

endmodule
