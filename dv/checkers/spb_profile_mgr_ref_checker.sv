// =============================================================================
// spb_profile_mgr_ref_checker.sv : reference counts against a job tally
// =============================================================================

module spb_profile_mgr_ref_checker
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Acceptance and release
  input logic                                 acc_valid,
  input logic                                 acc_ready,
  input logic [       COPY_W-1:0]             acc_copy,
  input logic [NUM_REL_PORTS-1:0]             rel_valid,
  input logic [NUM_REL_PORTS-1:0][COPY_W-1:0] rel_copy,

  // Copy state
  input logic              [NUM_COPIES-1:0][REF_W-1:0] copy_count_q,
  input spb_shadow_state_e [NUM_COPIES-1:0]            copy_state_q,
  input logic              [ NUM_SLOTS-1:0]            slot_active_q,

  // Commands and writers
  input logic              cmd_commit,
  input logic              cmd_validate,
  input logic              header_write,
  input logic [COPY_W-1:0] reg_shadow,
  input logic              val_active_q,
  input logic [COPY_W-1:0] val_copy_q,
  input logic              val_ram_req,
  input logic              val_ram_we,
  input logic              edge_busy,
  input logic [SLOT_W-1:0] edge_slot_q,
  input logic [COPY_W-1:0] edge_copy_q,
  input logic              edge_dirty
);

  // ---------------------------------------------------------------------------
  // Jobs holding each copy
  // ---------------------------------------------------------------------------
  // The tally counts acceptances of the copy named on acc_copy less the
  // releases naming it. It is one bit wider than the count, so a wrap of the
  // count shows as a mismatch.
  logic [NUM_COPIES-1:0][REF_W:0]   tally_q;
  logic [NUM_COPIES-1:0][REF_W:0]   tally_d;
  logic                             acc_fire;

  assign acc_fire = acc_valid && acc_ready;

  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      tally_d[c] = tally_q[c];
      if (acc_fire && acc_copy == COPY_W'(unsigned'(c))) begin
        tally_d[c] = tally_d[c] + (REF_W + 1)'(1'b1);
      end
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        if (rel_valid[p] && rel_copy[p] == COPY_W'(unsigned'(c))) begin
          tally_d[c] = tally_d[c] - (REF_W + 1)'(1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally_q <= '0;
    end else begin
      tally_q <= tally_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Per-copy conditions
  // ---------------------------------------------------------------------------
  logic [NUM_COPIES-1:0] count_tallied;
  logic [NUM_COPIES-1:0] validating_free;

  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      count_tallied[c]   = {1'b0, copy_count_q[c]} == tally_q[c];
      validating_free[c] = copy_state_q[c] != SHADOW_VALIDATING
                        || (copy_count_q[c] == '0 && slot_active_q[c / 2] != c[0]);
    end
  end

  logic shadow_free;
  logic val_owned;
  logic val_write_owned;
  logic edge_owned;

  assign shadow_free     = copy_count_q[reg_shadow] == '0 && copy_state_q[reg_shadow] != SHADOW_VALIDATING;
  assign val_owned       = copy_state_q[val_copy_q] == SHADOW_VALIDATING;
  assign val_write_owned = val_active_q && val_owned && slot_active_q[val_copy_q[COPY_W-1:1]] != val_copy_q[0];
  assign edge_owned      = edge_copy_q == {edge_slot_q, !slot_active_q[edge_slot_q]}
                        && copy_count_q[edge_copy_q] == '0
                        && copy_state_q[edge_copy_q] != SHADOW_VALIDATING;

  // Simulation properties; the formal flow reads only the one-expression
  // properties at the end, as FORMAL is defined there.
`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Counts follow the jobs
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_copy
    a_count_tallied :
    assert property (@(posedge clk) disable iff (!rst_n) count_tallied[c])
    else $error("copy %0d count %0d, jobs holding it %0d", c, copy_count_q[c], tally_q[c]);

    a_validating_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      copy_state_q[c] == SHADOW_VALIDATING |-> copy_count_q[c] == '0 && slot_active_q[c / 2] != c[0])
    else $error("copy %0d validating while active or referenced", c);
  end

  // ---------------------------------------------------------------------------
  // Commands and writes only on a free shadow
  // ---------------------------------------------------------------------------
  a_commit_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_commit |-> shadow_free)
  else $error("commit accepted on busy shadow %0d", reg_shadow);

  a_validate_free :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_validate |-> shadow_free)
  else $error("validation accepted on busy shadow %0d", reg_shadow);

  a_header_free :
  assert property (@(posedge clk) disable iff (!rst_n) header_write |-> shadow_free)
  else $error("header write to busy shadow %0d", reg_shadow);

  a_val_owned :
  assert property (@(posedge clk) disable iff (!rst_n) val_active_q |-> val_owned)
  else $error("validation of copy %0d not in VALIDATING", val_copy_q);

  a_val_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) val_ram_req && val_ram_we |-> val_write_owned)
  else $error("validation wrote copy %0d outside its own validation", val_copy_q);

  a_edge_owned :
  assert property (@(posedge clk) disable iff (!rst_n) edge_busy |-> edge_owned)
  else $error("EDGE_DATA access on copy %0d, not a free shadow", edge_copy_q);

  a_edge_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) edge_dirty |-> edge_busy && edge_owned)
  else $error("EDGE_DATA wrote copy %0d, not a free shadow", edge_copy_q);

`endif

  // ---------------------------------------------------------------------------
  // Properties for formal proof, one expression each
  // ---------------------------------------------------------------------------
  fv_count_tallied :
  assert property (@(posedge clk) !rst_n || &count_tallied);

  fv_validating_free :
  assert property (@(posedge clk) !rst_n || &validating_free);

  fv_commit_free :
  assert property (@(posedge clk) !rst_n || !cmd_commit || shadow_free);

  fv_validate_free :
  assert property (@(posedge clk) !rst_n || !cmd_validate || shadow_free);

  fv_header_free :
  assert property (@(posedge clk) !rst_n || !header_write || shadow_free);

  fv_val_owned :
  assert property (@(posedge clk) !rst_n || !val_active_q || val_owned);

  fv_val_write_owned :
  assert property (@(posedge clk) !rst_n || !(val_ram_req && val_ram_we) || val_write_owned);

  fv_edge_owned :
  assert property (@(posedge clk) !rst_n || !edge_busy || edge_owned);

  fv_edge_write_owned :
  assert property (@(posedge clk) !rst_n || !edge_dirty || (edge_busy && edge_owned));

endmodule
