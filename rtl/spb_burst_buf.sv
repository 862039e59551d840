// =============================================================================
// spb_burst_buf.sv : burst buffer with commit and rollback
// =============================================================================

// Beats are written tentatively and become readable only when the burst is
// closed, so a burst that fails its length checks never reaches the HARQ
// buffer. Every burst starts on a new word.
module spb_burst_buf
  import spb_pkg::*;
#(
  parameter int DEPTH = 128
) (
  input logic clk,
  input logic rst_n,

  // Tentative beats
  input  logic               wr_valid,
  output logic               wr_ready,
  input  logic [AXIS_DW-1:0] wr_data,
  input  logic               wr_close,  // commit the burst, with or without a beat
  input  logic               wr_drop,   // discard the burst, never with wr_close

  // Committed beats
  output logic               rd_valid,
  input  logic               rd_ready,
  output logic [AXIS_DW-1:0] rd_data,
  input  logic               rd_last    // last beat of a burst, the word ends here
);

  localparam int WORD_W = 256;
  localparam int BEATS = WORD_W / AXIS_DW;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int AW = $clog2(DEPTH);
  localparam int PTR_W = AW + 1;

  typedef logic [BEATS-1:0][AXIS_DW-1:0] word_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [WORD_W-1:0] flat_t;

  localparam beat_t BEAT_LAST = beat_t'(BEATS - 1);
  localparam ptr_t PTR_FULL = ptr_t'(DEPTH);

  // ---------------------------------------------------------------------------
  // Gather
  // ---------------------------------------------------------------------------
  word_t             gather_q;
  beat_t             gather_count_q;
  logic              gather_busy_q;
  ptr_t              wr_ptr_q;
  ptr_t              commit_ptr_q;
  ptr_t              commit_ptr_d;
  ptr_t              rd_ptr_q;

  logic              pend_valid_q;
  logic              pend_commit_q;
  ptr_t              pend_ptr_q;
  word_t             pend_data_q;

  logic              wr_fire;
  logic              word_full;
  logic              flush;
  logic              close_empty;
  word_t             gather_next;

  assign wr_ready    = gather_busy_q || wr_ptr_q - rd_ptr_q != PTR_FULL;
  assign wr_fire     = wr_valid && wr_ready;
  assign word_full   = wr_fire && gather_count_q == BEAT_LAST;
  assign flush       = !wr_drop && (word_full || (wr_close && (wr_fire || gather_busy_q)));
  assign close_empty = wr_close && !wr_fire && !gather_busy_q;

  always_comb begin
    gather_next = gather_q;
    gather_next[gather_count_q] = wr_data;
  end

  always_comb begin
    commit_ptr_d = commit_ptr_q;
    if (close_empty) begin
      commit_ptr_d = wr_ptr_q;
    end else if (pend_valid_q && pend_commit_q) begin
      commit_ptr_d = pend_ptr_q + ptr_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_count_q <= '0;
      gather_busy_q  <= 1'b0;
      wr_ptr_q       <= '0;
      commit_ptr_q   <= '0;
      pend_valid_q   <= 1'b0;
      pend_commit_q  <= 1'b0;
    end else begin
      commit_ptr_q <= commit_ptr_d;
      pend_valid_q <= flush;
      if (flush) begin
        pend_commit_q <= wr_close;
      end

      if (wr_drop) begin
        gather_count_q <= '0;
        gather_busy_q  <= 1'b0;
        wr_ptr_q       <= commit_ptr_d;
      end else if (flush) begin
        gather_count_q <= '0;
        gather_busy_q  <= 1'b0;
        wr_ptr_q       <= wr_ptr_q + ptr_t'(1);
      end else if (wr_fire) begin
        gather_count_q <= gather_count_q + beat_t'(1);
        gather_busy_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_fire) begin
      gather_q <= gather_next;
    end
    if (flush) begin
      pend_data_q <= wr_fire ? gather_next : gather_q;
      pend_ptr_q  <= wr_ptr_q;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM, writes first
  // ---------------------------------------------------------------------------
  logic          rd_issue;
  logic          rd_inflight_q;
  logic [1:0]    rbuf_count_q;
  logic          rbuf_head_q;
  word_t [1:0]   rbuf_q;
  logic          ram_req;
  logic [AW-1:0] ram_addr;
  flat_t         ram_rdata;

  assign rd_issue = !pend_valid_q && rd_ptr_q != commit_ptr_q
                 && (rbuf_count_q + {1'b0, rd_inflight_q}) < 2'd2;
  assign ram_req  = pend_valid_q || rd_issue;
  assign ram_addr = pend_valid_q ? pend_ptr_q[AW-1:0] : rd_ptr_q[AW-1:0];

  spb_ram #(
    .DEPTH(DEPTH),
    .WIDTH(WORD_W)
  ) u_ram (
    .clk  (clk),
    .req  (ram_req),
    .we   (pend_valid_q),
    .addr (ram_addr),
    .wdata(flat_t'(pend_data_q)),
    .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read words and beats
  // ---------------------------------------------------------------------------
  logic              rd_fire;
  logic              rbuf_pop;
  beat_t             rd_beat_q;

  assign rd_valid = rbuf_count_q != 2'd0;
  assign rd_data  = rbuf_q[rbuf_head_q][rd_beat_q];
  assign rd_fire  = rd_valid && rd_ready;
  assign rbuf_pop = rd_fire && (rd_last || rd_beat_q == BEAT_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q      <= '0;
      rd_inflight_q <= 1'b0;
      rbuf_count_q  <= '0;
      rbuf_head_q   <= 1'b0;
      rd_beat_q     <= '0;
    end else begin
      rd_inflight_q <= rd_issue;
      if (rd_issue) begin
        rd_ptr_q <= rd_ptr_q + ptr_t'(1);
      end
      rbuf_count_q <= rbuf_count_q + {1'b0, rd_inflight_q} - {1'b0, rbuf_pop};
      if (rbuf_pop) begin
        rbuf_head_q <= !rbuf_head_q;
        rd_beat_q   <= '0;
      end else if (rd_fire) begin
        rd_beat_q <= rd_beat_q + beat_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_inflight_q) begin
      rbuf_q[rbuf_head_q^rbuf_count_q[0]] <= word_t'(ram_rdata);
    end
  end

endmodule
