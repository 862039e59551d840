// =============================================================================
// spb_cov_dump.sv : coverage data writer for coverage builds
// =============================================================================

// The C++ testbenches never write coverage data themselves, so the data is
// written from a final block bound into the build's top (SPB_COV_TOP).
module spb_cov_dump;

  import "DPI-C" function void spb_cov_write();

  final spb_cov_write();

endmodule

bind `SPB_COV_TOP spb_cov_dump u_cov_dump ();
