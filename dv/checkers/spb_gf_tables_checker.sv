// =============================================================================
// spb_gf_tables_checker.sv : assertions of the GF tables
// =============================================================================

module spb_gf_tables_checker
  import spb_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input logic              build_valid,
  input logic              build_ready,
  input logic              build_gf256,
  input logic [POLY_W-1:0] build_poly,
  input logic              lookup_valid,
  input logic              lookup_ready,
  input logic [ SYM_W-1:0] lookup_sym,
  input logic              lookup_rsp_valid,
  input logic              lookup_rsp_ready,
  input logic [ SYM_W-1:0] lookup_rsp_sym,
  input logic [ SYM_W-1:0] lookup_rsp_inv,
  input logic              tables_valid,
  input logic              tables_gf256,
  input logic              tables_primitive,
  input logic              building_q
);

  // Shift-and-add product modulo the polynomial of the last build
  function automatic logic [SYM_W-1:0] gf_mul(logic [SYM_W-1:0] a, logic [SYM_W-1:0] b, logic [POLY_W-1:0] poly,
                                              logic gf256);
    logic [POLY_W-1:0] x;
    logic [POLY_W-1:0] product;
    x       = {1'b0, a};
    product = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) begin
        product = product ^ x;
      end
      x = x << 1;
      if (gf256 ? x[8] : x[6]) begin
        x = x ^ poly;
      end
    end
    return product[SYM_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Build length and outstanding lookups
  // ---------------------------------------------------------------------------
  logic [POLY_W-1:0] poly_q;
  int                build_cycles_q;
  logic              build_done_q;
  int                build_length_q;
  logic [SYM_W-1:0]  pending [$];
  logic [SYM_W-1:0]  expected_sym_q;
  logic              expected_known_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_cycles_q   <= 0;
      build_done_q     <= 1'b0;
      build_length_q   <= 0;
      expected_known_q <= 1'b0;
      pending.delete();
    end else begin
      build_done_q <= 1'b0;
      if (build_valid && build_ready) begin
        poly_q         <= build_poly;
        build_cycles_q <= 0;
      end else if (building_q) begin
        build_cycles_q <= build_cycles_q + 1;
        if (build_cycles_q + 1 == (tables_gf256 ? 255 : 63)) begin
          build_done_q   <= 1'b1;
          build_length_q <= build_cycles_q + 1;
        end
      end
      if (lookup_rsp_valid && lookup_rsp_ready && pending.size() != 0) begin
        void'(pending.pop_front());
      end
      if (lookup_valid && lookup_ready) begin
        pending.push_back(lookup_sym);
      end
      expected_known_q <= pending.size() != 0;
      if (pending.size() != 0) begin
        expected_sym_q <= pending[0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_build_hold :
  assert property (@(posedge clk) disable iff (!rst_n) build_valid && !build_ready |=> build_valid && $stable(
      build_gf256
  ) && $stable(
      build_poly
  ));

  a_lookup_hold :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_sym
  ));

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_rsp_valid && !lookup_rsp_ready |=> lookup_rsp_valid && $stable(
      lookup_rsp_sym
  ) && $stable(
      lookup_rsp_inv
  ));

  a_no_lookup_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) building_q |-> !lookup_ready && !tables_valid);

  a_build_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    building_q && build_cycles_q == (tables_gf256 ? 255 : 63) - 1 |=> !building_q && tables_valid);

  a_build_length :
  assert property (@(posedge clk) disable iff (!rst_n) build_done_q |-> build_length_q == (tables_gf256 ? 255 : 63));

  a_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_rsp_valid |-> expected_known_q && lookup_rsp_sym == expected_sym_q);

  a_rsp_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_rsp_valid && tables_primitive && lookup_rsp_sym != '0
      |-> gf_mul(
      lookup_rsp_sym, lookup_rsp_inv, poly_q, tables_gf256
  ) == SYM_W'(1'b1));

  a_rsp_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_rsp_valid && lookup_rsp_sym == '0 |-> lookup_rsp_inv == '0);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_build_gf64 :
  cover property (@(posedge clk) disable iff (!rst_n) build_valid && build_ready && !build_gf256);

  c_build_gf256 :
  cover property (@(posedge clk) disable iff (!rst_n) build_valid && build_ready && build_gf256);

  c_not_primitive :
  cover property (@(posedge clk) disable iff (!rst_n) tables_valid && !tables_primitive);

  c_lookup_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid && !lookup_rsp_ready);

endmodule
