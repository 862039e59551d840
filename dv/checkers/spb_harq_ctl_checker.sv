// =============================================================================
// spb_harq_ctl_checker.sv : assertions of the HARQ process locks
// =============================================================================

module spb_harq_ctl_checker
  import spb_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  logic                lock_grant,
  input  logic [HARQ_W-1:0]   lock_proc,
  input  logic                wb_begin,
  input  logic [HARQ_W-1:0]   wb_proc,
  input  logic                rel_valid,
  input  logic [HARQ_W-1:0]   rel_proc,
  input  logic                rel_ok,
  input  logic [NUM_HARQ-1:0] lock_q
);

  logic [NUM_HARQ-1:0] locked;

  assign locked = lock_q;

  a_grant_free: assert property (@(posedge clk) disable iff (!rst_n)
    lock_grant |-> !locked[lock_proc]);

  a_grant_takes: assert property (@(posedge clk) disable iff (!rst_n)
    lock_grant |=> locked[$past(lock_proc)]);

  a_release_held: assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid |-> locked[rel_proc]);

  a_release_frees: assert property (@(posedge clk) disable iff (!rst_n)
    rel_valid |=> !locked[$past(rel_proc)]);

  a_write_held: assert property (@(posedge clk) disable iff (!rst_n)
    wb_begin |-> locked[wb_proc]);

  // Checked from the second edge in reset, once the reset has been applied
  logic reset_held_q = 1'b0;

  always_ff @(posedge clk) begin
    reset_held_q <= !rst_n;
  end

  a_reset_free: assert property (@(posedge clk)
    !rst_n && reset_held_q |-> locked == '0);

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

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_lock_grant: cover property (@(posedge clk) disable iff (!rst_n)
    lock_grant);

  c_write_back: cover property (@(posedge clk) disable iff (!rst_n)
    wb_begin);

  c_write_back_abandoned: cover property (@(posedge clk) disable iff (!rst_n)
    rel_valid && !rel_ok && wb_begun_q[rel_proc]);

endmodule
