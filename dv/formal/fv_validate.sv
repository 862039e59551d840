// =============================================================================
// fv_validate.sv : profile validator with free header and RAM data
// =============================================================================

module fv_validate
  import spb_pkg::*;
(
  input  logic                    clk,
  input  logic                    start,
  input  logic [FIELD_M_W-1:0]    hdr_m,
  input  logic [POLY_W-1:0]       hdr_poly,
  input  logic [COL_W-1:0]        hdr_n,
  input  logic [ROW_W-1:0]        hdr_mrows,
  input  logic [NM_W-1:0]         hdr_nm,
  input  logic [BUDGET_W-1:0]     hdr_budget,
  input  logic [ITER_W-1:0]       hdr_iter_limit,
  input  logic [3:0][COL_W-1:0]   hdr_punct,
  input  logic [EDGE_CNT_W-1:0]   hdr_edges,
  input  logic                    hdr_encodable,
  input  spb_etab_word_t          ram_rdata
);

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
  logic                           done;
  spb_prof_cause_e                done_cause;
  spb_prof_derived_t              done_derived;
  logic                           ram_req;
  logic                           ram_we;
  logic [ETAB_AW-1:0]             ram_addr;
  spb_etab_word_t                 ram_wdata;

  spb_prof_validate u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .hdr_m         (hdr_m),
    .hdr_poly      (hdr_poly),
    .hdr_n         (hdr_n),
    .hdr_mrows     (hdr_mrows),
    .hdr_nm        (hdr_nm),
    .hdr_budget    (hdr_budget),
    .hdr_iter_limit(hdr_iter_limit),
    .hdr_punct     (hdr_punct),
    .hdr_edges     (hdr_edges),
    .hdr_encodable (hdr_encodable),
    .done          (done),
    .done_cause    (done_cause),
    .done_derived  (done_derived),
    .ram_req       (ram_req),
    .ram_we        (ram_we),
    .ram_addr      (ram_addr),
    .ram_wdata     (ram_wdata),
    .ram_rdata     (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A RAM access needs a primitive polynomial stepped through all its powers
  // first, deeper than the cover runs, so only the run itself is covered here.
  c_done: cover property (@(posedge clk) rst_n && done);

endmodule
