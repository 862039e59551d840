// =============================================================================
// spb_dma_wr_chan.sv : DMA write channel
// =============================================================================

// A command writes len bytes to a 16-byte aligned address from a stream of
// eight bytes per beat. Whole 16-byte beats are written and bytes past len are
// zero. Packed beats wait in this channel's region of the shared write RAM,
// one staged beat at a time for its write port. A burst is requested only
// once all of its beats are in the RAM, so the write data never waits for
// this channel.
module spb_dma_wr_chan
  import spb_pkg::*;
#(
  parameter int DEPTH = 16,
  parameter int LEN_W = 16,
  parameter int BUF_W = $clog2(DEPTH)
) (
  input logic clk,
  input logic rst_n,

  // Command
  input  logic              cmd_valid,
  output logic              cmd_ready,
  input  logic [AXI_AW-1:0] cmd_addr,
  input  logic [ LEN_W-1:0] cmd_len,

  // Byte stream
  input  logic               in_valid,
  output logic               in_ready,
  input  logic [AXIS_DW-1:0] in_data,

  // Burst request
  output logic              req_valid,
  input  logic              req_ready,
  output logic [AXI_AW-1:0] req_addr,
  output logic [       7:0] req_len,
  output logic              req_last,

  // Beats to the shared write RAM
  output logic              push_valid,
  input  logic              push_ready,
  output logic [ BUF_W-1:0] push_addr,
  output logic [AXI_DW-1:0] push_data,

  // Beats read from the RAM for the write data channel
  input  logic             fetch,
  output logic [BUF_W-1:0] fetch_addr,

  // Responses of this channel
  input  logic rsp_valid,
  input  logic rsp_err,
  input  logic rsp_last,
  output logic done,
  output logic done_err
);

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int OFF_W = $clog2(BEAT_BYTES);
  localparam int LINE_W = AXI_AW - OFF_W;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam int CNT_W = LEN_W - OFF_W + 1;
  localparam int IN_W = LEN_W - 3 + 1;
  localparam int QW = $clog2(DEPTH);

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [IN_W-1:0] in_cnt_t;
  typedef logic [QW:0] qcount_t;
  typedef logic [QW-1:0] qptr_t;
  typedef logic [PAGE_W:0] page_cnt_t;
  typedef logic [LEN_W:0] len_t;
  typedef logic [AXIS_DW-1:0] half_t;

  localparam cnt_t BURST_MAX = cnt_t'(16);
  localparam page_cnt_t PAGE_END = page_cnt_t'(PAGE_BEATS);

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  logic       in_active_q;
  logic       aw_active_q;
  in_cnt_t    in_left_q;
  logic [2:0] tail_q;
  line_t      line_q;
  cnt_t       left_q;
  logic       cmd_fire;

  assign cmd_ready = !in_active_q && !aw_active_q;
  assign cmd_fire  = cmd_valid && cmd_ready;

  // ---------------------------------------------------------------------------
  // Packing
  // ---------------------------------------------------------------------------
  // A beat that completes in the cycle its stage empties goes straight into
  // the stage. The region pointers wrap at DEPTH, a power of two.
  qptr_t              buf_wr_q;
  qptr_t              buf_rd_q;
  qcount_t            buf_count_q;
  logic               stage_valid_q;
  logic [AXI_DW-1:0]  stage_q;
  logic               stage_free;
  logic               push;
  logic               half_q;
  logic [AXIS_DW-1:0] low_q;
  logic               in_fire;
  logic               in_last;
  logic               in_full;
  logic [AXIS_DW-1:0] masked;
  logic [AXI_DW-1:0]  packed_beat;

  assign push        = push_valid && push_ready;
  assign stage_free  = !stage_valid_q || push;
  assign in_last     = in_left_q == in_cnt_t'(1);
  assign in_full     = half_q || in_last;
  assign in_ready    = in_active_q && (!in_full || stage_free)
                    && buf_count_q + qcount_t'(stage_valid_q) != qcount_t'(DEPTH);
  assign in_fire     = in_valid && in_ready;
  assign masked      = (in_last && tail_q != '0) ? in_data & ((half_t'(1) << {tail_q, 3'b000}) - half_t'(1))
                                                 : in_data;
  assign packed_beat = half_q ? {masked, low_q} : {half_t'(0), masked};

  assign push_valid  = stage_valid_q;
  assign push_addr   = BUF_W'(buf_wr_q);
  assign push_data   = stage_q;
  assign fetch_addr  = BUF_W'(buf_rd_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_active_q   <= 1'b0;
      half_q        <= 1'b0;
      stage_valid_q <= 1'b0;
      buf_wr_q      <= '0;
      buf_rd_q      <= '0;
      buf_count_q   <= '0;
      in_left_q     <= '0;
      tail_q        <= '0;
    end else begin
      if (cmd_fire) begin
        in_left_q   <= in_cnt_t'((len_t'(cmd_len) + len_t'(7)) >> 3);
        tail_q      <= cmd_len[2:0];
      end else if (in_fire) begin
        in_left_q <= in_left_q - in_cnt_t'(1);
      end
      if (cmd_fire) begin
        in_active_q <= cmd_len != '0;
        half_q      <= 1'b0;
      end else if (in_fire) begin
        half_q <= !half_q && !in_last;
        if (in_last) begin
          in_active_q <= 1'b0;
        end
      end
      if (in_fire && in_full) begin
        stage_valid_q <= 1'b1;
      end else if (push) begin
        stage_valid_q <= 1'b0;
      end
      if (push) begin
        buf_wr_q <= buf_wr_q + qptr_t'(1);
      end
      if (fetch) begin
        buf_rd_q <= buf_rd_q + qptr_t'(1);
      end
      buf_count_q <= buf_count_q + qcount_t'(push) - qcount_t'(fetch);
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !half_q) begin
      low_q <= masked;
    end
    if (in_fire && in_full) begin
      stage_q <= packed_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------
  cnt_t      burst;
  page_cnt_t to_page;
  cnt_t      committed_q;
  logic      req_fire;

  assign to_page  = PAGE_END - page_cnt_t'(line_q[PAGE_W-1:0]);
  assign req_fire = req_valid && req_ready;

  always_comb begin
    burst = left_q < BURST_MAX ? left_q : BURST_MAX;
    if (cnt_t'(to_page) < burst) begin
      burst = cnt_t'(to_page);
    end
  end

  assign req_valid = aw_active_q && cnt_t'(buf_count_q) >= committed_q + burst;
  assign req_addr  = {line_q, {OFF_W{1'b0}}};
  assign req_len   = 8'(burst - cnt_t'(1));
  assign req_last  = left_q == burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_active_q <= 1'b0;
      committed_q <= '0;
    end else begin
      if (cmd_fire) begin
        aw_active_q <= cmd_len != '0;
      end else if (req_fire && req_last) begin
        aw_active_q <= 1'b0;
      end
      committed_q <= committed_q + (req_fire ? burst : '0) - cnt_t'(fetch);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      line_q <= cmd_addr[AXI_AW-1:OFF_W];
      left_q <= cnt_t'((len_t'(cmd_len) + len_t'(BEAT_BYTES - 1)) >> OFF_W);
    end else if (req_fire) begin
      line_q <= line_q + line_t'(burst);
      left_q <= left_q - burst;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else if (rsp_valid) begin
      err_q <= !rsp_last && (err_q || rsp_err);
    end
  end

  assign done     = rsp_valid && rsp_last;
  assign done_err = err_q || rsp_err;

endmodule
