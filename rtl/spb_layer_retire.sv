// =============================================================================
// spb_layer_retire.sv : in-order layer retirement of one slot
// =============================================================================

module spb_layer_retire
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame control
  input logic                          start,
  input logic                          renew,
  input logic                          seal,
  input logic            [SEQ_G_W-1:0] seal_seq,
  input spb_frame_info_t               start_info,
  input logic                          frame_abort,

  // Dispatch records
  input logic              disp_valid,
  input logic [HOLD_W-1:0] disp_hold,
  input logic [LANE_W-1:0] disp_lane,
  input logic [ POS_W-1:0] disp_pos,
  input logic              disp_first,
  input logic              disp_row_last,
  input logic              disp_layer_last,

  // Decisions, row results and finished C2V writes per lane
  input logic [NUM_LANES-1:0]             dec_valid,
  input logic [NUM_LANES-1:0][HOLD_W-1:0] dec_hold,
  input logic [NUM_LANES-1:0]             row_valid,
  input logic [NUM_LANES-1:0][HOLD_W-1:0] row_hold,
  input logic [NUM_LANES-1:0]             row_satisfied,
  input logic [NUM_LANES-1:0]             wr_valid,
  input logic [NUM_LANES-1:0][HOLD_W-1:0] wr_hold,

  // Decision hold read, granted per lane
  output logic                      hold_rd_valid,
  input  logic                      hold_rd_ready,
  output logic      [   LANE_W-1:0] hold_rd_lane,
  output logic      [  HOLD_AW-1:0] hold_rd_addr,
  input  spb_hold_t [NUM_LANES-1:0] hold_rd_data,

  // Decision buffer of the frame
  output logic                         db_rd_req,
  output logic           [DBUF_AW-1:0] db_rd_addr,
  input  spb_dbuf_word_t               db_rd_data,
  output logic                         db_wr_req,
  output logic           [DBUF_AW-1:0] db_wr_addr,
  output spb_dbuf_word_t               db_wr_data,

  // Hazard state
  output logic [   SEQ_G_W-1:0] completed,
  output logic [   SEQ_G_W-1:0] retired,
  output logic [HOLD_SLOTS-1:0] hold_written,
  output logic                  stop,

  // End of a sealed frame
  output logic                     old_done,
  output logic                     draining,
  output spb_status_e              done_status,
  output logic        [ITER_W-1:0] done_iters,

  // Retirement, for checks
  output logic               retire_valid,
  output logic [SEQ_G_W-1:0] retire_seq
);

  // ---------------------------------------------------------------------------
  // Per-layer bookkeeping
  // ---------------------------------------------------------------------------
  spb_frame_info_t                       info_q;
  spb_frame_info_t                       next_info_q;
  logic                                  next_q;
  logic [HOLD_SLOTS-1:0]                  busy_q;
  logic [HOLD_SLOTS-1:0]                  closed_q;
  logic [HOLD_SLOTS-1:0][LAYER_EDGE_W-1:0] edges_q;
  logic [HOLD_SLOTS-1:0][ROWS_W-1:0]      rows_q;
  logic [HOLD_SLOTS-1:0][NUM_LANES-1:0][POS_W-1:0] deg_q;
  logic [HOLD_SLOTS-1:0][LAYER_EDGE_W-1:0] dec_cnt_q;
  logic [HOLD_SLOTS-1:0][ROWS_W-1:0]      row_cnt_q;
  logic [HOLD_SLOTS-1:0][LAYER_EDGE_W-1:0] wr_cnt_q;
  logic [HOLD_SLOTS-1:0][NUM_LANES-1:0]   sat_q;
  logic [HOLD_SLOTS-1:0]                  complete;
  logic                                  free_valid;
  logic [HOLD_W-1:0]                     free_hold;

  always_comb begin
    for (int h = 0; h < HOLD_SLOTS; h++) begin
      complete[h]     = busy_q[h] && closed_q[h]
                     && (dec_cnt_q[h] == edges_q[h])
                     && (row_cnt_q[h] == rows_q[h])
                     && (wr_cnt_q[h] == edges_q[h]);
      hold_written[h] = !busy_q[h] || (closed_q[h] && (wr_cnt_q[h] == edges_q[h]));
    end
  end

  // Leading layers with every result in; the walk only starts behind it
  logic [SEQ_G_W-1:0] completed_q;
  logic [HOLD_W-1:0]  completed_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completed_q      <= '0;
      completed_hold_q <= '0;
    end else if (start) begin
      completed_q      <= '0;
      completed_hold_q <= '0;
    end else if (complete[completed_hold_q]) begin
      completed_q      <= completed_q + 1'b1;
      completed_hold_q <= completed_hold_q + 1'b1;
    end
  end

  assign completed = completed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= '0;
      closed_q  <= '0;
      dec_cnt_q <= '0;
      row_cnt_q <= '0;
      wr_cnt_q  <= '0;
      edges_q   <= '0;
      rows_q    <= '0;
    end else if (start) begin
      busy_q    <= '0;
      closed_q  <= '0;
      dec_cnt_q <= '0;
      row_cnt_q <= '0;
      wr_cnt_q  <= '0;
      edges_q   <= '0;
      rows_q    <= '0;
    end else begin
      for (int h = 0; h < HOLD_SLOTS; h++) begin
        logic [LAYER_EDGE_W-1:0] dec_add;
        logic [ROWS_W-1:0]       row_add;
        logic [LAYER_EDGE_W-1:0] wr_add;
        logic                    opening;
        dec_add = '0;
        row_add = '0;
        wr_add  = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          dec_add = dec_add + LAYER_EDGE_W'(dec_valid[l] && dec_hold[l] == HOLD_W'(unsigned'(h)));
          row_add = row_add + ROWS_W'(row_valid[l] && row_hold[l] == HOLD_W'(unsigned'(h)));
          wr_add  = wr_add + LAYER_EDGE_W'(wr_valid[l] && wr_hold[l] == HOLD_W'(unsigned'(h)));
        end
        opening = disp_valid && disp_first && (disp_hold == HOLD_W'(unsigned'(h)));

        if (opening) begin
          busy_q[h]    <= 1'b1;
          closed_q[h]  <= disp_layer_last;
          edges_q[h]   <= LAYER_EDGE_W'(1);
          rows_q[h]    <= ROWS_W'(1);
          dec_cnt_q[h] <= dec_add;
          row_cnt_q[h] <= row_add;
          wr_cnt_q[h]  <= wr_add;
        end else begin
          if (disp_valid && disp_hold == HOLD_W'(unsigned'(h))) begin
            edges_q[h]  <= edges_q[h] + 1'b1;
            closed_q[h] <= disp_layer_last;
            if (disp_row_last && !disp_layer_last) begin
              rows_q[h] <= rows_q[h] + 1'b1;
            end
          end
          dec_cnt_q[h] <= dec_cnt_q[h] + dec_add;
          row_cnt_q[h] <= row_cnt_q[h] + row_add;
          wr_cnt_q[h]  <= wr_cnt_q[h] + wr_add;
          if (free_valid && free_hold == HOLD_W'(unsigned'(h))) begin
            busy_q[h] <= 1'b0;
          end
        end
      end
    end
  end

  // Row degrees and results
  always_ff @(posedge clk) begin
    if (start || (old_done && renew)) begin
      info_q <= start_info;
    end else if (old_done && next_q) begin
      info_q <= next_info_q;
    end
    if (disp_valid && disp_row_last) begin
      deg_q[disp_hold][disp_lane] <= disp_pos;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (row_valid[l]) begin
        sat_q[row_hold[l]][l] <= row_satisfied[l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  logic                                  draining_q;
  logic [SEQ_G_W-1:0]                    seal_seq_q;
  logic                                  a_valid_q;
  logic [HOLD_W-1:0]                     a_hold_q;
  logic [LANE_W-1:0]                     a_lane_q;
  logic [POS_W-1:0]                      a_pos_q;
  logic [SEQ_G_W-1:0]                    a_seq_q;
  logic                                  a_fire;

  // ---------------------------------------------------------------------------
  // Walk, stage A: hold read
  // ---------------------------------------------------------------------------
  // A layer is walked once every result is in. The hold memory of a lane is
  // shared with the other slot, so the walk waits while its read is refused.
  typedef struct packed {
    logic [LANE_W-1:0] lane;
    logic              row_end;
    logic              layer_end;
    logic [HOLD_W-1:0] hold;
  } walk_t;

  logic   b_valid_q;
  logic   b_fire;
  walk_t  b_q;
  spb_hold_t b_data;
  logic   a_row_end;
  logic   a_layer_end;

  assign a_row_end   = (a_pos_q == deg_q[a_hold_q][a_lane_q]);
  assign a_layer_end = a_row_end && (ROWS_W'(a_lane_q) == rows_q[a_hold_q] - 1'b1);
  assign a_fire      = hold_rd_valid && hold_rd_ready;

  assign hold_rd_valid = a_valid_q;
  assign hold_rd_lane  = a_lane_q;
  assign hold_rd_addr  = {a_hold_q, a_pos_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_hold_q  <= '0;
      a_lane_q  <= '0;
      a_pos_q   <= '0;
      a_seq_q   <= '0;
    end else if (start) begin
      a_valid_q <= 1'b0;
      a_hold_q  <= '0;
      a_lane_q  <= '0;
      a_pos_q   <= '0;
      a_seq_q   <= '0;
    end else if (!a_valid_q) begin
      if (a_seq_q != completed_q && !(draining_q && a_seq_q == seal_seq_q)) begin
        a_valid_q <= 1'b1;
        a_lane_q  <= '0;
        a_pos_q   <= '0;
      end
    end else if (a_fire) begin
      if (a_layer_end) begin
        a_valid_q <= 1'b0;
        a_hold_q  <= a_hold_q + 1'b1;
        a_seq_q   <= a_seq_q + 1'b1;
      end else if (a_row_end) begin
        a_lane_q <= a_lane_q + 1'b1;
        a_pos_q  <= '0;
      end else begin
        a_pos_q <= a_pos_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: decision buffer read
  // ---------------------------------------------------------------------------
  // The hold data is used in the cycle after its read, and stage B never
  // waits, because the decision buffer has its own read and write ports.
  logic                   c_valid_q;
  walk_t                  c_q;
  spb_hold_t              c_data_q;
  logic [DBUF_BANK_W-1:0] c_bank;
  logic [DBUF_AW-1:0]     b_word;
  logic [DBUF_AW-1:0]     c_word;

  assign b_data = hold_rd_data[b_q.lane];
  assign b_fire = b_valid_q;
  assign b_word = b_data.col[COL_W-1:DBUF_BANK_W];
  assign c_bank = c_data_q.col[DBUF_BANK_W-1:0];
  assign c_word = c_data_q.col[COL_W-1:DBUF_BANK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (start) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (a_fire) begin
      b_q.lane      <= a_lane_q;
      b_q.row_end   <= a_row_end;
      b_q.layer_end <= a_layer_end;
      b_q.hold      <= a_hold_q;
    end
    if (b_fire) begin
      c_q      <= b_q;
      c_data_q <= b_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: compare, write back, row counter and stopping
  // ---------------------------------------------------------------------------
  logic               stop_q;
  spb_status_e        status_q;
  logic [ITER_W-1:0]  iters_q;
  logic [ROW_W-1:0]   counter_q;
  logic               unchanged_q;
  logic [ITER_W-1:0]  c_iter_q;
  logic [LAYER_W-1:0] c_layer_q;
  logic [SEQ_G_W-1:0] retired_q;
  logic               c_apply;
  logic               c_bypass_q;
  spb_dbuf_word_t     c_last_q;
  spb_dbuf_word_t     c_base;
  spb_dbuf_word_t     c_merged;
  logic               c_unchanged;
  logic               c_row_ok;
  logic [ROW_W-1:0]   c_counter;
  logic               c_converged;
  logic               c_last_layer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else if (start) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_fire;
    end
  end

  assign c_apply      = c_valid_q && !stop_q;
  assign c_base       = c_bypass_q ? c_last_q : db_rd_data;
  assign c_unchanged  = unchanged_q && (c_base[c_bank] == c_data_q.sym);
  assign c_row_ok     = c_unchanged && sat_q[c_q.hold][c_q.lane];
  assign c_counter    = !c_row_ok ? '0
                      : (counter_q == info_q.mrows) ? counter_q : counter_q + 1'b1;
  assign c_converged  = (c_counter == info_q.mrows);
  assign c_last_layer = (c_layer_q == info_q.layers - 1'b1);

  assign free_valid = c_valid_q && c_q.layer_end;
  assign free_hold  = c_q.hold;

  // ---------------------------------------------------------------------------
  // Sealed frame
  // ---------------------------------------------------------------------------
  // A frame whose layers have all been issued is sealed, and the next frame of
  // the slot can be issued behind it with the layer sequence running on. The
  // walk stops at the first layer of the next frame until the sealed frame has
  // retired its last layer, and the frame state is then reloaded.
  assign old_done = draining_q && (retired_q == seal_seq_q) && !a_valid_q && !b_valid_q && !c_valid_q;
  assign draining = draining_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 1'b0;
      next_q     <= 1'b0;
    end else if (start) begin
      draining_q <= 1'b0;
      next_q     <= 1'b0;
    end else begin
      if (seal) begin
        draining_q <= 1'b1;
      end else if (old_done) begin
        draining_q <= 1'b0;
      end
      if (renew && !old_done) begin
        next_q <= 1'b1;
      end else if (old_done) begin
        next_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seal) begin
      seal_seq_q <= seal_seq;
    end
    if (renew) begin
      next_info_q <= start_info;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q      <= 1'b0;
      status_q    <= ST_FAILED;
      iters_q     <= '0;
      counter_q   <= '0;
      unchanged_q <= 1'b1;
      c_iter_q    <= '0;
      c_layer_q   <= '0;
      retired_q   <= '0;
    end else if (start) begin
      stop_q      <= 1'b0;
      status_q    <= ST_FAILED;
      iters_q     <= '0;
      counter_q   <= '0;
      unchanged_q <= 1'b1;
      c_iter_q    <= '0;
      c_layer_q   <= '0;
      retired_q   <= '0;
    end else if (old_done) begin
      stop_q      <= 1'b0;
      status_q    <= ST_FAILED;
      iters_q     <= '0;
      counter_q   <= '0;
      unchanged_q <= 1'b1;
      c_iter_q    <= '0;
      c_layer_q   <= '0;
    end else begin
      if (c_apply && c_q.row_end) begin
        counter_q   <= c_counter;
        unchanged_q <= 1'b1;
      end else if (c_apply) begin
        unchanged_q <= c_unchanged;
      end

      if (c_valid_q && c_q.layer_end) begin
        retired_q <= retired_q + 1'b1;
        if (c_last_layer) begin
          c_layer_q <= '0;
          c_iter_q  <= c_iter_q + 1'b1;
        end else begin
          c_layer_q <= c_layer_q + 1'b1;
        end
      end

      if (frame_abort && !stop_q && !draining_q) begin
        stop_q   <= 1'b1;
        status_q <= ST_ABORTED;
        iters_q  <= '0;
      end else if (c_apply && c_q.layer_end) begin
        if (c_converged) begin
          stop_q   <= 1'b1;
          status_q <= ST_CONVERGED;
          iters_q  <= c_iter_q + 1'b1;
        end else if (c_last_layer && c_iter_q == info_q.iter_limit - 1'b1) begin
          stop_q   <= 1'b1;
          status_q <= ST_FAILED;
          iters_q  <= info_q.iter_limit;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision buffer ports
  // ---------------------------------------------------------------------------
  // Stage B reads the word of its column and stage C writes it back with the
  // new decision merged in. A word that stage B reads while stage C writes it
  // comes back stale, so stage C then takes the merged word it wrote.
  always_comb begin
    c_merged         = c_base;
    c_merged[c_bank] = c_data_q.sym;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_bypass_q <= 1'b0;
    end else if (start) begin
      c_bypass_q <= 1'b0;
    end else begin
      c_bypass_q <= b_fire && c_apply && (b_word == c_word);
    end
  end

  always_ff @(posedge clk) begin
    if (c_apply) begin
      c_last_q <= c_merged;
    end
  end

  assign db_rd_req  = b_fire;
  assign db_rd_addr = b_word;
  assign db_wr_req  = c_apply;
  assign db_wr_addr = c_word;
  assign db_wr_data = c_merged;

  assign retired      = retired_q;
  assign stop         = stop_q && !draining_q;
  assign done_status  = status_q;
  assign done_iters   = iters_q;
  assign retire_valid = c_valid_q && c_q.layer_end;
  assign retire_seq   = retired_q;

endmodule
