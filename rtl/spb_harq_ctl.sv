// =============================================================================
// spb_harq_ctl.sv : HARQ process holders, identity and validity
// =============================================================================

// A HARQ stream holds its process from the grant to the release. Streams of
// different processes can overlap, and a request for a held process waits,
// so a job reads only what the job before it on that process wrote back.
// Identity is checked in the grant cycle and updated at the release. A commit
// clears every buffer tagged with the slot and the new generation, because
// such a tag was written 256 commits earlier under another copy. The same
// commit marks every held process whose hold tag it names, because the
// copy reference of a job goes back when decoding ends while its process
// stays held until the write-back completes. A marked process is left
// invalid at its release.
module spb_harq_ctl
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Lock request
  input  logic              lock_req,
  input  logic [HARQ_W-1:0] lock_proc,
  input  logic [SLOT_W-1:0] lock_slot,
  input  logic [ GEN_W-1:0] lock_gen,
  input  logic              lock_new_data,
  output logic              lock_grant,
  output logic              lock_erase,

  // Write-back of the holder has begun
  input logic              wb_begin,
  input logic [HARQ_W-1:0] wb_proc,

  // Release by the holder
  input logic              rel_valid,
  input logic [HARQ_W-1:0] rel_proc,
  input logic              rel_ok,

  // New generation of a committed slot
  input logic              commit_valid,
  input logic [SLOT_W-1:0] commit_slot,
  input logic [ GEN_W-1:0] commit_gen
);

  logic [NUM_HARQ-1:0]              begun_q;
  logic [NUM_HARQ-1:0]              held_q;
  logic [NUM_HARQ-1:0]              marked_q;
  logic [NUM_HARQ-1:0]              valid_q;
  logic [NUM_HARQ-1:0][SLOT_W-1:0]  slot_q;
  logic [NUM_HARQ-1:0][GEN_W-1:0]   gen_q;
  logic [NUM_HARQ-1:0][SLOT_W-1:0]  hold_slot_q;
  logic [NUM_HARQ-1:0][GEN_W-1:0]   hold_gen_q;

  logic                match;
  logic [NUM_HARQ-1:0] stale;
  logic [NUM_HARQ-1:0] hold_stale;

  assign match      = valid_q[lock_proc] && slot_q[lock_proc] == lock_slot && gen_q[lock_proc] == lock_gen;
  assign lock_grant = lock_req && !held_q[lock_proc];
  assign lock_erase = !lock_new_data && !match;

  // Tags as they stand after this cycle's release
  always_comb begin
    for (int p = 0; p < NUM_HARQ; p++) begin
      logic              take;
      logic [SLOT_W-1:0] tag_slot;
      logic [GEN_W-1:0]  tag_gen;
      take     = rel_valid && rel_ok && rel_proc == HARQ_W'(unsigned'(p));
      tag_slot = take ? hold_slot_q[p] : slot_q[p];
      tag_gen  = take ? hold_gen_q[p] : gen_q[p];
      stale[p] = commit_valid && tag_slot == commit_slot && tag_gen == commit_gen;
      hold_stale[p] = commit_valid && held_q[p] && hold_slot_q[p] == commit_slot && hold_gen_q[p] == commit_gen;
    end
  end

  // ---------------------------------------------------------------------------
  // Per process state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      begun_q  <= '0;
      held_q   <= '0;
      marked_q <= '0;
      valid_q  <= '0;
    end else begin
      for (int p = 0; p < NUM_HARQ; p++) begin
        if (lock_grant && lock_proc == HARQ_W'(unsigned'(p))) begin
          begun_q[p]  <= 1'b0;
          held_q[p]   <= 1'b1;
          marked_q[p] <= 1'b0;
        end else if (rel_valid && rel_proc == HARQ_W'(unsigned'(p))) begin
          begun_q[p]  <= 1'b0;
          held_q[p]   <= 1'b0;
          marked_q[p] <= 1'b0;
          if (rel_ok) begin
            valid_q[p] <= !marked_q[p];
          end else if (begun_q[p] || (wb_begin && wb_proc == HARQ_W'(unsigned'(p)))) begin
            valid_q[p] <= 1'b0;
          end
        end else begin
          if (wb_begin && wb_proc == HARQ_W'(unsigned'(p))) begin
            begun_q[p] <= 1'b1;
          end
          if (hold_stale[p]) begin
            marked_q[p] <= 1'b1;
          end
        end
        if (stale[p]) begin
          valid_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_HARQ; p++) begin
      if (lock_grant && lock_proc == HARQ_W'(unsigned'(p))) begin
        hold_slot_q[p] <= lock_slot;
        hold_gen_q[p]  <= lock_gen;
      end
      if (rel_valid && rel_ok && rel_proc == HARQ_W'(unsigned'(p))) begin
        slot_q[p] <= hold_slot_q[p];
        gen_q[p]  <= hold_gen_q[p];
      end
    end
  end

endmodule
