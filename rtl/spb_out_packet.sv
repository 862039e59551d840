// =============================================================================
// spb_out_packet.sv : Inline output packets
// =============================================================================

module spb_out_packet
  import spb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Result from the decoder core
  input  logic                        res_valid,
  output logic                        res_ready,
  input  spb_job_t                    res_job,
  input  spb_status_e                 res_status,
  input  logic        [   ITER_W-1:0] res_iters,
  input  spb_cause_e                  res_cause,
  input  logic                        res_harq_erased,
  input  logic        [LLR_CNT_W-1:0] res_bits,

  // Information bits
  input  logic               out_valid,
  output logic               out_ready,
  input  logic [AXIS_DW-1:0] out_data,
  input  logic               out_last,

  // Packet output
  output logic [AXIS_DW-1:0] axis_out_tdata,
  output logic               axis_out_tlast,
  output logic               axis_out_tvalid,
  input  logic               axis_out_tready,

  output logic packet_busy,
  output logic packet_done
);

  localparam int TAIL_W = $clog2(AXIS_DW);

  typedef logic [AXIS_DW-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------
  logic         has_data;
  spb_out_hdr_t header;

  assign has_data = res_status == ST_CONVERGED || res_status == ST_FAILED;

  always_comb begin
    header             = '0;
    header.tag         = res_job.tag;
    header.status      = res_status;
    header.iters       = res_iters;
    header.gen         = res_job.gen;
    header.cause       = res_cause;
    header.harq_erased = has_data && res_harq_erased;
    header.slot        = res_job.slot;
    header.info_bits   = has_data ? res_bits : '0;
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  // The bits above K.m in the last beat are cleared here.
  logic              data_q;
  logic [TAIL_W-1:0] tail_q;
  logic              free;
  logic              res_fire;
  logic              out_fire;
  beat_t             tail_mask;

  assign free      = !axis_out_tvalid || axis_out_tready;
  assign res_ready = free && !data_q;
  assign out_ready = free && data_q;
  assign res_fire  = res_valid && res_ready;
  assign out_fire  = out_valid && out_ready;
  assign tail_mask = (out_last && tail_q != '0) ? (beat_t'(1) << tail_q) - beat_t'(1) : '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axis_out_tvalid <= 1'b0;
      data_q          <= 1'b0;
    end else begin
      if (res_fire) begin
        axis_out_tvalid <= 1'b1;
        data_q          <= has_data;
      end else if (out_fire) begin
        axis_out_tvalid <= 1'b1;
        data_q          <= !out_last;
      end else if (axis_out_tready) begin
        axis_out_tvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_fire) begin
      axis_out_tdata <= beat_t'(header);
      axis_out_tlast <= !has_data;
      tail_q         <= res_bits[TAIL_W-1:0];
    end else if (out_fire) begin
      axis_out_tdata <= out_data & tail_mask;
      axis_out_tlast <= out_last;
    end
  end

  assign packet_busy = axis_out_tvalid || data_q;
  assign packet_done = axis_out_tvalid && axis_out_tready && axis_out_tlast;

endmodule
