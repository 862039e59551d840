// =============================================================================
// spb_page_alloc.sv : message page allocator and page table writes
// =============================================================================

module spb_page_alloc
  import spb_pkg::*;
#(
  parameter int NUM_PAGES  = MSG_PAGES,
  parameter int PAGE_BITS  = $clog2(NUM_PAGES),
  parameter int COUNT_BITS = PAGE_BITS + 1,
  parameter int FRAME_BITS = FRAME_W
) (
  input logic clk,
  input logic rst_n,

  // Channel group of the frame at the head of the staging order
  input  logic                  req_valid,
  input  logic [FRAME_BITS-1:0] req_frame,
  input  logic [ PAGE_BITS-1:0] req_first,
  input  logic [COUNT_BITS-1:0] req_pages,
  output logic                  grant_valid,
  input  logic                  grant_take,

  // C2V group of the frame that staged last
  output logic                  c2v_busy,
  output logic [FRAME_BITS-1:0] c2v_frame,
  input  logic                  c2v_drop,
  output logic                  c2v_done_valid,
  output logic [FRAME_BITS-1:0] c2v_done_frame,

  // Release of a frame's pages, frames in any order
  input logic                  free_valid,
  input logic [FRAME_BITS-1:0] free_frame,

  // Page table writes
  output logic                  map_valid,
  output logic [FRAME_BITS-1:0] map_frame,
  output logic [ PAGE_BITS-1:0] map_index,
  output logic [ PAGE_BITS-1:0] map_page
);

  typedef logic [NUM_PAGES-1:0] page_map_t;

  typedef enum logic {
    GROUP_CHAN = 1'b0,
    GROUP_C2V  = 1'b1
  } group_e;

  localparam page_map_t ALL_PAGES = '1;

  // ---------------------------------------------------------------------------
  // Free-page map and owners
  // ---------------------------------------------------------------------------
  page_map_t                                 free_map_q;
  logic      [NUM_PAGES-1:0][FRAME_BITS-1:0] owner_q;
  logic                                      release_valid_q;
  logic      [FRAME_BITS-1:0]                release_frame_q;
  page_map_t                                 release_mask;
  page_map_t                                 take_mask;
  page_map_t                                 take_pick;
  logic      [PAGE_BITS-1:0]                 take_page;
  logic                                      take;
  logic      [COUNT_BITS-1:0]                taken_q;
  logic                                      map_valid_q;
  logic      [FRAME_BITS-1:0]                map_frame_q;
  logic      [PAGE_BITS-1:0]                 map_index_q;
  logic      [PAGE_BITS-1:0]                 map_page_q;

  // Every held page of the finishing frame, compared in parallel
  always_comb begin
    for (int p = 0; p < NUM_PAGES; p++) begin
      release_mask[p] = release_valid_q && !free_map_q[p] && (owner_q[p] == release_frame_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Groups in job order
  // ---------------------------------------------------------------------------
  // The channel group of a frame runs from req_first to its last page, and its
  // C2V group from page 0 to req_first - 1. The C2V group is served from the
  // stage grant on, and the next channel group waits until it is mapped or
  // dropped, so that at most one frame holds part of a group.
  group_e                   group_q;
  logic                     group_c2v;
  logic   [FRAME_BITS-1:0]  c2v_frame_q;
  logic   [COUNT_BITS-1:0]  c2v_pages_q;
  logic   [COUNT_BITS-1:0]  chan_pages;
  logic   [COUNT_BITS-1:0]  group_pages;
  logic   [FRAME_BITS-1:0]  group_frame;
  logic   [PAGE_BITS-1:0]   group_base;
  logic                     group_valid;
  logic                     group_full;
  logic                     c2v_done;
  logic                     c2v_end;
  logic                     c2v_start;
  logic                     c2v_empty;

  assign group_c2v   = (group_q == GROUP_C2V);
  assign chan_pages  = req_pages - COUNT_BITS'(req_first);
  assign group_valid = group_c2v ? !c2v_drop : req_valid;
  assign group_pages = group_c2v ? c2v_pages_q : chan_pages;
  assign group_frame = group_c2v ? c2v_frame_q : req_frame;
  assign group_base  = group_c2v ? '0 : req_first;
  assign group_full  = (taken_q == group_pages);

  assign c2v_empty = (req_first == '0);
  assign c2v_start = grant_take && !c2v_empty;
  assign c2v_done  = group_c2v && !c2v_drop && group_full && !map_valid_q;
  assign c2v_end   = c2v_done || (group_c2v && c2v_drop);

  // ---------------------------------------------------------------------------
  // Allocation, lowest free page first, one page per cycle
  // ---------------------------------------------------------------------------
  assign take      = group_valid && !group_full && (free_map_q != '0);
  assign take_pick = free_map_q & (~free_map_q + 1'b1);
  assign take_mask = take ? take_pick : '0;

  always_comb begin
    take_page = '0;
    for (int p = 0; p < NUM_PAGES; p++) begin
      if (take_pick[p]) begin
        take_page = take_page | PAGE_BITS'(unsigned'(p));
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
      group_q         <= GROUP_CHAN;
      c2v_frame_q     <= '0;
      c2v_pages_q     <= '0;
    end else begin
      free_map_q      <= (free_map_q & ~take_mask) | release_mask;
      release_valid_q <= free_valid;
      map_valid_q     <= take;
      if (take) begin
        owner_q[take_page] <= group_frame;
      end

      if (grant_take || c2v_end) begin
        taken_q <= '0;
      end else if (take) begin
        taken_q <= taken_q + 1'b1;
      end

      if (c2v_start) begin
        group_q     <= GROUP_C2V;
        c2v_frame_q <= req_frame;
        c2v_pages_q <= COUNT_BITS'(req_first);
      end else if (c2v_done || c2v_drop) begin
        group_q <= GROUP_CHAN;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid) begin
      release_frame_q <= free_frame;
    end
    if (take) begin
      map_frame_q <= group_frame;
      map_index_q <= group_base + taken_q[PAGE_BITS-1:0];
      map_page_q  <= take_page;
    end
  end

  // The frame stages once the table write of its last channel page has gone out
  assign grant_valid = req_valid && !group_c2v && group_full && !map_valid_q;

  // A frame with an empty C2V group is mapped when it stages
  assign c2v_busy       = group_c2v;
  assign c2v_frame      = c2v_frame_q;
  assign c2v_done_valid = c2v_done || (grant_take && c2v_empty);
  assign c2v_done_frame = group_c2v ? c2v_frame_q : req_frame;

  assign map_valid = map_valid_q;
  assign map_frame = map_frame_q;
  assign map_index = map_index_q;
  assign map_page  = map_page_q;

endmodule
