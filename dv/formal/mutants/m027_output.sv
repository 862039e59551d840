// =============================================================================
// m027_output.sv : output stage miter for mutant M027
// =============================================================================

// The original and the mutant share every input and start from a reset, with
// the registers outside the reset free in each copy. After the reset only
// the mutant's groups-done flag is set, and the flag is read in the bits
// state alone, which every job enters after the head handshake that clears
// it. The outputs are proved equal by k-induction from the reset (depth in
// m027.sby).
module m027_output
  import spb_pkg::*;
  import spb_core_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             head_valid,
  input  spb_job_t                         head_job,
  input  logic                             head_has_frame,
  input  logic [FRAME_W-1:0]               head_frame,
  input  spb_status_e                      head_status,
  input  logic [ITER_W-1:0]                head_iters,
  input  spb_cause_e                       head_cause,
  input  spb_frame_info_t [NUM_FRAMES-1:0] frame_info,
  input  logic [DBUF_BANKS-1:0][SYM_W-1:0] db_rdata,
  input  logic                             res_ready,
  input  logic                             bits_ready
);

  typedef struct packed {
    logic                 head_ready;
    logic                 head_free;
    logic                 db_req;
    logic [FRAME_W-1:0]   db_frame;
    logic [DBUF_AW-1:0]   db_addr;
    logic                 res_valid;
    spb_job_t             res_job;
    spb_status_e          res_status;
    logic [ITER_W-1:0]    res_iters;
    spb_cause_e           res_cause;
    logic [LLR_CNT_W-1:0] res_info_bits;
    logic                 bits_valid;
    logic [AXIS_DW-1:0]   bits_data;
    logic                 bits_last;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  spb_output u_gold (
    .clk            (clk),
    .rst_n          (rst_n),
    .head_valid     (head_valid),
    .head_ready     (gold.head_ready),
    .head_job       (head_job),
    .head_has_frame (head_has_frame),
    .head_frame     (head_frame),
    .head_status    (head_status),
    .head_iters     (head_iters),
    .head_cause     (head_cause),
    .head_free      (gold.head_free),
    .frame_info     (frame_info),
    .db_req         (gold.db_req),
    .db_frame       (gold.db_frame),
    .db_addr        (gold.db_addr),
    .db_rdata       (db_rdata),
    .res_valid      (gold.res_valid),
    .res_ready      (res_ready),
    .res_job        (gold.res_job),
    .res_status     (gold.res_status),
    .res_iters      (gold.res_iters),
    .res_cause      (gold.res_cause),
    .res_info_bits  (gold.res_info_bits),
    .bits_valid     (gold.bits_valid),
    .bits_ready     (bits_ready),
    .bits_data      (gold.bits_data),
    .bits_last      (gold.bits_last)
  );

  spb_output_mutant u_mut (
    .clk            (clk),
    .rst_n          (rst_n),
    .head_valid     (head_valid),
    .head_ready     (mutant.head_ready),
    .head_job       (head_job),
    .head_has_frame (head_has_frame),
    .head_frame     (head_frame),
    .head_status    (head_status),
    .head_iters     (head_iters),
    .head_cause     (head_cause),
    .head_free      (mutant.head_free),
    .frame_info     (frame_info),
    .db_req         (mutant.db_req),
    .db_frame       (mutant.db_frame),
    .db_addr        (mutant.db_addr),
    .db_rdata       (db_rdata),
    .res_valid      (mutant.res_valid),
    .res_ready      (res_ready),
    .res_job        (mutant.res_job),
    .res_status     (mutant.res_status),
    .res_iters      (mutant.res_iters),
    .res_cause      (mutant.res_cause),
    .res_info_bits  (mutant.res_info_bits),
    .bits_valid     (mutant.bits_valid),
    .bits_ready     (bits_ready),
    .bits_data      (mutant.bits_data),
    .bits_last      (mutant.bits_last)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // Handshakes always agree, data while it is valid
  `define SAME(name) (u_gold.name == u_mut.name)

  always_comb begin
    assert (gold.head_ready == mutant.head_ready);
    assert (gold.head_free == mutant.head_free);
    assert (gold.db_req == mutant.db_req);
    assert (gold.res_valid == mutant.res_valid);
    assert (gold.bits_valid == mutant.bits_valid);
    assert (gold.bits_last == mutant.bits_last);
    if (gold.db_req) begin
      assert (gold.db_frame == mutant.db_frame);
      assert (gold.db_addr == mutant.db_addr);
    end
    if (gold.res_valid) begin
      assert (gold.res_job == mutant.res_job);
      assert (gold.res_status == mutant.res_status);
      assert (gold.res_iters == mutant.res_iters);
      assert (gold.res_cause == mutant.res_cause);
      assert (gold.res_info_bits == mutant.res_info_bits);
    end
    if (gold.bits_valid) begin
      assert (gold.bits_data == mutant.bits_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // The reset registers agree from the start. The others, and the flag, may
  // differ only while both wait for their first head (state 0, OUT_IDLE).
  localparam logic [1:0] IDLE = 2'd0;

  logic control_same;
  logic job_same;

  assign control_same = `SAME(state_q) && `SAME(left_q) && `SAME(group_q) && `SAME(pending_q)
                     && `SAME(fill_q);
  assign job_same     = `SAME(frame_q) && `SAME(gf256_q) && `SAME(k_q) && `SAME(acc_q) && `SAME(with_bits_q)
                     && `SAME(groups_done_q) && `SAME(res_job) && `SAME(res_status) && `SAME(res_iters)
                     && `SAME(res_cause) && `SAME(res_info_bits);

  always_comb begin
    assert (control_same);
    if (u_gold.state_q != IDLE) begin
      assert (job_same);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always_comb begin
    cover (!first_q && !`SAME(groups_done_q) && head_valid && gold.head_ready);
    cover (gold.bits_valid && bits_ready && gold.bits_last && u_gold.groups_done_q);
  end

  `undef SAME

endmodule
