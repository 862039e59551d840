// =============================================================================
// spb_ram.sv : single-port RAM wrapper
// =============================================================================

// Behavioural model of a one-port RAM without write mask. Read data is registered
// and appears one cycle after the request, like the ASAP7 fakeram macros that
// arrays above 4,096 bits map to. A write returns no read data.
module spb_ram #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 256,
  parameter int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             req,
  input  logic             we,
  input  logic [AW-1:0]    addr,
  input  logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (req && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !we) begin
      rdata <= mem[addr];
    end
  end

endmodule
