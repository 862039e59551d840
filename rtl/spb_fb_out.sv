// =============================================================================
// spb_fb_out.sv : output order and edge tags of the FB unit
// =============================================================================

// A read is started only when the output queue has room for its data once
// the read is complete. Above n_m = 16 a read of the V bank takes two cycles,
// low word first. The row retires with the last read of its last output.
module spb_fb_out
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic          in_take,
  input  spb_edge_tag_t in_tag,
  output logic          in_tag_room,

  input logic [ FB_ROWS-1:0]                             row_active_q,
  input logic [ FB_ROWS-1:0]                             row_open_q,
  input logic [ FB_ROWS-1:0][   DEG_W-1:0]               row_edges_q,
  input logic [ FB_ROWS-1:0][FB_KINDS-1:0][FB_MARKS-1:0] row_done_q,
  input logic [FB_ROW_W-1:0]                             row_head_q,
  input logic                                            head_wide,

  output logic                          out_read,
  output logic                          out_read_high_q,
  output logic                          out_from_input,
  output logic         [FB_INDEX_W-1:0] out_index,
  input  spb_msg_t                      out_read_msg,
  input  logic                          out_port_busy,
  input  logic                          wb_valid_q,
  input  spb_fb_kind_e                  wb_bank_q,
  input  logic         [  FB_ROW_W-1:0] wb_row_q,
  input  logic         [FB_INDEX_W-1:0] wb_index_q,
  output logic                          retire,

  output logic          out_valid,
  input  logic          out_ready,
  output spb_msg_t      out_msg,
  output spb_edge_tag_t out_tag
);

  localparam int TAG_PTR_W = $clog2(FB_TAGS);
  localparam int TAG_CNT_W = $clog2(FB_TAGS + 1);

  localparam logic [TAG_CNT_W-1:0] TAG_TOTAL = TAG_CNT_W'(FB_TAGS);
  localparam logic [TAG_PTR_W-1:0] TAG_ONE = TAG_PTR_W'(1);
  localparam logic [DEG_W-1:0] DEG_ONE = DEG_W'(1);
  localparam logic [DEG_W-1:0] DEG_TWO = DEG_W'(2);
  localparam logic [FB_INDEX_W-1:0] INDEX_ONE = FB_INDEX_W'(1);

  // Tag pointers wrap by overflow
  if ((FB_TAGS & (FB_TAGS - 1)) != 0 || FB_TAGS < ROW_DEG_MAX) begin : g_size_check
    $error("spb_fb_out: FB_TAGS must be a power of two of at least one row");
  end

  // ---------------------------------------------------------------------------
  // Next output of the oldest row
  // ---------------------------------------------------------------------------
  logic [FB_INDEX_W-1:0] out_index_q;
  logic [1:0]            queue_count_q;
  logic                  read_pending_q;

  logic [DEG_W-1:0]      out_degree;
  logic                  out_last;
  logic                  out_done;
  logic                  out_found;
  logic                  out_room;
  logic                  out_take;
  logic                  out_written;
  logic                  out_finish;
  logic                  out_two;

  assign out_degree     = row_edges_q[row_head_q];
  assign out_last       = out_index_q == out_degree - DEG_ONE;
  assign out_from_input = out_degree == DEG_TWO;
  assign out_index      = out_from_input ? INDEX_ONE - out_index_q : out_index_q;

  always_comb begin
    if (out_from_input) begin
      out_done = 1'b1;
    end else if (out_index_q == '0) begin
      out_done = row_done_q[row_head_q][FB_B][INDEX_ONE];
    end else if (out_last) begin
      out_done = row_done_q[row_head_q][FB_F][out_degree-DEG_TWO];
    end else begin
      out_done = row_done_q[row_head_q][FB_V][out_index_q];
    end
  end

  // The done mark of a result is set a cycle before its word is written
  assign out_written = wb_valid_q && (wb_bank_q == FB_V) && (wb_row_q == row_head_q)
                       && (wb_index_q == out_index_q);

  assign out_take  = out_valid && out_ready;
  assign out_room   = (queue_count_q + 2'(read_pending_q) - 2'(out_take)) < 2'd2;
  assign out_found  = row_active_q[row_head_q] && !row_open_q[row_head_q] && out_done;
  assign out_read   = out_found && out_room && !(out_from_input && out_port_busy) && !out_written
                      && !out_read_high_q;
  assign out_two    = head_wide && !out_from_input;
  assign out_finish = (out_read && !out_two) || out_read_high_q;
  assign retire     = out_finish && out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_index_q     <= '0;
      out_read_high_q <= 1'b0;
      read_pending_q  <= 1'b0;
    end else begin
      out_read_high_q <= out_read && out_two;
      read_pending_q  <= out_finish;
      if (out_finish) begin
        out_index_q <= out_last ? '0 : out_index_q + INDEX_ONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Edge tags in arrival order
  // ---------------------------------------------------------------------------
  logic [TAG_PTR_W-1:0] tag_write_q;
  logic [TAG_PTR_W-1:0] tag_read_q;
  logic [TAG_CNT_W-1:0] tag_count_q;
  spb_edge_tag_t        tag_data;

  assign in_tag_room = tag_count_q != TAG_TOTAL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_q <= '0;
      tag_read_q  <= '0;
      tag_count_q <= '0;
    end else begin
      if (in_take) begin
        tag_write_q <= tag_write_q + TAG_ONE;
      end
      if (out_finish) begin
        tag_read_q <= tag_read_q + TAG_ONE;
      end
      tag_count_q <= tag_count_q + TAG_CNT_W'(in_take) - TAG_CNT_W'(out_finish);
    end
  end

  spb_ram_1r1w #(
    .DEPTH(FB_TAGS),
    .WIDTH(EDGE_TAG_W)
  ) u_tags (
    .clk    (clk),
    .rd_req (out_finish),
    .rd_addr(tag_read_q),
    .rd_data(tag_data),
    .wr_req (in_take),
    .wr_addr(tag_write_q),
    .wr_data(in_tag)
  );

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // Read data lands in the head when the head is empty or leaves in this
  // cycle with nothing behind it, and in the second entry otherwise.
  logic          head_valid_q;
  spb_msg_t      head_msg_q;
  spb_edge_tag_t head_tag_q;
  logic          next_valid_q;
  spb_msg_t      next_msg_q;
  spb_edge_tag_t next_tag_q;

  logic          arrive_head;
  logic          arrive_next;
  logic          shift;

  assign shift       = out_take && next_valid_q;
  assign arrive_head = read_pending_q && (!head_valid_q || (out_take && !next_valid_q));
  assign arrive_next = read_pending_q && !arrive_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      next_valid_q  <= 1'b0;
      queue_count_q <= '0;
    end else begin
      head_valid_q  <= arrive_head || shift || (head_valid_q && !out_take);
      next_valid_q  <= arrive_next || (next_valid_q && !shift);
      queue_count_q <= queue_count_q + 2'(read_pending_q) - 2'(out_take);
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_head) begin
      head_msg_q <= out_read_msg;
      head_tag_q <= tag_data;
    end else if (shift) begin
      head_msg_q <= next_msg_q;
      head_tag_q <= next_tag_q;
    end
    if (arrive_next) begin
      next_msg_q <= out_read_msg;
      next_tag_q <= tag_data;
    end
  end

  assign out_valid = head_valid_q;
  assign out_msg   = head_msg_q;
  assign out_tag   = head_tag_q;

endmodule
