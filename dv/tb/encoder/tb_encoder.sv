// =============================================================================
// tb_encoder.sv : encoder testbench top
// =============================================================================

module tb_encoder
  import spb_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // Job
  input  logic                   job_valid,
  output logic                   job_ready,
  input  logic [SEQ_W-1:0]       job_seq,
  input  logic [RING_W-1:0]      job_ring,
  input  logic [TAG_W-1:0]       job_tag,
  input  logic [SLOT_W-1:0]      job_slot,
  input  logic [COPY_W-1:0]      job_copy,
  input  logic [GEN_W-1:0]       job_gen,
  input  logic                   job_copy_ok,
  input  logic [CAUSE_W-1:0]     job_copy_cause,
  input  logic [RV_W-1:0]        job_rv,
  input  logic [HARQ_W-1:0]      job_harq,
  input  logic                   job_new_data,
  input  logic [FIELD_M_W-1:0]   hdr_m,
  input  logic [POLY_W-1:0]      hdr_poly,
  input  logic [COL_W-1:0]       hdr_n,
  input  logic [ROW_W-1:0]       hdr_mrows,
  input  logic [NM_W-1:0]        hdr_nm,
  input  logic [BUDGET_W-1:0]    hdr_budget,
  input  logic [COST_W-1:0]      hdr_offset,
  input  logic [ITER_W-1:0]      hdr_iter_limit,
  input  logic [4*COL_W-1:0]     hdr_punct,
  input  logic [EDGE_CNT_W-1:0]  hdr_edges,
  input  logic                   hdr_encodable,
  input  logic [COL_W-1:0]       der_k,
  input  logic [LAYER_W-1:0]     der_layers,

  // Information bits
  input  logic                   info_valid,
  output logic                   info_ready,
  input  logic [AXI_DW-1:0]      info_data,
  input  logic                   info_last,

  // Edge table
  output logic                   et_req_valid,
  input  logic                   et_req_ready,
  output logic [COPY_W-1:0]      et_req_copy,
  output logic [ETAB_AW-1:0]     et_req_addr,
  input  logic                   et_rsp_valid,
  input  logic [ETAB_WORD_W-1:0] et_rsp_data,

  // Release
  output logic                   rel_valid,
  output logic [COPY_W-1:0]      rel_copy,

  // Codeword
  output logic                   cw_valid,
  input  logic                   cw_ready,
  output logic [AXI_DW-1:0]      cw_data,
  output logic                   cw_last,

  // Completion
  output logic                   done_valid,
  input  logic                   done_ready,
  output logic [SEQ_W-1:0]       done_seq,
  output logic [RING_W-1:0]      done_ring,
  output logic [TAG_W-1:0]       done_tag,
  output logic [1:0]             done_status,
  output logic [ITER_W-1:0]      done_iters,
  output logic [GEN_W-1:0]       done_gen,
  output logic [CAUSE_W-1:0]     done_cause,
  output logic                   done_harq_erased,
  output logic                   done_op,
  output logic [SLOT_W-1:0]      done_slot
);

  spb_job_t          job;
  spb_prof_hdr_t     hdr;
  spb_prof_derived_t derived;
  spb_cpl_t          cpl;

  always_comb begin
    job.seq        = job_seq;
    job.op         = OP_ENCODE;
    job.ring       = job_ring;
    job.tag        = job_tag;
    job.slot       = job_slot;
    job.copy       = job_copy;
    job.gen        = job_gen;
    job.copy_ok    = job_copy_ok;
    job.copy_cause = spb_cause_e'(job_copy_cause);
    job.rv         = job_rv;
    job.harq       = job_harq;
    job.new_data   = job_new_data;

    hdr.m          = hdr_m;
    hdr.poly       = hdr_poly;
    hdr.n          = hdr_n;
    hdr.mrows      = hdr_mrows;
    hdr.nm         = hdr_nm;
    hdr.budget     = hdr_budget;
    hdr.offset     = hdr_offset;
    hdr.iter_limit = hdr_iter_limit;
    for (int rv = 0; rv < 4; rv++) begin
      hdr.punct[rv] = hdr_punct[rv*COL_W +: COL_W];
    end
    hdr.edges      = hdr_edges;
    hdr.encodable  = hdr_encodable;

    derived.k      = der_k;
    derived.layers = der_layers;
  end

  spb_encoder u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job          (job),
    .job_hdr      (hdr),
    .job_derived  (derived),
    .info_valid   (info_valid),
    .info_ready   (info_ready),
    .info_data    (info_data),
    .info_last    (info_last),
    .et_req_valid (et_req_valid),
    .et_req_ready (et_req_ready),
    .et_req_copy  (et_req_copy),
    .et_req_addr  (et_req_addr),
    .et_rsp_valid (et_rsp_valid),
    .et_rsp_data  (et_rsp_data),
    .rel_valid    (rel_valid),
    .rel_copy     (rel_copy),
    .cw_valid     (cw_valid),
    .cw_ready     (cw_ready),
    .cw_data      (cw_data),
    .cw_last      (cw_last),
    .done_valid   (done_valid),
    .done_ready   (done_ready),
    .done_cpl     (cpl)
  );

  assign done_seq         = cpl.seq;
  assign done_ring        = cpl.ring;
  assign done_tag         = cpl.tag;
  assign done_status      = cpl.status;
  assign done_iters       = cpl.iters;
  assign done_gen         = cpl.gen;
  assign done_cause       = cpl.cause;
  assign done_harq_erased = cpl.harq_erased;
  assign done_op          = cpl.op;
  assign done_slot        = cpl.slot;

endmodule
