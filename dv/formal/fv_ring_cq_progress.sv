// =============================================================================
// fv_ring_cq_progress.sv : completion record written within a bound
// =============================================================================

// Rings run, every completion ring in memory has room, writes do not fail,
// and each handshake of the record write waits at most LATENCY cycles for
// its ready or its response. A ring with a complete record to write then
// has its write issued at most LIMIT cycles after it became ready.
module fv_ring_cq_progress
  import spb_pkg::*;
#(
  parameter int LATENCY = 1,
  parameter int LIMIT   = 4 * (3 * (LATENCY + 1) + 1)
) (
  input  logic                                     clk,
  input  logic [NUM_RINGS-1:0][AXI_AW-5:0]         cq_line,
  input  logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]  cq_mask,
  input  logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0]  cq_head,
  input  logic                                     acc_push,
  input  logic [RING_W-1:0]                        acc_ring,
  input  logic [TAG_W-1:0]                         acc_tag,
  input  logic [SEQ_W-1:0]                         acc_seq,
  input  logic                                     cpl_valid,
  input  spb_cpl_t                                 cpl,
  input  logic                                     rec_cmd_ready,
  input  logic                                     rec_ready,
  input  logic                                     rec_done,
  input  logic                                     abort_valid,
  input  logic [RING_W-1:0]                        abort_ring,
  input  logic [TAG_W-1:0]                         abort_tag
);

  localparam int COUNT_W = $clog2(CQ_DEPTH) + 1;
  localparam int AGE_W   = $clog2(LIMIT + 2);
  localparam int STALL_W = $clog2(LATENCY + 2);

  typedef logic [AGE_W-1:0] age_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic start_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  assign rst_n = !start_q;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic [NUM_RINGS-1:0][RING_LOG2_MAX-1:0] cq_tail;
  logic [NUM_RINGS-1:0][COUNT_W-1:0]       held;
  logic                                    rec_cmd_valid;
  logic [AXI_AW-1:0]                       rec_cmd_addr;
  logic                                    rec_valid;
  logic [AXIS_DW-1:0]                      rec_data;
  logic                                    rec_written;
  logic                                    rec_failed;
  logic [RING_W-1:0]                       rec_ring;
  logic                                    abort_hit;
  logic [SEQ_W-1:0]                        abort_seq;

  spb_ring_cq u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .cq_line      (cq_line),
    .cq_mask      (cq_mask),
    .cq_head      (cq_head),
    .cq_stopped   ('0),
    .cq_tail      (cq_tail),
    .held         (held),
    .acc_push     (acc_push),
    .acc_ring     (acc_ring),
    .acc_tag      (acc_tag),
    .acc_seq      (acc_seq),
    .cpl_valid    (cpl_valid),
    .cpl          (cpl),
    .rec_cmd_valid(rec_cmd_valid),
    .rec_cmd_ready(rec_cmd_ready),
    .rec_cmd_addr (rec_cmd_addr),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .rec_data     (rec_data),
    .rec_done     (rec_done),
    .rec_err      (1'b0),
    .rec_written  (rec_written),
    .rec_failed   (rec_failed),
    .rec_ring     (rec_ring),
    .abort_valid  (abort_valid),
    .abort_ring   (abort_ring),
    .abort_tag    (abort_tag),
    .abort_hit    (abort_hit),
    .abort_seq    (abort_seq)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Jobs are accepted only while the ring has room, and software keeps room
  // in every completion ring for the next record to be written.
  logic push_room;
  logic cq_room;

  always_comb begin
    push_room = !acc_push || held[acc_ring] < COUNT_W'(unsigned'(CQ_DEPTH));
    cq_room   = 1'b1;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (((u_dut.next_idx[r] + 1'b1) & cq_mask[r]) == (cq_head[r] & cq_mask[r])) begin
        cq_room = 1'b0;
      end
    end
  end

  m_push_room: assume property (@(posedge clk) push_room);

  m_cq_room: assume property (@(posedge clk) cq_room);

  // The command and each beat wait at most LATENCY cycles for their ready,
  // and each response comes at most LATENCY cycles after the second beat of
  // its record.
  logic               beat_odd_q;
  logic               resp_owed_q;
  logic               stalled;
  logic [STALL_W-1:0] stall_q;

  assign stalled = (rec_cmd_valid && !rec_cmd_ready) || (rec_valid && !rec_ready) || (resp_owed_q && !rec_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_odd_q  <= 1'b0;
      resp_owed_q <= 1'b0;
      stall_q     <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        beat_odd_q <= !beat_odd_q;
      end
      if (rec_valid && rec_ready && beat_odd_q) begin
        resp_owed_q <= 1'b1;
      end else if (rec_done) begin
        resp_owed_q <= 1'b0;
      end
      stall_q <= stalled ? stall_q + 1'b1 : '0;
    end
  end

  m_latency: assume property (@(posedge clk) !rst_n || int'(stall_q) < LATENCY || !stalled);

  m_done_owed: assume property (@(posedge clk) !rst_n || !rec_done || resp_owed_q);

  // ---------------------------------------------------------------------------
  // Progress within a bound
  // ---------------------------------------------------------------------------
  // age counts the cycles a ring has had a record ready without its write
  // being issued, and stalls the cycles of those in which the write side held
  // a handshake. Without stalls a record waits at most BASE cycles: the rest
  // of the write under way and one write of every other ring (a pick, the
  // command and two beats each).
  localparam int WRITE0 = 4;
  localparam int BASE   = (NUM_RINGS - 1) * WRITE0 + WRITE0 - 1;

  age_t [NUM_RINGS-1:0] age_q;
  age_t [NUM_RINGS-1:0] stalls_q;
  logic [NUM_RINGS-1:0] aged;
  logic [NUM_RINGS-1:0] accounted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q    <= '0;
      stalls_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (!u_dut.ready[r] || (u_dut.issue && u_dut.pick == RING_W'(unsigned'(r)))) begin
          age_q[r]    <= '0;
          stalls_q[r] <= '0;
        end else begin
          if (age_q[r] != '1) begin
            age_q[r] <= age_q[r] + 1'b1;
          end
          if (stalled && stalls_q[r] != '1) begin
            stalls_q[r] <= stalls_q[r] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      aged[r]      = int'(age_q[r]) >= LIMIT;
      accounted[r] = int'(age_q[r]) <= BASE + int'(stalls_q[r]);
    end
  end

  fv_age_bound: assert property (@(posedge clk) !rst_n || aged == '0);

  fv_age_accounted: assert property (@(posedge clk) !rst_n || &accounted);

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  // Each ring's pointers agree with its count and with its writes in flight,
  // which are of its entries from the head on, and no ring drops responses
  // or drains, as no write fails and no ring stops. The write side trackers
  // follow the writer (states 0 to 2: W_IDLE, W_CMD, W_DATA). At LATENCY 1
  // a response is owed only while the writer is idle or in the command phase
  // of the next record with the stall spent, so the response queue never
  // fills. A waiting ring's age plus the most cycles it can still wait is at
  // most LIMIT - 1: the rest of the write under way and one write of every
  // ring ahead of it in round-robin order. Counted in phases (pick, command,
  // two beats), the same holds with BASE and the stalls seen in place of
  // LIMIT - 1.
  localparam int PHASE = LATENCY + 1;
  localparam int WRITE = 1 + 3 * PHASE;

  localparam int QW   = $clog2(CQ_DEPTH);
  localparam int RECS = 4;
  localparam int RW   = $clog2(RECS);

  logic [NUM_RINGS-1:0] ring_sized;
  logic writer_tracked;
  int   cycles_left;
  int   phases_left;
  logic [NUM_RINGS-1:0] wait_bounded;
  logic [NUM_RINGS-1:0] wait_counted;

  always_comb begin
    int state;
    int stall;
    state          = int'(u_dut.wr_state_q);
    stall          = int'(stall_q);
    writer_tracked = state <= 2
                  && beat_odd_q == (state == 2 && u_dut.beat_q)
                  && stall <= LATENCY
                  && (!resp_owed_q || state == 0 || (state == 1 && stall == LATENCY))
                  && int'(u_dut.rsp_count_q) == (resp_owed_q ? 1 : 0) + (state != 0 ? 1 : 0)
                  && u_dut.drop_q == '0 && u_dut.drain_q == '0;
    case (state)
      1:       cycles_left = (PHASE - stall) + 2 * PHASE;
      2:       cycles_left = (PHASE - stall) + (u_dut.beat_q ? 0 : PHASE);
      default: cycles_left = 0;
    endcase
    case (state)
      1:       phases_left = 3;
      2:       phases_left = u_dut.beat_q ? 1 : 2;
      default: phases_left = 0;
    endcase
    for (int r = 0; r < NUM_RINGS; r++) begin
      int slots;
      slots = 0;
      for (int k = 0; k < RECS; k++) begin
        if (k < int'(u_dut.rsp_count_q)
            && u_dut.rsp_ring_q[RW'(u_dut.rsp_rd_q + RW'(unsigned'(k)))] == RING_W'(unsigned'(r))) begin
          slots++;
        end
      end
      ring_sized[r] = u_dut.count_q[r] <= COUNT_W'(unsigned'(CQ_DEPTH))
                   && QW'(u_dut.tail_q[r] - u_dut.head_q[r]) == QW'(u_dut.count_q[r])
                   && RW'(u_dut.rsp_wr_q - u_dut.rsp_rd_q) == RW'(u_dut.rsp_count_q)
                   && int'(u_dut.flight_q[r]) == slots
                   && COUNT_W'(u_dut.flight_q[r]) <= u_dut.count_q[r]
                   && (u_dut.flight_q[r] == '0
                       || u_dut.issue_ptr_q[r] == QW'(u_dut.head_q[r] + QW'(u_dut.flight_q[r])));
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      int ahead;
      int left;
      ahead = int'(RING_W'(RING_W'(unsigned'(r)) - u_dut.rr_q));
      left  = cycles_left + ahead * WRITE;
      wait_bounded[r] = (age_q[r] == '0 || u_dut.ready[r])
                     && (!u_dut.ready[r] || int'(age_q[r]) + left <= LIMIT - 1);
      left = phases_left + ahead * WRITE0;
      wait_counted[r] = (stalls_q[r] == '0 || u_dut.ready[r])
                     && (!u_dut.ready[r] || int'(age_q[r]) + left <= BASE + int'(stalls_q[r]));
    end
  end

  fv_ring_sized: assert property (@(posedge clk) !rst_n || &ring_sized);

  fv_writer_tracked: assert property (@(posedge clk) !rst_n || writer_tracked);

  fv_wait_bounded: assert property (@(posedge clk) !rst_n || &wait_bounded);

  fv_wait_counted: assert property (@(posedge clk) !rst_n || &wait_counted);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_age_peak: cover property (@(posedge clk) rst_n && int'(age_q[0]) == LIMIT - 1);

endmodule
