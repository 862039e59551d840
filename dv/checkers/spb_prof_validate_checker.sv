// =============================================================================
// spb_prof_validate_checker.sv : validation start, done and RAM window
// =============================================================================

module spb_prof_validate_checker
  import spb_pkg::*;
(
  input logic               clk,
  input logic               rst_n,
  input logic               start,
  input logic               done,
  input logic               ram_req,
  input logic [ETAB_AW-1:0] ram_addr,
  input logic               busy
);

  // ---------------------------------------------------------------------------
  // Run window
  // ---------------------------------------------------------------------------
  // A start taken while idle opens the run and done closes it. A start during
  // a run is ignored. The profile manager relies on this alone, so its own
  // proof cuts the validator and keeps only this window.
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run_q ? !done : start;
    end
  end

  // Simulation properties; the formal flow reads only the one-expression
  // properties at the end, as FORMAL is defined there.
`ifndef FORMAL

  a_run_busy :
  assert property (@(posedge clk) disable iff (!rst_n) run_q == busy)
  else $error("validator busy %0d outside its run window", busy);

  a_done_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> run_q)
  else $error("validator done outside a run");

  a_ram_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) ram_req |-> run_q && !done)
  else $error("validator RAM access outside a run");

  a_ram_addr :
  assert property (@(posedge clk) disable iff (!rst_n) ram_req |-> ram_addr < ETAB_AW'(unsigned'(ETAB_DEPTH)))
  else $error("validator address %0d beyond the table", ram_addr);

`endif

  // ---------------------------------------------------------------------------
  // Properties for formal proof, one expression each
  // ---------------------------------------------------------------------------
  fv_run_busy :
  assert property (@(posedge clk) !rst_n || run_q == busy);

  fv_done_in_run :
  assert property (@(posedge clk) !rst_n || !done || run_q);

  fv_ram_in_run :
  assert property (@(posedge clk) !rst_n || !ram_req || (run_q && !done));

  fv_ram_addr :
  assert property (@(posedge clk) !rst_n || !ram_req || ram_addr < ETAB_AW'(unsigned'(ETAB_DEPTH)));

endmodule
