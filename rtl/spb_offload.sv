// =============================================================================
// spb_offload.sv : Offload build top, codec with AXI4 manager
// =============================================================================

module spb_offload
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

  // AXI4 manager, write address
  output logic [AXI_IDW-1:0]     axi_awid,
  output logic [AXI_AW-1:0]      axi_awaddr,
  output logic [7:0]             axi_awlen,
  output logic [2:0]             axi_awsize,
  output logic [1:0]             axi_awburst,
  output logic [3:0]             axi_awcache,
  output logic [2:0]             axi_awprot,
  output logic                   axi_awvalid,
  input  logic                   axi_awready,

  // Write data
  output logic [AXI_DW-1:0]      axi_wdata,
  output logic [AXI_DW/8-1:0]    axi_wstrb,
  output logic                   axi_wlast,
  output logic                   axi_wvalid,
  input  logic                   axi_wready,

  // Write response
  input  logic [AXI_IDW-1:0]     axi_bid,
  input  logic [1:0]             axi_bresp,
  input  logic                   axi_bvalid,
  output logic                   axi_bready,

  // Read address
  output logic [AXI_IDW-1:0]     axi_arid,
  output logic [AXI_AW-1:0]      axi_araddr,
  output logic [7:0]             axi_arlen,
  output logic [2:0]             axi_arsize,
  output logic [1:0]             axi_arburst,
  output logic [3:0]             axi_arcache,
  output logic [2:0]             axi_arprot,
  output logic                   axi_arvalid,
  input  logic                   axi_arready,

  // Read data
  input  logic [AXI_IDW-1:0]     axi_rid,
  input  logic [AXI_DW-1:0]      axi_rdata,
  input  logic [1:0]             axi_rresp,
  input  logic                   axi_rlast,
  input  logic                   axi_rvalid,
  output logic                   axi_rready,

  output logic                   irq
);

endmodule
