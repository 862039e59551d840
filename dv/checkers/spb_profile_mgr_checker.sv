// =============================================================================
// spb_profile_mgr_checker.sv : assertions of the profile manager
// =============================================================================

module spb_profile_mgr_checker
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Register bus
  input spb_rbus_req_t rbus_req,
  input spb_rbus_rsp_t rbus_rsp,

  // Acceptance and release
  input logic                                    acc_valid,
  input logic                                    acc_ready,
  input logic    [       SLOT_W-1:0]             acc_slot,
  input spb_op_e                                 acc_op,
  input logic    [       COPY_W-1:0]             acc_copy,
  input logic    [        GEN_W-1:0]             acc_gen,
  input logic    [NUM_REL_PORTS-1:0]             rel_valid,
  input logic    [NUM_REL_PORTS-1:0][COPY_W-1:0] rel_copy,

  // Edge-table read ports
  input logic [NUM_ETAB_PORTS-1:0]              et_req_valid,
  input logic [NUM_ETAB_PORTS-1:0]              et_req_ready,
  input logic [NUM_ETAB_PORTS-1:0][ COPY_W-1:0] et_req_copy,
  input logic [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0] et_req_addr,
  input logic [NUM_ETAB_PORTS-1:0]              et_rsp_valid,

  // State
  input logic              [NUM_COPIES-1:0][REF_W-1:0] copy_count_q,
  input spb_shadow_state_e [NUM_COPIES-1:0]            copy_state_q,
  input logic              [ NUM_SLOTS-1:0]            slot_active_q,
  input logic              [ NUM_SLOTS-1:0][GEN_W-1:0] slot_gen_q,
  input logic              [NUM_COPIES-1:0]            copy_owned,

  // Writers of the copies
  input logic               val_active_q,
  input logic [ COPY_W-1:0] val_copy_q,
  input logic               val_ram_req,
  input logic               val_ram_we,
  input logic [ETAB_AW-1:0] val_ram_addr,
  input logic               edge_ram_req,
  input logic               edge_dirty,
  input logic [ COPY_W-1:0] edge_copy_q,
  input logic               header_write,
  input logic [ COPY_W-1:0] reg_shadow,
  input logic               cmd_commit,
  input logic               cmd_validate,
  input logic [ SLOT_W-1:0] reg_slot
);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  logic                                acc_fire;
  logic [NUM_COPIES-1:0][1:0]          release_count;
  logic [NUM_COPIES-1:0]               accept_hit;
  logic [NUM_COPIES-1:0]               count_low;
  logic [NUM_COPIES-1:0]               count_high;
  logic [NUM_ETAB_PORTS-1:0]           et_fire;
  logic [NUM_ETAB_PORTS-1:0]           et_referenced;
  logic [NUM_ETAB_PORTS-1:0]           et_open;

  assign acc_fire = acc_valid && acc_ready;

  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      release_count[c] = '0;
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        if (rel_valid[p] && rel_copy[p] == COPY_W'(unsigned'(c))) begin
          release_count[c] = release_count[c] + 2'(1'b1);
        end
      end
      accept_hit[c] = acc_fire && acc_copy == COPY_W'(unsigned'(c));
      count_low[c]  = {1'b0, copy_count_q[c]} + (REF_W + 1)'(accept_hit[c])
                    >= (REF_W + 1)'(release_count[c]);
      count_high[c] = !(accept_hit[c] && copy_count_q[c] == '1);
    end

    for (int p = 0; p < NUM_ETAB_PORTS; p++) begin
      et_fire[p]       = et_req_valid[p] && et_req_ready[p];
      et_referenced[p] = copy_count_q[et_req_copy[p]] != '0;
      et_open[p]       = !copy_owned[et_req_copy[p]];
    end
  end

  // Simulation properties; the formal flow reads only the one-expression
  // properties at the end, as FORMAL is defined there.
`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Copies in use are never written
  // ---------------------------------------------------------------------------
  a_val_write_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) val_ram_req && val_ram_we |-> copy_count_q[val_copy_q] == '0)
  else $error("validation wrote copy %0d with count %0d", val_copy_q, copy_count_q[val_copy_q]);

  a_val_write_validating :
  assert property (@(posedge clk) disable iff (!rst_n)
    val_ram_req && val_ram_we |-> val_active_q && copy_state_q[val_copy_q] == SHADOW_VALIDATING)
  else $error("validation wrote copy %0d outside its validation", val_copy_q);

  a_val_write_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    val_ram_req && val_ram_we |-> slot_active_q[val_copy_q[COPY_W-1:1]] != val_copy_q[0])
  else $error("validation wrote the active copy %0d", val_copy_q);

  a_edge_write_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n)
    edge_dirty |-> copy_count_q[edge_copy_q] == '0 && copy_state_q[edge_copy_q] != SHADOW_VALIDATING)
  else $error("EDGE_DATA wrote copy %0d while in use", edge_copy_q);

  a_header_write_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n)
    header_write |-> copy_count_q[reg_shadow] == '0 && copy_state_q[reg_shadow] != SHADOW_VALIDATING)
  else $error("header write to copy %0d while in use", reg_shadow);

  a_channels_apart :
  assert property (@(posedge clk) disable iff (!rst_n) val_active_q && edge_ram_req |-> val_copy_q != edge_copy_q)
  else $error("validation and EDGE_DATA on copy %0d", val_copy_q);

  // ---------------------------------------------------------------------------
  // Reference counts
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_COPIES; c++) begin : g_count
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) count_low[c])
    else $error("copy %0d released below zero", c);

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) count_high[c])
    else $error("copy %0d accepted at the largest count", c);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> copy_count_q[c] == $past(
        copy_count_q[c]
    ) + REF_W'($past(
        accept_hit[c]
    )) - REF_W'($past(
        release_count[c]
    )))
    else $error("copy %0d count did not follow its accept and release", c);
  end

  // ---------------------------------------------------------------------------
  // Acceptance and commit
  // ---------------------------------------------------------------------------
  a_accept_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_fire |-> acc_copy == {acc_slot, slot_active_q[acc_slot]} && acc_gen == slot_gen_q[acc_slot])
  else $error("job on slot %0d did not take the active copy", acc_slot);

  logic                commit_q;
  logic [SLOT_W-1:0]   commit_slot_q;
  logic                commit_active_q;
  logic [GEN_W-1:0]    commit_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= cmd_commit;
    end
  end

  always_ff @(posedge clk) begin
    commit_slot_q   <= reg_slot;
    commit_active_q <= slot_active_q[reg_slot];
    commit_gen_q    <= slot_gen_q[reg_slot];
  end

  a_commit_flips_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_q |-> slot_active_q[commit_slot_q] != commit_active_q
              && slot_gen_q[commit_slot_q] == commit_gen_q + GEN_W'(1'b1))
  else $error("commit of slot %0d did not flip the active copy", commit_slot_q);

  a_flip_only_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_commit |=> $stable(slot_active_q) && $stable(slot_gen_q))
  else $error("active copy changed without a commit");

  a_commit_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (cmd_commit || cmd_validate) |-> rbus_rsp.ready && !rbus_rsp.err)
  else $error("command took effect outside its completion cycle");

  // A request may be withdrawn, but not changed while it waits
  a_accept_stable :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid && !acc_ready ##1 acc_valid |-> $stable(
      acc_slot
  ) && $stable(
      acc_op
  ))
  else $error("acceptance request changed while waiting");

  a_accept_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_commit |=> !acc_ready)
  else $error("job accepted in the cycle after a commit");

  // ---------------------------------------------------------------------------
  // Register bus
  // ---------------------------------------------------------------------------
  a_rbus_held :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_req.valid && !rbus_rsp.ready |=> rbus_req.valid && $stable(
      rbus_req
  ))
  else $error("register request changed before its response");

  a_rbus_error_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp.ready && rbus_rsp.err |-> rbus_rsp.rdata == '0)
  else $error("refused register access returned data");

  a_rbus_ready_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_rsp.ready |-> rbus_req.valid)
  else $error("register response without a request");

  // ---------------------------------------------------------------------------
  // Edge-table read ports
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_ETAB_PORTS; p++) begin : g_port
    a_read_referenced :
    assert property (@(posedge clk) disable iff (!rst_n) et_fire[p] |-> et_referenced[p])
    else $error("port %0d read copy %0d without a reference", p, et_req_copy[p]);

    a_read_open :
    assert property (@(posedge clk) disable iff (!rst_n) et_req_ready[p] |-> et_open[p])
    else $error("port %0d granted copy %0d while a writer holds it", p, et_req_copy[p]);

    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n) et_fire[p] |=> ##1 et_rsp_valid[p])
    else $error("port %0d response not two cycles after its request", p);

    a_read_no_extra :
    assert property (@(posedge clk) disable iff (!rst_n) et_rsp_valid[p] |-> $past(et_fire[p], 2))
    else $error("port %0d response without a request", p);

    a_read_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      et_req_valid[p] && !et_req_ready[p] |=> et_req_valid[p] && $stable(
        et_req_copy[p]
    ) && $stable(
        et_req_addr[p]
    ))
    else $error("port %0d request changed while waiting", p);
  end

`endif

  // ---------------------------------------------------------------------------
  // Properties for formal proof, one expression each
  // ---------------------------------------------------------------------------
  fv_val_write_unreferenced :
  assert property (@(posedge clk) !rst_n || !(val_ram_req && val_ram_we) || copy_count_q[val_copy_q] == '0);

  fv_edge_write_unreferenced :
  assert property (@(posedge clk) !rst_n || !edge_dirty || copy_count_q[edge_copy_q] == '0);

  fv_header_write_unreferenced :
  assert property (@(posedge clk) !rst_n || !header_write || copy_count_q[reg_shadow] == '0);

  fv_no_underflow :
  assert property (@(posedge clk) !rst_n || &count_low);

  fv_no_overflow :
  assert property (@(posedge clk) !rst_n || &count_high);

  fv_accept_active :
  assert property (@(posedge clk) !rst_n || !acc_fire || acc_copy == {acc_slot, slot_active_q[acc_slot]});

  fv_read_referenced :
  assert property (@(posedge clk) !rst_n || &(~et_fire | et_referenced));

  fv_read_open :
  assert property (@(posedge clk) !rst_n || &(~et_req_ready | et_open));

  fv_channels_apart :
  assert property (@(posedge clk) !rst_n || !(val_active_q && edge_ram_req) || val_copy_q != edge_copy_q);

  // The validation address never leaves the table
  fv_val_addr :
  assert property (@(posedge clk) !rst_n || !val_ram_req || val_ram_addr < ETAB_AW'(unsigned'(ETAB_DEPTH)));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_acc_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && !acc_ready);

  c_copy_bad :
  cover property (@(posedge clk) disable iff (!rst_n) copy_state_q[acc_copy] == SHADOW_BAD);

  c_copy_shared :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && acc_ready && copy_count_q[acc_copy] != '0);

  c_edge_table_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) |(et_req_valid & ~et_req_ready));

endmodule
