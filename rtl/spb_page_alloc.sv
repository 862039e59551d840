// =============================================================================
// spb_page_alloc.sv : cyclic message page allocator
// =============================================================================

module spb_page_alloc
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Allocation in job order
  input  logic                  alloc_valid,
  output logic                  alloc_ready,
  input  logic [PAGE_CNT_W-1:0] alloc_pages,
  output logic [MSG_PAGE_W-1:0] alloc_base,

  // Release in job order
  input logic                  free_valid,
  input logic [PAGE_CNT_W-1:0] free_pages
);

  localparam logic [PAGE_CNT_W-1:0] ALL_PAGES = PAGE_CNT_W'(MSG_PAGES);

  logic [MSG_PAGE_W-1:0] next_q;
  logic [PAGE_CNT_W-1:0] free_q;
  logic                  alloc_fire;

  assign alloc_ready = (free_q >= alloc_pages);
  assign alloc_base  = next_q;
  assign alloc_fire  = alloc_valid && alloc_ready;

  // Pages wrap modulo 32, so the pointer simply overflows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
      free_q <= ALL_PAGES;
    end else begin
      if (alloc_fire) begin
        next_q <= next_q + alloc_pages[MSG_PAGE_W-1:0];
      end
      free_q <= free_q - (alloc_fire ? alloc_pages : '0) + (free_valid ? free_pages : '0);
    end
  end

endmodule
