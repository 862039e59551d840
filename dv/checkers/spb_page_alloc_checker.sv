// =============================================================================
// spb_page_alloc_checker.sv : assertions of the message page allocator
// =============================================================================

module spb_page_alloc_checker
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  req_valid,
  input logic [   FRAME_W-1:0] req_frame,
  input logic [MSG_PAGE_W-1:0] req_first,
  input logic [PAGE_CNT_W-1:0] req_pages,
  input logic                  grant_valid,
  input logic                  grant_take,
  input logic                  c2v_busy,
  input logic [   FRAME_W-1:0] c2v_frame,
  input logic                  c2v_drop,
  input logic                  c2v_done_valid,
  input logic [   FRAME_W-1:0] c2v_done_frame,
  input logic                  free_valid,
  input logic [   FRAME_W-1:0] free_frame,
  input logic                  map_valid,
  input logic [   FRAME_W-1:0] map_frame,
  input logic [MSG_PAGE_W-1:0] map_index,
  input logic [MSG_PAGE_W-1:0] map_page,
  input logic [ MSG_PAGES-1:0] free_map_q,
  input logic [ MSG_PAGES-1:0] release_mask
);

  // ---------------------------------------------------------------------------
  // Pages held by frames, from the table writes
  // ---------------------------------------------------------------------------
  int owner     [MSG_PAGES];  // frame, or -1 while free
  int page_of   [NUM_FRAMES][MSG_PAGES];
  int held      [NUM_FRAMES];
  int first     [NUM_FRAMES];
  int pages     [NUM_FRAMES];
  bit dropped   [NUM_FRAMES];
  int release_q;
  bit scattered_q;
  bit out_of_order_q;
  int stage_order[$];  // frames holding pages, oldest first

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < MSG_PAGES; p++) begin
        owner[p] = -1;
      end
      for (int f = 0; f < NUM_FRAMES; f++) begin
        held[f]    = 0;
        first[f]   = 0;
        pages[f]   = 0;
        dropped[f] = 1'b0;
      end
      release_q = -1;
      stage_order.delete();
      scattered_q    <= 1'b0;
      out_of_order_q <= 1'b0;
    end else begin
      scattered_q    <= 1'b0;
      out_of_order_q <= 1'b0;

      // Free-page map against the owners, a page taken in the cycle before
      // showing up in its table write
      for (int p = 0; p < MSG_PAGES; p++) begin
        a_free_map :
        assert (free_map_q[p] == (owner[p] < 0) || (map_valid && int'(map_page) == p))
        else $error("page %0d: free %0d, owner %0d", p, free_map_q[p], owner[p]);
      end

      // Every page is free or owned
      begin
        int owned;
        owned = 0;
        for (int p = 0; p < MSG_PAGES; p++) begin
          if (owner[p] >= 0) begin
            owned++;
          end
        end
        a_page_sum :
        assert ($countones(free_map_q) + owned + int'(map_valid) == MSG_PAGES)
        else $error("%0d free and %0d owned pages", $countones(free_map_q), owned + int'(map_valid));
      end

      // Release of the frame registered in the cycle before
      if (release_q >= 0) begin
        int count;
        count = 0;
        for (int p = 0; p < MSG_PAGES; p++) begin
          a_release_owned :
          assert (release_mask[p] == (owner[p] == release_q))
          else $error("page %0d: released %0d for frame %0d, owner %0d", p, release_mask[p], release_q, owner[p]);
          if (owner[p] == release_q) begin
            owner[p] = -1;
            count++;
          end
        end
        a_release_count :
        assert (count == held[release_q] && count != 0)
        else $error("frame %0d releases %0d pages, %0d held", release_q, count, held[release_q]);
        held[release_q] = 0;
        for (int i = 0; i < stage_order.size(); i++) begin
          if (stage_order[i] == release_q) begin
            if (i > 0) begin
              out_of_order_q <= 1'b1;
            end
            stage_order.delete(i);
            break;
          end
        end
      end

      // No page belongs to two frames
      if (map_valid) begin
        a_map_unowned :
        assert (owner[map_page] < 0)
        else $error("page %0d given to frame %0d while frame %0d holds it", map_page, map_frame, owner[map_page]);
        a_map_index :
        assert (int'(map_index) == ((held[map_frame] < pages[map_frame] - first[map_frame])
                                     ? first[map_frame] + held[map_frame]
                                     : held[map_frame] - (pages[map_frame] - first[map_frame])))
        else $error("frame %0d gets its page %0d out of order, %0d held", map_frame, map_index, held[map_frame]);
        a_map_after_drop :
        assert (!dropped[map_frame])
        else $error("frame %0d takes page %0d after its C2V group was dropped", map_frame, map_page);
        a_map_group :
        assert (held[map_frame] < pages[map_frame])
        else $error("frame %0d takes more than its %0d pages", map_frame, pages[map_frame]);
        owner[map_page]              = int'(map_frame);
        page_of[map_frame][map_index] = int'(map_page);
        held[map_frame]++;
      end

      // A frame stages holding exactly its channel group
      if (grant_take) begin
        a_grant_pages :
        assert (held[req_frame] == int'(req_pages) - int'(req_first))
        else
          $error(
              "frame %0d stages with %0d of %0d channel pages",
              req_frame,
              held[req_frame],
              int'(req_pages) - int'(req_first)
          );
        stage_order.push_back(int'(req_frame));
        for (int i = 1; i < held[req_frame]; i++) begin
          if (page_of[req_frame][i] != (page_of[req_frame][i-1] + 1) % MSG_PAGES) begin
            scattered_q <= 1'b1;
          end
        end
      end

      // A frame is mapped holding every page
      if (c2v_done_valid) begin
        a_mapped_pages :
        assert (held[c2v_done_frame] == pages[c2v_done_frame])
        else
          $error("frame %0d mapped with %0d of %0d pages", c2v_done_frame, held[c2v_done_frame], pages[c2v_done_frame]);
      end
      if (c2v_busy && c2v_drop) begin
        dropped[c2v_frame] = 1'b1;
      end

      // Group of the next request, read after this cycle's takes
      if (req_valid && !c2v_busy && held[req_frame] == 0) begin
        first[req_frame]   = int'(req_first);
        pages[req_frame]   = int'(req_pages);
        dropped[req_frame] = 1'b0;
      end

      release_q = free_valid ? int'(free_frame) : -1;
    end
  end

  // ---------------------------------------------------------------------------
  // Request and grant handshake
  // ---------------------------------------------------------------------------
  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> grant_valid && req_valid);

  a_req_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_pages != '0 && req_pages <= PAGE_CNT_W'(MSG_FRAME_PAGES));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !grant_take |=> req_valid && $stable(
      req_pages
  ) && $stable(
      req_frame
  ));

  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_take |=> grant_valid);

  // The frame that stages is never the one whose pages go back
  a_free_not_staging :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid && req_valid |-> free_frame != req_frame);

  // Nor the frame whose C2V group is in service
  a_free_not_served :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid && c2v_busy |-> free_frame != c2v_frame);

  // Groups in job order: no channel group moves while a C2V group is served
  a_group_order :
  assert property (@(posedge clk) disable iff (!rst_n) c2v_busy |-> !grant_valid);

  a_group_order_take :
  assert property (@(posedge clk) disable iff (!rst_n) map_valid && $past(
      c2v_busy && !c2v_drop
  ) |-> map_frame == $past(
      c2v_frame
  ));

  a_drop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) c2v_drop |-> c2v_busy);

  a_req_first :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> PAGE_CNT_W'(req_first) < req_pages);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_stage_scattered :
  cover property (@(posedge clk) disable iff (!rst_n) scattered_q);

  c_release_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) out_of_order_q);

  c_c2v_wait :
  cover property (@(posedge clk) disable iff (!rst_n) c2v_busy && !c2v_drop && !c2v_done_valid && free_map_q == '0);

  c_c2v_drop :
  cover property (@(posedge clk) disable iff (!rst_n) c2v_drop);

endmodule
