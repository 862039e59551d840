// =============================================================================
// spb_harq_ctl_checker.sv : assertions of the HARQ process holders
// =============================================================================

module spb_harq_ctl_checker
  import spb_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                lock_grant,
  input logic [  HARQ_W-1:0] lock_proc,
  input logic                wb_begin,
  input logic [  HARQ_W-1:0] wb_proc,
  input logic                rel_valid,
  input logic [  HARQ_W-1:0] rel_proc,
  input logic                lock_req,
  input logic [  SLOT_W-1:0] lock_slot,
  input logic [   GEN_W-1:0] lock_gen,
  input logic                commit_valid,
  input logic [  SLOT_W-1:0] commit_slot,
  input logic [   GEN_W-1:0] commit_gen,
  input logic [NUM_HARQ-1:0] valid_q,
  input logic [NUM_HARQ-1:0] stale,
  input logic                rel_ok
);

  // Holders, from the grants and releases
  logic [NUM_HARQ-1:0] locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= '0;
    end else begin
      for (int p = 0; p < NUM_HARQ; p++) begin
        if (lock_grant && lock_proc == HARQ_W'(unsigned'(p))) begin
          locked[p] <= 1'b1;
        end else if (rel_valid && rel_proc == HARQ_W'(unsigned'(p))) begin
          locked[p] <= 1'b0;
        end
      end
    end
  end

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) lock_grant |-> !locked[lock_proc]);

  a_grant_takes :
  assert property (@(posedge clk) disable iff (!rst_n) lock_grant |=> locked[$past(lock_proc)]);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> locked[rel_proc]);

  a_release_frees :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |=> !locked[$past(rel_proc)]);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) wb_begin |-> locked[wb_proc]);

  // A job of the new generation reaches the lock only after the commit event
  a_commit_before_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && lock_req |-> !(lock_slot == commit_slot && lock_gen == commit_gen));

  a_stale_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) |stale |=> (valid_q & $past(stale)) == '0);

  // Streams of two processes overlap
  c_two_holders :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(locked));

  // Write-back begun per process, from the ports
  logic [NUM_HARQ-1:0] wb_begun_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_begun_q <= '0;
    end else begin
      if (rel_valid) begin
        wb_begun_q[rel_proc] <= 1'b0;
      end
      if (wb_begin) begin
        wb_begun_q[wb_proc] <= 1'b1;
      end
    end
  end

  // Hold tags named by a commit since the grant, from the ports
  logic [NUM_HARQ-1:0]             named_q;
  logic [NUM_HARQ-1:0]             names;
  logic [NUM_HARQ-1:0][SLOT_W-1:0] grant_slot_q;
  logic [NUM_HARQ-1:0][ GEN_W-1:0] grant_gen_q;

  always_comb begin
    for (int p = 0; p < NUM_HARQ; p++) begin
      names[p] = locked[p] && commit_valid && grant_slot_q[p] == commit_slot && grant_gen_q[p] == commit_gen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named_q      <= '0;
      grant_slot_q <= '0;
      grant_gen_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_HARQ; p++) begin
        if (lock_grant && lock_proc == HARQ_W'(unsigned'(p))) begin
          named_q[p]      <= 1'b0;
          grant_slot_q[p] <= lock_slot;
          grant_gen_q[p]  <= lock_gen;
        end else if (names[p]) begin
          named_q[p] <= 1'b1;
        end
      end
    end
  end

  // A hold tag named by a commit is left invalid at the release
  logic named_release;

  assign named_release = rel_valid && rel_ok && named_q[rel_proc];

  a_named_left_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) named_release |=> !valid_q[$past(rel_proc)]);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_lock_grant :
  cover property (@(posedge clk) disable iff (!rst_n) lock_grant);

  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) wb_begin);

  c_stale_tag :
  cover property (@(posedge clk) disable iff (!rst_n) |(stale & valid_q));

  c_hold_tag_named :
  cover property (@(posedge clk) disable iff (!rst_n) named_release);

  c_write_back_abandoned :
  cover property (@(posedge clk) disable iff (!rst_n) rel_valid && !rel_ok && wb_begun_q[rel_proc]);

endmodule
