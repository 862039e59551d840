// =============================================================================
// tb_enc_standin.sv : behavioural encoder for the router testbench
// =============================================================================

// Takes one job at a time like the encoder: a refused job reads no input and
// completes as BAD_PROFILE, any other job takes exactly ceil(K.m / 128)
// information beats, streams ceil((N - P(RV)).m / 128) codeword beats and
// then completes. Codeword bit b is information bit b mod K.m, and bits past
// (N - P(RV)).m are zero.
module tb_enc_standin
  import spb_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  input  logic                   job_valid,
  output logic                   job_ready,
  input  spb_job_t               job,
  input  spb_prof_hdr_t          job_hdr,
  input  spb_prof_derived_t      job_derived,

  input  logic                   info_valid,
  output logic                   info_ready,
  input  logic [AXI_DW-1:0]      info_data,
  input  logic                   info_last,

  output logic                   cw_valid,
  input  logic                   cw_ready,
  output logic [AXI_DW-1:0]      cw_data,
  output logic                   cw_last,

  output logic                   done_valid,
  input  logic                   done_ready,
  output spb_cpl_t               done_cpl,

  output logic [7:0]             error_code
);

  localparam int MAX_BITS = CODE_BITS_MAX;

  int unsigned stall_percent;
  int unsigned latency_max;

  initial begin
    if (!$value$plusargs("eng_bp=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("eng_lat=%d", latency_max)) latency_max = 10;
  end

  function automatic bit roll(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  typedef enum int {
    E_IDLE,
    E_INFO,
    E_WORK,
    E_OUT,
    E_DONE
  } phase_e;

  phase_e               phase_q;
  spb_job_t             job_q;
  bit                   refused_q;
  int                   info_bits_q;
  int                   sent_bits_q;
  int                   info_beats_q;
  int                   cw_beats_q;
  int                   seen_q;
  int                   delay_q;
  logic [MAX_BITS-1:0]  info_q;
  logic [MAX_BITS-1:0]  cw_q;
  bit                   ready_roll_q;
  bit                   valid_roll_q;

  assign job_ready  = phase_q == E_IDLE && ready_roll_q;
  assign info_ready = phase_q == E_INFO && ready_roll_q;
  assign cw_valid   = phase_q == E_OUT && valid_roll_q;
  assign cw_data    = cw_q[seen_q*AXI_DW +: AXI_DW];
  assign cw_last    = seen_q == cw_beats_q - 1;
  assign done_valid = phase_q == E_DONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= E_IDLE;
      error_code   <= '0;
      ready_roll_q <= 1'b0;
      valid_roll_q <= 1'b0;
    end else begin
      ready_roll_q <= !roll(stall_percent);
      if (!(cw_valid && !cw_ready)) begin
        valid_roll_q <= !roll(stall_percent);
      end

      // A refused job reads no input
      if (info_valid && refused_q && phase_q == E_DONE) error_code <= 8'd11;

      case (phase_q)
        E_IDLE: begin
          if (job_valid && job_ready) begin
            automatic int m    = int'(job_hdr.m);
            automatic int km   = int'(job_derived.k) * m;
            automatic int sent = (int'(job_hdr.n) - int'(job_hdr.punct[job.rv])) * m;
            if (job.op != OP_ENCODE) error_code <= 8'd10;
            job_q        <= job;
            refused_q    <= !job.copy_ok || !job_hdr.encodable;
            info_bits_q  <= km;
            sent_bits_q  <= sent;
            info_beats_q <= (km + AXI_DW - 1) / AXI_DW;
            cw_beats_q   <= (sent + AXI_DW - 1) / AXI_DW;
            seen_q       <= 0;
            info_q       <= '0;
            delay_q      <= int'($urandom % (latency_max + 1));
            phase_q      <= (!job.copy_ok || !job_hdr.encodable) ? E_DONE : E_INFO;
          end
        end
        E_INFO: begin
          if (info_valid && info_ready) begin
            info_q[seen_q*AXI_DW +: AXI_DW] <= info_data;
            if (info_last != (seen_q == info_beats_q - 1)) error_code <= 8'd12;
            if (seen_q == info_beats_q - 1) begin
              seen_q  <= 0;
              phase_q <= E_WORK;
            end else begin
              seen_q <= seen_q + 1;
            end
          end
        end
        E_WORK: begin
          if (delay_q == 0) begin
            for (int b = 0; b < MAX_BITS; b++) begin
              cw_q[b] <= b < sent_bits_q ? info_q[b % info_bits_q] : 1'b0;
            end
            phase_q <= E_OUT;
          end else begin
            delay_q <= delay_q - 1;
          end
        end
        E_OUT: begin
          if (cw_valid && cw_ready) begin
            if (cw_last) begin
              phase_q <= E_DONE;
            end else begin
              seen_q <= seen_q + 1;
            end
          end
        end
        E_DONE: begin
          if (done_ready) begin
            phase_q <= E_IDLE;
          end
        end
        default: phase_q <= E_IDLE;
      endcase
    end
  end

  always_comb begin
    done_cpl             = '0;
    done_cpl.seq         = job_q.seq;
    done_cpl.ring        = job_q.ring;
    done_cpl.tag         = job_q.tag;
    done_cpl.gen         = job_q.gen;
    done_cpl.op          = OP_ENCODE;
    done_cpl.slot        = job_q.slot;
    done_cpl.status      = refused_q ? ST_BAD_PROFILE : ST_CONVERGED;
    done_cpl.cause       = !refused_q ? CAUSE_NONE
                         : (job_q.copy_ok ? CAUSE_NOT_ENCODABLE : job_q.copy_cause);
  end

endmodule
