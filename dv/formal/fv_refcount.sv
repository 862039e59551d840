// =============================================================================
// fv_refcount.sv : profile manager under a legal register and job side
// =============================================================================

// Every input is free except for the rules below, which the register block
// and the job path keep. The proof script cuts the edge-table RAMs, so their
// read data is free as well, and cuts the validator down to its run window.
module fv_refcount
  import spb_pkg::*;
(
  input  logic                                      clk,
  input  spb_rbus_req_t                             rbus_req,
  input  logic                                      acc_valid,
  input  logic [SLOT_W-1:0]                         acc_slot,
  input  spb_op_e                                   acc_op,
  input  logic [NUM_REL_PORTS-1:0]                  rel_valid,
  input  logic [NUM_REL_PORTS-1:0][COPY_W-1:0]      rel_copy,
  input  logic [NUM_ETAB_PORTS-1:0]                 et_req_valid,
  input  logic [NUM_ETAB_PORTS-1:0][COPY_W-1:0]     et_req_copy,
  input  logic [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0]    et_req_addr
);

  localparam logic [APB_AW-1:0] SLOT_END = REG_SLOT_BASE + APB_AW'(unsigned'(NUM_SLOTS * SLOT_STRIDE));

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
  spb_rbus_rsp_t                                    rbus_rsp;
  logic                                             acc_ready;
  logic [COPY_W-1:0]                                acc_copy;
  logic [GEN_W-1:0]                                 acc_gen;
  spb_prof_hdr_t                                    acc_hdr;
  spb_prof_derived_t                                acc_derived;
  logic                                             acc_ok;
  spb_cause_e                                       acc_cause;
  logic [NUM_ETAB_PORTS-1:0]                        et_req_ready;
  logic [NUM_ETAB_PORTS-1:0]                        et_rsp_valid;
  spb_etab_word_t [NUM_ETAB_PORTS-1:0]              et_rsp_data;
  logic [NUM_SLOTS-1:0]                             shadow_free_evt;
  logic [NUM_SLOTS-1:0]                             validate_done_evt;
  logic                                             commit_evt;
  logic [SLOT_W-1:0]                                commit_evt_slot;
  logic [GEN_W-1:0]                                 commit_evt_gen;
  logic                                             idle;

  spb_profile_mgr u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .rbus_req         (rbus_req),
    .rbus_rsp         (rbus_rsp),
    .acc_valid        (acc_valid),
    .acc_ready        (acc_ready),
    .acc_slot         (acc_slot),
    .acc_op           (acc_op),
    .acc_copy         (acc_copy),
    .acc_gen          (acc_gen),
    .acc_hdr          (acc_hdr),
    .acc_derived      (acc_derived),
    .acc_ok           (acc_ok),
    .acc_cause        (acc_cause),
    .rel_valid        (rel_valid),
    .rel_copy         (rel_copy),
    .et_req_valid     (et_req_valid),
    .et_req_ready     (et_req_ready),
    .et_req_copy      (et_req_copy),
    .et_req_addr      (et_req_addr),
    .et_rsp_valid     (et_rsp_valid),
    .et_rsp_data      (et_rsp_data),
    .shadow_free_evt  (shadow_free_evt),
    .validate_done_evt(validate_done_evt),
    .commit_evt       (commit_evt),
    .commit_evt_slot  (commit_evt_slot),
    .commit_evt_gen   (commit_evt_gen),
    .idle             (idle)
  );

  // ---------------------------------------------------------------------------
  // References the job side holds
  // ---------------------------------------------------------------------------
  // A job takes a reference when it is accepted and gives it back once, so a
  // release names a copy held by at least as many jobs as release it.
  logic [NUM_COPIES-1:0][REF_W:0]   held_q;
  logic [NUM_COPIES-1:0][1:0]       releases;
  logic [NUM_COPIES-1:0]            release_legal;
  logic [NUM_ETAB_PORTS-1:0]        read_legal;
  logic                             accept_room;

  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      releases[c] = '0;
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        if (rel_valid[p] && rel_copy[p] == COPY_W'(unsigned'(c))) begin
          releases[c] = releases[c] + 2'(1'b1);
        end
      end
      release_legal[c] = held_q[c] >= (REF_W + 1)'(releases[c]);
    end

    // The job side holds far fewer jobs than the largest count
    accept_room = 1'b1;
    for (int c = 0; c < NUM_COPIES; c++) begin
      if (held_q[c] >= (REF_W + 1)'((1 << REF_W) - 1)) begin
        accept_room = 1'b0;
      end
    end

    // A job reads its copy before it releases it
    for (int p = 0; p < NUM_ETAB_PORTS; p++) begin
      read_legal[p] = !et_req_valid[p]
                   || held_q[et_req_copy[p]] > (REF_W + 1)'(releases[et_req_copy[p]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < NUM_COPIES; c++) begin
        held_q[c] <= held_q[c] + (REF_W + 1)'(acc_valid && acc_ready && acc_copy == COPY_W'(unsigned'(c)))
                               - (REF_W + 1)'(releases[c]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests held until taken
  // ---------------------------------------------------------------------------
  logic                                             rbus_wait_q;
  spb_rbus_req_t                                    rbus_last_q;
  logic                                             acc_wait_q;
  logic [SLOT_W-1:0]                                acc_slot_q;
  spb_op_e                                          acc_op_q;
  logic [NUM_ETAB_PORTS-1:0]                        et_wait_q;
  logic [NUM_ETAB_PORTS-1:0][COPY_W-1:0]            et_copy_q;
  logic [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0]           et_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbus_wait_q <= 1'b0;
      acc_wait_q  <= 1'b0;
      et_wait_q   <= '0;
    end else begin
      rbus_wait_q <= rbus_req.valid && !rbus_rsp.ready;
      acc_wait_q  <= acc_valid && !acc_ready;
      et_wait_q   <= et_req_valid & ~et_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    rbus_last_q <= rbus_req;
    acc_slot_q  <= acc_slot;
    acc_op_q    <= acc_op;
    et_copy_q   <= et_req_copy;
    et_addr_q   <= et_req_addr;
  end

  logic rbus_held;
  logic acc_held;
  logic et_held;

  always_comb begin
    rbus_held = !rbus_wait_q || rbus_req == rbus_last_q;
    acc_held  = !acc_wait_q || (acc_valid && acc_slot == acc_slot_q && acc_op == acc_op_q);
    et_held   = 1'b1;
    for (int p = 0; p < NUM_ETAB_PORTS; p++) begin
      if (et_wait_q[p] && !(et_req_valid[p] && et_req_copy[p] == et_copy_q[p]
                            && et_req_addr[p] == et_addr_q[p])) begin
        et_held = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  m_rbus_slot: assume property (@(posedge clk)
    !rbus_req.valid || (rbus_req.addr >= REG_SLOT_BASE && rbus_req.addr < SLOT_END));

  m_rbus_held: assume property (@(posedge clk) rbus_held);

  m_acc_held: assume property (@(posedge clk) acc_held);

  m_et_held: assume property (@(posedge clk) et_held);

  m_release: assume property (@(posedge clk) &release_legal);

  m_accept_room: assume property (@(posedge clk) !acc_valid || accept_room);

  m_read: assume property (@(posedge clk) &read_legal);

  // ---------------------------------------------------------------------------
  // Validator cut to its run window
  // ---------------------------------------------------------------------------
  // The proof script cuts the validator, so its outputs are free but for the
  // window that its own checker proves: done and RAM requests only inside a
  // run, a run opened by a start taken while idle and closed by done, and
  // addresses inside the table.
  logic val_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      val_run_q <= 1'b0;
    end else begin
      val_run_q <= val_run_q ? !u_dut.val_done : u_dut.val_start;
    end
  end

  m_val_done: assume property (@(posedge clk) !u_dut.val_done || val_run_q);

  m_val_ram: assume property (@(posedge clk) !u_dut.val_ram_req || (val_run_q && !u_dut.val_done));

  m_val_addr: assume property (@(posedge clk)
    !u_dut.val_ram_req || u_dut.val_ram_addr < ETAB_AW'(unsigned'(ETAB_DEPTH)));

  fv_val_run: assert property (@(posedge clk) !rst_n || val_run_q == u_dut.val_active_q);

  // The job side and the manager agree on every count
  logic [NUM_COPIES-1:0] held_counted;

  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      held_counted[c] = held_q[c] == {1'b0, u_dut.u_ctl.copy_count_q[c]};
    end
  end

  fv_held_counted: assert property (@(posedge clk) !rst_n || &held_counted);

  // ---------------------------------------------------------------------------
  // Validation queue lemmas
  // ---------------------------------------------------------------------------
  // Induction needs these to rule out queue states that reset never reaches.
  localparam int QUEUE_W = $clog2(NUM_SLOTS);

  logic                             queue_sized;
  logic [NUM_SLOTS-1:0]             queue_validating;
  logic                             queue_distinct;
  logic                             queue_apart;
  logic                             val_shadow;

  always_comb begin
    queue_sized = u_dut.queue_count_q <= (QUEUE_W + 1)'(unsigned'(NUM_SLOTS))
               && QUEUE_W'(u_dut.queue_count_q) == QUEUE_W'(u_dut.queue_tail_q - u_dut.queue_head_q);
    queue_distinct = 1'b1;
    queue_apart    = 1'b1;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      logic [SLOT_W-1:0] slot_i;
      slot_i = u_dut.queue_q[QUEUE_W'(u_dut.queue_head_q + QUEUE_W'(unsigned'(i)))];
      queue_validating[i] = (QUEUE_W + 1)'(unsigned'(i)) >= u_dut.queue_count_q
                         || u_dut.u_ctl.copy_state_q[{slot_i, !u_dut.u_ctl.slot_active_q[slot_i]}] == SHADOW_VALIDATING;
      if ((QUEUE_W + 1)'(unsigned'(i)) < u_dut.queue_count_q) begin
        if (u_dut.val_active_q && slot_i == u_dut.val_slot_q) begin
          queue_apart = 1'b0;
        end
        for (int j = i + 1; j < NUM_SLOTS; j++) begin
          if ((QUEUE_W + 1)'(unsigned'(j)) < u_dut.queue_count_q
              && slot_i == u_dut.queue_q[QUEUE_W'(u_dut.queue_head_q + QUEUE_W'(unsigned'(j)))]) begin
            queue_distinct = 1'b0;
          end
        end
      end
    end
    val_shadow = !u_dut.val_active_q
              || u_dut.val_copy_q == {u_dut.val_slot_q, !u_dut.u_ctl.slot_active_q[u_dut.val_slot_q]};
  end

  fv_queue_sized: assert property (@(posedge clk) !rst_n || queue_sized);

  fv_queue_validating: assert property (@(posedge clk) !rst_n || &queue_validating);

  fv_queue_distinct: assert property (@(posedge clk) !rst_n || queue_distinct);

  fv_queue_apart: assert property (@(posedge clk) !rst_n || queue_apart);

  fv_val_shadow: assert property (@(posedge clk) !rst_n || val_shadow);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // Each writer and command must be reachable, or the proof says nothing.
  c_commit: cover property (@(posedge clk) rst_n && u_dut.u_ctl.cmd_commit && u_dut.u_ctl.slot_committed_q[u_dut.reg_slot]);

  c_val_write: cover property (@(posedge clk) rst_n && u_dut.val_ram_req && u_dut.val_ram_we);

  c_edge_write: cover property (@(posedge clk) rst_n && u_dut.edge_dirty);

  // A write reaching a shadow that jobs accepted before its commit still hold
  c_shadow_held: cover property (@(posedge clk)
    rst_n && u_dut.u_ctl.copy_count_q[u_dut.u_ctl.reg_shadow] != '0 && rbus_req.valid && rbus_req.write);

endmodule
