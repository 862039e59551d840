// =============================================================================
// spb_msg_mem_checker.sv : assertions of the message memory
// =============================================================================

module spb_msg_mem_checker
  import spb_pkg::*;
#(
  parameter int NUM_RD    = 8,
  parameter int NUM_WR    = 9,
  parameter int SLOT_RD   = NUM_RD,
  parameter int SLOT_WR   = NUM_WR - 1,
  parameter int RD_CREDIT = 8,
  parameter int WR_USER_W = 4
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic          [NUM_RD-1:0]                rd_req_valid,
  input logic          [NUM_RD-1:0]                rd_req_ready,
  input logic          [NUM_RD-1:0][ MSG_VA_W-1:0] rd_req_addr,
  input logic          [NUM_RD-1:0]                rd_rsp_valid,
  input logic          [NUM_RD-1:0]                rd_rsp_ready,
  input spb_msg_word_t [NUM_RD-1:0]                rd_rsp_data,
  input logic          [NUM_WR-1:0]                wr_req_valid,
  input logic          [NUM_WR-1:0]                wr_req_ready,
  input logic          [NUM_WR-1:0][ MSG_VA_W-1:0] wr_req_addr,
  input spb_msg_word_t [NUM_WR-1:0]                wr_req_data,
  input logic          [NUM_WR-1:0][WR_USER_W-1:0] wr_req_user,
  input logic          [NUM_WR-1:0]                wr_done,
  input logic          [NUM_WR-1:0][WR_USER_W-1:0] wr_done_user,

  // Page table writes and translated requests
  input logic                                     map_valid,
  input logic [      FRAME_W-1:0]                 map_frame,
  input logic [   MSG_PAGE_W-1:0]                 map_index,
  input logic [   MSG_PAGE_W-1:0]                 map_page,
  input logic [NUM_RD+NUM_WR-1:0]                 in_push,
  input logic [NUM_RD+NUM_WR-1:0][  MSG_VA_W-1:0] in_addr,
  input logic [NUM_RD+NUM_WR-1:0][MSG_PAGE_W-1:0] in_page,

  // Slot frames and response FIFO pushes
  input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] sealed_frame,
  input logic [       NUM_RD-1:0]              rsp_push,
  input logic [       NUM_RD-1:0]              rsp_room
);

  // ---------------------------------------------------------------------------
  // Page translation
  // ---------------------------------------------------------------------------
  // Every queued request lands on the page that the latest table write gave
  // to its frame and page of the frame
  int mapped_page[NUM_FRAMES][MSG_PAGES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        for (int i = 0; i < MSG_PAGES; i++) begin
          mapped_page[f][i] = -1;
        end
      end
    end else begin
      for (int q = 0; q < NUM_RD + NUM_WR; q++) begin
        if (in_push[q]) begin
          int f;
          int i;
          f = int'(in_addr[q][MSG_VA_W-1:MSG_AW]);
          i = int'(in_addr[q][MSG_AW-1:MSG_PAGE_AW]);
          a_translate :
          assert (mapped_page[f][i] >= 0 && int'(in_page[q]) == mapped_page[f][i])
          else
            $error(
                "requester %0d: page %0d of frame %0d goes to page %0d, table holds %0d",
                q,
                i,
                f,
                in_page[q],
                mapped_page[f][i]
            );
        end
      end
      if (map_valid) begin
        mapped_page[map_frame][map_index] = int'(map_page);
      end
    end
  end

  // Reads in flight per requester, writes not yet in a bank queue per writer
  int reads_open [NUM_RD];
  logic [WR_USER_W-1:0] writes_open [NUM_WR][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_RD; r++) begin
        reads_open[r] = 0;
      end
      for (int w = 0; w < NUM_WR; w++) begin
        writes_open[w].delete();
      end
    end else begin
      for (int r = 0; r < NUM_RD; r++) begin
        if (rd_rsp_valid[r] && rd_rsp_ready[r]) begin
          a_rsp_requested :
          assert (reads_open[r] > 0)
          else $error("reader %0d gets a response it never requested", r);
          reads_open[r]--;
        end
        if (rd_req_valid[r] && rd_req_ready[r]) begin
          reads_open[r]++;
        end
        a_credit_bound :
        assert (reads_open[r] <= RD_CREDIT)
        else $error("reader %0d has %0d reads in flight", r, reads_open[r]);
      end
      for (int w = 0; w < NUM_WR; w++) begin
        if (wr_done[w]) begin
          a_done_requested :
          assert (writes_open[w].size() != 0)
          else $error("writer %0d done without a request", w);
          if (writes_open[w].size() != 0) begin
            a_done_order :
            assert (writes_open[w].pop_front() == wr_done_user[w])
            else $error("writer %0d done out of order", w);
          end
        end
        if (wr_req_valid[w] && wr_req_ready[w]) begin
          writes_open[w].push_back(wr_req_user[w]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot frames and responses
  // ---------------------------------------------------------------------------
  // A requester that translates through the slot rows must address the frame
  // of a decoding slot or of the sealed frame that a slot still drains
  function automatic bit slot_frame_hit(input logic [FRAME_W-1:0] frame);
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      if (frame == slot_frame[s] || frame == sealed_frame[s]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  for (genvar q = 0; q < NUM_RD + NUM_WR; q++) begin : g_slot_only
    if ((q < SLOT_RD) || ((q >= NUM_RD) && (q < NUM_RD + SLOT_WR))) begin : g_check
      a_slot_frame :
      assert property (@(posedge clk) disable iff (!rst_n) in_push[q] |-> slot_frame_hit(in_addr[q][MSG_VA_W-1:MSG_AW]))
      else $error("requester %0d addresses frame %0d outside the slots", q, in_addr[q][MSG_VA_W-1:MSG_AW]);
    end
  end

  for (genvar r = 0; r < NUM_RD; r++) begin : g_rd
    a_rsp_room :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_push[r] |-> rsp_room[r])
    else $error("reader %0d: response FIFO full at a response", r);

    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[r] && !rd_req_ready[r] |=> rd_req_valid[r] && $stable(
        rd_req_addr[r]
    ));

    a_rsp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid[r] && !rd_rsp_ready[r] |=> rd_rsp_valid[r] && $stable(
        rd_rsp_data[r]
    ));
  end

  for (genvar w = 0; w < NUM_WR; w++) begin : g_wr
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid[w] && !wr_req_ready[w] |=>
        wr_req_valid[w] && $stable(
        wr_req_addr[w]
    ) && $stable(
        wr_req_data[w]
    ) && $stable(
        wr_req_user[w]
    ));
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_rd_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(rd_req_valid & ~rd_req_ready));

  c_rsp_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(rd_rsp_valid & ~rd_rsp_ready));

  c_wr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(wr_req_valid & ~wr_req_ready));

endmodule
