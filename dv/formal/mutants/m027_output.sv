// =============================================================================
// m027_output.sv : output stage miter for mutant M027
// =============================================================================

// The original and the mutant share every input and their first state. After
// a reset only the mutant's groups-done flag is set, and the flag is read in
// the bits state alone, which every job enters after the head handshake that
// clears the flag.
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
  // Start
  // ---------------------------------------------------------------------------
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  `define SAME(name) (u_gold.name == u_mut.name)

  logic state_same;
  logic flag_same;

  assign state_same = `SAME(state_q) && `SAME(frame_q) && `SAME(gf256_q) && `SAME(k_q) && `SAME(left_q)
                   && `SAME(group_q) && `SAME(pending_q) && `SAME(acc_q) && `SAME(fill_q)
                   && `SAME(with_bits_q) && `SAME(res_job) && `SAME(res_status) && `SAME(res_iters)
                   && `SAME(res_cause) && `SAME(res_info_bits);

  // The flags may differ only while both wait for a head (state 0, OUT_IDLE)
  localparam logic [1:0] IDLE = 2'd0;

  assign flag_same = `SAME(groups_done_q) || u_gold.state_q == IDLE;

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (state_same);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs and lemmas
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold == mutant);
    assert (state_same);
    assert (flag_same);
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
