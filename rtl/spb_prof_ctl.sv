// =============================================================================
// spb_prof_ctl.sv : profile slot registers, commit and reference counts
// =============================================================================

module spb_prof_ctl
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Register bus
  input  spb_rbus_req_t rbus_req,
  output spb_rbus_rsp_t rbus_rsp,

  // Job acceptance
  input  logic                           acc_valid,
  output logic                           acc_ready,
  input  logic              [SLOT_W-1:0] acc_slot,
  input  spb_op_e                        acc_op,
  output logic              [COPY_W-1:0] acc_copy,
  output logic              [ GEN_W-1:0] acc_gen,
  output spb_prof_hdr_t                  acc_hdr,
  output spb_prof_derived_t              acc_derived,
  output logic                           acc_ok,
  output spb_cause_e                     acc_cause,

  // Reference release
  input logic [NUM_REL_PORTS-1:0]             rel_valid,
  input logic [NUM_REL_PORTS-1:0][COPY_W-1:0] rel_copy,

  // Validation
  output logic                              cmd_validate,
  output logic              [   SLOT_W-1:0] reg_slot,
  output logic              [NUM_SLOTS-1:0] slot_active,
  input  logic              [   SLOT_W-1:0] val_slot,
  input  logic              [   COPY_W-1:0] val_copy,
  output spb_prof_hdr_t                     val_hdr,
  input  logic                              val_done,
  input  spb_prof_cause_e                   val_cause,
  input  spb_prof_derived_t                 val_derived,

  // EDGE_DATA access to the edge tables
  output logic                         edge_busy,
  output logic                         edge_ram_req,
  output logic                         edge_dirty,
  output logic           [ COPY_W-1:0] edge_copy,
  output logic           [ETAB_AW-1:0] edge_addr,
  output spb_etab_word_t               edge_word,
  input  spb_etab_word_t               edge_ram_rdata,

  // Events
  output logic [NUM_SLOTS-1:0] shadow_free_evt,
  output logic [NUM_SLOTS-1:0] validate_done_evt,
  output logic                 commit_evt,
  output logic [   SLOT_W-1:0] commit_evt_slot,
  output logic [    GEN_W-1:0] commit_evt_gen
);

  localparam int LANE_W = $clog2(EDGES_PER_WORD);
  localparam int EDGE_PTR_W = EDGE_CNT_W;

  typedef logic [EDGES_PER_WORD-1:0][EDGE_ENTRY_W-1:0] etab_entries_t;

  typedef enum logic [1:0] {
    ED_IDLE,
    ED_READ,
    ED_CAPTURE,
    ED_DONE
  } edge_state_e;

  // ---------------------------------------------------------------------------
  // Slot and copy state
  // ---------------------------------------------------------------------------
  // Copy {s, b} is physical copy b of slot s. The active bit of a slot names
  // its active copy; the other one is the shadow.
  spb_prof_hdr_t     [NUM_COPIES-1:0]               copy_hdr_q;
  spb_prof_derived_t [NUM_COPIES-1:0]               copy_derived_q;
  spb_shadow_state_e [NUM_COPIES-1:0]               copy_state_q;
  spb_shadow_state_e [NUM_COPIES-1:0]               copy_state_d;
  spb_prof_cause_e   [NUM_COPIES-1:0]               copy_cause_q;
  logic              [NUM_COPIES-1:0][REF_W-1:0]    copy_count_q;
  logic              [NUM_COPIES-1:0][REF_W-1:0]    copy_count_d;
  logic              [NUM_SLOTS-1:0]                slot_active_q;
  logic              [NUM_SLOTS-1:0]                slot_active_d;
  logic              [NUM_SLOTS-1:0]                slot_committed_q;
  logic              [NUM_SLOTS-1:0][GEN_W-1:0]     slot_gen_q;
  logic              [NUM_SLOTS-1:0][EDGE_PTR_W-1:0] slot_edge_ptr_q;
  logic              [NUM_SLOTS-1:0]                slot_writable_q;
  logic              [NUM_SLOTS-1:0]                slot_writable_d;

  function automatic logic [COPY_W-1:0] copy_of(input logic [SLOT_W-1:0] slot, input logic bit_sel);
    return {slot, bit_sel};
  endfunction

  // ---------------------------------------------------------------------------
  // Slot views
  // ---------------------------------------------------------------------------
  // Register reads take per-slot values gathered from flops, so the request
  // address drives only the last multiplexer levels. The response is due in
  // the request cycle, because register accesses have no wait state.
  spb_prof_hdr_t     [NUM_SLOTS-1:0]                view_hdr;
  logic              [NUM_SLOTS-1:0][31:0]          view_status;
  logic              [NUM_SLOTS-1:0][31:0]          view_refcnt;
  logic              [NUM_SLOTS-1:0][LAYER_W-1:0]   view_layers;
  logic              [NUM_SLOTS-1:0]                view_busy;
  logic              [NUM_SLOTS-1:0]                view_dirty;
  logic              [NUM_SLOTS-1:0]                view_full;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      logic [COPY_W-1:0] shadow;
      logic [COPY_W-1:0] active;
      logic              active_bad;
      shadow     = copy_of(SLOT_W'(unsigned'(s)), !slot_active_q[s]);
      active     = copy_of(SLOT_W'(unsigned'(s)), slot_active_q[s]);
      active_bad = slot_committed_q[s] && copy_state_q[active] == SHADOW_BAD;

      view_hdr[s]    = copy_hdr_q[shadow];
      view_busy[s]   = copy_count_q[shadow] != '0 || copy_state_q[shadow] == SHADOW_VALIDATING;
      view_dirty[s]  = copy_state_q[shadow] == SHADOW_DIRTY;
      view_full[s]   = slot_edge_ptr_q[s] >= EDGE_PTR_W'(unsigned'(E_MAX));
      view_refcnt[s] = {16'd0, copy_count_q[shadow], copy_count_q[active]};
      view_layers[s] = (copy_state_q[shadow] == SHADOW_GOOD) ? copy_derived_q[shadow].layers : '0;

      view_status[s]        = '0;
      view_status[s][7:0]   = slot_gen_q[s];
      view_status[s][8]     = slot_committed_q[s];
      view_status[s][9]     = active_bad;
      view_status[s][13:10] = active_bad ? copy_cause_q[active] : '0;
      view_status[s][14]    = !view_busy[s];
      view_status[s][17:16] = copy_state_q[shadow];
      view_status[s][21:18] = (copy_state_q[shadow] == SHADOW_BAD) ? copy_cause_q[shadow] : '0;
      view_status[s][22]    = slot_active_q[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Register decode
  // ---------------------------------------------------------------------------
  logic [8:0]               reg_offset;
  logic [5:0]               reg_field;
  logic [COPY_W-1:0]        reg_shadow;
  logic                     reg_shadow_busy;
  logic                     reg_shadow_dirty;
  logic                     reg_new;
  logic                     reg_write;
  logic                     reg_header;
  logic [1:0]               reg_command;
  edge_state_e              edge_state_q;

  assign reg_offset       = 9'(rbus_req.addr - REG_SLOT_BASE);
  assign reg_slot         = reg_offset[8:6];
  assign reg_field        = reg_offset[5:0];
  assign reg_shadow       = copy_of(reg_slot, !slot_active_q[reg_slot]);
  assign reg_shadow_busy  = view_busy[reg_slot];
  assign reg_shadow_dirty = view_dirty[reg_slot];
  assign reg_new          = rbus_req.valid && edge_state_q == ED_IDLE;
  assign reg_write        = reg_new && rbus_req.write;
  assign reg_command      = rbus_req.wdata[1:0];

  always_comb begin
    case (reg_field)
      SLOT_FIELD,
      SLOT_SIZE,
      SLOT_DECODE,
      SLOT_PUNCT01,
      SLOT_PUNCT23,
      SLOT_EDGES: reg_header = 1'b1;
      default:    reg_header = 1'b0;
    endcase
  end

  // Accepted requests, each taking effect in its completion cycle
  logic cmd_commit;
  logic header_write;
  logic edge_ptr_write;
  logic edge_start;
  logic edge_refused;
  logic edge_done;

  assign cmd_validate   = reg_write && reg_field == SLOT_CMD && reg_command == SLOT_CMD_VALIDATE
                       && !reg_shadow_busy;
  assign cmd_commit     = reg_write && reg_field == SLOT_CMD && reg_command == SLOT_CMD_COMMIT
                       && !reg_shadow_busy && !reg_shadow_dirty;
  assign header_write   = reg_write && reg_header && !reg_shadow_busy;
  assign edge_ptr_write = reg_write && reg_field == SLOT_EDGE_PTR;
  assign edge_refused   = reg_shadow_busy || view_full[reg_slot];
  assign edge_start     = reg_new && reg_field == SLOT_EDGE_DATA && !edge_refused;

  // ---------------------------------------------------------------------------
  // EDGE_DATA access
  // ---------------------------------------------------------------------------
  // The shadow word is read, registered and, for a write, written back with
  // the entry replaced. The copy is closed to the read ports meanwhile.
  logic [SLOT_W-1:0]        edge_slot_q;
  logic [COPY_W-1:0]        edge_copy_q;
  logic [ETAB_AW-1:0]       edge_addr_q;
  logic [LANE_W-1:0]        edge_lane_q;
  logic                     edge_linked_q;
  etab_entries_t            edge_word_q;
  logic [EDGE_ENTRY_W-1:0]  edge_entry;

  assign edge_done    = edge_state_q == ED_DONE;
  assign edge_dirty   = edge_done && rbus_req.write;
  assign edge_ram_req = edge_state_q == ED_READ || edge_dirty;
  assign edge_busy    = edge_state_q != ED_IDLE;
  assign edge_copy    = edge_copy_q;
  assign edge_addr    = edge_addr_q;
  assign edge_word    = spb_etab_word_t'(edge_word_q);

  // Links in the table are those of the last validation, so a read shows them
  // only while that validation stands.
  always_comb begin
    edge_entry = edge_word_q[edge_lane_q];
    if (!edge_linked_q) begin
      edge_entry[EDGE_ENTRY_W-1:EDGE_SW_BITS] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_state_q <= ED_IDLE;
    end else begin
      case (edge_state_q)
        ED_IDLE:    edge_state_q <= edge_start ? ED_READ : ED_IDLE;
        ED_READ:    edge_state_q <= ED_CAPTURE;
        ED_CAPTURE: edge_state_q <= ED_DONE;
        ED_DONE:    edge_state_q <= ED_IDLE;
        default:    edge_state_q <= ED_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (edge_start) begin
      edge_slot_q <= reg_slot;
      edge_copy_q <= reg_shadow;
      edge_addr_q <= slot_edge_ptr_q[reg_slot][EDGE_PTR_W-1:LANE_W];
      edge_lane_q <= slot_edge_ptr_q[reg_slot][LANE_W-1:0];
      edge_linked_q <= copy_state_q[reg_shadow] == SHADOW_GOOD;
    end
    if (edge_state_q == ED_CAPTURE) begin
      edge_word_q <= etab_entries_t'(edge_ram_rdata);
      if (rbus_req.write) begin
        edge_word_q[edge_lane_q] <= {{(EDGE_ENTRY_W - EDGE_SW_BITS) {1'b0}}, rbus_req.wdata[EDGE_SW_BITS-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register read data and response
  // ---------------------------------------------------------------------------
  spb_prof_hdr_t            reg_hdr;
  logic [31:0]              reg_rdata;
  logic                     reg_bad;

  always_comb begin
    reg_hdr   = view_hdr[reg_slot];
    reg_rdata = '0;
    reg_bad   = 1'b0;
    case (reg_field)
      SLOT_CMD: begin
        reg_bad = rbus_req.write
               && (reg_shadow_busy
                   || (reg_command != SLOT_CMD_VALIDATE && reg_command != SLOT_CMD_COMMIT)
                   || (reg_command == SLOT_CMD_COMMIT && reg_shadow_dirty));
      end
      SLOT_STATUS:    reg_rdata = view_status[reg_slot];
      SLOT_REFCNT:    reg_rdata = view_refcnt[reg_slot];
      SLOT_FIELD:     reg_rdata = {7'd0, reg_hdr.poly, 12'd0, reg_hdr.m};
      SLOT_SIZE:      reg_rdata = {6'd0, reg_hdr.mrows, 6'd0, reg_hdr.n};
      SLOT_DECODE:    reg_rdata = {2'd0, reg_hdr.iter_limit, 1'b0, reg_hdr.offset,
                                   1'b0, reg_hdr.budget, 2'd0, reg_hdr.nm};
      SLOT_PUNCT01:   reg_rdata = {6'd0, reg_hdr.punct[1], 6'd0, reg_hdr.punct[0]};
      SLOT_PUNCT23:   reg_rdata = {6'd0, reg_hdr.punct[3], 6'd0, reg_hdr.punct[2]};
      SLOT_EDGES:     reg_rdata = {15'd0, reg_hdr.encodable, 4'd0, reg_hdr.edges};
      SLOT_EDGE_PTR:  reg_rdata = {{(32 - EDGE_PTR_W){1'b0}}, slot_edge_ptr_q[reg_slot]};
      SLOT_EDGE_DATA: reg_bad = edge_refused;
      SLOT_LAYERS:    reg_rdata = {{(32 - LAYER_W){1'b0}}, view_layers[reg_slot]};
      default:        reg_bad = 1'b1;
    endcase
    if (reg_header && rbus_req.write && reg_shadow_busy) begin
      reg_bad = 1'b1;
    end
  end

  always_comb begin
    rbus_rsp.ready = 1'b0;
    rbus_rsp.rdata = '0;
    rbus_rsp.err   = 1'b0;
    if (edge_done) begin
      rbus_rsp.ready = 1'b1;
      rbus_rsp.rdata = rbus_req.write ? '0 : edge_entry;
    end else if (reg_new && !edge_start) begin
      rbus_rsp.ready = 1'b1;
      rbus_rsp.err   = reg_bad;
      rbus_rsp.rdata = (rbus_req.write || reg_bad) ? '0 : reg_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Acceptance, release and commit
  // ---------------------------------------------------------------------------
  // The active copy of the requested slot is looked up into registers, and
  // ready follows one cycle later, at the earliest in the second cycle after
  // reset. No job is accepted in the cycle after a commit, so the lookup
  // always matches the slot state at acceptance. A job accepted in the cycle
  // of a commit takes the old copy.
  logic [COPY_W-1:0]        look_index;
  spb_cause_e               look_cause;
  logic                     acc_ready_q;
  logic [COPY_W-1:0]        acc_copy_q;
  logic [GEN_W-1:0]         acc_gen_q;
  spb_prof_hdr_t            acc_hdr_q;
  spb_prof_derived_t        acc_derived_q;
  spb_cause_e               acc_cause_q;
  logic                     acc_fire;
  logic [NUM_SLOTS-1:0]     slot_commit;

  always_comb begin
    look_index = copy_of(acc_slot, slot_active_q[acc_slot]);
    if (!slot_committed_q[acc_slot]) begin
      look_cause = CAUSE_NOT_COMMITTED;
    end else if (copy_state_q[look_index] != SHADOW_GOOD) begin
      look_cause = CAUSE_PROFILE_BAD;
    end else if (acc_op == OP_ENCODE && !copy_hdr_q[look_index].encodable) begin
      look_cause = CAUSE_NOT_ENCODABLE;
    end else begin
      look_cause = CAUSE_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_ready_q <= 1'b0;
    end else begin
      acc_ready_q <= acc_valid && !acc_fire && !cmd_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      acc_copy_q    <= look_index;
      acc_gen_q     <= slot_gen_q[acc_slot];
      acc_hdr_q     <= copy_hdr_q[look_index];
      acc_derived_q <= copy_derived_q[look_index];
      acc_cause_q   <= look_cause;
    end
  end

  always_comb begin
    acc_ready   = acc_ready_q;
    acc_fire    = acc_valid && acc_ready_q;
    acc_copy    = acc_copy_q;
    acc_gen     = acc_gen_q;
    acc_hdr     = acc_hdr_q;
    acc_derived = acc_derived_q;
    acc_cause   = acc_cause_q;
    acc_ok      = acc_cause_q == CAUSE_NONE;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_commit[s]   = cmd_commit && reg_slot == SLOT_W'(unsigned'(s));
      slot_active_d[s] = slot_active_q[s] ^ slot_commit[s];
    end

    // Counts never saturate, because the job side holds far fewer jobs
    for (int c = 0; c < NUM_COPIES; c++) begin
      copy_count_d[c] = copy_count_q[c];
      if (acc_fire && acc_copy_q == COPY_W'(unsigned'(c))) begin
        copy_count_d[c] = copy_count_d[c] + REF_W'(1'b1);
      end
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        if (rel_valid[p] && rel_copy[p] == COPY_W'(unsigned'(c))) begin
          copy_count_d[c] = copy_count_d[c] - REF_W'(1'b1);
        end
      end
    end
  end

  logic                     commit_evt_q;
  logic [SLOT_W-1:0]        commit_slot_q;
  logic [GEN_W-1:0]         commit_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_count_q     <= '0;
      slot_active_q    <= '0;
      slot_committed_q <= '0;
      slot_gen_q       <= '0;
      commit_evt_q     <= 1'b0;
    end else begin
      commit_evt_q  <= cmd_commit;
      copy_count_q  <= copy_count_d;
      slot_active_q <= slot_active_d;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_commit[s]) begin
          slot_committed_q[s] <= 1'b1;
          slot_gen_q[s]       <= slot_gen_q[s] + GEN_W'(1'b1);
        end
      end
    end
  end

  // New generation of a committed slot, for the HARQ tags
  always_ff @(posedge clk) begin
    if (cmd_commit) begin
      commit_slot_q <= reg_slot;
      commit_gen_q  <= slot_gen_q[reg_slot] + GEN_W'(1'b1);
    end
  end

  assign commit_evt      = commit_evt_q;
  assign commit_evt_slot = commit_slot_q;
  assign commit_evt_gen  = commit_gen_q;

  // ---------------------------------------------------------------------------
  // Copy headers and states
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      copy_state_d[c] = copy_state_q[c];
      if ((header_write || edge_dirty) && COPY_W'(unsigned'(c)) == (edge_dirty ? edge_copy_q : reg_shadow)) begin
        copy_state_d[c] = SHADOW_DIRTY;
      end
      if (cmd_validate && reg_shadow == COPY_W'(unsigned'(c))) begin
        copy_state_d[c] = SHADOW_VALIDATING;
      end
      if (val_done && val_copy == COPY_W'(unsigned'(c))) begin
        copy_state_d[c] = (val_cause == PROF_OK) ? SHADOW_GOOD : SHADOW_BAD;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_hdr_q      <= '0;
      copy_derived_q  <= '0;
      for (int c = 0; c < NUM_COPIES; c++) begin
        copy_state_q[c] <= SHADOW_DIRTY;
        copy_cause_q[c] <= PROF_OK;
      end
      slot_edge_ptr_q <= '0;
    end else begin
      copy_state_q <= copy_state_d;

      if (header_write) begin
        case (reg_field)
          SLOT_FIELD: begin
            copy_hdr_q[reg_shadow].m    <= rbus_req.wdata[3:0];
            copy_hdr_q[reg_shadow].poly <= rbus_req.wdata[24:16];
          end
          SLOT_SIZE: begin
            copy_hdr_q[reg_shadow].n     <= rbus_req.wdata[9:0];
            copy_hdr_q[reg_shadow].mrows <= rbus_req.wdata[25:16];
          end
          SLOT_DECODE: begin
            copy_hdr_q[reg_shadow].nm         <= rbus_req.wdata[5:0];
            copy_hdr_q[reg_shadow].budget     <= rbus_req.wdata[14:8];
            copy_hdr_q[reg_shadow].offset     <= rbus_req.wdata[22:16];
            copy_hdr_q[reg_shadow].iter_limit <= rbus_req.wdata[29:24];
          end
          SLOT_PUNCT01: begin
            copy_hdr_q[reg_shadow].punct[0] <= rbus_req.wdata[9:0];
            copy_hdr_q[reg_shadow].punct[1] <= rbus_req.wdata[25:16];
          end
          SLOT_PUNCT23: begin
            copy_hdr_q[reg_shadow].punct[2] <= rbus_req.wdata[9:0];
            copy_hdr_q[reg_shadow].punct[3] <= rbus_req.wdata[25:16];
          end
          default: begin
            copy_hdr_q[reg_shadow].edges     <= rbus_req.wdata[11:0];
            copy_hdr_q[reg_shadow].encodable <= rbus_req.wdata[16];
          end
        endcase
      end

      if (val_done) begin
        copy_cause_q[val_copy]   <= val_cause;
        copy_derived_q[val_copy] <= val_derived;
      end

      if (edge_ptr_write) begin
        slot_edge_ptr_q[reg_slot] <= rbus_req.wdata[EDGE_PTR_W-1:0];
      end else if (edge_done) begin
        slot_edge_ptr_q[edge_slot_q] <= slot_edge_ptr_q[edge_slot_q] + EDGE_PTR_W'(1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // The shadow becomes free when its count reaches zero, when its validation
  // ends, or when a commit leaves an unreferenced copy behind.
  logic [NUM_SLOTS-1:0]     shadow_free_q;
  logic [NUM_SLOTS-1:0]     validate_done_q;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_writable_d[s] = copy_count_d[copy_of(SLOT_W'(unsigned'(s)), !slot_active_d[s])] == '0 &&
          copy_state_d[copy_of(SLOT_W'(unsigned'(s)), !slot_active_d[s])] != SHADOW_VALIDATING;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_writable_q <= '1;
      shadow_free_q   <= '0;
      validate_done_q <= '0;
    end else begin
      slot_writable_q <= slot_writable_d;
      shadow_free_q   <= slot_writable_d & (~slot_writable_q | slot_commit);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        validate_done_q[s] <= val_done && val_slot == SLOT_W'(unsigned'(s));
      end
    end
  end

  assign shadow_free_evt   = shadow_free_q;
  assign validate_done_evt = validate_done_q;

  // ---------------------------------------------------------------------------
  // Validation header
  // ---------------------------------------------------------------------------
  // The copy under validation is the shadow of its slot, so its header is
  // taken from the slot view.
  assign val_hdr     = view_hdr[val_slot];
  assign slot_active = slot_active_q;

endmodule
