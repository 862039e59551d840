// =============================================================================
// spb_dma_wr_chan.sv : DMA write channel
// =============================================================================

// A command writes len bytes to a 16-byte aligned address from a stream of
// eight bytes per beat. Whole 16-byte beats are written and bytes past len are
// zero. A burst is requested only once all of its beats are buffered, so the
// write data never waits for this channel.
module spb_dma_wr_chan
  import spb_pkg::*;
#(
  parameter int DEPTH = 16,
  parameter int LEN_W = 16
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // Command
  input  logic                  cmd_valid,
  output logic                  cmd_ready,
  input  logic [AXI_AW-1:0]     cmd_addr,
  input  logic [LEN_W-1:0]      cmd_len,

  // Byte stream
  input  logic                  in_valid,
  output logic                  in_ready,
  input  logic [AXIS_DW-1:0]    in_data,

  // Burst request
  output logic                  req_valid,
  input  logic                  req_ready,
  output logic [AXI_AW-1:0]     req_addr,
  output logic [7:0]            req_len,
  output logic                  req_last,

  // Write beats
  input  logic                  w_pop,
  output logic [AXI_DW-1:0]     w_data,

  // Responses of this channel
  input  logic                  rsp_valid,
  input  logic                  rsp_err,
  input  logic                  rsp_last,
  output logic                  done,
  output logic                  done_err
);

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int OFF_W      = $clog2(BEAT_BYTES);
  localparam int LINE_W     = AXI_AW - OFF_W;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_W     = $clog2(PAGE_BEATS);
  localparam int CNT_W      = LEN_W - OFF_W + 1;
  localparam int IN_W       = LEN_W - 3 + 1;
  localparam int QW         = $clog2(DEPTH);

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [CNT_W-1:0]  cnt_t;
  typedef logic [IN_W-1:0]   in_cnt_t;
  typedef logic [QW:0]       qcount_t;
  typedef logic [QW-1:0]     qptr_t;
  typedef logic [PAGE_W:0]   page_cnt_t;
  typedef logic [LEN_W:0]    len_t;
  typedef logic [AXIS_DW-1:0] half_t;

  localparam cnt_t      BURST_MAX = cnt_t'(16);
  localparam page_cnt_t PAGE_END  = page_cnt_t'(PAGE_BEATS);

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
  logic [DEPTH-1:0][AXI_DW-1:0] fifo_q;
  qptr_t                        fifo_wr_q;
  qptr_t                        fifo_rd_q;
  qcount_t                      fifo_count_q;
  logic                         half_q;
  logic [AXIS_DW-1:0]           low_q;
  logic                         in_fire;
  logic                         in_last;
  logic                         push;
  logic [AXIS_DW-1:0]           masked;
  logic [AXI_DW-1:0]            packed_beat;

  assign in_ready    = in_active_q && fifo_count_q != qcount_t'(DEPTH);
  assign in_fire     = in_valid && in_ready;
  assign in_last     = in_left_q == in_cnt_t'(1);
  assign masked      = (in_last && tail_q != '0) ? in_data & ((half_t'(1) << {tail_q, 3'b000}) - half_t'(1))
                                                 : in_data;
  assign push        = in_fire && (half_q || in_last);
  assign packed_beat = half_q ? {masked, low_q} : {half_t'(0), masked};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_active_q  <= 1'b0;
      half_q       <= 1'b0;
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      if (cmd_fire) begin
        in_active_q <= cmd_len != '0;
        half_q      <= 1'b0;
      end else if (in_fire) begin
        half_q <= !half_q && !in_last;
        if (in_last) begin
          in_active_q <= 1'b0;
        end
      end
      if (push) begin
        fifo_wr_q <= fifo_wr_q + qptr_t'(1);
      end
      if (w_pop) begin
        fifo_rd_q <= fifo_rd_q + qptr_t'(1);
      end
      fifo_count_q <= fifo_count_q + qcount_t'(push) - qcount_t'(w_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      in_left_q <= in_cnt_t'((len_t'(cmd_len) + len_t'(7)) >> 3);
      tail_q    <= cmd_len[2:0];
    end else if (in_fire) begin
      in_left_q <= in_left_q - in_cnt_t'(1);
    end
    if (in_fire && !half_q) begin
      low_q <= masked;
    end
    if (push) begin
      fifo_q[fifo_wr_q] <= packed_beat;
    end
  end

  assign w_data = fifo_q[fifo_rd_q];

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

  assign req_valid = aw_active_q && cnt_t'(fifo_count_q) >= committed_q + burst;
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
      committed_q <= committed_q + (req_fire ? burst : '0) - cnt_t'(w_pop);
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
