// =============================================================================
// spb_dma_rd_chan.sv : DMA read channel with byte realignment
// =============================================================================

// A command reads len bytes from any byte address. Bursts are requested only
// while the beat buffer has room for every beat of the burst, so read data is
// always taken. Beats wait in a RAM and reach the realigner through a
// two-entry stage of flops. The realigner turns the 16-byte beats into a byte
// stream of eight bytes per beat; bytes past len read as zero. An error
// response marks every later beat of the command, and the command still runs
// to its end.
module spb_dma_rd_chan
  import spb_pkg::*;
#(
  parameter int DEPTH = 32,
  parameter int LEN_W = 16
) (
  input logic clk,
  input logic rst_n,

  // Command
  input  logic              cmd_valid,
  output logic              cmd_ready,
  input  logic [AXI_AW-1:0] cmd_addr,
  input  logic [ LEN_W-1:0] cmd_len,

  // Burst request
  output logic              req_valid,
  input  logic              req_ready,
  output logic [AXI_AW-1:0] req_addr,
  output logic [       7:0] req_len,

  // Read beats of this channel
  input logic              beat_valid,
  input logic [AXI_DW-1:0] beat_data,
  input logic              beat_err,

  // Byte stream
  output logic               out_valid,
  input  logic               out_ready,
  output logic [AXIS_DW-1:0] out_data,
  output logic               out_last,
  output logic               out_err
);

  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int OFF_W = $clog2(BEAT_BYTES);
  localparam int LINE_W = AXI_AW - OFF_W;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam int CNT_W = LEN_W - OFF_W + 1;
  localparam int OUT_W = LEN_W - 3 + 1;
  localparam int QW = $clog2(DEPTH);
  localparam int OUT_BYTES = AXIS_DW / 8;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [OUT_W-1:0] out_cnt_t;
  typedef logic [QW:0] qcount_t;
  typedef logic [QW-1:0] qptr_t;
  typedef logic [OFF_W-1:0] off_t;
  typedef logic [PAGE_W:0] page_cnt_t;
  typedef logic [LEN_W:0] len_t;
  typedef logic [AXIS_DW-1:0] half_t;
  typedef logic [1:0] stage_cnt_t;

  typedef struct packed {
    logic              err;
    logic [AXI_DW-1:0] data;
  } beat_t;

  localparam cnt_t BURST_MAX = cnt_t'(16);
  localparam page_cnt_t PAGE_END = page_cnt_t'(PAGE_BEATS);

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  logic     ar_active_q;
  logic     ra_active_q;
  line_t    ar_line_q;
  cnt_t     ar_left_q;
  cnt_t     in_total_q;
  out_cnt_t out_total_q;
  logic [2:0] tail_q;
  logic     cmd_fire;
  len_t     cmd_end;

  assign cmd_ready = !ar_active_q && !ra_active_q;
  assign cmd_fire  = cmd_valid && cmd_ready;
  assign cmd_end   = len_t'(cmd_addr[OFF_W-1:0]) + len_t'(cmd_len) + len_t'(BEAT_BYTES - 1);

  // ---------------------------------------------------------------------------
  // Burst requests
  // ---------------------------------------------------------------------------
  // A burst stops at 16 beats, at the end of the command and at the 4 KB page.
  cnt_t      burst;
  page_cnt_t to_page;
  qcount_t   buf_count_q;
  cnt_t      inflight_q;
  cnt_t      reserved;

  assign to_page  = PAGE_END - page_cnt_t'(ar_line_q[PAGE_W-1:0]);
  assign reserved = cnt_t'(buf_count_q) + inflight_q;

  always_comb begin
    burst = ar_left_q < BURST_MAX ? ar_left_q : BURST_MAX;
    if (cnt_t'(to_page) < burst) begin
      burst = cnt_t'(to_page);
    end
  end

  assign req_valid = ar_active_q && reserved + burst <= cnt_t'(DEPTH);
  assign req_addr  = {ar_line_q, {OFF_W{1'b0}}};
  assign req_len   = 8'(burst - cnt_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_active_q <= 1'b0;
      inflight_q  <= '0;
    end else begin
      if (cmd_fire) begin
        ar_active_q <= 1'b1;
      end else if (req_valid && req_ready && ar_left_q == burst) begin
        ar_active_q <= 1'b0;
      end
      inflight_q <= inflight_q + ((req_valid && req_ready) ? burst : '0) - cnt_t'(beat_valid);
    end
  end

  // The burst size feeds the read-address arbiter through the request flag,
  // so the walk is reset to keep that flag known from reset on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_line_q <= '0;
      ar_left_q <= '0;
    end else if (cmd_fire) begin
      ar_line_q <= cmd_addr[AXI_AW-1:OFF_W];
      ar_left_q <= cnt_t'(cmd_end >> OFF_W);
    end else if (req_valid && req_ready) begin
      ar_line_q <= ar_line_q + line_t'(burst);
      ar_left_q <= ar_left_q - burst;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      in_total_q  <= cnt_t'(cmd_end >> OFF_W);
      out_total_q <= out_cnt_t'((len_t'(cmd_len) + len_t'(OUT_BYTES - 1)) >> 3);
      tail_q      <= cmd_len[2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------
  // A beat is read from the RAM only after the cycle of its write, and the
  // credits keep the write pointer off unread entries, so a read never meets
  // a write of its own address.
  qptr_t      buf_wr_q;
  qptr_t      buf_rd_q;
  logic       buf_fetch;
  logic       buf_pending_q;
  beat_t      buf_rd_data;
  beat_t      beat_in;

  assign beat_in.err  = beat_err;
  assign beat_in.data = beat_data;

  spb_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH($bits(beat_t))
  ) u_buf (
    .clk    (clk),
    .rd_req (buf_fetch),
    .rd_addr(buf_rd_q),
    .rd_data(buf_rd_data),
    .wr_req (beat_valid),
    .wr_addr(buf_wr_q),
    .wr_data(beat_in)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q      <= '0;
      buf_rd_q      <= '0;
      buf_count_q   <= '0;
      buf_pending_q <= 1'b0;
    end else begin
      if (beat_valid) begin
        buf_wr_q <= buf_wr_q + qptr_t'(1);
      end
      if (buf_fetch) begin
        buf_rd_q <= buf_rd_q + qptr_t'(1);
      end
      buf_count_q   <= buf_count_q + qcount_t'(beat_valid) - qcount_t'(buf_fetch);
      buf_pending_q <= buf_fetch;
    end
  end

  // ---------------------------------------------------------------------------
  // Head stage
  // ---------------------------------------------------------------------------
  // Two flops hold the next beats for the realigner. A read is started only
  // while both, counting a read under way, cannot be full.
  beat_t             stage_q [2];
  stage_cnt_t        stage_count_q;
  logic              head_pop;
  logic              head_valid;
  logic [AXI_DW-1:0] head_data;
  logic              head_err;

  assign buf_fetch  = buf_count_q != '0 && stage_count_q + stage_cnt_t'(buf_pending_q) < stage_cnt_t'(2);
  assign head_valid = stage_count_q != '0;
  assign head_data  = stage_q[0].data;
  assign head_err   = stage_q[0].err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q <= '0;
    end else begin
      stage_count_q <= stage_count_q + stage_cnt_t'(buf_pending_q) - stage_cnt_t'(head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      stage_q[0] <= (stage_count_q == stage_cnt_t'(2)) ? stage_q[1] : buf_rd_data;
    end else if (buf_pending_q && stage_count_q == '0) begin
      stage_q[0] <= buf_rd_data;
    end
    if (buf_pending_q && !head_pop && stage_count_q == stage_cnt_t'(1)) begin
      stage_q[1] <= buf_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Realigner
  // ---------------------------------------------------------------------------
  // Output beat k starts at byte off + 8.k of the first read beat. The beat
  // held in cur and the buffer head form a 32-byte window.
  logic [AXI_DW-1:0] cur_q;
  logic              cur_err_q;
  logic              cur_valid_q;
  off_t              pos_q;
  cnt_t              popped_q;
  out_cnt_t          out_count_q;
  logic              err_q;
  logic              more;
  logic              need_next;
  logic              load;
  logic              out_fire;
  logic              advance;
  logic [2*AXI_DW-1:0] window;
  logic [AXIS_DW-1:0]  shifted;
  logic [AXIS_DW-1:0]  tail_mask;

  assign more      = popped_q != in_total_q;
  assign need_next = pos_q > off_t'(BEAT_BYTES - OUT_BYTES) && more;
  assign load      = ra_active_q && !cur_valid_q && more && head_valid;
  assign out_valid = ra_active_q && cur_valid_q && (!need_next || head_valid);
  assign out_fire  = out_valid && out_ready;
  assign out_last  = out_count_q == out_total_q - out_cnt_t'(1);
  assign out_err   = err_q || cur_err_q || (need_next && head_err);
  assign advance   = out_fire && (pos_q >= off_t'(BEAT_BYTES - OUT_BYTES));
  assign head_pop  = load || (out_fire && (out_last ? more : advance && more && head_valid));

  assign window    = {need_next ? head_data : '0, cur_q};
  assign shifted   = half_t'(window >> {pos_q, 3'b000});
  assign tail_mask = (out_last && tail_q != '0) ? (half_t'(1) << {tail_q, 3'b000}) - half_t'(1) : '1;
  assign out_data  = shifted & tail_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_active_q <= 1'b0;
      cur_valid_q <= 1'b0;
      pos_q       <= '0;
      popped_q    <= '0;
      out_count_q <= '0;
      err_q       <= 1'b0;
    end else begin
      if (cmd_fire) begin
        pos_q       <= cmd_addr[OFF_W-1:0];
        popped_q    <= '0;
        out_count_q <= '0;
        err_q       <= 1'b0;
      end else begin
        if (head_pop) begin
          popped_q <= popped_q + cnt_t'(1);
          err_q    <= err_q || head_err;
        end
        if (out_fire) begin
          out_count_q <= out_count_q + out_cnt_t'(1);
          pos_q       <= pos_q + off_t'(OUT_BYTES);
        end
      end
      if (cmd_fire) begin
        ra_active_q <= 1'b1;
      end else if (out_fire && out_last) begin
        ra_active_q <= 1'b0;
      end
      if (load) begin
        cur_valid_q <= 1'b1;
      end else if (out_fire && (out_last || (advance && !(more && head_valid)))) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!cmd_fire && (load || (out_fire && !out_last && advance && more && head_valid))) begin
      cur_q     <= head_data;
      cur_err_q <= head_err;
    end
  end

endmodule
