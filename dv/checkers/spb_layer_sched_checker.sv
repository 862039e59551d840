// =============================================================================
// spb_layer_sched_checker.sv : assertions of the layer scheduler
// =============================================================================

module spb_layer_sched_checker
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame state
  input spb_frame_info_t [   NUM_FRAMES-1:0]              frame_info,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_start,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_busy,
  input logic            [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_done,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_done_old,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_old_busy,
  input logic            [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_old_frame,
  input logic            [NUM_DEC_SLOTS-1:0]              obs_renew,
  input logic            [NUM_DEC_SLOTS-1:0]              slot_mapped,

  // Dispatch and retirement
  input logic [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0]              obs_take_valid,
  input logic [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0][ EDGE_W-1:0] obs_take_edge,
  input logic [NUM_DEC_SLOTS-1:0][NUM_LANES-1:0][FRAME_W-1:0] obs_take_frame,
  input logic [NUM_DEC_SLOTS-1:0]                             obs_retire_valid,
  input logic [NUM_DEC_SLOTS-1:0][  SEQ_G_W-1:0]              obs_retire_seq,
  input logic [NUM_DEC_SLOTS-1:0]                             obs_layer_start,
  input logic [NUM_DEC_SLOTS-1:0][  SEQ_G_W-1:0]              obs_layer_seq,

  // Edge-table ports
  input logic [NUM_DEC_SLOTS-1:0]              et_req_valid,
  input logic [NUM_DEC_SLOTS-1:0]              et_req_ready,
  input logic [NUM_DEC_SLOTS-1:0][ COPY_W-1:0] et_req_copy,
  input logic [NUM_DEC_SLOTS-1:0][ETAB_AW-1:0] et_req_addr,

  // Former start
  input logic               former_valid,
  input logic               former_ready,
  input logic [FRAME_W-1:0] former_frame,
  input logic [  COL_W-1:0] former_n,

  // Message memory requests
  input logic          [NUM_LANES-1:0]                mem_rd_valid,
  input logic          [NUM_LANES-1:0]                mem_rd_ready,
  input logic          [NUM_LANES-1:0][ MSG_VA_W-1:0] mem_rd_addr,
  input logic          [  NUM_LANES:0]                mem_wr_valid,
  input logic          [  NUM_LANES:0]                mem_wr_ready,
  input logic          [  NUM_LANES:0][ MSG_VA_W-1:0] mem_wr_addr,
  input spb_msg_word_t [  NUM_LANES:0]                mem_wr_data,
  input logic          [  NUM_LANES:0][WR_USER_W-1:0] mem_wr_user,
  input logic          [  NUM_LANES:0]                mem_wr_done,
  input logic          [  NUM_LANES:0][WR_USER_W-1:0] mem_wr_done_user,
  input spb_edge_tag_t [NUM_LANES-1:0]                c2v_tag,
  input logic          [NUM_LANES-1:0]                c2v_valid,
  input logic          [NUM_LANES-1:0]                c2v_found,

  // Result routing
  input logic [NUM_LANES-1:0] dec_valid,
  input logic [NUM_LANES-1:0] dec_found,
  input logic [NUM_LANES-1:0] row_valid,
  input logic [NUM_LANES-1:0] row_found,

  // VN unit inputs
  input logic          [NUM_LANES-1:0]                vn_valid,
  input logic          [NUM_LANES-1:0]                vn_ready,
  input spb_msg_t      [NUM_LANES-1:0]                vn_channel,
  input logic          [NUM_LANES-1:0][SIB_CNT_W-1:0] vn_count,
  input spb_edge_tag_t [NUM_LANES-1:0]                vn_tag,

  // Results
  input logic                        res_valid,
  input logic                        res_ready,
  input spb_job_t                    res_job,
  input spb_status_e                 res_status,
  input logic        [   ITER_W-1:0] res_iters,
  input spb_cause_e                  res_cause,
  input logic        [LLR_CNT_W-1:0] res_info_bits,
  input logic                        bits_valid,
  input logic                        bits_ready,
  input logic        [  AXIS_DW-1:0] bits_data,
  input logic                        bits_last
);

  // ---------------------------------------------------------------------------
  // Result routing
  // ---------------------------------------------------------------------------
  // Every decision, row result and C2V message belongs to a frame that holds
  // a slot, sealed or not
  a_dec_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_valid & ~dec_found) == '0);

  a_row_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (row_valid & ~row_found) == '0);

  a_c2v_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (c2v_valid & ~c2v_found) == '0);

  // ---------------------------------------------------------------------------
  // Pending C2V writes per frame and edge
  // ---------------------------------------------------------------------------
  // An edge is pending from the moment its lane takes it from the lane queue
  // until the last word of its new C2V message holds its place in a bank
  // queue. A sibling read of a pending edge would return a stale message, so
  // it must never be requested.
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [EDGE_W-1:0]  edge_id;
    logic               last;
  } write_t;

  bit     pending [NUM_FRAMES][E_MAX];
  write_t accepted_q [NUM_LANES][$];
  int     retire_next [NUM_DEC_SLOTS];

  // C2V messages lie at the start of a frame's message space
  function automatic bit c2v_edge(input spb_frame_info_t [NUM_FRAMES-1:0] info, input logic [MSG_VA_W-1:0] addr,
                                  output int frame, output int edge_index);
    int offset;
    int words;
    frame      = int'(addr[MSG_VA_W-1:MSG_AW]);
    offset     = int'(addr[MSG_AW-1:0]);
    words      = int'(info[frame].edges) << info[frame].cfg.wide;
    edge_index = info[frame].cfg.wide ? offset >> 1 : offset;
    return offset < words;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        for (int e = 0; e < E_MAX; e++) begin
          pending[f][e] = 1'b0;
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        accepted_q[l].delete();
      end
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        retire_next[s] = 0;
      end
    end else begin
      // Sibling reads
      for (int l = 0; l < NUM_LANES; l++) begin
        if (mem_rd_valid[l] && mem_rd_ready[l]) begin
          int f;
          int e;
          if (c2v_edge(frame_info, mem_rd_addr[l], f, e)) begin
            a_no_stale_read :
            assert (!pending[f][e])
            else $error("lane %0d reads the C2V message of edge %0d of frame %0d while its write is pending", l, e, f);
          end
        end
      end

      // Writes that reached their bank queue
      for (int l = 0; l < NUM_LANES; l++) begin
        if (mem_wr_done[l]) begin
          a_done_in_order :
          assert (accepted_q[l].size() != 0)
          else $error("lane %0d: C2V write done without an accepted write", l);
          if (accepted_q[l].size() != 0) begin
            write_t w;
            w = accepted_q[l].pop_front();
            a_done_user :
            assert (mem_wr_done_user[l][0] == w.last)
            else $error("lane %0d: C2V write done out of order", l);
            if (w.last) begin
              pending[w.frame][w.edge_id] = 1'b0;
            end
          end
        end
        if (mem_wr_valid[l] && mem_wr_ready[l]) begin
          int  f;
          int  e;
          bit  is_c2v;
          is_c2v = c2v_edge(frame_info, mem_wr_addr[l], f, e);
          a_c2v_area :
          assert (is_c2v)
          else $error("lane %0d writes word %0h outside the C2V messages of its frame", l, mem_wr_addr[l]);
          accepted_q[l].push_back('{frame: FRAME_W'(f), edge_id: EDGE_W'(e), last: mem_wr_user[l][0]});
        end
      end

      // A lane taking an edge opens a pending write, which must not already be open
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (obs_take_valid[s][l]) begin
            a_one_write_per_edge :
            assert (!pending[obs_take_frame[s][l]][obs_take_edge[s][l]])
            else $error("slot %0d issues edge %0d again before its write is done", s, obs_take_edge[s][l]);
            pending[obs_take_frame[s][l]][obs_take_edge[s][l]] = 1'b1;
          end
        end
      end

      // Layers of a slot retire in order, across the frames that follow a seal
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (slot_start[s] && !obs_renew[s]) begin
          retire_next[s] = 0;
        end else if (obs_retire_valid[s]) begin
          a_retire_order :
          assert (int'(obs_retire_seq[s]) == retire_next[s])
          else $error("slot %0d retires layer %0d, expected %0d", s, obs_retire_seq[s], retire_next[s]);
          retire_next[s]++;
        end
      end

      // A frame leaves its slot with nothing pending
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (slot_done[s]) begin
          for (int e = 0; e < E_MAX; e++) begin
            a_drained :
            assert (!pending[slot_frame[s]][e])
            else $error("slot %0d ends its frame with the write of edge %0d pending", s, e);
          end
        end
        if (slot_done_old[s]) begin
          for (int e = 0; e < E_MAX; e++) begin
            a_old_drained :
            assert (!pending[slot_old_frame[s]][e])
            else $error("slot %0d ends its sealed frame with the write of edge %0d pending", s, e);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue order and in-flight limit
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_slot
    logic [SEQ_G_W-1:0] issued_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q <= '0;
      end else if (slot_start[s] && !obs_renew[s]) begin
        issued_q <= '0;
      end else if (obs_layer_start[s]) begin
        issued_q <= issued_q + 1'b1;
      end
    end

    a_issue_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      obs_layer_start[s] && !slot_start[s] |-> obs_layer_seq[s] == issued_q);

    a_hold_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      obs_layer_start[s] |-> (obs_layer_seq[s] - obs_retire_seq[s]) < SEQ_G_W'(HOLD_SLOTS));

    a_busy_start :
    assert property (@(posedge clk) disable iff (!rst_n) slot_start[s] |-> slot_busy[s]);

    a_old_done_busy :
    assert property (@(posedge clk) disable iff (!rst_n) slot_done_old[s] |-> slot_old_busy[s]);

    a_renew_old :
    assert property (@(posedge clk) disable iff (!rst_n)
      obs_renew[s] |-> slot_old_busy[s] && slot_old_frame[s] != slot_frame[s]);

    a_et_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      et_req_valid[s] && !et_req_ready[s] |=>
        et_req_valid[s] && $stable(
        et_req_addr[s]
    ) && $stable(
        et_req_copy[s]
    ));
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_former_hold :
  assert property (@(posedge clk) disable iff (!rst_n) former_valid && !former_ready |=> former_valid && $stable(
      former_frame
  ) && $stable(
      former_n
  ));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_rd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      mem_rd_valid[l] && !mem_rd_ready[l] |=> mem_rd_valid[l] && $stable(
        mem_rd_addr[l]
    ));

    a_vn_hold :
    assert property (@(posedge clk) disable iff (!rst_n) vn_valid[l] && !vn_ready[l] |=> vn_valid[l] && $stable(
        vn_tag[l]
    ) && $stable(
        vn_count[l]
    ) && $stable(
        vn_channel[l]
    ));

    a_vn_lane :
    assert property (@(posedge clk) disable iff (!rst_n) vn_valid[l] |-> vn_tag[l].lane == 3'(l));
  end

  for (genvar w = 0; w <= NUM_LANES; w++) begin : g_write
    a_wr_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      mem_wr_valid[w] && !mem_wr_ready[w] |=>
        mem_wr_valid[w] && $stable(
        mem_wr_addr[w]
    ) && $stable(
        mem_wr_data[w]
    ) && $stable(
        mem_wr_user[w]
    ));
  end

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready |=> res_valid && $stable(
      res_job
  ) && $stable(
      res_status
  ) && $stable(
      res_iters
  ) && $stable(
      res_cause
  ) && $stable(
      res_info_bits
  ));

  a_bits_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid && !bits_ready |=> bits_valid && $stable(
      bits_data
  ) && $stable(
      bits_last
  ));

  a_bits_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> !bits_valid);

  // The lanes take one released layer at a time
  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(obs_layer_start));

  // A frame's layers issue only once its C2V group is mapped
  for (genvar s = 0; s < NUM_DEC_SLOTS; s++) begin : g_issue_mapped
    a_issue_mapped :
    assert property (@(posedge clk) disable iff (!rst_n) obs_layer_start[s] |-> slot_mapped[s]);
  end

  // Slots never hold one frame twice
  a_slot_frames :
  assert property (@(posedge clk) disable iff (!rst_n) &slot_busy |-> slot_frame[0] != slot_frame[1]);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_res_converged :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_status == ST_CONVERGED);

  c_res_failed :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_status == ST_FAILED);

  c_res_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_status == ST_ABORTED);

  c_res_bad_profile :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && res_ready && res_status == ST_BAD_PROFILE);

  c_two_frames :
  cover property (@(posedge clk) disable iff (!rst_n) &slot_busy);

  c_renew :
  cover property (@(posedge clk) disable iff (!rst_n) |obs_renew);

  c_sealed_done :
  cover property (@(posedge clk) disable iff (!rst_n) |slot_done_old);

  c_res_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) res_valid && !res_ready);

  c_bits_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) bits_valid && !bits_ready);

  c_former_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) former_valid && !former_ready);

  c_vn_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(vn_valid & ~vn_ready));

  c_edge_table_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(et_req_valid & ~et_req_ready));

  c_mem_read_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(mem_rd_valid & ~mem_rd_ready));

  c_mem_write_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(mem_wr_valid & ~mem_wr_ready));

endmodule
