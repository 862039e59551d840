// =============================================================================
// spb_gf_tables_bind.sv : checker binding of the GF tables
// =============================================================================

bind spb_gf_tables spb_gf_tables_checker u_gf_tables_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .build_valid     (build_valid),
  .build_ready     (build_ready),
  .build_gf256     (build_gf256),
  .build_poly      (build_poly),
  .lookup_valid    (lookup_valid),
  .lookup_ready    (lookup_ready),
  .lookup_sym      (lookup_sym),
  .lookup_rsp_valid(lookup_rsp_valid),
  .lookup_rsp_ready(lookup_rsp_ready),
  .lookup_rsp_sym  (lookup_rsp_sym),
  .lookup_rsp_inv  (lookup_rsp_inv),
  .tables_valid    (tables_valid),
  .tables_gf256    (tables_gf256),
  .tables_primitive(tables_primitive),
  .building_q      (building_q)
);
