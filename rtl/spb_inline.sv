// =============================================================================
// spb_inline.sv : Inline build top, decoder with stream ports
// =============================================================================

module spb_inline
  import spb_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // APB4 subordinate
  input  logic                   apb_psel,
  input  logic                   apb_penable,
  input  logic                   apb_pwrite,
  input  logic [APB_AW-1:0]      apb_paddr,
  input  logic [31:0]            apb_pwdata,
  input  logic [3:0]             apb_pstrb,
  input  logic [2:0]             apb_pprot,
  output logic                   apb_pready,
  output logic [31:0]            apb_prdata,
  output logic                   apb_pslverr,

  // Burst input
  input  logic [AXIS_DW-1:0]     axis_in_tdata,
  input  logic [AXIS_USER_W-1:0] axis_in_tuser,
  input  logic                   axis_in_tlast,
  input  logic                   axis_in_tvalid,
  output logic                   axis_in_tready,

  // Packet output
  output logic [AXIS_DW-1:0]     axis_out_tdata,
  output logic                   axis_out_tlast,
  output logic                   axis_out_tvalid,
  input  logic                   axis_out_tready,

  output logic                   irq
);

endmodule
