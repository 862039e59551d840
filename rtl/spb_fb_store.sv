// =============================================================================
// spb_fb_store.sv : message store of the forward-backward unit
// =============================================================================

// Every edge in flight holds one slot, and the messages of its index (U, F, B
// and V) sit at that slot. A step reads its A operand (U or F) and its B
// operand (U or B) together while the output reads V, and inputs (U) and
// results (F, B, V) are written in the same cycle, so each operand side has a
// pair of banks and V has its own. U is held on both sides, since a step can
// take both operands from U. F_(dc-2) and B_1 are read only by the output, so
// they are written to the V bank as V_(dc-1) and V_0.
//
// A slot holds a low word (entries 0 to 15 and comp) and a high word (entries
// 16 to 31) in each bank. Up to n_m = 16 only low words are used: U in the
// first bank of a pair, F or B in the second. Above it U keeps its low word in
// the first bank and its high word in the second, and F and B the other way
// round, so an operand reads both words of a message in one cycle. An input
// then waits while an F or B result is written, because both take both banks
// of a pair. A V message above n_m = 16 is written and read over two cycles,
// low word first. Read data has zero high entries up to n_m = 16.
module spb_fb_store
  import spb_pkg::*;
  import spb_cn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic                     in_write,
  input  logic                     in_wide,
  input  logic     [FB_SLOT_W-1:0] in_slot,
  input  spb_msg_t                 in_msg,
  output logic                     in_busy,

  input logic                         wb_write,
  input logic                         wb_wide,
  input logic                         wb_high,
  input spb_fb_kind_e                 wb_bank,
  input logic         [FB_SLOT_W-1:0] wb_slot,
  input spb_msg_t                     wb_msg,

  input  logic                         sel_valid,
  input  logic                         sel_wide,
  input  spb_fb_kind_e                 sel_a_kind,
  input  spb_fb_kind_e                 sel_b_kind,
  input  logic         [FB_SLOT_W-1:0] sel_a_slot,
  input  logic         [FB_SLOT_W-1:0] sel_b_slot,
  output spb_msg_t                     op_a_q,
  output spb_msg_t                     op_b_q,

  input  logic                     out_read,
  input  logic                     out_read_high,
  input  logic                     out_wide,
  input  logic                     out_from_input,
  input  logic     [FB_SLOT_W-1:0] out_slot,
  output spb_msg_t                 out_read_msg,
  output logic                     out_port_busy
);

  typedef logic [FB_ADDR_W-1:0] addr_t;
  typedef logic [FB_WORD_W-1:0] word_t;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // Banks 0 and 1 of a side: U low and (above n_m = 16) the high word of F or
  // B in bank 0, F or B low and (above n_m = 16) U high in bank 1.
  logic  wb_pair;
  logic  wb_a;
  logic  wb_b;
  logic  in_high;
  logic  a0_write;
  logic  a1_write;
  logic  b0_write;
  logic  b1_write;
  addr_t in_low_addr;
  addr_t in_high_addr;
  addr_t wb_low_addr;
  addr_t wb_high_addr;
  addr_t pair0_write_addr;
  addr_t pair1_write_addr;
  word_t pair0_word;
  word_t pair1_word;
  word_t wb_low;
  word_t wb_high_word;

  assign wb_a         = wb_write && (wb_bank == FB_F);
  assign wb_b         = wb_write && (wb_bank == FB_B);
  assign wb_pair      = wb_a || wb_b;
  assign in_high      = in_write && in_wide;
  assign in_busy      = wb_pair && (wb_wide || in_wide);

  assign in_low_addr  = {in_slot, 1'b0};
  assign in_high_addr = {in_slot, 1'b1};
  assign wb_low_addr  = {wb_slot, 1'b0};
  assign wb_high_addr = {wb_slot, 1'b1};
  assign wb_low       = wb_msg[FB_WORD_W-1:0];
  assign wb_high_word = FB_WORD_W'(wb_msg[MSG_W-1:FB_WORD_W]);

  // Both sides of a pair share these, because an input writes both sides and
  // a result exactly one, never in the same cycle as an input it collides with
  assign pair0_write_addr = in_write ? in_low_addr : wb_high_addr;
  assign pair0_word       = in_write ? in_msg[FB_WORD_W-1:0] : wb_high_word;
  assign pair1_write_addr = in_high ? in_high_addr : wb_low_addr;
  assign pair1_word       = in_high ? FB_WORD_W'(in_msg[MSG_W-1:FB_WORD_W]) : wb_low;

  assign a0_write = in_write || (wb_a && wb_wide);
  assign a1_write = in_high || wb_a;
  assign b0_write = in_write || (wb_b && wb_wide);
  assign b1_write = in_high || wb_b;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  logic  a_input;
  logic  b_input;
  logic  a0_read;
  logic  a1_read;
  logic  b0_op_read;
  logic  b1_op_read;
  logic  out_input_read;
  logic  b0_read;
  logic  b1_read;
  logic  v_read;
  addr_t a0_read_addr;
  addr_t a1_read_addr;
  addr_t b0_op_addr;
  addr_t b1_op_addr;
  addr_t b0_read_addr;
  addr_t b1_read_addr;
  addr_t v_read_addr;
  word_t a0_data;
  word_t a1_data;
  word_t b0_data;
  word_t b1_data;
  word_t v_data;

  assign a_input = sel_a_kind == FB_U;
  assign b_input = sel_b_kind == FB_U;

  assign a0_read      = sel_valid && (a_input || sel_wide);
  assign a1_read      = sel_valid && (!a_input || sel_wide);
  assign b0_op_read   = sel_valid && (b_input || sel_wide);
  assign b1_op_read   = sel_valid && (!b_input || sel_wide);
  assign a0_read_addr = {sel_a_slot, !a_input};
  assign a1_read_addr = {sel_a_slot, a_input};
  assign b0_op_addr   = {sel_b_slot, !b_input};
  assign b1_op_addr   = {sel_b_slot, b_input};

  // The output reads U for rows of degree 2 from the B side, in one cycle and
  // only when no B operand read needs the banks it takes.
  assign out_port_busy  = b0_op_read || (out_wide && b1_op_read);
  assign out_input_read = out_read && out_from_input;

  assign b0_read      = b0_op_read || out_input_read;
  assign b1_read      = b1_op_read || (out_input_read && out_wide);
  assign b0_read_addr = b0_op_read ? b0_op_addr : {out_slot, 1'b0};
  assign b1_read_addr = b1_op_read ? b1_op_addr : {out_slot, 1'b1};
  assign v_read       = (out_read && !out_from_input) || out_read_high;
  assign v_read_addr  = {out_slot, out_read_high};

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(FB_WORD_W)
  ) u_a0 (
    .clk    (clk),
    .rd_req (a0_read),
    .rd_addr(a0_read_addr),
    .rd_data(a0_data),
    .wr_req (a0_write),
    .wr_addr(pair0_write_addr),
    .wr_data(pair0_word)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(FB_WORD_W)
  ) u_a1 (
    .clk    (clk),
    .rd_req (a1_read),
    .rd_addr(a1_read_addr),
    .rd_data(a1_data),
    .wr_req (a1_write),
    .wr_addr(pair1_write_addr),
    .wr_data(pair1_word)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(FB_WORD_W)
  ) u_b0 (
    .clk    (clk),
    .rd_req (b0_read),
    .rd_addr(b0_read_addr),
    .rd_data(b0_data),
    .wr_req (b0_write),
    .wr_addr(pair0_write_addr),
    .wr_data(pair0_word)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(FB_WORD_W)
  ) u_b1 (
    .clk    (clk),
    .rd_req (b1_read),
    .rd_addr(b1_read_addr),
    .rd_data(b1_data),
    .wr_req (b1_write),
    .wr_addr(pair1_write_addr),
    .wr_data(pair1_word)
  );

  spb_ram_1r1w #(
    .DEPTH(FB_DEPTH),
    .WIDTH(FB_WORD_W)
  ) u_result (
    .clk    (clk),
    .rd_req (v_read),
    .rd_addr(v_read_addr),
    .rd_data(v_data),
    .wr_req (wb_write && (wb_bank == FB_V)),
    .wr_addr(wb_high ? wb_high_addr : wb_low_addr),
    .wr_data(wb_high ? wb_high_word : wb_low)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic                 op_read_q;
  logic                 op_wide_q;
  logic                 op_a_input_q;
  logic                 op_b_input_q;
  logic                 out_input_q;
  logic                 out_wide_q;
  logic                 out_low_q;
  logic                 out_high_q;
  word_t                op_a_low;
  word_t                op_b_low;
  logic [FB_HIGH_W-1:0] op_a_high;
  logic [FB_HIGH_W-1:0] op_b_high;
  logic [FB_HIGH_W-1:0] out_input_high;
  logic [FB_WORD_W-1:0] v_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_read_q    <= 1'b0;
      op_wide_q    <= 1'b0;
      op_a_input_q <= 1'b0;
      op_b_input_q <= 1'b0;
      out_input_q  <= 1'b0;
      out_wide_q   <= 1'b0;
      out_low_q    <= 1'b0;
      out_high_q   <= 1'b0;
    end else begin
      op_read_q  <= sel_valid;
      out_low_q  <= out_read;
      out_high_q <= out_read_high;
      if (sel_valid) begin
        op_wide_q    <= sel_wide;
        op_a_input_q <= a_input;
        op_b_input_q <= b_input;
      end
      if (out_read) begin
        out_input_q <= out_from_input;
        out_wide_q  <= out_wide;
      end
    end
  end

  assign op_a_low       = op_a_input_q ? a0_data : a1_data;
  assign op_b_low       = op_b_input_q ? b0_data : b1_data;
  assign op_a_high      = !op_wide_q ? '0 : op_a_input_q ? a1_data[FB_HIGH_W-1:0] : a0_data[FB_HIGH_W-1:0];
  assign op_b_high      = !op_wide_q ? '0 : op_b_input_q ? b1_data[FB_HIGH_W-1:0] : b0_data[FB_HIGH_W-1:0];
  assign out_input_high = out_wide_q ? b1_data[FB_HIGH_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (op_read_q) begin
      op_a_q <= spb_msg_t'({op_a_high, op_a_low});
      op_b_q <= spb_msg_t'({op_b_high, op_b_low});
    end
    if (out_low_q) begin
      v_low_q <= v_data;
    end
  end

  always_comb begin
    if (out_high_q) begin
      out_read_msg = spb_msg_t'({v_data[FB_HIGH_W-1:0], v_low_q});
    end else if (out_input_q) begin
      out_read_msg = spb_msg_t'({out_input_high, b0_data});
    end else begin
      out_read_msg = spb_msg_t'({FB_HIGH_W'(0), v_data});
    end
  end

endmodule
