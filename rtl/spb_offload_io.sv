// =============================================================================
// spb_offload_io.sv : Offload rings, DMA, HARQ and completions
// =============================================================================

module spb_offload_io
  import spb_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic rst_async_n,
  input  logic enable,
  output logic dma_idle,

  // Ring registers
  input  spb_rbus_req_t rbus_req,
  output spb_rbus_rsp_t rbus_rsp,

  // Job acceptance
  output logic                           acc_valid,
  input  logic                           acc_ready,
  output logic              [SLOT_W-1:0] acc_slot,
  output spb_op_e                        acc_op,
  input  logic              [COPY_W-1:0] acc_copy,
  input  logic              [ GEN_W-1:0] acc_gen,
  input  spb_prof_hdr_t                  acc_hdr,
  input  spb_prof_derived_t              acc_derived,
  input  logic                           acc_ok,
  input  spb_cause_e                     acc_cause,

  // Slot commits
  input logic              commit_evt,
  input logic [SLOT_W-1:0] commit_evt_slot,
  input logic [ GEN_W-1:0] commit_evt_gen,

  // Jobs to the decoder core
  output logic              core_job_valid,
  input  logic              core_job_ready,
  output spb_job_t          core_job,
  output spb_prof_hdr_t     core_job_hdr,
  output spb_prof_derived_t core_job_derived,

  // Combined LLRs or information bytes to the decoder core
  output logic                                      core_llr_valid,
  input  logic                                      core_llr_ready,
  output logic       [LLRS_PER_BEAT-1:0][LLR_W-1:0] core_llr_data,
  output logic                                      core_llr_last,
  output logic                                      core_llr_abort,
  output spb_cause_e                                core_llr_cause,

  // Results from the decoder core
  input  logic                        core_res_valid,
  output logic                        core_res_ready,
  input  spb_job_t                    core_res_job,
  input  spb_status_e                 core_res_status,
  input  logic        [   ITER_W-1:0] core_res_iters,
  input  spb_cause_e                  core_res_cause,
  input  logic        [LLR_CNT_W-1:0] core_res_bits,
  input  logic                        core_out_valid,
  output logic                        core_out_ready,
  input  logic        [  AXIS_DW-1:0] core_out_data,
  input  logic                        core_out_last,

  // Aborts
  input  logic              abort_valid,
  input  logic [RING_W-1:0] abort_ring,
  input  logic [ TAG_W-1:0] abort_tag,
  output logic              core_abort_valid,
  output logic [ SEQ_W-1:0] core_abort_seq,

  // Events
  output logic [IRQ_W-1:0] irq_evt,
  output logic             accepted_inc,
  output logic             completed_inc,
  output logic             error_info_valid,
  output logic [      4:0] error_info,

  // AXI4 manager, write address
  output logic [AXI_IDW-1:0] axi_awid,
  output logic [ AXI_AW-1:0] axi_awaddr,
  output logic [        7:0] axi_awlen,
  output logic [        2:0] axi_awsize,
  output logic [        1:0] axi_awburst,
  output logic [        3:0] axi_awcache,
  output logic [        2:0] axi_awprot,
  output logic               axi_awvalid,
  input  logic               axi_awready,

  // Write data
  output logic [  AXI_DW-1:0] axi_wdata,
  output logic [AXI_DW/8-1:0] axi_wstrb,
  output logic                axi_wlast,
  output logic                axi_wvalid,
  input  logic                axi_wready,

  // Write response
  input  logic [AXI_IDW-1:0] axi_bid,
  input  logic [        1:0] axi_bresp,
  input  logic               axi_bvalid,
  output logic               axi_bready,

  // Read address
  output logic [AXI_IDW-1:0] axi_arid,
  output logic [ AXI_AW-1:0] axi_araddr,
  output logic [        7:0] axi_arlen,
  output logic [        2:0] axi_arsize,
  output logic [        1:0] axi_arburst,
  output logic [        3:0] axi_arcache,
  output logic [        2:0] axi_arprot,
  output logic               axi_arvalid,
  input  logic               axi_arready,

  // Read data
  input  logic [AXI_IDW-1:0] axi_rid,
  input  logic [ AXI_DW-1:0] axi_rdata,
  input  logic [        1:0] axi_rresp,
  input  logic               axi_rlast,
  input  logic               axi_rvalid,
  output logic               axi_rready
);

  localparam int LEN_W = 16;
  localparam int NR = 3;
  localparam int NW = 3;
  localparam int R_IN = 0;
  localparam int R_OLD = 1;
  localparam int R_DESC = 2;
  localparam int W_HARQ = 0;
  localparam int W_OUT = 1;
  localparam int W_REC = 2;
  localparam int ERASED_W = 6;

  // ---------------------------------------------------------------------------
  // DMA channels
  // ---------------------------------------------------------------------------
  logic                       transfer_idle;
  logic                       fetch_idle;
  logic [NR-1:0]              rd_cmd_valid;
  logic [NR-1:0]              rd_cmd_ready;
  logic [NR-1:0][AXI_AW-1:0]  rd_cmd_addr;
  logic [NR-1:0][LEN_W-1:0]   rd_cmd_len;
  logic [NR-1:0]              rd_valid;
  logic [NR-1:0]              rd_ready;
  logic [NR-1:0][AXIS_DW-1:0] rd_data;
  logic [NR-1:0]              rd_last;
  logic [NR-1:0]              rd_err;
  logic [NW-1:0]              wr_cmd_valid;
  logic [NW-1:0]              wr_cmd_ready;
  logic [NW-1:0][AXI_AW-1:0]  wr_cmd_addr;
  logic [NW-1:0][LEN_W-1:0]   wr_cmd_len;
  logic [NW-1:0]              wr_valid;
  logic [NW-1:0]              wr_ready;
  logic [NW-1:0][AXIS_DW-1:0] wr_data;
  logic [NW-1:0]              wr_done;
  logic [NW-1:0]              wr_err;

  spb_dma #(
    .NR      (NR),
    .NW      (NW),
    .LEN_W   (LEN_W),
    .RD_DEPTH('{128, 64, 4}),
    .WR_DEPTH('{16, 16, 2})
  ) u_dma (
    .clk         (clk),
    .rst_n       (rst_n),
    .rst_async_n (rst_async_n),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_ready(rd_cmd_ready),
    .rd_cmd_addr (rd_cmd_addr),
    .rd_cmd_len  (rd_cmd_len),
    .rd_valid    (rd_valid),
    .rd_ready    (rd_ready),
    .rd_data     (rd_data),
    .rd_last     (rd_last),
    .rd_err      (rd_err),
    .wr_cmd_valid(wr_cmd_valid),
    .wr_cmd_ready(wr_cmd_ready),
    .wr_cmd_addr (wr_cmd_addr),
    .wr_cmd_len  (wr_cmd_len),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready),
    .wr_data     (wr_data),
    .wr_done     (wr_done),
    .wr_err      (wr_err),
    .axi_awid    (axi_awid),
    .axi_awaddr  (axi_awaddr),
    .axi_awlen   (axi_awlen),
    .axi_awsize  (axi_awsize),
    .axi_awburst (axi_awburst),
    .axi_awcache (axi_awcache),
    .axi_awprot  (axi_awprot),
    .axi_awvalid (axi_awvalid),
    .axi_awready (axi_awready),
    .axi_wdata   (axi_wdata),
    .axi_wstrb   (axi_wstrb),
    .axi_wlast   (axi_wlast),
    .axi_wvalid  (axi_wvalid),
    .axi_wready  (axi_wready),
    .axi_bid     (axi_bid),
    .axi_bresp   (axi_bresp),
    .axi_bvalid  (axi_bvalid),
    .axi_bready  (axi_bready),
    .axi_arid    (axi_arid),
    .axi_araddr  (axi_araddr),
    .axi_arlen   (axi_arlen),
    .axi_arsize  (axi_arsize),
    .axi_arburst (axi_arburst),
    .axi_arcache (axi_arcache),
    .axi_arprot  (axi_arprot),
    .axi_arvalid (axi_arvalid),
    .axi_arready (axi_arready),
    .axi_rid     (axi_rid),
    .axi_rdata   (axi_rdata),
    .axi_rresp   (axi_rresp),
    .axi_rlast   (axi_rlast),
    .axi_rvalid  (axi_rvalid),
    .axi_rready  (axi_rready),
    .idle        (transfer_idle)
  );

  assign dma_idle = transfer_idle && fetch_idle;

  // ---------------------------------------------------------------------------
  // Rings
  // ---------------------------------------------------------------------------
  logic              job_room;
  logic              job_push;
  spb_job_t          fe_job;
  spb_prof_hdr_t     fe_job_hdr;
  spb_prof_derived_t fe_job_derived;
  spb_desc_t         fe_job_desc;
  logic              cpl_valid;
  spb_cpl_t          cpl;
  logic              abort_hit;
  logic [SEQ_W-1:0]  abort_seq;
  logic              evt_completion;
  logic              evt_desc_error;
  logic              evt_cpl_error;
  logic              ring_error_valid;
  logic [4:0]        ring_error_info;

  spb_ring_fe #(
    .LEN_W(LEN_W)
  ) u_ring_fe (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable          (enable),
    .idle            (fetch_idle),
    .rbus_req        (rbus_req),
    .rbus_rsp        (rbus_rsp),
    .desc_cmd_valid  (rd_cmd_valid[R_DESC]),
    .desc_cmd_ready  (rd_cmd_ready[R_DESC]),
    .desc_cmd_addr   (rd_cmd_addr[R_DESC]),
    .desc_cmd_len    (rd_cmd_len[R_DESC]),
    .desc_valid      (rd_valid[R_DESC]),
    .desc_ready      (rd_ready[R_DESC]),
    .desc_data       (rd_data[R_DESC]),
    .desc_last       (rd_last[R_DESC]),
    .desc_err        (rd_err[R_DESC]),
    .acc_valid       (acc_valid),
    .acc_ready       (acc_ready),
    .acc_slot        (acc_slot),
    .acc_op          (acc_op),
    .acc_copy        (acc_copy),
    .acc_gen         (acc_gen),
    .acc_hdr         (acc_hdr),
    .acc_derived     (acc_derived),
    .acc_ok          (acc_ok),
    .acc_cause       (acc_cause),
    .job_room        (job_room),
    .job_push        (job_push),
    .job             (fe_job),
    .job_hdr         (fe_job_hdr),
    .job_derived     (fe_job_derived),
    .job_desc        (fe_job_desc),
    .cpl_valid       (cpl_valid),
    .cpl             (cpl),
    .rec_cmd_valid   (wr_cmd_valid[W_REC]),
    .rec_cmd_ready   (wr_cmd_ready[W_REC]),
    .rec_cmd_addr    (wr_cmd_addr[W_REC]),
    .rec_cmd_len     (wr_cmd_len[W_REC]),
    .rec_valid       (wr_valid[W_REC]),
    .rec_ready       (wr_ready[W_REC]),
    .rec_data        (wr_data[W_REC]),
    .rec_done        (wr_done[W_REC]),
    .rec_err         (wr_err[W_REC]),
    .abort_valid     (abort_valid),
    .abort_ring      (abort_ring),
    .abort_tag       (abort_tag),
    .abort_hit       (abort_hit),
    .abort_seq       (abort_seq),
    .evt_completion  (evt_completion),
    .evt_desc_error  (evt_desc_error),
    .evt_cpl_error   (evt_cpl_error),
    .error_info_valid(ring_error_valid),
    .error_info      (ring_error_info),
    .accepted_inc    (accepted_inc),
    .completed_inc   (completed_inc)
  );

  // ---------------------------------------------------------------------------
  // HARQ locks and rate recovery
  // ---------------------------------------------------------------------------
  logic                                lock_req;
  logic [HARQ_W-1:0]                   lock_proc;
  logic [SLOT_W-1:0]                   lock_slot;
  logic [GEN_W-1:0]                    lock_gen;
  logic                                lock_new_data;
  logic                                lock_grant;
  logic                                lock_erase;
  logic                                wb_begin;
  logic [HARQ_W-1:0]                   wb_proc;
  logic                                rel_valid;
  logic [HARQ_W-1:0]                   rel_proc;
  logic                                rel_ok;

  spb_harq_ctl u_harq_ctl (
    .clk          (clk),
    .rst_n        (rst_n),
    .lock_req     (lock_req),
    .lock_proc    (lock_proc),
    .lock_slot    (lock_slot),
    .lock_gen     (lock_gen),
    .lock_new_data(lock_new_data),
    .lock_grant   (lock_grant),
    .lock_erase   (lock_erase),
    .wb_begin     (wb_begin),
    .wb_proc      (wb_proc),
    .rel_valid    (rel_valid),
    .rel_proc     (rel_proc),
    .rel_ok       (rel_ok),
    .commit_valid (commit_evt),
    .commit_slot  (commit_evt_slot),
    .commit_gen   (commit_evt_gen)
  );

  logic                                rr_job_valid;
  logic                                rr_job_ready;
  logic [COL_W-1:0]                    rr_job_n;
  logic [FIELD_M_W-1:0]                rr_job_m;
  logic [COL_W-1:0]                    rr_job_k;
  logic [COL_W-1:0]                    rr_job_punct;
  logic [LLR_CNT_W-1:0]                rr_job_llrs;
  logic                                rr_job_new_data;
  logic                                rr_job_erase;
  logic                                rr_tx_valid;
  logic                                rr_tx_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_tx_data;
  logic                                rr_tx_last;
  logic                                rr_old_valid;
  logic                                rr_old_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_old_data;
  logic                                rr_llr_valid;
  logic                                rr_llr_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_llr_data;
  logic                                rr_llr_last;
  logic                                rr_wb_valid;
  logic                                rr_wb_ready;
  logic [LLRS_PER_BEAT-1:0][LLR_W-1:0] rr_wb_data;
  logic                                rr_wb_last;
  logic                                rr_done_valid;
  logic                                rr_done_ready;
  logic                                rr_done_length_error;

  spb_rate_rec u_rate_rec (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_valid        (rr_job_valid),
    .job_ready        (rr_job_ready),
    .job_n            (rr_job_n),
    .job_m            (rr_job_m),
    .job_k            (rr_job_k),
    .job_punct        (rr_job_punct),
    .job_llrs         (rr_job_llrs),
    .job_new_data     (rr_job_new_data),
    .job_erase        (rr_job_erase),
    .tx_valid         (rr_tx_valid),
    .tx_ready         (rr_tx_ready),
    .tx_data          (rr_tx_data),
    .tx_last          (rr_tx_last),
    .old_valid        (rr_old_valid),
    .old_ready        (rr_old_ready),
    .old_data         (rr_old_data),
    .llr_valid        (rr_llr_valid),
    .llr_ready        (rr_llr_ready),
    .llr_data         (rr_llr_data),
    .llr_last         (rr_llr_last),
    .wb_valid         (rr_wb_valid),
    .wb_ready         (rr_wb_ready),
    .wb_data          (rr_wb_data),
    .wb_last          (rr_wb_last),
    .done_valid       (rr_done_valid),
    .done_ready       (rr_done_ready),
    .done_length_error(rr_done_length_error)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic              track_valid;
  logic [SEQ_W-1:0]  track_seq;
  spb_cause_e        track_cause;
  logic              track_pop;
  logic              stream_active;
  logic [SEQ_W-1:0]  stream_seq;
  logic              res_taken;
  logic              res_erased;
  logic              data_error;
  logic              data_error_write;
  logic [RING_W-1:0] data_error_ring;

  spb_offload_seq #(
    .LEN_W   (LEN_W),
    .ERASED_W(ERASED_W)
  ) u_seq (
    .clk                 (clk),
    .rst_n               (rst_n),
    .job_room            (job_room),
    .job_push            (job_push),
    .job                 (fe_job),
    .job_hdr             (fe_job_hdr),
    .job_derived         (fe_job_derived),
    .job_desc            (fe_job_desc),
    .lock_req            (lock_req),
    .lock_proc           (lock_proc),
    .lock_slot           (lock_slot),
    .lock_gen            (lock_gen),
    .lock_new_data       (lock_new_data),
    .lock_grant          (lock_grant),
    .lock_erase          (lock_erase),
    .wb_begin            (wb_begin),
    .wb_proc             (wb_proc),
    .rel_valid           (rel_valid),
    .rel_proc            (rel_proc),
    .rel_ok              (rel_ok),
    .in_cmd_valid        (rd_cmd_valid[R_IN]),
    .in_cmd_ready        (rd_cmd_ready[R_IN]),
    .in_cmd_addr         (rd_cmd_addr[R_IN]),
    .in_cmd_len          (rd_cmd_len[R_IN]),
    .in_valid            (rd_valid[R_IN]),
    .in_ready            (rd_ready[R_IN]),
    .in_data             (rd_data[R_IN]),
    .in_last             (rd_last[R_IN]),
    .in_err              (rd_err[R_IN]),
    .old_cmd_valid       (rd_cmd_valid[R_OLD]),
    .old_cmd_ready       (rd_cmd_ready[R_OLD]),
    .old_cmd_addr        (rd_cmd_addr[R_OLD]),
    .old_cmd_len         (rd_cmd_len[R_OLD]),
    .old_valid           (rd_valid[R_OLD]),
    .old_ready           (rd_ready[R_OLD]),
    .old_data            (rd_data[R_OLD]),
    .old_err             (rd_err[R_OLD]),
    .wb_cmd_valid        (wr_cmd_valid[W_HARQ]),
    .wb_cmd_ready        (wr_cmd_ready[W_HARQ]),
    .wb_cmd_addr         (wr_cmd_addr[W_HARQ]),
    .wb_cmd_len          (wr_cmd_len[W_HARQ]),
    .wb_valid            (wr_valid[W_HARQ]),
    .wb_ready            (wr_ready[W_HARQ]),
    .wb_data             (wr_data[W_HARQ]),
    .wb_done             (wr_done[W_HARQ]),
    .wb_err              (wr_err[W_HARQ]),
    .rr_job_valid        (rr_job_valid),
    .rr_job_ready        (rr_job_ready),
    .rr_job_n            (rr_job_n),
    .rr_job_m            (rr_job_m),
    .rr_job_k            (rr_job_k),
    .rr_job_punct        (rr_job_punct),
    .rr_job_llrs         (rr_job_llrs),
    .rr_job_new_data     (rr_job_new_data),
    .rr_job_erase        (rr_job_erase),
    .rr_tx_valid         (rr_tx_valid),
    .rr_tx_ready         (rr_tx_ready),
    .rr_tx_data          (rr_tx_data),
    .rr_tx_last          (rr_tx_last),
    .rr_old_valid        (rr_old_valid),
    .rr_old_ready        (rr_old_ready),
    .rr_old_data         (rr_old_data),
    .rr_llr_valid        (rr_llr_valid),
    .rr_llr_ready        (rr_llr_ready),
    .rr_llr_data         (rr_llr_data),
    .rr_llr_last         (rr_llr_last),
    .rr_wb_valid         (rr_wb_valid),
    .rr_wb_ready         (rr_wb_ready),
    .rr_wb_data          (rr_wb_data),
    .rr_wb_last          (rr_wb_last),
    .rr_done_valid       (rr_done_valid),
    .rr_done_ready       (rr_done_ready),
    .rr_done_length_error(rr_done_length_error),
    .core_job_valid      (core_job_valid),
    .core_job_ready      (core_job_ready),
    .core_job            (core_job),
    .core_job_hdr        (core_job_hdr),
    .core_job_derived    (core_job_derived),
    .core_llr_valid      (core_llr_valid),
    .core_llr_ready      (core_llr_ready),
    .core_llr_data       (core_llr_data),
    .core_llr_last       (core_llr_last),
    .core_llr_abort      (core_llr_abort),
    .core_llr_cause      (core_llr_cause),
    .core_abort_valid    (core_abort_valid),
    .core_abort_seq      (core_abort_seq),
    .track_valid         (track_valid),
    .track_seq           (track_seq),
    .track_cause         (track_cause),
    .track_pop           (track_pop),
    .stream_active       (stream_active),
    .stream_seq          (stream_seq),
    .res_taken           (res_taken),
    .res_seq             (core_res_job.seq[ERASED_W-1:0]),
    .res_erased          (res_erased),
    .abort_valid         (abort_hit),
    .abort_seq           (abort_seq),
    .data_error          (data_error),
    .data_error_write    (data_error_write),
    .data_error_ring     (data_error_ring)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic write_error;

  spb_offload_cpl #(
    .LEN_W(LEN_W)
  ) u_cpl (
    .clk            (clk),
    .rst_n          (rst_n),
    .acc_push       (job_push),
    .acc_seq        (fe_job.seq),
    .acc_out_addr   ({fe_job_desc.out_addr_hi, fe_job_desc.out_addr_lo}),
    .core_res_valid (core_res_valid),
    .core_res_ready (core_res_ready),
    .core_res_job   (core_res_job),
    .core_res_status(core_res_status),
    .core_res_iters (core_res_iters),
    .core_res_cause (core_res_cause),
    .core_res_bits  (core_res_bits),
    .res_erased     (res_erased),
    .core_out_valid (core_out_valid),
    .core_out_ready (core_out_ready),
    .core_out_data  (core_out_data),
    .core_out_last  (core_out_last),
    .track_valid    (track_valid),
    .track_seq      (track_seq),
    .track_cause    (track_cause),
    .track_pop      (track_pop),
    .stream_active  (stream_active),
    .stream_seq     (stream_seq),
    .out_cmd_valid  (wr_cmd_valid[W_OUT]),
    .out_cmd_ready  (wr_cmd_ready[W_OUT]),
    .out_cmd_addr   (wr_cmd_addr[W_OUT]),
    .out_cmd_len    (wr_cmd_len[W_OUT]),
    .out_valid      (wr_valid[W_OUT]),
    .out_ready      (wr_ready[W_OUT]),
    .out_data       (wr_data[W_OUT]),
    .out_done       (wr_done[W_OUT]),
    .out_err        (wr_err[W_OUT]),
    .abort_valid    (abort_hit),
    .abort_seq      (abort_seq),
    .cpl_valid      (cpl_valid),
    .cpl            (cpl),
    .res_taken      (res_taken),
    .write_error    (write_error)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_evt                  = '0;
    irq_evt[IRQ_COMPLETION]  = evt_completion;
    irq_evt[IRQ_DESC_ERROR]  = evt_desc_error;
    irq_evt[IRQ_CPL_ERROR]   = evt_cpl_error;
    irq_evt[IRQ_DATA_ERROR]  = data_error || write_error;
  end

  always_comb begin
    error_info_valid = ring_error_valid || data_error || write_error;
    if (ring_error_valid) begin
      error_info = ring_error_info;
    end else if (data_error) begin
      error_info = {2'b00, data_error_write, data_error_ring};
    end else begin
      error_info = {2'b00, 1'b1, cpl.ring};
    end
  end

endmodule
