// =============================================================================
// spb_profile_mgr_mon.sv : copy acceptances and releases for the harness
// =============================================================================

module spb_profile_mgr_mon
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                                 acc_valid,
  input logic                                 acc_ready,
  input logic [       SLOT_W-1:0]             acc_slot,
  input logic [       COPY_W-1:0]             acc_copy,
  input logic [NUM_REL_PORTS-1:0]             rel_valid,
  input logic [NUM_REL_PORTS-1:0][COPY_W-1:0] rel_copy
);

  import "DPI-C" function void spb_mon_accept(
    input int slot,
    input int copy
  );
  import "DPI-C" function void spb_mon_release(input int copy);

  // ---------------------------------------------------------------------------
  // Harness events
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (acc_valid && acc_ready) begin
        spb_mon_accept(int'(acc_slot), int'(acc_copy));
      end
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        if (rel_valid[p]) begin
          spb_mon_release(int'(rel_copy[p]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // References per copy, from the ports
  // ---------------------------------------------------------------------------
  int count_q [NUM_COPIES];
  int count_next [NUM_COPIES];

  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      count_next[c] = count_q[c];
    end
    if (acc_valid && acc_ready) begin
      count_next[acc_copy] = count_next[acc_copy] + 1;
    end
    for (int p = 0; p < NUM_REL_PORTS; p++) begin
      if (rel_valid[p]) begin
        count_next[rel_copy[p]] = count_next[rel_copy[p]] - 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_COPIES; c++) begin
        count_q[c] <= 0;
      end
    end else begin
      for (int c = 0; c < NUM_COPIES; c++) begin
        count_q[c] <= count_next[c];
      end
    end
  end

  logic [COPY_W-1:0] other_copy;

  assign other_copy = acc_copy ^ COPY_W'(1);

  a_acc_slot :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid && acc_ready |-> acc_copy[COPY_W-1:1] == acc_slot)
  else $error("slot %0d accepted on copy %0d of another slot", acc_slot, acc_copy);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // A job takes the new copy while a job on the old copy of its slot still
  // holds it, so a commit landed over a frame in flight
  c_commit_over_reference :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && acc_ready && count_q[other_copy] != 0);

endmodule
