// =============================================================================
// spb_profile_mgr.sv : profile slots, commit and reference counts
// =============================================================================

module spb_profile_mgr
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

  // Edge-table read ports
  input  logic           [NUM_ETAB_PORTS-1:0]              et_req_valid,
  output logic           [NUM_ETAB_PORTS-1:0]              et_req_ready,
  input  logic           [NUM_ETAB_PORTS-1:0][ COPY_W-1:0] et_req_copy,
  input  logic           [NUM_ETAB_PORTS-1:0][ETAB_AW-1:0] et_req_addr,
  output logic           [NUM_ETAB_PORTS-1:0]              et_rsp_valid,
  output spb_etab_word_t [NUM_ETAB_PORTS-1:0]              et_rsp_data,

  // Events and status
  output logic [NUM_SLOTS-1:0] shadow_free_evt,
  output logic [NUM_SLOTS-1:0] validate_done_evt,
  output logic                 commit_evt,
  output logic [   SLOT_W-1:0] commit_evt_slot,
  output logic [    GEN_W-1:0] commit_evt_gen,
  output logic                 idle
);

  localparam int QUEUE_W = $clog2(NUM_SLOTS);

  function automatic logic [COPY_W-1:0] copy_of(input logic [SLOT_W-1:0] slot, input logic bit_sel);
    return {slot, bit_sel};
  endfunction

  // ---------------------------------------------------------------------------
  // Slot registers, acceptance and reference counts
  // ---------------------------------------------------------------------------
  logic                 cmd_validate;
  logic [SLOT_W-1:0]    reg_slot;
  logic [NUM_SLOTS-1:0] slot_active;
  spb_prof_hdr_t        val_hdr;
  logic                 val_done;
  spb_prof_cause_e      val_cause;
  spb_prof_derived_t    val_derived;
  logic [SLOT_W-1:0]    val_slot_q;
  logic [COPY_W-1:0]    val_copy_q;
  logic                 edge_busy;
  logic                 edge_ram_req;
  logic                 edge_dirty;
  logic [COPY_W-1:0]    edge_copy;
  logic [ETAB_AW-1:0]   edge_addr;
  spb_etab_word_t       edge_word;
  spb_etab_word_t       edge_ram_rdata;

  spb_prof_ctl u_ctl (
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
    .cmd_validate     (cmd_validate),
    .reg_slot         (reg_slot),
    .slot_active      (slot_active),
    .val_slot         (val_slot_q),
    .val_copy         (val_copy_q),
    .val_hdr          (val_hdr),
    .val_done         (val_done),
    .val_cause        (val_cause),
    .val_derived      (val_derived),
    .edge_busy        (edge_busy),
    .edge_ram_req     (edge_ram_req),
    .edge_dirty       (edge_dirty),
    .edge_copy        (edge_copy),
    .edge_addr        (edge_addr),
    .edge_word        (edge_word),
    .edge_ram_rdata   (edge_ram_rdata),
    .shadow_free_evt  (shadow_free_evt),
    .validate_done_evt(validate_done_evt),
    .commit_evt       (commit_evt),
    .commit_evt_slot  (commit_evt_slot),
    .commit_evt_gen   (commit_evt_gen)
  );

  // ---------------------------------------------------------------------------
  // Validation queue
  // ---------------------------------------------------------------------------
  // Each slot waits at most once, because VALIDATE is refused while its
  // shadow is VALIDATING.
  logic [NUM_SLOTS-1:0][SLOT_W-1:0] queue_q;
  logic [QUEUE_W-1:0]               queue_head_q;
  logic [QUEUE_W-1:0]               queue_tail_q;
  logic [QUEUE_W:0]                 queue_count_q;
  logic                             val_active_q;
  logic                             val_start;
  logic [SLOT_W-1:0]                queue_slot;

  assign queue_slot = queue_q[queue_head_q];
  assign val_start  = !val_active_q && queue_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
      val_active_q  <= 1'b0;
    end else begin
      if (cmd_validate) begin
        queue_tail_q <= queue_tail_q + QUEUE_W'(1'b1);
      end
      if (val_start) begin
        queue_head_q <= queue_head_q + QUEUE_W'(1'b1);
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(cmd_validate) - (QUEUE_W + 1)'(val_start);

      if (val_start) begin
        val_active_q <= 1'b1;
      end else if (val_done) begin
        val_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_validate) begin
      queue_q[queue_tail_q] <= reg_slot;
    end
    if (val_start) begin
      val_slot_q <= queue_slot;
      val_copy_q <= copy_of(queue_slot, !slot_active[queue_slot]);
    end
  end

  logic                     val_ram_req;
  logic                     val_ram_we;
  logic [ETAB_AW-1:0]       val_ram_addr;
  spb_etab_word_t           val_ram_wdata;
  spb_etab_word_t           val_ram_rdata;

  spb_prof_validate u_validate (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (val_start),
    .hdr_m         (val_hdr.m),
    .hdr_poly      (val_hdr.poly),
    .hdr_n         (val_hdr.n),
    .hdr_mrows     (val_hdr.mrows),
    .hdr_nm        (val_hdr.nm),
    .hdr_budget    (val_hdr.budget),
    .hdr_iter_limit(val_hdr.iter_limit),
    .hdr_punct     (val_hdr.punct),
    .hdr_edges     (val_hdr.edges),
    .hdr_encodable (val_hdr.encodable),
    .done          (val_done),
    .done_cause    (val_cause),
    .done_derived  (val_derived),
    .ram_req       (val_ram_req),
    .ram_we        (val_ram_we),
    .ram_addr      (val_ram_addr),
    .ram_wdata     (val_ram_wdata),
    .ram_rdata     (val_ram_rdata)
  );

  assign idle = !val_active_q && queue_count_q == '0;

  // ---------------------------------------------------------------------------
  // Edge tables
  // ---------------------------------------------------------------------------
  logic [NUM_COPIES-1:0] copy_owned;

  always_comb begin
    for (int c = 0; c < NUM_COPIES; c++) begin
      copy_owned[c] = (val_active_q && val_copy_q == COPY_W'(unsigned'(c)))
                   || (edge_busy && edge_copy == COPY_W'(unsigned'(c)));
    end
  end

  spb_prof_etab #(
    .COPIES(NUM_COPIES)
  ) u_etab (
    .clk         (clk),
    .rst_n       (rst_n),
    .val_req     (val_ram_req),
    .val_we      (val_ram_we),
    .val_copy    (val_copy_q),
    .val_addr    (val_ram_addr),
    .val_wdata   (val_ram_wdata),
    .val_rdata   (val_ram_rdata),
    .reg_req     (edge_ram_req),
    .reg_we      (edge_dirty),
    .reg_copy    (edge_copy),
    .reg_addr    (edge_addr),
    .reg_wdata   (edge_word),
    .reg_rdata   (edge_ram_rdata),
    .copy_owned  (copy_owned),
    .et_req_valid(et_req_valid),
    .et_req_ready(et_req_ready),
    .et_req_copy (et_req_copy),
    .et_req_addr (et_req_addr),
    .et_rsp_valid(et_rsp_valid),
    .et_rsp_data (et_rsp_data)
  );

endmodule
