// =============================================================================
// fv_enc_start.sv : encoder scan starts apart from the scan before
// =============================================================================

// Every input is free. A scan starts only once the one before is done and at
// least five cycles after that done (START_GAP), because the job sequence
// passes the solve, output, done and idle states in between.
module fv_enc_start
  import spb_pkg::*;
  import spb_enc_pkg::*;
(
  input  logic              clk,
  input  logic              job_valid,
  input  spb_job_t          job,
  input  spb_prof_hdr_t     job_hdr,
  input  spb_prof_derived_t job_derived,
  input  logic              info_valid,
  input  logic [AXI_DW-1:0] info_data,
  input  logic              info_last,
  input  logic              et_req_ready,
  input  logic              et_rsp_valid,
  input  spb_etab_word_t    et_rsp_data,
  input  logic              cw_ready,
  input  logic              done_ready
);

  localparam int START_GAP = 5;
  localparam int SINCE_W   = 3;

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
  logic              job_ready;
  logic              info_ready;
  logic              et_req_valid;
  logic [COPY_W-1:0] et_req_copy;
  logic [ETAB_AW-1:0] et_req_addr;
  logic              rel_valid;
  logic [COPY_W-1:0] rel_copy;
  logic              cw_valid;
  logic [AXI_DW-1:0] cw_data;
  logic              cw_last;
  logic              done_valid;
  spb_cpl_t          done_cpl;

  spb_encoder u_dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job_valid),
    .job_ready   (job_ready),
    .job         (job),
    .job_hdr     (job_hdr),
    .job_derived (job_derived),
    .info_valid  (info_valid),
    .info_ready  (info_ready),
    .info_data   (info_data),
    .info_last   (info_last),
    .et_req_valid(et_req_valid),
    .et_req_ready(et_req_ready),
    .et_req_copy (et_req_copy),
    .et_req_addr (et_req_addr),
    .et_rsp_valid(et_rsp_valid),
    .et_rsp_data (et_rsp_data),
    .rel_valid   (rel_valid),
    .rel_copy    (rel_copy),
    .cw_valid    (cw_valid),
    .cw_ready    (cw_ready),
    .cw_data     (cw_data),
    .cw_last     (cw_last),
    .done_valid  (done_valid),
    .done_ready  (done_ready),
    .done_cpl    (done_cpl)
  );

  // ---------------------------------------------------------------------------
  // Scan jobs
  // ---------------------------------------------------------------------------
  // busy runs from a scan start to its done. since counts the cycles after
  // the last done and holds at its top, where it also starts.
  logic               scan_start;
  logic               scan_done;
  logic               busy_q;
  logic [SINCE_W-1:0] since_done_q;

  assign scan_start = u_dut.u_scan.start;
  assign scan_done  = u_dut.u_scan.done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      since_done_q <= '1;
    end else begin
      if (scan_start) begin
        busy_q <= 1'b1;
      end else if (scan_done) begin
        busy_q <= 1'b0;
      end
      if (scan_done) begin
        since_done_q <= '0;
      end else if (since_done_q != '1) begin
        since_done_q <= since_done_q + 1'b1;
      end
    end
  end

  fv_start_idle: assert property (@(posedge clk) !rst_n || !scan_start || !busy_q);

  fv_start_gap: assert property (@(posedge clk)
    !rst_n || !scan_start || int'(since_done_q) >= START_GAP - 1);

  // ---------------------------------------------------------------------------
  // Lemmas for induction
  // ---------------------------------------------------------------------------
  // The scan is done only while it runs, and the job sequence after the
  // scan passes four states before the next start.
  logic [2:0] state;
  logic       lemmas_ok;

  assign state     = u_dut.state_q;
  assign lemmas_ok = busy_q == u_dut.u_scan.u_final.active_q
                  && busy_q == u_dut.u_scan.active_q
                  && (state == 3'd0 || state == 3'd2 || state == 3'd3 || !busy_q || state == 3'd6)
                  && (state != 3'd4 || !busy_q)
                  && (state != 3'd5 || (!busy_q && int'(since_done_q) >= 1))
                  && (state != 3'd6 || (!busy_q && int'(since_done_q) >= 2))
                  && (state != 3'd0 || (!busy_q && int'(since_done_q) >= 3))
                  && (state != 3'd1 || (!busy_q && int'(since_done_q) >= 4))
                  && state <= 3'd6;

  fv_lemmas_ok: assert property (@(posedge clk) !rst_n || lemmas_ok);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A second start lies past the information, solve and output passes and a
  // table build, too deep for a cover, so the covers stop at the first scan.
  c_scan_start: cover property (@(posedge clk) rst_n && scan_start);

  c_scan_done: cover property (@(posedge clk) rst_n && scan_done && !scan_start);

endmodule
