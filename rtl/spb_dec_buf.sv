// =============================================================================
// spb_dec_buf.sv : stored decisions of the frames in the core
// =============================================================================

module spb_dec_buf
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input logic clk,

  // Initial decisions from the former
  input logic               former_we,
  input logic [FRAME_W-1:0] former_frame,
  input logic [  COL_W-1:0] former_col,
  input logic [  SYM_W-1:0] former_sym,

  // Retirement, one port per decoding slot
  input  logic [NUM_DEC_SLOTS-1:0][   FRAME_W-1:0]              slot_frame,
  input  logic [NUM_DEC_SLOTS-1:0][DBUF_BANKS-1:0]              ret_req,
  input  logic [NUM_DEC_SLOTS-1:0][DBUF_BANKS-1:0]              ret_we,
  input  logic [NUM_DEC_SLOTS-1:0][DBUF_BANKS-1:0][DBUF_AW-1:0] ret_addr,
  input  logic [NUM_DEC_SLOTS-1:0][DBUF_BANKS-1:0][  SYM_W-1:0] ret_wdata,
  output logic [NUM_DEC_SLOTS-1:0][DBUF_BANKS-1:0][  SYM_W-1:0] ret_rdata,

  // Output, eight consecutive columns per read
  input  logic                             out_req,
  input  logic [   FRAME_W-1:0]            out_frame,
  input  logic [   DBUF_AW-1:0]            out_addr,
  output logic [DBUF_BANKS-1:0][SYM_W-1:0] out_rdata
);

  logic [NUM_FRAMES-1:0][DBUF_BANKS-1:0][SYM_W-1:0] rdata;

  // Banks per frame, because the former, both slots and the output stage each
  // work on their own frame in the same cycle. Banks per column mod 8, because
  // the retirement walk reads one column while it writes back another and the
  // former writes single columns. A frame belongs to one of them at a time, so
  // the requests to one bank never meet.
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
    localparam logic [FRAME_W-1:0] FRAME = FRAME_W'(f);

    for (genvar b = 0; b < DBUF_BANKS; b++) begin : g_bank
      localparam logic [DBUF_BANK_W-1:0] BANK = DBUF_BANK_W'(b);

      logic               req;
      logic               we;
      logic [DBUF_AW-1:0] addr;
      logic [SYM_W-1:0]   wdata;

      always_comb begin
        req   = 1'b0;
        we    = 1'b0;
        addr  = out_addr;
        wdata = former_sym;
        if (former_we && former_frame == FRAME && former_col[DBUF_BANK_W-1:0] == BANK) begin
          req  = 1'b1;
          we   = 1'b1;
          addr = former_col[COL_W-1:DBUF_BANK_W];
        end else begin
          for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
            if (ret_req[s][b] && slot_frame[s] == FRAME) begin
              req   = 1'b1;
              we    = ret_we[s][b];
              addr  = ret_addr[s][b];
              wdata = ret_wdata[s][b];
            end
          end
          if (!req && out_req && out_frame == FRAME) begin
            req = 1'b1;
          end
        end
      end

      spb_ram #(
        .DEPTH(1 << DBUF_AW),
        .WIDTH(SYM_W)
      ) u_ram (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata[f][b])
      );
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_DEC_SLOTS; s++) begin
      ret_rdata[s] = rdata[slot_frame[s]];
    end
    out_rdata = rdata[out_frame];
  end

endmodule
