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

  localparam int AGE_W = $clog2(LIMIT + 2);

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
  // Progress within a bound
  // ---------------------------------------------------------------------------
  // With the sink always ready and information bits offered every cycle, ended
  // by the LIMIT-th data beat at the latest, the last beat of a packet leaves
  // at most LIMIT + 1 cycles after its result is taken.
  age_t age_q;
  age_t beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q   <= '0;
      beats_q <= '0;
    end else if (res_fire) begin
      age_q   <= '0;
      beats_q <= '0;
    end else begin
      if (open_q && age_q != age_t'(LIMIT + 1)) begin
        age_q <= age_q + age_t'(1);
      end
      if (out_fire) begin
        beats_q <= beats_q + age_t'(1);
      end
    end
  end

  m_sink_ready: assume property (@(posedge clk) axis_out_tready);

  m_bits_offered: assume property (@(posedge clk) out_valid);

  m_bits_bounded: assume property (@(posedge clk) beats_q < age_t'(LIMIT - 1) || out_last);

  fv_age_bound: assert property (@(posedge clk) !rst_n || !open_q || age_q <= age_t'(LIMIT));

  fv_age_beats: assert property (@(posedge clk)
    !rst_n || !open_q || (age_q == beats_q && axis_out_tvalid && (!u_dut.data_q || beats_q < age_t'(LIMIT))));
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A packet with data ends as the next result is taken, and a header-only
  // packet ends under back-pressure
  c_back_to_back: cover property (@(posedge clk) rst_n && packet_done && res_fire && !first_q);

  c_header_only: cover property (@(posedge clk) rst_n && packet_done && first_q && $past(!axis_out_tready));

endmodule
