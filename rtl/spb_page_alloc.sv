// =============================================================================
// spb_page_alloc.sv : message page allocator and page table writes
// =============================================================================

module spb_page_alloc
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame at the head of the staging order
  input  logic                  req_valid,
  input  logic [   FRAME_W-1:0] req_frame,
  input  logic [PAGE_CNT_W-1:0] req_pages,
  output logic                  grant_valid,
  input  logic                  grant_take,

  // Release of a frame's pages, frames in any order
  input logic               free_valid,
  input logic [FRAME_W-1:0] free_frame,

  // Page table writes
  output logic                  map_valid,
  output logic [   FRAME_W-1:0] map_frame,
  output logic [MSG_PAGE_W-1:0] map_index,
  output logic [MSG_PAGE_W-1:0] map_page
);

  typedef logic [MSG_PAGES-1:0] page_map_t;

  localparam page_map_t ALL_PAGES = '1;

  // ---------------------------------------------------------------------------
  // Free-page map and owners
  // ---------------------------------------------------------------------------
  page_map_t                         free_map_q;
  logic      [MSG_PAGES-1:0][FRAME_W-1:0] owner_q;
  logic                              release_valid_q;
  logic      [FRAME_W-1:0]           release_frame_q;
  page_map_t                         release_mask;
  page_map_t                         take_mask;
  page_map_t                         take_pick;
  logic      [MSG_PAGE_W-1:0]        take_page;
  logic                              take;
  logic      [PAGE_CNT_W-1:0]        taken_q;
  logic                              map_valid_q;
  logic      [FRAME_W-1:0]           map_frame_q;
  logic      [MSG_PAGE_W-1:0]        map_index_q;
  logic      [MSG_PAGE_W-1:0]        map_page_q;

  // Every held page of the finishing frame, compared in parallel
  always_comb begin
    for (int p = 0; p < MSG_PAGES; p++) begin
      release_mask[p] = release_valid_q && !free_map_q[p] && (owner_q[p] == release_frame_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation, lowest free page first, one page per cycle
  // ---------------------------------------------------------------------------
  assign take      = req_valid && (taken_q != req_pages) && (free_map_q != '0);
  assign take_pick = free_map_q & (~free_map_q + 1'b1);
  assign take_mask = take ? take_pick : '0;

  always_comb begin
    take_page = '0;
    for (int p = 0; p < MSG_PAGES; p++) begin
      if (take_pick[p]) begin
        take_page = take_page | MSG_PAGE_W'(unsigned'(p));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map_q      <= ALL_PAGES;
      owner_q         <= '0;
      release_valid_q <= 1'b0;
      taken_q         <= '0;
      map_valid_q     <= 1'b0;
    end else begin
      free_map_q      <= (free_map_q & ~take_mask) | release_mask;
      release_valid_q <= free_valid;
      map_valid_q     <= take;
      if (take) begin
        owner_q[take_page] <= req_frame;
      end
      if (grant_take) begin
        taken_q <= '0;
      end else if (take) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid) begin
      release_frame_q <= free_frame;
    end
    if (take) begin
      map_frame_q <= req_frame;
      map_index_q <= taken_q[MSG_PAGE_W-1:0];
      map_page_q  <= take_page;
    end
  end

  // The frame stages once the table write of its last page has gone out
  assign grant_valid = req_valid && (taken_q == req_pages) && !map_valid_q;

  assign map_valid = map_valid_q;
  assign map_frame = map_frame_q;
  assign map_index = map_index_q;
  assign map_page  = map_page_q;

endmodule
