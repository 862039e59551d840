// =============================================================================
// spb_fb_store.sv : message store of the forward-backward unit
// =============================================================================

// Every row in flight owns words {row, index} in each bank. The store is split
// by message kind because every bank needs its own port in the same cycle: a
// step reads its A operand (U or F) and its B operand (U or B) together while
// the output reads V, and inputs (U) and results (F, B, V) are written in the
// same cycle. U is held twice, once for each operand port, since a step can
// take both operands from U. F_(dc-2) and B_1 are read only by the output, so
// they are written to the V bank as V_(dc-1) and V_0.
module spb_fb_store
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                      in_write,
  input logic     [  FB_ROW_W-1:0] in_row,
  input logic     [FB_INDEX_W-1:0] in_index,
  input spb_msg_t                  in_msg,

  input logic                          wb_write,
  input spb_fb_kind_e                  wb_bank,
  input logic         [  FB_ROW_W-1:0] wb_row,
  input logic         [FB_INDEX_W-1:0] wb_index,
  input spb_msg_t                      wb_msg,

  input  logic                          sel_valid,
  input  logic           [FB_ROW_W-1:0] sel_row,
  input  spb_fb_msg_id_t                sel_a,
  input  spb_fb_msg_id_t                sel_b,
  output spb_msg_t                      op_a_q,
  output spb_msg_t                      op_b_q,

  input  logic                      out_read,
  input  logic                      out_from_input,
  input  logic     [  FB_ROW_W-1:0] out_row,
  input  logic     [FB_INDEX_W-1:0] out_index,
  output spb_msg_t                  out_read_msg,
  output logic                      out_port_busy
);

  typedef logic [FB_ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic     ua_read;
  logic     ub_read;
  logic     f_read;
  logic     b_read;
  addr_t    ua_read_addr;
  addr_t    ub_read_addr;
  addr_t    f_read_addr;
  addr_t    b_read_addr;
  addr_t    v_read_addr;
  addr_t    in_addr;
  addr_t    wb_addr;
  spb_msg_t ua_data;
  spb_msg_t ub_data;
  spb_msg_t f_data;
  spb_msg_t b_data;
  spb_msg_t v_data;

  // The output reads U for rows of degree 2 through the B operand copy, and
  // only in cycles when no operand read needs it.
  assign out_port_busy = sel_valid && (sel_b.kind == FB_U);

  assign ua_read      = sel_valid && (sel_a.kind == FB_U);
  assign f_read       = sel_valid && (sel_a.kind == FB_F);
  assign ub_read      = out_port_busy || (out_read && out_from_input);
  assign b_read       = sel_valid && (sel_b.kind == FB_B);
  assign ua_read_addr = {sel_row, sel_a.index};
  assign f_read_addr  = {sel_row, sel_a.index};
  assign ub_read_addr = out_port_busy ? {sel_row, sel_b.index} : {out_row, out_index};
  assign b_read_addr  = {sel_row, sel_b.index};
  assign v_read_addr  = {out_row, out_index};
  assign in_addr      = {in_row, in_index};
  assign wb_addr      = {wb_row, wb_index};

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(MSG_W)
  ) u_input_a (
    .clk    (clk),
    .rd_req (ua_read),
    .rd_addr(ua_read_addr),
    .rd_data(ua_data),
    .wr_req (in_write),
    .wr_addr(in_addr),
    .wr_data(in_msg)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(MSG_W)
  ) u_input_b (
    .clk    (clk),
    .rd_req (ub_read),
    .rd_addr(ub_read_addr),
    .rd_data(ub_data),
    .wr_req (in_write),
    .wr_addr(in_addr),
    .wr_data(in_msg)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(MSG_W)
  ) u_forward (
    .clk    (clk),
    .rd_req (f_read),
    .rd_addr(f_read_addr),
    .rd_data(f_data),
    .wr_req (wb_write && (wb_bank == FB_F)),
    .wr_addr(wb_addr),
    .wr_data(wb_msg)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(MSG_W)
  ) u_backward (
    .clk    (clk),
    .rd_req (b_read),
    .rd_addr(b_read_addr),
    .rd_data(b_data),
    .wr_req (wb_write && (wb_bank == FB_B)),
    .wr_addr(wb_addr),
    .wr_data(wb_msg)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(MSG_W)
  ) u_result (
    .clk    (clk),
    .rd_req (out_read && !out_from_input),
    .rd_addr(v_read_addr),
    .rd_data(v_data),
    .wr_req (wb_write && (wb_bank == FB_V)),
    .wr_addr(wb_addr),
    .wr_data(wb_msg)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic op_read_q;
  logic op_a_input_q;
  logic op_b_input_q;
  logic out_input_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_read_q    <= 1'b0;
      op_a_input_q <= 1'b0;
      op_b_input_q <= 1'b0;
      out_input_q  <= 1'b0;
    end else begin
      op_read_q <= sel_valid;
      if (sel_valid) begin
        op_a_input_q <= sel_a.kind == FB_U;
        op_b_input_q <= sel_b.kind == FB_U;
      end
      if (out_read) begin
        out_input_q <= out_from_input;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_read_q) begin
      op_a_q <= op_a_input_q ? ua_data : f_data;
      op_b_q <= op_b_input_q ? ub_data : b_data;
    end
  end

  assign out_read_msg = out_input_q ? ub_data : v_data;

endmodule
