// =============================================================================
// fv_out_packet.sv : one Inline output packet per result
// =============================================================================

// Every input is free except for the progress rules below. Each result taken
// from the core is followed to the last beat of its packet.
module fv_out_packet
  import spb_pkg::*;
#(
  parameter int LIMIT = 4
) (
  input  logic                 clk,
  input  logic                 res_valid,
  input  spb_job_t             res_job,
  input  spb_status_e          res_status,
  input  logic [ITER_W-1:0]    res_iters,
  input  spb_cause_e           res_cause,
  input  logic                 res_harq_erased,
  input  logic [LLR_CNT_W-1:0] res_bits,
  input  logic                 out_valid,
  input  logic [AXIS_DW-1:0]   out_data,
  input  logic                 out_last,
  input  logic                 axis_out_tready
);

  localparam int AGE_W = $clog2(LIMIT + 8);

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
  logic               res_ready;
  logic               out_ready;
  logic [AXIS_DW-1:0] axis_out_tdata;
  logic               axis_out_tlast;
  logic               axis_out_tvalid;
  logic               packet_busy;
  logic               packet_done;

  spb_out_packet u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .res_valid       (res_valid),
    .res_ready       (res_ready),
    .res_job         (res_job),
    .res_status      (res_status),
    .res_iters       (res_iters),
    .res_cause       (res_cause),
    .res_harq_erased (res_harq_erased),
    .res_bits        (res_bits),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_data        (out_data),
    .out_last        (out_last),
    .axis_out_tdata  (axis_out_tdata),
    .axis_out_tlast  (axis_out_tlast),
    .axis_out_tvalid (axis_out_tvalid),
    .axis_out_tready (axis_out_tready),
    .packet_busy     (packet_busy),
    .packet_done     (packet_done)
  );

  // ---------------------------------------------------------------------------
  // Expected header
  // ---------------------------------------------------------------------------
  logic         res_fire;
  logic         out_fire;
  logic         beat;
  logic         has_data;
  spb_out_hdr_t header;

  assign res_fire = res_valid && res_ready;
  assign out_fire = out_valid && out_ready;
  assign beat     = axis_out_tvalid && axis_out_tready;
  assign has_data = res_status == ST_CONVERGED || res_status == ST_FAILED;

  always_comb begin
    header             = '0;
    header.tag         = res_job.tag;
    header.status      = res_status;
    header.iters       = res_iters;
    header.gen         = res_job.gen;
    header.cause       = res_cause;
    header.harq_erased = has_data && res_harq_erased;
    header.slot        = res_job.slot;
    header.info_bits   = has_data ? res_bits : '0;
  end

  // ---------------------------------------------------------------------------
  // Open result
  // ---------------------------------------------------------------------------
  // open is set by a result and cleared by the last beat of its packet. first
  // marks that the next beat out is a header.
  logic         open_q;
  logic         first_q;
  logic         data_q;
  spb_out_hdr_t expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      first_q <= 1'b1;
    end else begin
      open_q <= res_fire || (open_q && !packet_done);
      if (beat) begin
        first_q <= axis_out_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_fire) begin
      expect_q <= header;
      data_q   <= has_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Exactly once, in order
  // ---------------------------------------------------------------------------
  // A packet ends only for an open result, a result is taken only when the
  // previous packet has ended or ends in the same cycle, and the first beat of
  // every packet is the header of its own result.
  logic header_own;

  assign header_own = !(axis_out_tvalid && first_q)
                   || (open_q && axis_out_tdata == AXIS_DW'(expect_q) && axis_out_tlast == !data_q);

  fv_done_owed: assert property (@(posedge clk) !rst_n || !packet_done || open_q);

  fv_one_open: assert property (@(posedge clk) !rst_n || !res_fire || !open_q || packet_done);

  fv_header_own: assert property (@(posedge clk) !rst_n || header_own);

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  logic state_agrees;

  assign state_agrees = open_q == packet_busy
                     && (axis_out_tvalid || first_q == !u_dut.data_q)
                     && (!u_dut.data_q || (open_q && data_q))
                     && (first_q || axis_out_tvalid || !open_q || u_dut.data_q)
                     && (!axis_out_tvalid || !first_q || u_dut.data_q == data_q)
                     && (!axis_out_tvalid || first_q || (open_q && data_q && u_dut.data_q == !axis_out_tlast));

  fv_state_agrees: assert property (@(posedge clk) !rst_n || state_agrees);

  // ---------------------------------------------------------------------------
  // Cycles accounted
  // ---------------------------------------------------------------------------
  // Every cycle of an open packet loads a data beat or waits on the sink or on
  // the information bits. The counts wrap, which keeps the equality.
  logic [3:0] spent_q;
  logic [3:0] loaded_q;
  logic [3:0] stalled_q;
  logic       stall;

  assign stall = (axis_out_tvalid && !axis_out_tready) || (u_dut.free && u_dut.data_q && !out_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spent_q   <= '0;
      loaded_q  <= '0;
      stalled_q <= '0;
    end else if (res_fire) begin
      spent_q   <= '0;
      loaded_q  <= '0;
      stalled_q <= '0;
    end else if (open_q) begin
      spent_q   <= spent_q + 4'd1;
      loaded_q  <= loaded_q + 4'(out_fire);
      stalled_q <= stalled_q + 4'(stall);
    end
  end

  fv_cycles_accounted: assert property (@(posedge clk) !rst_n || !open_q || spent_q == loaded_q + stalled_q);

`ifdef PROGRESS
  // ---------------------------------------------------------------------------
  // Bits source
  // ---------------------------------------------------------------------------
  // A result with data has 1 to LIMIT beats of information bits, one per 64
  // bits. The source offers them only for the open result, with out_last on
  // the final beat, and may hold them back in any cycle, as may the sink.
  localparam int BEAT_W = $clog2(LIMIT + 1);

  typedef logic [BEAT_W-1:0] beat_t;

  beat_t beats_needed;
  beat_t need_q;
  beat_t taken_q;
  beat_t owed;
  logic  bits_legal;

  assign beats_needed = has_data ? beat_t'(((LLR_CNT_W + 1)'(res_bits) + (LLR_CNT_W + 1)'(AXIS_DW - 1)) >> $clog2(AXIS_DW)) : '0;
  assign owed         = need_q - taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_q  <= '0;
      taken_q <= '0;
    end else if (res_fire) begin
      need_q  <= beats_needed;
      taken_q <= '0;
    end else if (out_fire) begin
      taken_q <= taken_q + beat_t'(1);
    end
  end

  assign bits_legal = !res_valid || !has_data
                   || (res_bits != '0 && int'(res_bits) <= LIMIT * AXIS_DW);

  m_bits_legal: assume property (@(posedge clk) bits_legal);

  m_bits_owed: assume property (@(posedge clk) !rst_n || !out_valid || (open_q && owed != '0));

  m_bits_last: assume property (@(posedge clk) !out_valid || out_last == (owed == beat_t'(1)));

  // ---------------------------------------------------------------------------
  // Progress within a bound
  // ---------------------------------------------------------------------------
  // A cycle counts when the sink takes a valid beat or has none offered, and
  // the source offers a beat if one is owed. The last beat of a packet leaves
  // in the counted cycle after its data beats at the latest.
  age_t waited_q;
  logic offered;

  assign offered = (!axis_out_tvalid || axis_out_tready) && (owed == '0 || out_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= '0;
    end else if (res_fire) begin
      waited_q <= '0;
    end else if (open_q && offered && waited_q != '1) begin
      waited_q <= waited_q + age_t'(1);
    end
  end

  fv_wait_bound: assert property (@(posedge clk) !rst_n || !open_q || int'(waited_q) <= int'(need_q));

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  // Every counted cycle sent a beat, a beat is on the port unless the next one
  // waits on the source, and the last beat carries TLAST.
  age_t sent_q;
  logic beats_agree;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (res_fire) begin
      sent_q <= '0;
    end else if (beat && open_q) begin
      sent_q <= sent_q + age_t'(1);
    end
  end

  assign beats_agree = !open_q
                    || (taken_q <= need_q
                        && need_q <= beat_t'(LIMIT)
                        && data_q == (need_q != '0)
                        && first_q == (sent_q == '0)
                        && int'(waited_q) + int'(!axis_out_tvalid) <= int'(sent_q)
                        && int'(sent_q) <= int'(need_q)
                        && int'(sent_q) + int'(axis_out_tvalid) == int'(taken_q) + 1
                        && (!axis_out_tvalid || axis_out_tlast == (int'(sent_q) == int'(need_q))));

  fv_beats_agree: assert property (@(posedge clk) !rst_n || beats_agree);

  // A packet of LIMIT data beats ends in the last cycle the bound allows
  c_wait_peak: cover property (@(posedge clk)
    rst_n && packet_done && need_q == beat_t'(LIMIT) && int'(waited_q) == LIMIT);
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A packet with data ends as the next result is taken, and a header-only
  // packet ends under back-pressure
  c_back_to_back: cover property (@(posedge clk) rst_n && packet_done && res_fire && !first_q);

  c_header_only: cover property (@(posedge clk) rst_n && packet_done && first_q && $past(!axis_out_tready));

endmodule
