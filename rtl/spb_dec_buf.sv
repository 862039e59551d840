// =============================================================================
// spb_dec_buf.sv : stored decisions of the frames in the core
// =============================================================================

module spb_dec_buf
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Initial decisions from the former
  input logic               former_we,
  input logic [FRAME_W-1:0] former_frame,
  input logic [  COL_W-1:0] former_col,
  input logic [  SYM_W-1:0] former_sym,

  // Retirement walk, one read and one write port per decoding slot
  input  logic           [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  input  logic           [NUM_DEC_SLOTS-1:0]              ret_rd_req,
  input  logic           [NUM_DEC_SLOTS-1:0][DBUF_AW-1:0] ret_rd_addr,
  output spb_dbuf_word_t [NUM_DEC_SLOTS-1:0]              ret_rd_data,
  input  logic           [NUM_DEC_SLOTS-1:0]              ret_wr_req,
  input  logic           [NUM_DEC_SLOTS-1:0][DBUF_AW-1:0] ret_wr_addr,
  input  spb_dbuf_word_t [NUM_DEC_SLOTS-1:0]              ret_wr_data,

  // Output, eight consecutive columns per read
  input  logic                         out_req,
  input  logic           [FRAME_W-1:0] out_frame,
  input  logic           [DBUF_AW-1:0] out_addr,
  output spb_dbuf_word_t               out_rdata
);

  localparam int DBUF_WORD_W = $bits(spb_dbuf_word_t);

  spb_dbuf_word_t [NUM_FRAMES-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Former write merge
  // ---------------------------------------------------------------------------
  // The former writes single columns and the macros have no write mask, so a
  // column write reads its word and writes it back merged in the next cycle.
  // A word read in the cycle its neighbour is written back returns stale data,
  // so the merged word is passed on to that read instead.
  logic                former_rd;
  logic [DBUF_AW-1:0]  former_word;
  logic                merge_valid_q;
  logic [FRAME_W-1:0]  merge_frame_q;
  logic [COL_W-1:0]    merge_col_q;
  logic [SYM_W-1:0]    merge_sym_q;
  logic                merge_bypass_q;
  spb_dbuf_word_t      merge_last_q;
  spb_dbuf_word_t      merge_base;
  spb_dbuf_word_t      merge_word;
  logic [DBUF_AW-1:0]  merge_addr;

  assign former_rd   = former_we;
  assign former_word = former_col[COL_W-1:DBUF_BANK_W];
  assign merge_addr  = merge_col_q[COL_W-1:DBUF_BANK_W];
  assign merge_base  = merge_bypass_q ? merge_last_q : rdata[merge_frame_q];

  always_comb begin
    merge_word                                   = merge_base;
    merge_word[merge_col_q[DBUF_BANK_W-1:0]]     = merge_sym_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q  <= 1'b0;
      merge_bypass_q <= 1'b0;
    end else begin
      merge_valid_q  <= former_rd;
      merge_bypass_q <= former_rd && merge_valid_q && former_frame == merge_frame_q && former_word == merge_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (former_rd) begin
      merge_frame_q <= former_frame;
      merge_col_q   <= former_col;
      merge_sym_q   <= former_sym;
    end
    if (merge_valid_q) begin
      merge_last_q <= merge_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame RAMs
  // ---------------------------------------------------------------------------
  // One RAM per frame, because the former, both slots and the output stage
  // each work on their own frame in the same cycle. A frame belongs to one of
  // them at a time, so their requests never meet in one RAM. The read and
  // write ports let the walk read one word while it writes back another.
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
    localparam logic [FRAME_W-1:0] FRAME = FRAME_W'(f);

    logic               rd_req;
    logic [DBUF_AW-1:0] rd_addr;
    logic               wr_req;
    logic [DBUF_AW-1:0] wr_addr;
    spb_dbuf_word_t     wr_data;
    logic [DBUF_WORD_W-1:0] rd_data;

    always_comb begin
      rd_req  = 1'b0;
      rd_addr = out_addr;
      wr_req  = 1'b0;
      wr_addr = merge_addr;
      wr_data = merge_word;

      if (former_rd && former_frame == FRAME) begin
        rd_req  = 1'b1;
        rd_addr = former_word;
      end else if (out_req && out_frame == FRAME) begin
        rd_req = 1'b1;
      end
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (ret_rd_req[s] && slot_frame[s] == FRAME) begin
          rd_req  = 1'b1;
          rd_addr = ret_rd_addr[s];
        end
      end

      if (merge_valid_q && merge_frame_q == FRAME) begin
        wr_req = 1'b1;
      end
      for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
        if (ret_wr_req[s] && slot_frame[s] == FRAME) begin
          wr_req  = 1'b1;
          wr_addr = ret_wr_addr[s];
          wr_data = ret_wr_data[s];
        end
      end
    end

    spb_ram_1r1w #(
      .DEPTH(1 << DBUF_AW),
      .WIDTH(DBUF_WORD_W)
    ) u_ram (
      .clk    (clk),
      .rd_req (rd_req),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_req (wr_req),
      .wr_addr(wr_addr),
      .wr_data(DBUF_WORD_W'(wr_data))
    );

    assign rdata[f] = spb_dbuf_word_t'(rd_data);
  end

  // ---------------------------------------------------------------------------
  // Read data by frame
  // ---------------------------------------------------------------------------
  logic [NUM_DEC_SLOTS-1:0][FRAME_W-1:0] ret_frame_q;
  logic [FRAME_W-1:0]                    out_frame_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      if (ret_rd_req[s]) begin
        ret_frame_q[s] <= slot_frame[s];
      end
    end
    if (out_req) begin
      out_frame_q <= out_frame;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      ret_rd_data[s] = rdata[ret_frame_q[s]];
    end
    out_rdata = rdata[out_frame_q];
  end

endmodule
