// =============================================================================
// spb_enc_out.sv : encoder codeword buffer and output stream
// =============================================================================

module spb_enc_out
  import spb_enc_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Beats from the intake and the packer
  input logic               info_we,
  input logic [BEAT_AW-1:0] info_addr,
  input logic [ BEAT_W-1:0] info_wdata,
  input logic               pack_we,
  input logic [BEAT_AW-1:0] pack_addr,
  input logic [ BEAT_W-1:0] pack_wdata,

  // Job
  input  logic                  start,
  input  logic [BEAT_CNT_W-1:0] start_beats,
  output logic                  done,

  // Codeword stream
  output logic              cw_valid,
  input  logic              cw_ready,
  output logic [BEAT_W-1:0] cw_data,
  output logic              cw_last
);

  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Buffer reads
  // ---------------------------------------------------------------------------
  logic [BEAT_CNT_W-1:0]  left_q;
  logic [BEAT_AW-1:0]     addr_q;
  logic                   pending_q;
  logic                   pending_last_q;
  logic [QUEUE_CNT_W-1:0] count_q;
  logic                   read;
  logic [BEAT_W-1:0]      rdata;

  assign read = left_q != '0 && count_q + QUEUE_CNT_W'(pending_q) < QUEUE_CNT_W'(unsigned'(QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q         <= '0;
      pending_q      <= 1'b0;
      pending_last_q <= 1'b0;
    end else begin
      pending_q      <= read;
      pending_last_q <= read && left_q == BEAT_CNT_W'(1'b1);
      if (start) begin
        left_q <= start_beats;
      end else if (read) begin
        left_q <= left_q - BEAT_CNT_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      addr_q <= '0;
    end else if (read) begin
      addr_q <= addr_q + BEAT_AW'(1'b1);
    end
  end

  spb_ram #(
    .DEPTH(BEATS_MAX),
    .WIDTH(BEAT_W)
  ) u_beat_ram (
    .clk  (clk),
    .req  (info_we || pack_we || read),
    .we   (info_we || pack_we),
    .addr (info_we ? info_addr : (pack_we ? pack_addr : addr_q)),
    .wdata(info_we ? info_wdata : pack_wdata),
    .rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] queue_data_q [QUEUE_DEPTH];
  logic              queue_last_q [QUEUE_DEPTH];
  logic              queue_wr_q;
  logic              queue_rd_q;
  logic              pop;

  assign cw_valid = count_q != '0;
  assign cw_data  = queue_data_q[queue_rd_q];
  assign cw_last  = queue_last_q[queue_rd_q];
  assign pop      = cw_valid && cw_ready;
  assign done     = pop && cw_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      queue_wr_q <= 1'b0;
      queue_rd_q <= 1'b0;
    end else begin
      if (pending_q) begin
        queue_wr_q <= !queue_wr_q;
      end
      if (pop) begin
        queue_rd_q <= !queue_rd_q;
      end
      count_q <= count_q + QUEUE_CNT_W'(pending_q) - QUEUE_CNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pending_q) begin
      queue_data_q[queue_wr_q] <= rdata;
      queue_last_q[queue_wr_q] <= pending_last_q;
    end
  end

endmodule
