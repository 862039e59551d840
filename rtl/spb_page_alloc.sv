// =============================================================================
// spb_page_alloc.sv : message page allocator over a free-page map
// =============================================================================

module spb_page_alloc
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Request of the frame at the head of the staging order
  input  logic                  req_valid,
  input  logic [PAGE_CNT_W-1:0] req_pages,
  output logic                  grant_valid,
  output logic [MSG_PAGE_W-1:0] grant_base,
  input  logic                  grant_take,

  // Release in any order
  input logic                  free_valid,
  input logic [MSG_PAGE_W-1:0] free_base,
  input logic [PAGE_CNT_W-1:0] free_pages
);

  typedef logic [MSG_PAGES-1:0] page_map_t;

  localparam page_map_t ALL_PAGES = '1;

  // Page i of the result is page (i + start) mod 32 of the map
  function automatic page_map_t rotate_down(input page_map_t map, input logic [MSG_PAGE_W-1:0] start);
    page_map_t result;
    for (int i = 0; i < MSG_PAGES; i++) begin
      result[i] = map[MSG_PAGE_W'(unsigned'(i))+start];
    end
    return result;
  endfunction

  // Page i of the run lands on page (i + start) mod 32
  function automatic page_map_t rotate_up(input page_map_t run, input logic [MSG_PAGE_W-1:0] start);
    page_map_t result;
    for (int i = 0; i < MSG_PAGES; i++) begin
      result[i] = run[MSG_PAGE_W'(unsigned'(i))-start];
    end
    return result;
  endfunction

  function automatic page_map_t page_run(input logic [PAGE_CNT_W-1:0] pages);
    page_map_t run;
    for (int i = 0; i < MSG_PAGES; i++) begin
      run[i] = (PAGE_CNT_W'(unsigned'(i)) < pages);
    end
    return run;
  endfunction

  // ---------------------------------------------------------------------------
  // Free-page map
  // ---------------------------------------------------------------------------
  page_map_t             free_map_q;
  logic                  release_valid_q;
  page_map_t             release_run_q;
  logic [MSG_PAGE_W-1:0] release_base_q;
  page_map_t             release_mask;
  page_map_t             take_mask;
  page_map_t             need_q;
  logic                  found_q;
  logic [MSG_PAGE_W-1:0] found_base_q;

  assign release_mask = release_valid_q ? rotate_up(release_run_q, release_base_q) : '0;
  assign take_mask    = grant_take ? rotate_up(need_q, found_base_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map_q      <= ALL_PAGES;
      release_valid_q <= 1'b0;
    end else begin
      free_map_q      <= (free_map_q & ~take_mask) | release_mask;
      release_valid_q <= free_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (free_valid) begin
      release_run_q  <= page_run(free_pages);
      release_base_q <= free_base;
    end
  end

  // ---------------------------------------------------------------------------
  // Search, one start page per cycle
  // ---------------------------------------------------------------------------
  // A start is probed against the map of one cycle and checked in the next.
  // Releases only add pages, so a run found on an older map is still free,
  // but a take voids the probe in flight. The search resumes after the end of
  // the last grant, which keeps allocation cyclic while frames end in order.
  logic [MSG_PAGE_W-1:0] scan_q;
  logic                  scan_active;
  logic                  probe_valid_q;
  logic [MSG_PAGE_W-1:0] probe_base_q;
  page_map_t             probe_map_q;
  logic                  probe_fit;

  assign scan_active = req_valid && !found_q && !grant_take;
  assign probe_fit   = probe_valid_q && ((probe_map_q | ~need_q) == ALL_PAGES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q        <= '0;
      probe_valid_q <= 1'b0;
      found_q       <= 1'b0;
    end else begin
      probe_valid_q <= scan_active;

      if (grant_take) begin
        scan_q <= found_base_q + req_pages[MSG_PAGE_W-1:0];
      end else if (scan_active) begin
        scan_q <= scan_q + 1'b1;
      end

      if (grant_take) begin
        found_q <= 1'b0;
      end else if (probe_fit) begin
        found_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      need_q <= page_run(req_pages);
    end
    if (scan_active) begin
      probe_map_q  <= rotate_down(free_map_q, scan_q);
      probe_base_q <= scan_q;
    end
    if (probe_fit && !found_q) begin
      found_base_q <= probe_base_q;
    end
  end

  assign grant_valid = found_q;
  assign grant_base  = found_base_q;

endmodule
