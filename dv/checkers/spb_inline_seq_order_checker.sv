// =============================================================================
// spb_inline_seq_order_checker.sv : jobs reach the core once, in order
// =============================================================================

module spb_inline_seq_order_checker
  import spb_pkg::*;
#(
  parameter int LIMIT = 8
) (
  input logic clk,
  input logic rst_n,

  input logic                     acc_push,
  input spb_job_t                 acc_job,
  input logic     [LLR_CNT_W-1:0] acc_llrs,
  input logic                     issue,
  input spb_job_t                 issue_job,

  input logic core_job_ready,
  input logic core_llr_ready,
  input logic sj_ready,
  input logic sj_busy,
  input logic rr_job_ready,
  input logic rr_tx_ready,
  input logic buf_valid,
  input logic abort_valid,
  input logic rr_done_valid,
  input logic seq_idle
);

  // ---------------------------------------------------------------------------
  // Accepted jobs not yet issued
  // ---------------------------------------------------------------------------
  spb_job_t    jobs_q [$];
  int unsigned ages_q [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q.delete();
      ages_q.delete();
    end else begin
      foreach (ages_q[i]) ages_q[i] = ages_q[i] + 1;
      if (issue && jobs_q.size() != 0) begin
        void'(jobs_q.pop_front());
        void'(ages_q.pop_front());
      end
      if (acc_push) begin
        jobs_q.push_back(acc_job);
        ages_q.push_back(0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Calm window
  // ---------------------------------------------------------------------------
  // The window opens when the sequencer is empty with every port ready, and
  // closes at the first cycle a port is not ready or a burst over two beats is
  // accepted. These are the conditions of the formal bound.
  logic calm_q;
  logic ports_ready;
  logic acc_short;

  assign ports_ready = core_job_ready && core_llr_ready && sj_ready && !sj_busy && rr_job_ready && rr_tx_ready
                    && buf_valid && !abort_valid && !rr_done_valid;
  assign acc_short   = acc_llrs != '0 && acc_llrs <= LLR_CNT_W'(2 * LLRS_PER_BEAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calm_q <= 1'b0;
    end else begin
      calm_q <= ports_ready && (calm_q || seq_idle) && !(acc_push && !acc_short);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue against the oldest accepted job
  // ---------------------------------------------------------------------------
  logic     issue_owed;
  spb_job_t oldest;

  always_comb begin
    issue_owed = jobs_q.size() != 0;
    oldest     = issue_owed ? jobs_q[0] : '0;
  end

  a_issue_owed :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_owed)
  else $error("job seq %0d issued with no accepted job waiting", issue_job.seq);

  a_issue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue && issue_owed |-> issue_job == oldest)
  else
    $error("job seq %0d tag %0h issued ahead of seq %0d tag %0h", issue_job.seq, issue_job.tag, oldest.seq, oldest.tag);

  // ---------------------------------------------------------------------------
  // Issue within the bound
  // ---------------------------------------------------------------------------
  int unsigned oldest_age;

  assign oldest_age = ages_q.size() != 0 ? ages_q[0] : 0;

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) calm_q && issue_owed |-> oldest_age < LIMIT)
  else $error("job seq %0d waiting %0d cycles for the core with every port ready", oldest.seq, oldest_age);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_issue_behind :
  cover property (@(posedge clk) disable iff (!rst_n) issue && jobs_q.size() > 1);

  c_issue_calm :
  cover property (@(posedge clk) disable iff (!rst_n) issue && calm_q);

endmodule
