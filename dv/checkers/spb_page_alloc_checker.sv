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
  input logic [PAGE_CNT_W-1:0] req_pages,
  input logic                  grant_valid,
  input logic [MSG_PAGE_W-1:0] grant_base,
  input logic                  grant_take,
  input logic                  free_valid,
  input logic [MSG_PAGE_W-1:0] free_base,
  input logic [PAGE_CNT_W-1:0] free_pages
);

  typedef logic [MSG_PAGES-1:0] page_map_t;

  function automatic page_map_t page_run_at(input logic [MSG_PAGE_W-1:0] base, input logic [PAGE_CNT_W-1:0] pages);
    page_map_t run;
    for (int i = 0; i < MSG_PAGES; i++) begin
      run[(int'(base)+i)%MSG_PAGES] = (i < int'(pages));
    end
    return run;
  endfunction

  // ---------------------------------------------------------------------------
  // Pages held by frames
  // ---------------------------------------------------------------------------
  page_map_t owned_q;
  page_map_t take_run;
  page_map_t free_run;

  assign take_run = page_run_at(grant_base, req_pages);
  assign free_run = page_run_at(free_base, free_pages);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      owned_q <= (owned_q & ~(free_valid ? free_run : '0)) | (grant_take ? take_run : '0);
    end
  end

  // No page is given twice
  a_take_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> (owned_q & take_run) == '0);

  // Freed pages were allocated
  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (owned_q & free_run) == free_run);

  a_free_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> free_pages != '0 && free_pages <= PAGE_CNT_W'(MSG_FRAME_PAGES));

  // ---------------------------------------------------------------------------
  // Request and grant handshake
  // ---------------------------------------------------------------------------
  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> grant_valid && req_valid);

  a_req_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_pages != '0 && req_pages <= PAGE_CNT_W'(MSG_FRAME_PAGES));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !grant_take |=> req_valid && $stable(req_pages));

  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_take |=> grant_valid && $stable(
      grant_base
  ));

  // ---------------------------------------------------------------------------
  // Release order
  // ---------------------------------------------------------------------------
  // Bases of the runs held, oldest grant first
  logic [MSG_PAGE_W-1:0] held [$];
  logic                  out_of_order_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      out_of_order_q <= 1'b0;
    end else begin
      out_of_order_q <= 1'b0;
      if (free_valid) begin
        int at;
        at = -1;
        for (int i = 0; i < held.size(); i++) begin
          if (at < 0 && held[i] == free_base) begin
            at = i;
          end
        end
        a_free_granted :
        assert (at >= 0)
        else $error("pages from %0d are freed but no run starts there", free_base);
        if (at > 0) begin
          out_of_order_q <= 1'b1;
        end
        if (at >= 0) begin
          held.delete(at);
        end
      end
      if (grant_take) begin
        held.push_back(grant_base);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_release_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) out_of_order_q);

endmodule
